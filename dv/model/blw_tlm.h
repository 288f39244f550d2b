// Transaction-level model of the link stream and its scoreboard
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include <memory>

#include "blw_control_model.h"
#include "blw_link.h"
#include "blw_link_model.h"
#include "blw_map.h"

namespace blw {

struct CommittedMap {
  int id = 0;
  MapDesc desc;
  MapDerived derived;
  uint64_t commit_cycle = 0;
};

// Envelope range of every channel for a stationary input, in log2 units
struct EnvelopePrediction {
  bool active = false;
  uint64_t from_cycle = 0;
  uint64_t until_cycle = UINT64_MAX;
  std::array<bool, 24> valid{};
  std::array<double, 24> low{};
  std::array<double, 24> high{};
  bool all_tied = false;
};

struct PlayingFrame {
  long start_slot = 0;
  uint64_t start_cycle = 0;
  std::vector<FwdFrame> frames;
  bool complete = false;
  int map_id = -1;
};

class Scoreboard {
 public:
  void add_map(const MapDesc& desc, uint64_t cycle);
  void set_disable(uint32_t mask, uint64_t cycle);
  void set_prediction(const EnvelopePrediction& prediction) { prediction_ = prediction; }
  void on_frame(const FwdFrame& frame);
  void finish();
  void forget_maps() {
    close_group();
    has_pulse_.fill(false);
    oldest_allowed_map_ = static_cast<int>(maps_.size());
    last_map_played = -1;
  }
  void drop_last_map() { maps_.pop_back(); }

  int errors() const { return static_cast<int>(errors_.size()); }
  const std::vector<std::string>& error_list() const { return errors_; }
  const std::vector<CommittedMap>& maps() const { return maps_; }
  const std::vector<PlayingFrame>& history() const { return history_; }

  long frames_seen = 0;
  long playing_frames = 0;
  long stim_checked = 0;
  long slots_predicted = 0;
  long levels_scored = 0;
  double level_worst = 0.0;
  long level_outside = 0;
  long pulses_dropped_expected = 0;
  int last_map_played = -1;
  bool verbose = false;
  bool quiet = false;
  std::map<std::string, long> cover;

 private:
  struct Verdict {
    bool ok = true;
    std::string reason;
  };

  void fail(const std::string& text);
  void close_group();
  void note_pulses(const PlayingFrame& group);
  Verdict match(const PlayingFrame& group, const CommittedMap& map, int list_phase, bool score);
  bool disabled_at(int electrode, uint64_t cycle) const;
  bool enabled_throughout(int electrode, uint64_t from, uint64_t to) const;
  bool disabled_throughout(int electrode, uint64_t from, uint64_t to) const;
  bool candidate(const CommittedMap& map, int chan, int list_phase, uint64_t from, uint64_t to, bool& uncertain) const;

  std::vector<CommittedMap> maps_;
  std::vector<std::pair<uint64_t, uint32_t>> disable_history_{{0, 0}};
  EnvelopePrediction prediction_;
  std::vector<std::string> errors_;
  std::vector<PlayingFrame> history_;
  PlayingFrame current_;
  bool in_group_ = false;
  unsigned phase_hypotheses_ = 0xFF;
  long previous_start_slot_ = -1;
  int previous_length_ = 0;
  int oldest_allowed_map_ = 0;
  std::array<long, 32> last_pulse_slot_{};
  std::array<bool, 32> has_pulse_{};
};

// Reference model of the whole block at the ports: predicts every forward frame and the mute line
// from the same stimuli as the design. Where the specification leaves a time open, the model keeps
// one hypothesis per possible outcome and drops those that the link or mute_o contradict.
class AudioModel;

// A front end or beamformer event waits for its sibling place and for a free port before the
// control unit takes it
constexpr uint64_t kAudioTakeCycles = 3 * kTakeCycles;

class ReferenceModel {
 public:
  ReferenceModel();
  ~ReferenceModel();
  TimingSpec timing;
  bool use_audio = true;
  bool quiet = false;
  // names the block in mismatch lines where two blocks run
  std::string label;
  int max_hypotheses = 16;

