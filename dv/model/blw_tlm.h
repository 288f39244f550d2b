// Transaction-level model of the link stream and its scoreboard
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "blw_link.h"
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

}  // namespace blw
