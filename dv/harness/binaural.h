// Two blocks, one per ear, joined through a modem model on their binaural ports
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vblw_top.h"
#include "acoustic.h"
#include "blw_bin_model.h"
#include "blw_bin_timebase.h"
#include "blw_link.h"
#include "blw_map.h"
#include "harness.h"
#include "implant.h"
#include "sources.h"
#include "verilated.h"

namespace blw {

// The binaural ports may be missing from an older top, so they are reached through these
template <class T>
constexpr auto top_has_bin_ports(int) -> decltype(std::declval<T&>().bin_tx_o, std::declval<T&>().bin_rx_i, bool()) {
  return true;
}
template <class T>
constexpr bool top_has_bin_ports(long) {
  return false;
}
constexpr bool kTopHasBinPorts = top_has_bin_ports<Vblw_top>(0);

// One frame seen on a binaural line, with its start in the side's own cycles and in pair time
struct BinSeen {
  uint64_t start_cycle = 0;
  int64_t start_time = 0;
  uint64_t strobe_cycle = 0;
  // the block's good or bad strobe, 17 cycles after the last chip starts on bin_rx_i
  uint64_t block_strobe_cycle = 0;
  bool good = false;
  // good as the block's receiver should take it, for the reference model (see chip_cut_short)
  bool model_good = false;
  BinFields fields;
};

// What the link gives the AGC at one slot tick, from the testbench probe on the link
struct BinTick {
  uint64_t cycle = 0;
  uint32_t shared_count = 0;
  bool count_valid = false;
  bool link_active = false;
  uint32_t linked_atten = 0;
  uint32_t remote_atten = 0;
  int sample_index = 0;
};

// An I2S codec on its own crystal: the bit clock follows pair time, not the block's cycles
struct FreeI2sCodec {
  Source source;
  double ppm = 0.0;
  double bit_seconds = 1.0 / (24000.0 * 64.0);
  int sck = 0;
  int ws = 0;
  int sd = 0;
  long half_periods = 0;
  long bit_index = 0;
  int32_t word = 0;
  std::vector<double> sent_seconds;
  std::vector<int32_t> sent_left;
  void update(double seconds);
};

// The host and reset pins of one block in one cycle
struct HostPins {
  uint64_t cycle = 0;
  int rst_n = 0;
  int psel = 0;
  int penable = 0;
  int pwrite = 0;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  int pstrb = 0;
  int pprot = 0;
  bool same(const HostPins& other) const {
    return rst_n == other.rst_n && psel == other.psel && penable == other.penable && pwrite == other.pwrite &&
           paddr == other.paddr && pwdata == other.pwdata && pstrb == other.pstrb && pprot == other.pprot;
  }
};

class BinPair;

class BinSide {
 public:
  BinSide(BinPair& pair, int index, const std::string& name, uint32_t seed);
  ~BinSide();

  // stepping: one cycle of this block, the other block runs to the same time
  void advance();
  void run(uint64_t cycles);
  void run_slots(long slots) { run(static_cast<uint64_t>(slots) * kBinSlotCycles); }
  bool run_until(const std::function<bool()>& done, uint64_t timeout);

  ApbResult apb(bool write, uint32_t address, uint32_t data, int gap = -1);
  uint32_t read(uint32_t address);
  bool write(uint32_t address, uint32_t data);
  void hold_reset(int cycles);
  void release_reset();

  bool boot(bool with_reset = true);
  bool load_coefficients(const std::vector<uint32_t>& words, const std::vector<int>& streams);
  bool commit(const MapDesc& map, bool expect_accept = true, int* reason = nullptr);
  MapImage map_image(const MapDesc& map) const;
  BinStatus status() { return bin_status_decode(read(kRegBinStatus)); }

  // one clock edge, called by the pair
  void edge(int64_t time, int rx_line);
  int bin_tx() const;

