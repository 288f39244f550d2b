// Transaction-level model of the link stream and its scoreboard
#include "blw_tlm.h"

#include <algorithm>
#include <cmath>

namespace blw {

void Scoreboard::add_map(const MapDesc& desc, uint64_t cycle) {
  CommittedMap map;
  map.id = static_cast<int>(maps_.size());
  map.desc = desc;
  map.derived = derive(desc);
  map.commit_cycle = cycle;
  maps_.push_back(map);
}

void Scoreboard::set_disable(uint32_t mask, uint64_t cycle) { disable_history_.push_back({cycle, mask}); }

void Scoreboard::fail(const std::string& text) {
  if (errors_.size() < 20 && !quiet) std::printf("SCOREBOARD ERROR: %s\n", text.c_str());
  errors_.push_back(text);
}

bool Scoreboard::disabled_at(int electrode, uint64_t cycle) const {
  uint32_t mask = 0;
  for (auto& entry : disable_history_)
    if (entry.first <= cycle) mask = entry.second;
  return (mask >> electrode) & 1;
}

bool Scoreboard::disabled_throughout(int electrode, uint64_t from, uint64_t to) const {
  uint32_t mask = 0;
  for (auto& entry : disable_history_) {
    if (entry.first <= from) mask = entry.second;
    else if (entry.first <= to && !((entry.second >> electrode) & 1)) return false;
  }
  return (mask >> electrode) & 1;
}

bool Scoreboard::enabled_throughout(int electrode, uint64_t from, uint64_t to) const {
  uint32_t mask = 0;
  for (auto& entry : disable_history_) {
    if (entry.first <= from) mask = entry.second;
    else if (entry.first <= to && ((entry.second >> electrode) & 1)) return false;
  }
  return !((mask >> electrode) & 1);
}

// A channel takes part in list k when k mod D equals its phase and its electrode is enabled
bool Scoreboard::candidate(const CommittedMap& map, int chan, int list_phase, uint64_t from, uint64_t to,
                           bool& uncertain) const {
  const ChanDesc& ch = map.desc.chan[chan];
  if (!ch.enable || !map.desc.elec[ch.electrode].enable) return false;
  if ((list_phase & (divider(ch) - 1)) != ch.div_phase) return false;
  if (enabled_throughout(ch.electrode, from, to)) return true;
  if (!disabled_throughout(ch.electrode, from, to)) uncertain = true;
  return false;
}

Scoreboard::Verdict Scoreboard::match(const PlayingFrame& group, const CommittedMap& map, int list_phase, bool score) {
  Verdict verdict;
  const MapDesc& m = map.desc;
  const MapDerived& d = map.derived;
  const int length = static_cast<int>(group.frames.size());
  bool muted = false;
  for (auto& frame : group.frames) muted = muted || frame.mute_at_start;
  auto reject = [&](const std::string& why) {
    verdict.ok = false;
    if (verdict.reason.empty()) verdict.reason = why;
  };

  if (group.complete && !muted && length != m.frame_slots)
    reject("frame length " + std::to_string(length) + " against F = " + std::to_string(m.frame_slots));
  if (length > m.frame_slots) reject("frame longer than F");

  // the list was computed two slots before the boundary and plays up to F slots after it
  const uint64_t list_cycle = group.start_cycle > 3ull * kSlotCycles ? group.start_cycle - 3ull * kSlotCycles : 0;
  int pulses = 0;
  bool electrode_used[32] = {};
  int previous_order = -1;
  int last_stim_position = -1;
  int candidates = 0;
  bool uncertain = false;
  std::vector<bool> is_candidate(24, false);
  int at_risk = 0;
  for (int c = 0; c < 24; ++c) {
    bool unsure = false;
    is_candidate[c] = candidate(map, c, list_phase, list_cycle, group.start_cycle + length * kSlotCycles, unsure);
    if (is_candidate[c]) ++candidates;
    uncertain = uncertain || unsure;
    const int electrode = m.chan[c].electrode;
    if (is_candidate[c] && has_pulse_[electrode] && group.start_slot - last_pulse_slot_[electrode] + length > 0 &&
        group.start_slot - last_pulse_slot_[electrode] < m.min_interval)
      ++at_risk;
  }

  for (int i = 0; i < length; ++i) {
    const FwdFrame& frame = group.frames[i];
    if (frame.kind() != kFrameStim) continue;
    ++pulses;
    const int electrode = frame.electrode();
    if (electrode >= 24 || d.elec_chan[electrode] < 0) {
      reject("electrode " + std::to_string(electrode) + " not in the map");
      continue;
    }
    const int chan = d.elec_chan[electrode];
    if (electrode_used[electrode]) reject("electrode " + std::to_string(electrode) + " twice in one frame");
    electrode_used[electrode] = true;
    if (frame.phase_width() != m.phase_width || frame.phase_gap() != m.phase_gap) reject("phase width or gap");
    const int cap = std::min(m.elec[electrode].c_level, std::max(0, d.charge_level[electrode]));
    if (frame.level() > cap) reject("level above C or the charge limit");
    if (!is_candidate[chan] && !uncertain) reject("channel " + std::to_string(chan) + " is not a candidate");
    if (m.strategy == kCis) {
      if (i >= static_cast<int>(d.order_chan.size()) || d.order_chan[i] != chan)
        reject("CIS slot " + std::to_string(i) + " carries channel " + std::to_string(chan));
    } else {
      if (last_stim_position != i - 1 && at_risk == 0 && !uncertain) reject("n-of-m pulses not packed");
      if (m.chan[chan].order <= previous_order) reject("n-of-m pulses out of stimulation order");
      previous_order = m.chan[chan].order;
    }
    last_stim_position = i;

    if (score && prediction_.active && frame.start_cycle >= prediction_.from_cycle &&
        frame.start_cycle < prediction_.until_cycle && prediction_.valid[chan]) {
      const double low = level_double(m, d, chan, prediction_.low[chan]);
      const double high = level_double(m, d, chan, prediction_.high[chan]);
      double error = 0.0;
      if (frame.level() < low) error = low - frame.level();
      if (frame.level() > high) error = frame.level() - high;
      ++levels_scored;
      level_worst = std::max(level_worst, error);
      if (error > 1.0) {
        ++level_outside;
        if (level_outside <= 10)
          std::printf("LEVEL: slot %ld electrode %d level %d, model %.2f .. %.2f\n", frame.slot, electrode,
                      frame.level(), low, high);
      }
    }
  }
  if (pulses > d.pulses_per_frame) reject("more pulses than P");

  // every expected pulse is present unless mute or a disable change makes it uncertain
  if (!muted && !uncertain && group.complete) {
    if (m.strategy == kCis) {
      for (int i = 0; i < static_cast<int>(d.order_chan.size()) && i < length; ++i) {
        const int chan = d.order_chan[i];
        if (is_candidate[chan] && group.frames[i].kind() != kFrameStim) {
          // the scheduler drops a pulse that would come too soon after one of the previous map
          const int electrode = m.chan[chan].electrode;
          if (has_pulse_[electrode] && group.frames[i].slot - last_pulse_slot_[electrode] < m.min_interval) {
            if (score) {
              ++pulses_dropped_expected;
              ++cover["pulse dropped for the minimum interval"];
            }
            continue;
          }
          if (group.frames[i].kind() == kFrameCmd) reject("command frame in a slot that carries a pulse");
          else reject("missing pulse in CIS slot " + std::to_string(i));
        }
      }
    } else {
      const int expected = std::min(m.n_select, candidates);
      if (pulses > expected || pulses < expected - at_risk)
        reject("n-of-m frame has " + std::to_string(pulses) + " pulses, expected " + std::to_string(expected));
      if (score) pulses_dropped_expected += expected - pulses;
      // with tied envelopes the lower electrode index wins
      if (prediction_.active && prediction_.all_tied && at_risk == 0) {
        int taken = 0;
        for (int e = 0; e < 24; ++e) {
          const int chan = d.elec_chan[e];
          if (chan < 0 || !is_candidate[chan]) continue;
          const bool chosen = taken < m.n_select;
          ++taken;
          if (chosen && !electrode_used[e]) reject("tied electrode " + std::to_string(e) + " not chosen");
          if (!chosen && electrode_used[e]) reject("tied electrode " + std::to_string(e) + " chosen over a lower one");
        }
      }
    }
  }
  return verdict;
}

void Scoreboard::close_group() {
  if (!in_group_) return;
  in_group_ = false;
  PlayingFrame group = current_;
  struct Later {
    Scoreboard* board;
    const PlayingFrame& frames;
    ~Later() { board->note_pulses(frames); }
  } later{this, group};
  ++playing_frames;

  // list number hypotheses follow consecutive boundaries
  if (previous_start_slot_ >= 0 && group.start_slot - previous_start_slot_ == previous_length_) {
    phase_hypotheses_ = ((phase_hypotheses_ << 1) | (phase_hypotheses_ >> 7)) & 0xFF;
  } else {
    phase_hypotheses_ = 0xFF;
  }
  previous_start_slot_ = group.start_slot;
  previous_length_ = static_cast<int>(group.frames.size());

  bool has_stim = false;
  for (auto& frame : group.frames) has_stim = has_stim || frame.kind() == kFrameStim;
  slots_predicted += static_cast<long>(group.frames.size());
  if (!has_stim) {
    history_.push_back(group);
    return;
  }

  std::vector<int> matching;
  unsigned surviving_all = 0;
  std::string first_reason;
  for (auto& map : maps_) {
    if (map.id < oldest_allowed_map_ || map.commit_cycle >= group.start_cycle) continue;
    unsigned surviving = 0;
    std::string reason;
    for (int h = 0; h < 8; ++h) {
      if (!((phase_hypotheses_ >> h) & 1)) continue;
      Verdict verdict = match(group, map, h, false);
      if (verdict.ok) surviving |= 1u << h;
      else if (reason.empty()) reason = verdict.reason;
    }
    if (!surviving) first_reason += (first_reason.empty() ? "map " : ", map ") + std::to_string(map.id) + ": " + reason;
    if (surviving) {
      matching.push_back(map.id);
      surviving_all |= surviving;
    }
  }

  if (matching.empty()) {
    fail("playing frame at slot " + std::to_string(group.start_slot) + " matches no committed map (" + first_reason + ")");
    history_.push_back(group);
    return;
  }
  phase_hypotheses_ = surviving_all;
  int chosen = matching.back();
  for (int h = 0; h < 8; ++h)
    if ((phase_hypotheses_ >> h) & 1) {
      match(group, maps_[chosen], h, true);
      break;
    }
  group.map_id = chosen;
  {
    const MapDesc& m = maps_[chosen].desc;
    ++cover[m.strategy == kCis ? "frame CIS" : "frame n-of-m"];
    if (m.strategy == kNofM && m.n_select == maps_[chosen].derived.chan_count) ++cover["frame n-of-m with n = m"];
    if (maps_[chosen].derived.pulses_per_frame == m.frame_slots) ++cover["frame with P = F"];
    for (int c = 0; c < 24; ++c)
      if (m.chan[c].enable && m.chan[c].div_code) ++cover["frame with divider " + std::to_string(divider(m.chan[c]))];
    if (!history_.empty() && history_.back().map_id >= 0 && history_.back().map_id != chosen) ++cover["map swap between frames"];
    bool muted = false;
    for (auto& frame : group.frames) muted = muted || frame.mute_at_start;
    if (muted) ++cover["frame with pulses and mute"];
  }
  if (matching.size() == 1) oldest_allowed_map_ = std::max(oldest_allowed_map_, chosen);
  if (chosen < last_map_played) fail("frame at slot " + std::to_string(group.start_slot) + " went back to an older map");
  last_map_played = std::max(last_map_played, chosen);
  for (auto& frame : group.frames) stim_checked += frame.kind() == kFrameStim;
  history_.push_back(group);
}

void Scoreboard::note_pulses(const PlayingFrame& group) {
  for (auto& frame : group.frames)
    if (frame.kind() == kFrameStim && frame.electrode() < 32) {
      has_pulse_[frame.electrode()] = true;
      last_pulse_slot_[frame.electrode()] = frame.slot;
    }
}

void Scoreboard::on_frame(const FwdFrame& frame) {
  ++frames_seen;
  if (frame.first_slot()) {
    if (in_group_) current_.complete = true;
    close_group();
    current_ = PlayingFrame();
    current_.start_slot = frame.slot;
    current_.start_cycle = frame.start_cycle;
    in_group_ = true;
  }
  if (!in_group_) {
    if (frame.kind() == kFrameStim) fail("STIM frame at slot " + std::to_string(frame.slot) + " outside a playing frame");
    return;
  }
  const long expected_slot = current_.start_slot + static_cast<long>(current_.frames.size());
  if (frame.slot != expected_slot) {
    // a lost frame breaks the group, so it is closed unchecked for length
    close_group();
    if (frame.kind() == kFrameStim) fail("STIM frame at slot " + std::to_string(frame.slot) + " after a gap in the link");
    return;
  }
  current_.frames.push_back(frame);
}

void Scoreboard::finish() { close_group(); }

}  // namespace blw