  // A test that plants faults, takes the link away or lets the watchdog fire declares those
  // causes in the cycle it plants them. From then on a mute the model cannot foresee is
  // accepted in every hypothesis, and when the fault can reach the datapath (a RAM word, a
  // map word that a unit reads, the loudness records) stage values are no longer scored.
  void declare_outside_causes(unsigned causes, uint64_t from_cycle, bool reaches_datapath);
  // A test that forces an acoustic sample, patches the acoustic map fields or plants an error in
  // the alignment RAM or the fitted paths without telling the acoustic model declares it here.
  // From then on the acoustic records are not checked, the log level is open and the acoustic
  // status, fault, tap and count registers are not predicted.
  void declare_acoustic_outside(uint64_t from_cycle);
  uint64_t acoustic_outside_from() const { return acoustic_outside_from_; }
  unsigned outside_causes() const { return outside_causes_; }
  bool external_causes() const { return outside_causes_ != 0; }

  void block_reset(uint64_t first_cycle);
  void clock(uint64_t cycle, int mute_o, int irq_o, int pdm_data, int i2s_sck, int i2s_ws, int i2s_sd);
  void apb(uint64_t edge, bool write, uint32_t address, uint32_t data, bool error);
  // a register read that completed, with the first access cycle, in which its value was sampled
  void apb_read(uint64_t sample_cycle, uint32_t address, uint32_t data, bool error);
  void on_frame(const FwdFrame& frame);
  // the testbench holds the filterbank MAC in this cycle
  void mac_hold(uint64_t cycle) {
    for (auto& hypothesis : hypotheses_) hypothesis.mac_hold(cycle);
  }
  // IRQ_STATUS.EVENT in this cycle: 1 when the log surely holds an entry, 0 when it surely
  // holds none, -1 open
  int event_level(uint64_t cycle) const;
  // a read of this register starts its first access cycle now
  void access_started(uint32_t address, uint64_t cycle) {
    (void)cycle;
    if (address == 0x058) event_read_until_ = UINT64_MAX;
  }
  // a single-bit RAM error was planted, so RamCorrected or ScrubCorrected can reach the log
  void declare_log_open(uint64_t cycle) { log_open_from_ = std::min(log_open_from_, cycle); }
  // the testbench hook that stops the event log from taking events, for one cycle
  void event_stall(uint64_t cycle) {
    for (auto& hypothesis : hypotheses_) hypothesis.records.stall(cycle);
  }
  // a back frame from the implant model, as it starts on bt_rx_i
  void back_frame(uint32_t head, bool corrupted, uint64_t start_cycle);
  // the implant drives nothing on bt_rx_i in this cycle
  void back_line_off(uint64_t cycle) {
    if (cycle != back_line_off_ + 1) supervisor_.line_off(cycle);
    back_line_off_ = cycle;
  }
  void finish();
  // the probe's view of a stage, to name the first stage that disagrees with the model
  void probe(int point, int chan, int64_t a, int64_t b, uint64_t cycle);

  // The host port. The read data and the response are predicted before the first access cycle,
  // from the state the model holds then, and compared once the access has completed.
  RegisterPrediction predict_read(uint32_t address, uint64_t sample_cycle) const;
  void predict_response(RegisterPrediction& prediction, bool write, uint32_t address, uint32_t data, int strobe,
                        uint64_t access_cycle) const;
  void compare_access(RegisterPrediction& prediction, bool write, uint32_t data, bool error, int waits,
                      uint64_t sample_cycle);
  // accesses and reads compared and matched, per register group
  struct HostCount {
    long compared = 0;
    long matched = 0;
  };
  HostCount responses;
  long responses_open = 0;
  HostCount wait_states;
  std::map<std::string, HostCount> reads;
  HostCount log_level;
  HostCount log_order;
  long command_slot_errors = 0;
  long block_resets = 0;

  // the binaural link has been enabled since the reset, and the registers its writes set
  bool binaural_ran() const { return bin_ran_; }
  uint32_t bin_ctrl() const { return bin_ctrl_; }
  uint32_t bin_commit_ctrl() const { return bin_commit_ctrl_; }

  long slot_of_frame(const FwdFrame& frame) const;
  int errors() const { return static_cast<int>(errors_.size()); }
  const std::vector<std::string>& error_list() const { return errors_; }
  bool active() const { return !hypotheses_.empty(); }
  AudioModel* audio() { return audio_.get(); }
  const PlayoutModel* primary() const { return hypotheses_.empty() ? nullptr : &hypotheses_.front(); }

  long frames_compared = 0;
  long stim_compared = 0;
  long frames_level_free = 0;
  long hypotheses_dropped = 0;
  long forks = 0;
  long samples = 0;
  long passes_compared = 0;
  long stage_mismatches = 0;
  long inputs_compared = 0;
  long input_mismatches = 0;
  long stage_mismatches_scored = 0;
  bool probe_seen = false;
  std::map<std::string, long> cover;