  BinPair& pair;
  int index;
  std::string name;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vblw_top> top;
  uint64_t cycle = 0;
  std::mt19937 random;
  PdmPair pdm;
  I2sCodec i2s;
  AcousticLoop acoustic;
  bool acoustic_on = false;
  std::function<void(MapImage&)> map_image_hook;
  FreeI2sCodec free_codec;
  bool use_free_codec = false;
  // sets map bit agc_link in every map this side commits
  bool map_agc_link = false;
  LinkReceiver receiver;
  Implant implant;
  SafetyChecker safety;
  LinkReceiver own_line;
  LinkReceiver far_line;
  std::vector<FwdFrame> frames;
  std::vector<BinSeen> own_frames;
  std::vector<BinSeen> far_frames;
  std::vector<BinTick> ticks;
  std::vector<std::pair<uint64_t, int>> mute_edges;
  std::vector<std::pair<uint64_t, int>> agc_samples;
  bool in_reset = true;
  bool reset_taken = false;
  int64_t last_edge_time = 0;
  // every change of the host and reset pins, and a recording to drive them from instead of the test
  std::vector<HostPins> host_changes;
  const std::vector<HostPins>* replay = nullptr;
  size_t replay_position = 0;

  // The reference model of this block, fed from its own pins. It stops, with the reason kept,
  // where the block starts to do what the model does not follow.
  ReferenceModel model;
  // The slot grid the model predicts for this block. The rest of the model runs on an
  // unadjusted grid, and grid_cycle() maps a cycle of the block onto it.
  BinTimebaseModel timebase;
  uint64_t grid_cycle(uint64_t at) const;
  bool model_live = true;
  uint64_t model_stop_cycle = 0;
  std::string model_stop_reason;
  // binaural frames against the fields predicted from the models
  struct BinFrameCount {
    long compared = 0;
    long missing = 0;
    long unexpected = 0;
    long bad_crc = 0;
    long open_state = 0;
    long took_before = 0;
    long atten_nonzero = 0;
    int atten_max = 0;
    long atten_known = 0;
    long role = 0;
    long state = 0;
    long count = 0;
    long atten = 0;
    long mail = 0;
    long errors() const { return missing + unexpected + bad_crc + role + state + count + atten + mail; }
  };
  BinFrameCount bin_count;
  long status_compared = 0;
  long phase_exact = 0;
  long phase_near = 0;
  static constexpr int kPhaseErrorSlack = 3;
  long paired_samples = 0;
  // far frames decoded here but given to the model as bad, because a chip was cut short
  long far_frames_cut_short = 0;
  long frame_phases_compared = 0;
  long frame_phase_errors = 0;
  long status_matched = 0;
  void stop_model(const std::string& reason);
  void finish_model();

 private:
  // model feed around one clock edge
  void model_before_edge();
  void model_sample();
  void model_after_edge();
  struct HostAccess {
    bool open = false;
    bool done = false;
    uint64_t first_cycle = 0;
    uint64_t design_first_cycle = 0;
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    int strobe = 0;
    int waits = 0;
    bool error = false;
    long resets = 0;
    bool in_reset = false;
    RegisterPrediction expected;
  };
  HostAccess access_;
  void compare_bin_status(const HostAccess& done);
  static constexpr uint64_t kSyncEdge = 300;
  static constexpr int kFirstChipPhase = 9;
  void check_frame_phase(uint64_t start_cycle, const char* line);
  void predict_bin_frame(long slot, uint64_t at);
  void compare_bin_frame(const BinSeen& seen);
  struct PredictedBinFrame {
    BinFields fields;
    // state and count as they stood before a frame take just before the start
    int state_before = 0;
    int count_low_before = 0;
    int count_piece_before = 0;
    bool atten_known = false;
    bool state_open = false;
  };
  std::map<long, PredictedBinFrame> bin_predicted_;
  std::map<long, uint32_t> atten_by_slot_;
  // linked AGC: our frames as sent, with their whole count, and the far frame used last
  void decide_pairing(long slot, uint64_t tick);
  struct SentFrame {
    BinFields fields;
    uint32_t count = 0;
  };
  std::map<long, SentFrame> own_sent_;
  std::map<long, uint64_t> tick_cycles_;
  // bin_rx_i after a three-cycle median, and the cycles in which a run of it ended on a
  // length that no whole number of 19- to 21-cycle chips gives
  void follow_rx(int level);
  bool chip_cut_short(uint64_t from, uint64_t to) const;
  void give_far_frames();
  int rx_samples_[2] = {0, 0};
  int rx_filtered_ = 0;
  uint64_t rx_edge_cycle_ = 0;
  std::deque<uint64_t> rx_short_runs_;
  std::deque<size_t> far_waiting_;
  uint64_t enabled_cycle_ = 0;
  int far_state_used_ = 0;
  int far_atten_used_ = 0;
  bool paired_now_ = false;
  // the mailbox sender
  bool mail_busy_ = false;
  bool mail_started_ = false;
  uint32_t mail_word_ = 0;
  int mail_position_ = 0;
  int mail_number_ = 0;
  uint64_t grid_first_cycle_ = 0;
  int model_reset_level_ = 0;
  int last_psel_ = 0;
  int last_penable_ = 0;
  long ram_flips_seen_ = 0;
  static constexpr size_t kGridHistory = 16384;
  int64_t grid_shift_ = 0;
  std::vector<int64_t> shift_history_ = std::vector<int64_t>(kGridHistory, 0);
  std::vector<uint64_t> shift_cycle_ = std::vector<uint64_t>(kGridHistory, UINT64_MAX);

