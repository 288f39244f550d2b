// Transaction-level model of the playout side: timebase, map swap, pulse lists, scheduler,
// framer, mute and the supervisor's commands
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "blw_control_model.h"
#include "blw_frame_model.h"
#include "blw_link.h"
#include "blw_map.h"

namespace blw {

// Slot phases and delays of the timebase section
struct TimingSpec {
  int compute_phase = 600;
  int playout_delay_slots = 1;
  int frame_start_phase = 8;
  int no_map_frame_slots = 6;
  int soft_reset_cycles = 16;
  int history_clear_cycles = 1024;
  // INIT_BUSY after the block reset covers the filter taps only. The fitted-path words are
  // swept afterwards, and a host access to one of them waits for that sweep instead of failing.
  int block_clear_cycles = 1536;
  // the verdict comes in this cycle after the MAP_COMMIT write
  int check_cycles = 649;
  // a back frame takes effect this many cycles after its last chip starts, plus up to 9
  // to the next back-telemetry sample and one more for the register
  int back_frame_delay = 113;
  int back_frame_spread = 11;
  // taps of each channel that the host loads, the others being their conjugates
  int stored_taps = 64;
  // the selector reads the run-time disable mask this many cycles after the compute tick
  int mask_read_cycles = 1610;
  // a list opened while the previous one still waits for its pass is stale and plays idle
  bool open_previous_makes_stale = false;
  // filterbank pass and whole list after the compute tick, without backpressure or hold
  int pass_cycles = 1542;
  int list_done_cycles = 1661;
  // a held list whose estimated end lies this close to its boundary may go either way
  int list_done_margin = 300;
};

enum class LinkState { kLost, kUnknown, kLocked };

// Causes that a test plants and the model cannot foresee, one bit per fault class
enum OutsideCause : unsigned {
  kCauseRamDed = 1u << 0,
  kCauseMapCrc = 1u << 1,
  kCauseLoudness = 1u << 2,
  kCauseFramer = 1u << 3,
  kCauseWatchdog = 1u << 4,
  kCauseLinkLoss = 1u << 5,
};

struct ExpectedFrame {
  long slot = 0;
  int nibble = 0;
  uint64_t body = 0;
  bool cmd_allowed = false;
  bool cut = false;
  bool level_known = true;
  bool electrode_known = true;
  int list_number = -1;
  int position = -1;
  int chan = -1;
  std::string why;
};

struct CommandRecord {
  int seq = -1;
  int opcode = 0;
  int arg = 0;
};

struct PulseList {
  bool open = false;
  bool complete = false;
  bool stale = false;
  bool poisoned = false;
  bool poison_open = false;
  bool flushed = false;
  bool armed = false;
  bool overrun_armed = false;
  bool map_valid = false;
  bool has_pass = false;
  int bank = -1;
  int map_id = -1;
  long tick_slot = 0;
  uint64_t tick_cycle = 0;
  uint64_t mark_deadline = 0;
  uint64_t held_cycles = 0;
  uint32_t mask_at_tick = 0;
  PassResult pass;
};

struct MapSlot {
  int id = -1;
  // map bit agc_link, which the map description does not hold
  bool agc_link = false;
  MapDesc desc;
  MapDerived derived;
};

class PlayoutModel {
 public:
  PlayoutModel() = default;
  PlayoutModel(const TimingSpec& timing, uint64_t first_cycle);

