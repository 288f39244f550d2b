// Implant model: link receiver, back-telemetry sender and the safety checkers
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "blw_link.h"
#include "blw_map.h"

namespace blw {

// Finds sync chips on link_tx_o, decodes the Manchester data and checks the CRC
class LinkReceiver {
 public:
  std::function<void(FwdFrame&)> on_frame;
  std::function<void(uint64_t)> on_cut;
  void sample(int line, uint64_t cycle);
  void resync();

  long frames = 0;
  long crc_errors = 0;
  long lost_sync = 0;
  long cut_frames = 0;
  uint64_t anchor_cycle = 0;
  bool anchored = false;
  long slot_base = 0;
  long last_slot = -1;

 private:
  int last_line_ = 0;
  uint64_t last_edge_ = 0;
  uint16_t shift_ = 0;
  int chips_in_shift_ = 0;
  bool in_frame_ = false;
  uint64_t frame_start_ = 0;
  std::vector<uint8_t> data_;
  bool reanchor_ = false;
  uint64_t last_start_ = 0;
};

struct SafetyStats {
  long checks = 0;
  long stim = 0;
  long idle = 0;
  long cmd = 0;
  long overlaps = 0;
  long rate_violations = 0;
  long interval_violations = 0;
  long level_violations = 0;
  long charge_violations = 0;
  long grid_violations = 0;
  long muted_stim = 0;
  long disabled_stim = 0;
  long format_violations = 0;
  long stimulating_cmds = 0;
  long count_violations = 0;
  int worst_grid_offset = 0;
};

// The implant's own view of safety, from the committed maps and the host's disable mask only
class SafetyChecker {
 public:
  std::vector<MapDesc> maps;
  std::vector<uint64_t> map_cycles;
  std::vector<std::pair<uint64_t, uint32_t>> disable_history{{0, 0}};
  SafetyStats stats;
  std::vector<std::string> errors;
  bool quiet = false;

  void check(const FwdFrame& frame, long grid_offset);
  void reset_history() { last_pulse_.clear(); pulse_slots_.clear(); recent_.clear(); frame_pulses_ = 0; }

 private:
  void fail(const std::string& text);
  std::map<int, long> last_pulse_;
  std::map<int, std::deque<long>> pulse_slots_;
  // slot of every recent pulse and its share of the aggregate budget of its map
  std::deque<std::pair<long, double>> recent_;
  uint64_t last_pulse_end_ = 0;
  int frame_pulses_ = 0;
};

struct ImplantOptions {
  bool coil_off = false;
  bool telemetry_loss = false;
  bool drop_acks = false;
  // replies wait in the queue while set, and status or reports go out instead
  bool hold_replies = false;
  bool impedance_reports = true;
  double forward_error_rate = 0.0;
  double back_error_rate = 0.0;
  // inverts bt_rx_i for this many cycles inside every chip, at a position that moves from chip to chip
  int glitch_cycles = 0;
  int impedance[24];
  bool compliance[24];
  ImplantOptions() {
    for (int e = 0; e < 24; ++e) {
      impedance[e] = 50 + e;
      compliance[e] = true;
    }
  }
};

// The implant's protocol side: executes commands once per sequence number and answers on bt_rx_i
class Implant {
 public:
  explicit Implant(uint32_t seed) : random_(seed) {}
  ImplantOptions options;
  // every back frame as it starts on bt_rx_i: head (kind, seq, payload), corrupted, first cycle
  std::function<void(uint32_t, bool, uint64_t)> on_back_frame;
  bool verbose = false;
  void receive(const FwdFrame& frame, uint64_t cycle);
  int drive(uint64_t cycle);

  long relock_commands = 0;
  long commands_received = 0;
  long commands_executed = 0;
  long duplicates = 0;
  long back_frames = 0;
  long forward_errors_injected = 0;
  long back_errors_injected = 0;
  long glitches_injected = 0;
  long stim_received = 0;
  std::vector<std::pair<int, int>> executed;
  uint64_t last_valid_cycle = 0;

 private:
  void next_back_frame();
  std::mt19937 random_;
  int last_seq_ = -1;
  std::deque<uint32_t> replies_;
  std::deque<int> reports_;
  bool report_pending_[24] = {};
  std::vector<uint8_t> chips_;
  size_t chip_index_ = 0;
  uint64_t chip_start_ = 0;
  bool started_ = false;
};

}  // namespace blw