  int sampled_ready_ = 0;
  int sampled_error_ = 0;
  uint32_t sampled_data_ = 0;
  int last_mute_ = 1;
  int errors_reported_ = 0;
};

// Carries one side's bin_tx_o to the other side's bin_rx_i with a fixed delay, and breaks
// frames on request: a lost frame is a quiet line, a bit error inverts one chip, a cut
// keeps the line quiet over a time span
class BinModem {
 public:
  int64_t delay = 0;
  int64_t chip_time = 0;
  double loss_rate = 0.0;
  double error_rate = 0.0;
  std::mt19937 random{7};
  // frames of the sender to lose or break, by their order on the line (0 first)
  std::vector<long> lose_frames;
  std::vector<long> break_frames;
  std::vector<std::pair<int64_t, int64_t>> cuts;
  // when set, the modem sends these chips over and over instead of the sender's line
  std::vector<uint8_t> pattern;

  void input(int64_t time, int value);
  int output(int64_t time);
  long frames_in = 0;
  long frames_lost = 0;
  long frames_broken = 0;

 private:
  struct Change {
    int64_t time;
    int value;
  };
  struct Window {
    int64_t from;
    int64_t to;
    bool invert;
  };
  std::vector<Change> changes_;
  size_t read_ = 0;
  int value_at_read_ = 0;
  std::vector<Window> windows_;
  int last_value_ = 0;
  int64_t last_rise_ = -1;
  int64_t quiet_since_ = 0;
  int64_t frame_start_ = -1;
};

struct BinPairOptions {
  double ppm = 0.0;
  int modem_delay = 0;
  bool two_sides = true;
  uint32_t seed = 1;
  // a pair of one block that is the follower of a two-block run, with its name, seed and clock
  bool follower_alone = false;
};

// The side whose clock edge is being evaluated, so that a probe listener can tell the two
// blocks apart (nullptr outside an edge)
BinSide* bin_side_in_edge();

class BinPair {
 public:
  BinPair(Harness& harness, const BinPairOptions& options);
  ~BinPair();

  // runs both blocks on one time axis until side index has made its cycle target
  void step_until(int index, uint64_t target);
  // pair time of a side's cycle, in units of 1e-6 leader cycles
  int64_t time_of(int index, uint64_t cycle) const { return start[index] + static_cast<int64_t>(cycle) * period[index]; }
  double leader_cycles(int64_t time) const { return static_cast<double>(time - start[0]) / static_cast<double>(period[0]); }
  BinSide& leader() { return *sides[0]; }
  BinSide& follower() { return *sides[1]; }

  Harness& h;
  BinPairOptions options;
  std::unique_ptr<BinSide> sides[2];
  bool active[2] = {true, true};
  int64_t period[2] = {1000000, 1000000};
  int64_t start[2] = {0, 0};
  BinModem modem[2];
  int64_t now = 0;

 private:
  int64_t tie_time_[2] = {-1, -1};
  int tie_rx_[2] = {0, 0};
  int probe_listener_ = 0;
};

}  // namespace blw