  // once per clk_i cycle, with mute_o as driven in that cycle; forks go into the vector
  void clock(uint64_t cycle, int mute_o, std::vector<PlayoutModel>& forks);
  void apb_write(uint64_t edge, uint32_t address, uint32_t data, std::vector<PlayoutModel>& forks);
  void audio_sample(int32_t value);
  // CHECK_BUSY as a register read returned it, sampled in the read's setup cycle
  void observe_check_busy(uint64_t setup_cycle, bool busy);
  // the testbench hook that holds the filterbank MAC, for one cycle
  void mac_hold(uint64_t cycle);
  // a fault that the control unit takes somewhere in [from, to], which poisons the lists between
  // their compute tick and their playout boundary
  void fault_seen(uint64_t from, uint64_t to);
  // the link state as the supervisor model held it up to the end of the previous cycle, or open
  void link_state(bool locked, bool certain, uint64_t cycle);
  // an impedance report whose last chip starts on bt_rx_i in the given cycle
  void impedance_report(uint64_t last_chip_cycle, int electrode, int impedance);
  void coefficient_read() {
    if (coef_addr_ >> 31) coef_addr_ = 0x80000000u | ((coef_addr_ + 1) & 0xFFF);
  }
  // the fields of a register that this hypothesis knows, as a read with this setup cycle returns them
  void predict_read(uint64_t cycle, uint32_t address, RegisterPrediction& prediction) const;
  // whether an access in this access cycle is refused for the state this hypothesis holds: 1 refused,
  // 0 served, -1 open
  int refusal(uint64_t access, bool write, uint32_t address, uint32_t data) const;
  // the frame seen on the link, checked against this hypothesis; empty when it matches
  std::string check_frame(const FwdFrame& frame, long slot, bool audio_known);

  long slot_of_cycle(uint64_t cycle) const;
  uint64_t slot_cycle(long slot) const { return first_cycle_ + static_cast<uint64_t>(slot) * kSlotCycles; }
  uint64_t signature() const;
  int list_of_slot(long slot) const {
    auto found = expected_.find(slot);
    return found == expected_.end() ? -1 : found->second.list_number;
  }
  // the scheduler had no pulse for this slot, so a command could take it
  bool slot_free(long slot) const {
    auto found = expected_.find(slot);
    return found == expected_.end() || found->second.cmd_allowed;
  }
  int chan_of_slot(long slot) const {
    auto found = expected_.find(slot);
    return found == expected_.end() ? -1 : found->second.chan;
  }
  std::string describe_state(long slot) const;

  std::string error;
  bool external_causes = false;
  // the log records this hypothesis expects
  RecordPrediction records;
  bool coefficients_zero = true;
  long forks_made = 0;
  std::map<std::string, long> cover;
  const PassResult* pass_for_list(int list_number) const;
  const MapDesc* compute_desc() const { return map_in_use_ && compute_map() ? &compute_map()->desc : nullptr; }
  bool in_datapath_reset(uint64_t cycle) const { return cycle < datapath_reset_until_; }
  uint64_t first_cycle() const { return first_cycle_; }
  const MapDesc* playout_desc() const { return map_in_use_ && playout_map() ? &playout_map()->desc : nullptr; }
  // a commit now would be refused as busy
  bool commit_busy() const { return check_running_ || swap_pending_; }
  bool compute_agc_link() const { return map_in_use_ && compute_map() && compute_map()->agc_link; }
  int compute_map_id() const { return map_in_use_ && compute_map() ? compute_map()->id : -1; }
  // CTRL.RUN as the host last wrote it
  bool running() const { return run_; }
  std::deque<PassResult> recent_passes;

 private:
  const MapSlot* compute_map() const { return compute_bank_ >= 0 && bank_valid_[compute_bank_] ? &bank_[compute_bank_] : nullptr; }
  const MapSlot* playout_map() const { return playout_bank_ >= 0 && bank_valid_[playout_bank_] ? &bank_[playout_bank_] : nullptr; }
  bool release_armed_possible() const;
  bool release_armed_certain() const;
  // the CRC sweep counts as clean for release in this cycle
  bool sweep_clean(uint64_t cycle) const;
  void restart_sweep(uint64_t cycle);
  void slot_tick(uint64_t cycle, long slot, std::vector<PlayoutModel>& forks);
  void compute_tick(uint64_t cycle, long slot, std::vector<PlayoutModel>& forks);
  void boundary(uint64_t cycle, long slot, PulseList& list, std::vector<PlayoutModel>& forks);
  void issue(long slot);
  void finish_slot_tick(long slot);
  bool list_on_time(PulseList& list, uint64_t boundary_cycle, std::vector<PlayoutModel>& forks);
  void datapath_reset(uint64_t cycle);
  void flush_lists();
  void commit(uint64_t edge);
  void finish_check();
  void change_mask(uint64_t edge, uint32_t host_mask, uint32_t auto_mask, std::vector<PlayoutModel>& forks);
  void predict(int code, uint32_t arg, uint64_t from, bool optional = false, uint32_t arg_mask = 0xFFFFFF);
  uint32_t effective_mask() const { return disable_mask_ | auto_mask_; }