  // event log and interrupt
  long records_read = 0;
  long records_checked = 0;
  long records_unchecked = 0;
  long records_declared = 0;
  long irq_mismatches = 0;
  long records_matched() const;
  long records_possibly_dropped() const;
  long irq_cycles_checked() const { return irq_.cycles_checked; }
  long irq_cycles_open() const { return irq_.cycles_open; }
  const SupervisorModel& supervisor() const { return supervisor_; }

 private:
  bool drop_failed_hypotheses();
  void resolve(const std::string& context, long slot);
  void resolve_records(const std::string& context);
  void observe_record(const ObservedRecord& seen);
  void settle_records(uint64_t before_cycle);
  void broadcast(const PredictedRecord& record);
  void offer_audio_events(uint64_t cycle, uint64_t wait);
  void fail(const std::string& text);

  std::vector<PlayoutModel> hypotheses_;
  std::vector<PlayoutModel> forks_;
  std::unique_ptr<AudioModel> audio_;
  unsigned outside_causes_ = 0;
  std::array<uint64_t, 6> cause_from_ = {UINT64_MAX, UINT64_MAX, UINT64_MAX, UINT64_MAX, UINT64_MAX, UINT64_MAX};
  uint64_t datapath_cause_from_ = UINT64_MAX;
  SupervisorModel supervisor_;
  WatchdogModel watchdog_;
  IrqModel irq_;
  FaultModel faults_;
  // registers that the control unit only stores
  uint32_t ctrl_ = 0;
  uint32_t wdog_load_ = 0;
  uint32_t scrub_ctrl_ = 0;
  // binaural registers that the model only stores
  uint32_t bin_ctrl_ = 0;
  uint32_t bin_timing_ = 0;
  uint32_t bin_commit_slot_ = 0;
  uint32_t bin_commit_ctrl_ = 0;
  bool bin_ran_ = false;
  std::deque<std::pair<uint64_t, int>> mute_history_;
  struct Impedance {
    uint32_t value = 0;
    bool known = true;
    uint64_t changed = 0;
  };
  std::array<Impedance, kNumElectrodes> impedance_{};
  uint64_t level_cycle_ = 0;
  uint64_t log_open_from_ = UINT64_MAX;
  uint64_t event_read_until_ = 0;
  int level_pops_left_ = 0;
  DropHistory drops_;
  bool irq_failing_ = false;
  bool event_time_valid_ = false;
  uint32_t event_time_ = 0;
  bool checkpoint_ = false;
  uint64_t checkpoint_cycle_ = 0;
  int checkpoint_pops_ = 0;
  uint64_t back_line_off_ = 0;
  long matched_before_ = 0;
  long dropped_before_ = 0;
  bool audio_in_reset_ = false;
  int audio_map_id_ = -2;
  uint64_t first_cycle_ = 0;
  long last_frame_slot_ = -1;
  uint64_t acoustic_outside_from_ = UINT64_MAX;
  // COEF_ADDR as the host set it, for the fitted-path words that the acoustic model keeps
  uint32_t coef_address_ = 0;
  // a second watchdog expiry mutes the receiver until FAULT_CLEAR
  bool receiver_watchdog_ = false;
  uint64_t last_soft_reset_ = 0;
  bool soft_reset_seen_ = false;
  std::vector<std::string> errors_;

  // the design's stage values of one pass, from the probe
  struct DesignPass {
    uint64_t first_cycle = 0;
    std::array<bool, kNumChannels> seen{};
    std::array<int64_t, kNumChannels> re{};
    std::array<int64_t, kNumChannels> im{};
    std::array<int64_t, kNumChannels> env{};
    std::array<int64_t, kNumChannels> nr_env{};
    std::array<int64_t, kNumChannels> gain{};
    std::array<int64_t, kNumChannels> electrode{};
    std::array<int64_t, kNumChannels> level{};
  };
  void compare_pass(const DesignPass& design);
  std::string explain(int chan, int list_number) const;
  DesignPass design_pass_;
  bool design_pass_open_ = false;
  std::deque<PassResult> model_passes_;
  std::deque<std::pair<int, std::string>> stage_notes_;
  std::deque<int32_t> model_inputs_;
  std::deque<int32_t> design_inputs_;
  long first_input_mismatch_ = -1;
  long input_index_ = 0;
};

}  // namespace blw