  TimingSpec timing_;
  uint64_t first_cycle_ = 0;
  uint64_t cycle_ = 0;

  // control registers
  bool run_ = false;
  bool host_mute_ = false;
  uint32_t disable_mask_ = 0;
  uint32_t auto_mask_ = 0;
  bool imp_auto_disable_ = false;
  struct AutoDisable {
    uint64_t from = 0;
    uint64_t until = 0;
    uint32_t bit = 0;
    bool forked = false;
  };
  std::vector<AutoDisable> auto_pending_;
  std::vector<std::pair<uint64_t, uint32_t>> disable_changes_;
  std::array<int, kNumChannels> stream_sel_{};
  uint32_t coef_addr_ = 0;
  std::shared_ptr<CoefficientRam> coefs_ = std::make_shared<CoefficientRam>();

  // map banks and swap
  std::array<MapImage, 2> image_{};
  std::array<MapSlot, 2> bank_{};
  std::array<bool, 2> bank_valid_{};
  int compute_bank_ = 0;
  int playout_bank_ = 0;
  bool map_in_use_ = false;
  uint64_t sweep_restart_ = 0;
  uint64_t sweep_clean_before_ = UINT64_MAX;
  uint64_t sweep_clean_from_ = UINT64_MAX;
  bool check_running_ = false;
  uint64_t check_start_ = 0;
  bool check_accepts_ = false;
  MapVerdict check_verdict_;
  uint64_t check_end_ = 0;
  bool swap_pending_ = false;
  bool swap_compute_done_ = false;
  int swap_list_ = -1;
  int next_map_id_ = 0;

  // timebase
  long next_compute_slot_ = 0;
  uint32_t frame_count_ = 0;
  bool frame_count_known_ = true;
  uint64_t soft_reset_from_ = 0;

  // the last finished check as MAP_STATUS shows it
  bool result_known_ = true;
  bool result_accepted_ = false;
  int result_reason_ = 0;
  int result_index_ = 0;
  uint64_t result_cycle_ = 0;
  uint64_t datapath_reset_until_ = 0;
  uint64_t init_busy_until_ = 0;

  // frame half
  FrameModel frame_;
  uint64_t pass_busy_until_ = 0;

  // scheduler
  std::array<PulseList, 2> lists_{};
  uint64_t last_flush_ = 0;
  int filling_ = 0;
  int playing_ = -1;
  std::map<long, int> boundaries_;
  long position_ = 0;
  int frame_pulses_ = 0;
  std::array<long, kNumElectrodes> last_pulse_slot_{};
  std::array<bool, kNumElectrodes> has_pulse_{};
  std::array<bool, kNumElectrodes> used_in_frame_{};

  // mute and link
  bool muted_ = true;
  bool release_pending_ = false;
  uint64_t release_cycle_ = 0;
  uint64_t mute_cause_from_ = 0;
  uint64_t mute_cause_until_ = 0;
  LinkState link_ = LinkState::kLost;
  // first cycle in which the pulse side saw the link no longer locked
  uint64_t link_left_ = 0;

  // supervisor commands
  int next_seq_ = 0;
  CommandRecord last_cmd_;
  std::vector<CommandRecord> host_queue_;
  size_t host_sent_ = 0;

  std::map<long, ExpectedFrame> expected_;
};

}  // namespace blw
