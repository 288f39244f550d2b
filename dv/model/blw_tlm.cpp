// Transaction-level model of the link stream and its scoreboard
#include "blw_tlm.h"

#include "blw_audio_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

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
    // a group that lost its last frame to a cut or a gap is closed unchecked for length
    if (in_group_) current_.complete = frame.slot == current_.start_slot + static_cast<long>(current_.frames.size());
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

namespace blw {

ReferenceModel::ReferenceModel() : audio_(std::make_unique<AudioModel>()) {
  auto record = [this](const PredictedRecord& predicted) { broadcast(predicted); };
  auto irq = [this](int bit, uint64_t from, uint64_t to) { irq_.cause(bit, from, to); };
  supervisor_.on_record = record;
  supervisor_.on_irq = irq;
  watchdog_.on_record = record;
  watchdog_.on_irq = irq;
  auto fault = [this](int fault_class, uint64_t from, uint64_t to) {
    faults_.raise(fault_class, from, to);
    if (fault_class == 4) receiver_watchdog_ = true;
    for (auto& hypothesis : hypotheses_) hypothesis.fault_seen(from, to);
  };
  supervisor_.on_fault = fault;
  supervisor_.on_impedance = [this](int electrode, uint32_t value, uint64_t cycle, bool certain) {
    Impedance& entry = impedance_[static_cast<size_t>(electrode)];
    entry.known = certain;
    entry.value = value;
    entry.changed = cycle;
  };
  watchdog_.on_fault = fault;
}

void ReferenceModel::broadcast(const PredictedRecord& record) {
  for (auto& hypothesis : hypotheses_) hypothesis.records.add(record);
  for (auto& fork : forks_) fork.records.add(record);
}

long ReferenceModel::records_matched() const {
  return matched_before_ + (hypotheses_.empty() ? 0 : hypotheses_.front().records.matched);
}

long ReferenceModel::records_possibly_dropped() const {
  return dropped_before_ + (hypotheses_.empty() ? 0 : hypotheses_.front().records.possibly_dropped);
}

ReferenceModel::~ReferenceModel() = default;

void ReferenceModel::fail(const std::string& text) {
  if (errors_.size() < 10 && !quiet)
    std::printf("MODEL MISMATCH%s%s: %s\n", label.empty() ? "" : " ", label.c_str(), text.c_str());
  errors_.push_back(text);
}

void ReferenceModel::declare_outside_causes(unsigned causes, uint64_t from_cycle, bool reaches_datapath) {
  outside_causes_ |= causes;
  if (reaches_datapath && (causes & (kCauseRamDed | kCauseMapCrc | kCauseLoudness | kCauseFramer)))
    datapath_cause_from_ = std::min(datapath_cause_from_, from_cycle);
  for (int fault_class = 0; fault_class < 6; ++fault_class)
    if ((causes >> fault_class) & 1) {
      cause_from_[fault_class] = std::min(cause_from_[fault_class], from_cycle);
      faults_.open(fault_class, from_cycle);
    }
  for (auto& hypothesis : hypotheses_) hypothesis.external_causes = external_causes();
  for (auto& fork : forks_) fork.external_causes = external_causes();
  // a planted RAM, map, loudness or framer fault can set IRQ_STATUS.FAULT at any time
  if (causes & (kCauseRamDed | kCauseMapCrc | kCauseLoudness | kCauseFramer)) {
    irq_.open_after_clear |= 1u << kIrqBitFault;
    irq_.open(kIrqBitFault);
  }
}

void ReferenceModel::declare_acoustic_outside(uint64_t from_cycle) {
  acoustic_outside_from_ = std::min(acoustic_outside_from_, from_cycle);
  log_open_from_ = std::min(log_open_from_, from_cycle);
  // the cancellers feed the beamformer, so the electric stage values are no longer scored either
  datapath_cause_from_ = std::min(datapath_cause_from_, from_cycle);
  // A record predicted before the declaration can still be read after it, where acoustic
  // records are no longer checked, so its prediction must not be reported missing.
  for (auto* list : {&hypotheses_, &forks_})
    for (auto& hypothesis : *list) {
      hypothesis.records.make_optional(acoustic::kAcOverload, acoustic::kAcOverload);
      hypothesis.records.make_optional(acoustic::kAcGuardReset, acoustic::kAcRestart);
      hypothesis.records.make_optional(acoustic::kAcFaultMpo, acoustic::kAcFaultPath);
    }
}

void ReferenceModel::block_reset(uint64_t first_cycle) {
  first_cycle_ = first_cycle;
  matched_before_ = records_matched();
  dropped_before_ = records_possibly_dropped();
  supervisor_.reset(first_cycle, first_cycle);
  watchdog_.reset();
  irq_.reset();
  faults_.reset(first_cycle);
  for (int fault_class = 0; fault_class < 6; ++fault_class)
    if (cause_from_[fault_class] != UINT64_MAX) faults_.open(fault_class, cause_from_[fault_class]);
  ctrl_ = 0;
  wdog_load_ = 0;
  scrub_ctrl_ = 0;
  bin_ctrl_ = 0;
  bin_timing_ = 0;
  bin_commit_slot_ = 0;
  bin_commit_ctrl_ = 0;
  bin_ran_ = false;
  impedance_ = {};
  mute_history_.clear();
  level_pops_left_ = 0;
  log_open_from_ = UINT64_MAX;
  event_read_until_ = 0;
  ++block_resets;
  if (outside_causes_ & (kCauseRamDed | kCauseMapCrc | kCauseLoudness | kCauseFramer)) irq_.open(kIrqBitFault);
  drops_.clear();
  checkpoint_ = false;
  event_time_valid_ = false;
  hypotheses_.clear();
  hypotheses_.emplace_back(timing, first_cycle);
  hypotheses_.front().external_causes = external_causes();
  audio_->acoustic().block_reset();
  audio_->reset();
  audio_in_reset_ = false;
  model_inputs_.clear();
  design_inputs_.clear();
  design_pass_open_ = false;
  audio_map_id_ = -2;
  last_frame_slot_ = -1;
  coef_address_ = 0;
  receiver_watchdog_ = false;
}

// Keeps the hypotheses that hold no error, if any does; false when every one failed
bool ReferenceModel::drop_failed_hypotheses() {
  bool any_good = false;
  for (auto& hypothesis : hypotheses_) any_good = any_good || hypothesis.error.empty();
  if (!any_good) return false;
  hypotheses_.erase(std::remove_if(hypotheses_.begin(), hypotheses_.end(),
                                   [](const PlayoutModel& h) { return !h.error.empty(); }),
                    hypotheses_.end());
  return true;
}

void ReferenceModel::resolve_records(const std::string& context) {
  if (drop_failed_hypotheses()) return;
  fail("event log: " + (context.empty() ? hypotheses_.front().error : context));
  hypotheses_.front().error.clear();
  hypotheses_.resize(1);
}

void ReferenceModel::observe_record(const ObservedRecord& seen) {
  ++records_read;
  const bool in_level = level_pops_left_ > 0;
  if (in_level) --level_pops_left_;
  const uint64_t level_cycle = level_cycle_;
  // a record counted by the last LEVEL read was in the log by its setup cycle
  if (in_level && seen.timed) {
    ++log_order.compared;
    if (seen.time <= timestamp_at(first_cycle_, level_cycle_)) ++log_order.matched;
    else
      fail("event log: " + record_text(seen.code, seen.arg) + " at slot " + std::to_string(seen.time) +
           " was counted by EVENT_COUNT.LEVEL read in slot " + std::to_string(timestamp_at(first_cycle_, level_cycle_)));
  }
  if (std::getenv("BLW_MODEL_DEBUG"))
    std::printf("MODEL DEBUG: log record %s, time %s, read in cycle %llu\n", record_text(seen.code, seen.arg).c_str(),
                seen.timed ? std::to_string(seen.time).c_str() : "not read",
                static_cast<unsigned long long>(seen.pop_cycle));
  if (seen.code >= kLogFaultRamDed && seen.code <= kLogFaultFramer) {
    // the fault records of planted faults are checked for their class and the form of their argument
    const int fault_class = seen.code - kLogFaultRamDed;
    bool form = false;
    if (seen.code == kLogFaultRamDed) {
      const uint32_t ram = seen.arg >> 22;
      form = ram <= 1 && ((seen.arg >> 12) & 0x3FF) == 0 && (seen.arg & 0xFFF) < (ram == 0 ? 1536u : 1024u);
    } else if (seen.code == kLogFaultMapCrc) {
      form = seen.arg <= 1;
    } else if (seen.code == kLogFaultLoudness) {
      form = seen.arg < static_cast<uint32_t>(kNumChannels);
    } else {
      form = (seen.arg >> 13) == 0 && ((seen.arg >> 8) & 0x1F) < static_cast<uint32_t>(kNumElectrodes);
    }
    const uint64_t from = cause_from_[fault_class];
    if (from >= seen.pop_cycle || (seen.timed && seen.time < timestamp_at(first_cycle_, from)))
      fail("event log: " + record_text(seen.code, seen.arg) + " from a fault that the test had not planted by then");
    else if (!form)
      fail("event log: " + record_text(seen.code, seen.arg) + " has an argument outside its fields");
    else
      ++records_declared;
    return;
  }
  const bool acoustic_code = seen.code >= acoustic::kAcOverload && seen.code != acoustic::kAcPathError;
  const bool audio_code = (seen.code >= kAudioMicFlags && seen.code <= kAudioBfReset) ||
                          (acoustic_code && seen.pop_cycle < acoustic_outside_from_);
  // a planted fault poisons lists at a time the model does not know
  const bool poison_open =
      seen.code == kLogListPoisoned && (outside_causes_ & (kCauseRamDed | kCauseMapCrc | kCauseLoudness | kCauseFramer));
  if ((!record_predicted(seen.code) && !(audio_code && use_audio)) || poison_open) {
    // an acoustic record read after the declaration answers its prediction if it has one
    if (acoustic_code)
      for (auto* list : {&hypotheses_, &forks_})
        for (auto& hypothesis : *list) hypothesis.records.take_if_predicted(seen);
    ++records_unchecked;
    return;
  }
  ++records_checked;
  const bool link_code = seen.code >= kLogLinkLost && seen.code <= kLogBtCrcError;
  const bool open = link_code && !supervisor_.certain();
  std::string first;
  MatchedRecord lead_match;
  for (auto& hypothesis : hypotheses_) {
    const std::string mismatch =
        hypothesis.records.match(seen, drops_, open, &hypothesis == &hypotheses_.front() ? &lead_match : nullptr);
    if (!mismatch.empty() && hypothesis.error.empty()) hypothesis.error = mismatch;
    if (first.empty()) first = mismatch;
  }
  if (in_level && !seen.timed && lead_match.found) {
    ++log_order.compared;
    if (lead_match.earliest < level_cycle) ++log_order.matched;
    else
      fail("event log: " + record_text(seen.code, seen.arg) + " was counted by EVENT_COUNT.LEVEL read sampled in cycle " +
           std::to_string(level_cycle) + ", before the model lets it be taken");
  }
  resolve_records(first);
}

void ReferenceModel::settle_records(uint64_t before_cycle) {
  checkpoint_ = false;
  if (before_cycle < 2) return;
  std::string first;
  for (auto& hypothesis : hypotheses_) {
    const std::string mismatch = hypothesis.records.settle(before_cycle - 2, drops_);
    if (!mismatch.empty() && hypothesis.error.empty()) hypothesis.error = mismatch;
    if (first.empty()) first = mismatch;
  }
  resolve_records(first);
}

long ReferenceModel::slot_of_frame(const FwdFrame& frame) const {
  const int64_t offset = static_cast<int64_t>(frame.start_cycle) - static_cast<int64_t>(first_cycle_) -
                         timing.frame_start_phase - 1;
  return static_cast<long>((offset + kSlotCycles / 2) / kSlotCycles);
}

void ReferenceModel::resolve(const std::string& context, long slot) {
  if (drop_failed_hypotheses()) return;
  PlayoutModel& keep = hypotheses_.front();
  std::string text = context.empty() ? keep.error : context;
  text += "; model state: " + keep.describe_state(slot);
  const int list_number = keep.list_of_slot(slot);
  const int chan = keep.chan_of_slot(slot);
  if (list_number >= 0) text += "; " + explain(chan, list_number);
  fail(text);
  keep.error.clear();
  hypotheses_.resize(1);
}

void ReferenceModel::clock(uint64_t cycle, int mute_o, int irq_o, int pdm_data, int i2s_sck, int i2s_ws, int i2s_sd) {
  if (hypotheses_.empty() || cycle < first_cycle_) return;
  PlayoutModel& lead = hypotheses_.front();
  const uint64_t offset = cycle - first_cycle_;
  const long slot = static_cast<long>(offset / kSlotCycles);
  const int phase = static_cast<int>(offset % kSlotCycles);

  mute_history_.push_back({cycle, mute_o});
  if (mute_history_.size() > 8192) mute_history_.pop_front();

  // supervisor, watchdog and interrupt line
  SupervisorModel::Settings settings;
  if (const MapDesc* map = lead.playout_desc()) {
    settings.timeout_slots = map->bt_timeout == 0 || map->bt_timeout > 36 ? 36 : map->bt_timeout;
    settings.cmd_timeout = std::max(1, map->cmd_timeout);
    settings.cmd_retries = map->cmd_retries;
  }
  // the pulse side sees the link state of the end of the previous cycle, so a lock decided in
  // cycle v counts from v + 1
  const bool locked_before = supervisor_.state() == SupervisorModel::State::kLocked;
  const bool link_certain = supervisor_.certain();
  supervisor_.clock(cycle, settings);
  if (!supervisor_.error.empty()) {
    fail(supervisor_.error);
    supervisor_.error.clear();
  }
  watchdog_.settle(cycle);
  if (phase == 0) watchdog_.slot_tick(cycle);
  irq_.event_state = event_level(cycle);
  const std::string irq_text = irq_.check(cycle, irq_o);
  if (!irq_text.empty()) {
    if (!irq_failing_) {
      ++irq_mismatches;
      fail("cycle " + std::to_string(cycle) + ": " + irq_text);
    }
    irq_failing_ = true;
  } else {
    irq_failing_ = false;
  }

  // audio half on the lead hypothesis' compute map
  if (use_audio) {
    if (lead.in_datapath_reset(cycle)) {
      if (!audio_in_reset_) {
        // a strobe of the reset's first cycle may wait in its unit until the reset ends
        audio_->soft_reset();
        offer_audio_events(cycle, static_cast<uint64_t>(timing.soft_reset_cycles));
        model_inputs_.clear();
        design_inputs_.clear();
        design_pass_open_ = false;
      }
      audio_in_reset_ = true;
    } else {
      audio_in_reset_ = false;
      const int map_id = lead.compute_map_id();
      if (map_id != audio_map_id_) {
        audio_->set_map(lead.compute_desc(), map_id);
        audio_->set_agc_link(lead.compute_agc_link());
        audio_map_id_ = map_id;
      }
      // a planted map CRC fault is taken as muting the receiver from its declaration on
      audio_->set_receiver_terms(lead.running(), cause_from_[1] <= cycle, receiver_watchdog_);
      audio_->clock(slot, phase, pdm_data, i2s_sck, i2s_ws, i2s_sd);
      if (audio_->acoustic().ran()) irq_.acoustic_open = true;
      offer_audio_events(cycle, 0);
      AudioSample sample;
      while (audio_->pop(sample)) {
        ++samples;
        model_inputs_.push_back(sample.out);
        for (auto& hypothesis : hypotheses_) hypothesis.audio_sample(sample.out);
      }
    }
  }

  forks_.clear();
  for (auto& hypothesis : hypotheses_) {
    hypothesis.link_state(locked_before, link_certain, cycle);
    hypothesis.clock(cycle, mute_o, forks_);
  }
  for (auto& fork : forks_) hypotheses_.push_back(fork);
  forks += static_cast<long>(forks_.size());
  resolve("", slot);
  if (phase == timing.compute_phase) {
    const PlayoutModel& now = hypotheses_.front();
    if (!now.recent_passes.empty() && now.recent_passes.back().tick_cycle == cycle) {
      model_passes_.push_back(now.recent_passes.back());
      if (model_passes_.size() > 8) model_passes_.pop_front();
    }
  }

  // equal hypotheses are merged once per slot, and the number is capped
  if (phase == 1 && hypotheses_.size() > 1) {
    std::vector<uint64_t> seen;
    std::vector<PlayoutModel> kept;
    for (auto& hypothesis : hypotheses_) {
      const uint64_t signature = hypothesis.signature();
      if (std::find(seen.begin(), seen.end(), signature) != seen.end()) continue;
      seen.push_back(signature);
      kept.push_back(hypothesis);
    }
    if (static_cast<int>(kept.size()) > max_hypotheses) {
      hypotheses_dropped += static_cast<long>(kept.size()) - max_hypotheses;
      kept.resize(static_cast<size_t>(max_hypotheses));
    }
    hypotheses_ = std::move(kept);
  }
}

// The front end's, the beamformer's and the acoustic units' events, each offered through
// its source's port. wait: cycles the log may take beyond the usual.
void ReferenceModel::offer_audio_events(uint64_t cycle, uint64_t wait) {
  AudioEvent event;
  while (audio_->pop_event(event)) {
    PredictedRecord record;
    record.code = event.code;
    record.arg = event.arg;
    record.earliest = cycle - 1;
    record.latest = cycle + wait + kAudioTakeCycles;
    if (event.code >= acoustic::kAcOverload) {
      // The acoustic units' cycles within a slot are not all given as figures, so their
      // records may come up to a slot either side of the model's cycle.
      const uint64_t slot_cycles = static_cast<uint64_t>(kSlotCycles);
      record.earliest = cycle > slot_cycles ? cycle - slot_cycles : 0;
      record.latest = cycle + wait + slot_cycles + kAudioTakeCycles;
    }
    // fitted-path errors and corrections come from RAM contents the model does not hold
    if (event.code == acoustic::kAcPathError || event.code == acoustic::kAcRamCorrected) continue;
    if (event.code >= acoustic::kAcOverload && cycle >= acoustic_outside_from_) continue;
    broadcast(record);
  }
}

void ReferenceModel::apb(uint64_t edge, bool write, uint32_t address, uint32_t data, bool error) {
  if (hypotheses_.empty() || error) return;
  if (address == 0x044 && (coef_address_ >> 31))
    coef_address_ = (coef_address_ & 0x80000000u) | ((coef_address_ + 1) & 0xFFF);
  if (!write) {
    // a successful COEF_DATA read also moves an auto-incrementing address
    if (address == 0x044)
      for (auto& hypothesis : hypotheses_) hypothesis.coefficient_read();
    if (acoustic::AcModel::owns(address)) audio_->acoustic().host_read(address);
    return;
  }
  if (address == 0x040) coef_address_ = data & 0x80000FFFu;
  if (address == 0x044) {
    const uint32_t word = coef_address_ & 0xFFF;
    // the address has already moved on when auto-increment is set
    const uint32_t written = coef_address_ >> 31 ? (word - 1) & 0xFFF : word;
    if (written >= static_cast<uint32_t>(acoustic::kFitPathBase) && written < static_cast<uint32_t>(acoustic::kFitPathBase + acoustic::kFitPathWords))
      audio_->acoustic().fitted_paths().host_write(static_cast<int>(written) - acoustic::kFitPathBase, data);
  }
  if (acoustic::AcModel::owns(address)) audio_->acoustic().host_write(address, data);
  if (address == 0x018 && ((data >> 4) & 1)) receiver_watchdog_ = false;
  if (address == 0x004 && ((data >> 2) & 1)) {
    soft_reset_seen_ = true;
    last_soft_reset_ = edge;
    // The supervisor restarts lost, which is a new link-loss fault only when it was locked.
    // The control unit then logs LinkLost, because the supervisor is held in reset.
    const SupervisorModel::State was = supervisor_.state();
    if (was == SupervisorModel::State::kLocked) {
      irq_.cause(kIrqBitFault, edge, edge + 4);
      faults_.raise(5, edge, edge + 4);
      PredictedRecord lost;
      lost.code = kLogLinkLost;
      lost.earliest = edge;
      lost.latest = edge + 1 + static_cast<uint64_t>(timing.soft_reset_cycles) + kTakeCycles;
      broadcast(lost);
    }
    if (was != SupervisorModel::State::kLost) irq_.cause(kIrqBitLinkChange, edge, edge + 20);
    supervisor_.reset(first_cycle_, edge + 1 + static_cast<uint64_t>(timing.soft_reset_cycles));
  }
  if (address == 0x004) watchdog_.ctrl((data >> 4) & 1, edge);
  if (address == 0x004) ctrl_ = data & 0x1B;
  if (address == 0x02C) watchdog_.load(data);
  if (address == 0x02C) wdog_load_ = data & 0xFFFF;
  if (address == 0x08C) scrub_ctrl_ = data & 0xFFFF0001u;
  // The link's events and interrupts are not predicted here, so once it runs the log level
  // and bits 10:7 stay open until the next block reset.
  if (address == 0x0A0) {
    bin_ctrl_ = data & 0xF03u;
    if (data & 1u) {
      bin_ran_ = true;
      irq_.binaural_open = true;
      log_open_from_ = std::min(log_open_from_, edge);
    }
  }
  if (address == 0x0A4) bin_timing_ = data & 0x0FFF0FFFu;
  if (address == 0x0BC) bin_commit_slot_ = data;
  if (address == 0x0C0) bin_commit_ctrl_ = data & 1u;
  if (address == 0x018) faults_.clear(edge, data);
  if (address == 0x084) supervisor_.push(edge);
  if (address == 0x030) watchdog_.kick(edge);
  if (address == 0x00C) irq_.write_status(edge, data);
  if (address == 0x010) irq_.write_enable(edge, data);
  if (address == 0x01C && data == 0x434D4954) {
    if (hypotheses_.front().commit_busy()) irq_.cause(kIrqBitMapDone, edge, edge + 4);
    else irq_.cause(kIrqBitMapDone, edge + 646, edge + 653);
  }
  forks_.clear();
  for (auto& hypothesis : hypotheses_) hypothesis.apb_write(edge, address, data, forks_);
  for (auto& fork : forks_) hypotheses_.push_back(fork);
  forks += static_cast<long>(forks_.size());
}

void ReferenceModel::apb_read(uint64_t sample_cycle, uint32_t address, uint32_t data, bool error) {
  if (hypotheses_.empty() || error) return;
  if (address == 0x050) {
    drops_.read(sample_cycle, data >> 16);
    // every record that had to be taken before the setup cycle and is not read yet is in the log
    if ((data >> 16) == 0) {
      int certain = 32;
      for (auto& hypothesis : hypotheses_) certain = std::min(certain, hypothesis.records.certain_before(sample_cycle - 2));
      ++log_level.compared;
      if (static_cast<int>(data & 0x3F) >= certain) ++log_level.matched;
      else
        fail("EVENT_COUNT.LEVEL reads " + std::to_string(data & 0x3F) + " sampled in cycle " + std::to_string(sample_cycle) +
             ", but " + std::to_string(certain) + " predicted records had been taken by then and not read");
    }
    level_cycle_ = sample_cycle;
    level_pops_left_ = static_cast<int>(data & 0x3F);
    checkpoint_ = true;
    checkpoint_cycle_ = sample_cycle;
    checkpoint_pops_ = static_cast<int>(data & 0x3F);
    if (checkpoint_pops_ == 0) settle_records(sample_cycle);
    return;
  }
  if (address == 0x054) {
    // TIME reads 0 on an empty log, and an entry may arrive before the DATA read
    event_time_valid_ = data != 0;
    event_time_ = data;
    return;
  }
  if (address == 0x058) {
    event_read_until_ = sample_cycle + 4;
    if (data == 0) {
      if (level_pops_left_ > 0) {
        ++log_order.compared;
        fail("EVENT_DATA read empty sampled in cycle " + std::to_string(sample_cycle) + ", but EVENT_COUNT.LEVEL read " +
             "sampled in cycle " + std::to_string(level_cycle_) + " left " + std::to_string(level_pops_left_) +
             " entries unread");
        level_pops_left_ = 0;
      }
      settle_records(sample_cycle);
    } else {
      ObservedRecord seen;
      seen.pop_cycle = sample_cycle;
      seen.timed = event_time_valid_;
      seen.time = event_time_;
      seen.code = static_cast<int>(data >> 24);
      seen.arg = data & 0xFFFFFF;
      observe_record(seen);
      if (checkpoint_ && --checkpoint_pops_ == 0) settle_records(checkpoint_cycle_);
    }
    event_time_valid_ = false;
    return;
  }
  int busy = -1;
  if (address == 0x020) busy = static_cast<int>(data & 1);
  if (address == 0x008) busy = static_cast<int>((data >> 9) & 1);
  if (busy < 0) return;
  for (auto& hypothesis : hypotheses_) hypothesis.observe_check_busy(sample_cycle, busy != 0);
  resolve("", hypotheses_.front().slot_of_cycle(sample_cycle));
}

void ReferenceModel::on_frame(const FwdFrame& frame) {
  if (hypotheses_.empty()) return;
  const long slot = slot_of_frame(frame);
  if (frame.crc_ok) {
    const bool command = frame.kind() == kFrameCmd;
    const bool free = frame.kind() != kFrameStim && hypotheses_.front().slot_free(slot);
    const std::string text = supervisor_.slot_frame(slot, command, command && frame.cmd_opcode() == kCmdRelock, free,
                                                    frame.cmd_seq(), frame.cmd_opcode());
    if (!text.empty()) {
      ++command_slot_errors;
      fail("command schedule: " + text);
    }
  }
  if (frame.crc_ok && frame.kind() == kFrameCmd)
    supervisor_.command_frame(frame.cmd_seq(), frame.cmd_opcode(), slot, frame.start_cycle);
  if (std::getenv("BLW_MODEL_DEBUG") && (frames_compared < 4 || !frame.crc_ok))
    std::printf("MODEL DEBUG: frame at offset %lld in slot %ld, CRC %s\n",
                static_cast<long long>(frame.start_cycle - first_cycle_) % kSlotCycles, slot,
                frame.crc_ok ? "good" : "bad");
  // the link carries a frame in every slot, except around a datapath reset
  const bool reset_between =
      soft_reset_seen_ && last_soft_reset_ + 2 * kSlotCycles >= hypotheses_.front().slot_cycle(last_frame_slot_ + 1);
  if (last_frame_slot_ >= 0 && slot > last_frame_slot_ + 1 && !reset_between)
    fail("slots " + std::to_string(last_frame_slot_ + 1) + " to " + std::to_string(slot - 1) + " carried no frame");
  last_frame_slot_ = slot;
  ++frames_compared;
  stim_compared += frame.kind() == kFrameStim;
  const bool level_free = !use_audio && !hypotheses_.front().coefficients_zero;
  frames_level_free += level_free && frame.kind() == kFrameStim;
  std::string first;
  for (auto& hypothesis : hypotheses_) {
    const std::string mismatch = hypothesis.check_frame(frame, slot, use_audio);
    if (!mismatch.empty() && hypothesis.error.empty()) hypothesis.error = mismatch;
    if (first.empty()) first = mismatch;
  }
  resolve(first, slot);
}

void ReferenceModel::back_frame(uint32_t head, bool corrupted, uint64_t start_cycle) {
  supervisor_.back_frame(head, corrupted, start_cycle);
  if (corrupted || ((head >> 20) & 0xF) != kBtImpedance) return;
  const int payload = static_cast<int>(head & 0xFFFF);
  const uint64_t last_chip = start_cycle + static_cast<uint64_t>(kBtFrameChips - 1) * kBtChipCycles;
  for (auto& hypothesis : hypotheses_) hypothesis.impedance_report(last_chip, payload >> 11, payload & 0x3FF);
}

void ReferenceModel::probe(int point, int chan, int64_t a, int64_t b, uint64_t cycle) {
  if (hypotheses_.empty()) return;
  probe_seen = true;
  enum { kAgc = 4, kFilterbank = 5, kEnvelope = 6, kNoiseRed = 7, kLoudness = 8 };
  if (point == kAgc) {
    design_inputs_.push_back(static_cast<int32_t>(a));
    // inputs are compared in order since the last datapath reset
    while (!design_inputs_.empty() && !model_inputs_.empty()) {
      ++inputs_compared;
      if (design_inputs_.front() != model_inputs_.front()) {
        ++input_mismatches;
        if (first_input_mismatch_ < 0) first_input_mismatch_ = input_index_;
      }
      ++input_index_;
      design_inputs_.pop_front();
      model_inputs_.pop_front();
    }
    return;
  }
  if (chan < 0 || chan >= kNumChannels) return;
  if (point == kFilterbank) {
    if (chan == 0 || !design_pass_open_) {
      design_pass_ = DesignPass();
      design_pass_.first_cycle = cycle;
      design_pass_open_ = true;
    }
    design_pass_.re[chan] = a;
    design_pass_.im[chan] = b;
  } else if (point == kEnvelope) {
    design_pass_.env[chan] = a;
  } else if (point == kNoiseRed) {
    design_pass_.nr_env[chan] = a;
    design_pass_.gain[chan] = b;
  } else if (point == kLoudness) {
    design_pass_.electrode[chan] = a;
    design_pass_.level[chan] = b;
    design_pass_.seen[chan] = true;
    if (chan == kNumChannels - 1 && design_pass_open_) {
      design_pass_open_ = false;
      compare_pass(design_pass_);
    }
  }
}

void ReferenceModel::compare_pass(const DesignPass& design) {
  const PassResult* model = nullptr;
  for (auto& pass : model_passes_)
    if (pass.tick_cycle <= design.first_cycle) model = &pass;
  if (!model) {
    ++cover["model pass without a partner in the design"];
    return;
  }
  ++passes_compared;
  for (int c = 0; c < kNumChannels; ++c) {
    if (!design.seen[c]) continue;
    const ChannelTrace& m = model->chan[c];
    char text[320];
    text[0] = 0;
    if (design.re[c] != m.re || design.im[c] != m.im)
      std::snprintf(text, sizeof text, "filterbank result (%lld, %lld), model (%lld, %lld)",
                    static_cast<long long>(design.re[c]), static_cast<long long>(design.im[c]),
                    static_cast<long long>(m.re), static_cast<long long>(m.im));
    else if (design.env[c] != m.env)
      std::snprintf(text, sizeof text, "envelope %lld, model %d", static_cast<long long>(design.env[c]), m.env);
    else if (design.nr_env[c] != m.env || design.gain[c] != m.gain)
      std::snprintf(text, sizeof text, "noise reduction (env %lld, gain %lld), model (env %d, gain %d, floor %d)",
                    static_cast<long long>(design.nr_env[c]), static_cast<long long>(design.gain[c]), m.env, m.gain,
                    m.floor);
    else if (design.electrode[c] != m.electrode || design.level[c] != m.level)
      std::snprintf(text, sizeof text, "loudness (electrode %lld, level %lld), model (electrode %d, level %d)",
                    static_cast<long long>(design.electrode[c]), static_cast<long long>(design.level[c]), m.electrode,
                    m.level);
    if (!text[0]) continue;
    ++stage_mismatches;
    // a pass that ended before the first planted fault that can reach the datapath is scored
    if (model->tick_cycle + static_cast<uint64_t>(timing.pass_cycles) < datapath_cause_from_) ++stage_mismatches_scored;
    std::string stage = text;
    if (first_input_mismatch_ >= 0 && stage.rfind("filterbank", 0) == 0)
      stage += " (the filterbank input from the audio half already differs from sample " +
               std::to_string(first_input_mismatch_) + " since the last reset)";
    const std::string note = "list " + std::to_string(model->frame_count) + " channel " + std::to_string(c) + ": " + stage;
    stage_notes_.push_back({static_cast<int>(model->frame_count), note});
    if (stage_notes_.size() > 64) stage_notes_.pop_front();
    if (stage_mismatches <= 5 && !quiet) std::printf("MODEL STAGE: %s\n", note.c_str());
  }
}

std::string ReferenceModel::explain(int chan, int list_number) const {
  if (!probe_seen) return "no probe in this build, stage not localized";
  for (auto& entry : stage_notes_)
    if (entry.first == list_number && (chan < 0 || entry.second.find("channel " + std::to_string(chan) + ":") != std::string::npos))
      return "first stage that differs: " + entry.second;
  if (first_input_mismatch_ >= 0)
    return "the filterbank input from the audio half differs from sample " + std::to_string(first_input_mismatch_);
  return "every probed stage of this list agrees with the model, so the difference lies after the selector "
         "(scheduler, framer, mute or supervisor)";
}

void ReferenceModel::finish() {
  // a test that corrupts RAM words changes stage values that the model cannot know
  const long unscored = stage_mismatches - stage_mismatches_scored;
  if (unscored && !quiet)
    std::printf("NOTE: %ld stage values differ from the model in passes after a planted fault, not counted as errors\n",
                unscored);
  if (stage_mismatches_scored)
    fail("stage values differ from the model in " + std::to_string(stage_mismatches_scored) + " channel records of " +
         std::to_string(passes_compared) + " passes");
  for (auto& hypothesis : hypotheses_)
    for (auto& entry : hypothesis.cover) cover[entry.first] = std::max(cover[entry.first], entry.second);
}


// Host port

namespace {

struct RegisterInfo {
  uint32_t offset;
  uint32_t words;
  const char* name;
  char access;  // 'W' read and write, 'R' read only, 'O' write only, 'C' write 1 to clear
};

const RegisterInfo kRegisters[] = {
    {0x000, 1, "ID", 'R'},           {0x004, 1, "CTRL", 'W'},          {0x008, 1, "STATUS", 'R'},
    {0x00C, 1, "IRQ_STATUS", 'C'},   {0x010, 1, "IRQ_ENABLE", 'W'},    {0x014, 1, "FAULT_STATUS", 'R'},
    {0x018, 1, "FAULT_CLEAR", 'O'},  {0x01C, 1, "MAP_COMMIT", 'O'},    {0x020, 1, "MAP_STATUS", 'R'},
    {0x024, 1, "ELEC_DISABLE", 'W'}, {0x028, 1, "ELEC_AUTO_DISABLE", 'C'}, {0x02C, 1, "WDOG_LOAD", 'W'},
    {0x030, 1, "WDOG_KICK", 'O'},    {0x034, 1, "TIMESTAMP", 'R'},     {0x038, 1, "FRAME_COUNT", 'R'},
    {0x040, 1, "COEF_ADDR", 'W'},    {0x044, 1, "COEF_DATA", 'W'},     {0x048, 1, "STREAM_SEL0", 'W'},
    {0x04C, 1, "STREAM_SEL1", 'W'},  {0x050, 1, "EVENT_COUNT", 'R'},   {0x054, 1, "EVENT_TIME", 'R'},
    {0x058, 1, "EVENT_DATA", 'R'},   {0x060, 6, "FAULT_TIME", 'R'},    {0x080, 1, "LINK_STATUS", 'R'},
    {0x084, 1, "CMD_PUSH", 'O'},     {0x088, 1, "CMD_STATUS", 'R'},    {0x08C, 1, "SCRUB_CTRL", 'W'},
    {0x090, 1, "SCRUB_STATUS", 'R'}, {0x100, 24, "IMPEDANCE", 'R'},    {0x200, 128, "MAP_STAGING", 'W'},
    {0x400, 128, "MAP_ACTIVE", 'R'},
    {0x0A0, 1, "BIN_CTRL", 'W'},     {0x0A4, 1, "BIN_TIMING", 'W'},    {0x0A8, 1, "BIN_STATUS", 'R'},
    {0x0AC, 1, "BIN_SHARED_COUNT", 'R'}, {0x0B0, 1, "BIN_MAIL_TX", 'O'}, {0x0B4, 1, "BIN_MAIL_RX", 'R'},
    {0x0B8, 1, "BIN_MAIL_STATUS", 'R'}, {0x0BC, 1, "BIN_COMMIT_SLOT", 'W'}, {0x0C0, 1, "BIN_COMMIT_CTRL", 'W'},
    {0x0D0, 1, "AC_CTRL", 'W'},      {0x0D4, 1, "AC_VOLUME", 'W'},     {0x0D8, 1, "AC_STATUS", 'R'},
    {0x0DC, 1, "AC_FAULT", 'C'},     {0x0E0, 1, "AFC_TAP_ADDR", 'W'},  {0x0E4, 1, "AFC_TAP_DATA", 'R'},
    {0x0E8, 1, "AC_COUNTS", 'R'},
};

const RegisterInfo* register_at(uint32_t address) {
  if (address & 3) return nullptr;
  for (auto& info : kRegisters)
    if (address >= info.offset && address < info.offset + 4 * info.words) return &info;
  return nullptr;
}

// keeps the fields on which two hypotheses agree
void intersect(RegisterPrediction& into, const RegisterPrediction& other) {
  std::vector<RegisterPrediction::Field> kept;
  for (auto& field : into.fields)
    for (auto& seen : other.fields)
      if (seen.mask == field.mask && seen.low == field.low && seen.high == field.high) {
        kept.push_back(field);
        break;
      }
  into.fields = kept;
}

}  // namespace

int ReferenceModel::event_level(uint64_t cycle) const {
  if (hypotheses_.empty() || cycle < event_read_until_ || cycle >= log_open_from_ || !use_audio) return -1;
  // planted faults, an open link state or a dropped event leave records the model cannot place
  const unsigned planted = kCauseRamDed | kCauseMapCrc | kCauseLoudness | kCauseFramer;
  for (int fault_class = 0; fault_class < 6; ++fault_class)
    if (((planted >> fault_class) & 1) && cause_from_[fault_class] <= cycle) return -1;
  if (!supervisor_.certain() || drops_.any()) return -1;
  int state = -2;
  for (auto& hypothesis : hypotheses_) {
    const int own = hypothesis.records.level_state(cycle);
    state = state == -2 || state == own ? own : -1;
  }
  return state;
}

RegisterPrediction ReferenceModel::predict_read(uint32_t address, uint64_t sample_cycle) const {
  RegisterPrediction prediction;
  const RegisterInfo* info = register_at(address & 0xFFF);
  char name[48];
  std::snprintf(name, sizeof name, "0x%03X", address & 0xFFF);
  prediction.name = info ? info->name + std::string(" (") + name + ")" : name;
  if (hypotheses_.empty() || sample_cycle < first_cycle_ || !info) return prediction;
  prediction.predicted = true;

  // the parts that each hypothesis holds, kept where all agree
  bool first = true;
  for (auto& hypothesis : hypotheses_) {
    RegisterPrediction own;
    hypothesis.predict_read(sample_cycle, address, own);
    if (first) prediction.fields = own.fields;
    else intersect(prediction, own);
    first = false;
  }

  const bool supervisor_quiet = supervisor_.certain() && !supervisor_.near_change(sample_cycle);
  switch (address) {
    case 0x000:
      prediction.exact(0xFFFFFFFF, 0x424C5731);
      break;
    case 0x004: {
      // SOFT_RESET reads 1 in the 16 cycles of the datapath reset, which start after the write
      uint32_t value = ctrl_;
      if (soft_reset_seen_ && sample_cycle > last_soft_reset_ &&
          sample_cycle <= last_soft_reset_ + static_cast<uint64_t>(timing.soft_reset_cycles))
        value |= 1u << 2;
      prediction.exact(0xFFFFFFFF, value);
      break;
    }
    case 0x008: {
      const RegisterPrediction link = [&] {
        RegisterPrediction p;
        supervisor_.link_status(sample_cycle, p);
        return p;
      }();
      for (auto& field : link.fields)
        if (field.mask == 0x3) prediction.exact(1u << 3, field.low == 2 ? 1 : 0);
      RegisterPrediction queue;
      supervisor_.cmd_status(sample_cycle, queue);
      for (auto& field : queue.fields)
        if (field.mask == (1u << 4)) prediction.exact(1u << 5, field.low);
      prediction.exact(0xFFFFFC00u, 0);
      break;
    }
    case 0x00C:
      irq_.status(sample_cycle, prediction);
      prediction.open(1u << kIrqBitEvent);
      if (event_level(sample_cycle) >= 0) prediction.exact(1u << kIrqBitEvent, static_cast<uint32_t>(event_level(sample_cycle)));
      prediction.exact(0xFFFFE000u | (bin_ran_ ? 0 : 0x780u) | (irq_.acoustic_open ? 0 : kIrqAcousticBits), 0);
      break;
    // The acoustic registers. While the path runs, the driver enable, the receiver mute, the
    // fault bits and the counts follow the model cycle by cycle, as the receiver ports do. The
    // canceller taps and ADAPTING change within the canceller's sequence, whose inner cycles the
    // model does not keep, so they are predicted only while the path has not run. RAMPING and
    // LIMITING move with every sample of the forward path, which runs with the path off as well,
    // and ALIGN_INIT falls at a cycle that the reset's timing decides, so these three stay open.
    case 0x0D0:
    case 0x0D4:
    case 0x0E0:
      prediction.exact(0xFFFFFFFF, audio_->acoustic().peek(address));
      break;
    case 0x0D8:
      if (sample_cycle >= acoustic_outside_from_) break;
      if (!audio_->acoustic().ran()) prediction.exact(0xFFFFFEF3u, audio_->acoustic().peek(address) & 0xFFFFFEF3u);
      else {
        prediction.exact(0x3u, audio_->acoustic().peek(address) & 3u);
        prediction.exact(0x30u, (audio_->acoustic().peek(address) >> 4) & 3u);
        prediction.exact(0xFFFFFE00u, 0);
      }
      break;
    case 0x0DC:
    case 0x0E8:
      if (sample_cycle < acoustic_outside_from_) prediction.exact(0xFFFFFFFF, audio_->acoustic().peek(address));
      break;
    case 0x0E4:
      if (!audio_->acoustic().ran() && sample_cycle < acoustic_outside_from_) prediction.exact(0xFFFFFFFF, audio_->acoustic().peek(address));
      break;
    case 0x0A0:
      prediction.exact(0xFFFFFFFF, bin_ctrl_);
      break;
    case 0x0A4:
      prediction.exact(0xFFFFFFFF, bin_timing_);
      break;
    case 0x0BC:
      prediction.exact(0xFFFFFFFF, bin_commit_slot_);
      break;
    case 0x0C0:
      prediction.exact(1u, bin_commit_ctrl_);
      if (!bin_ran_) prediction.exact(0xFFFFFFFEu, 0);
      break;
    case 0x0B0:
      prediction.exact(0xFFFFFFFF, 0);
      break;
    // a link that never ran since the reset holds every status at its reset value
    case 0x0A8:
    case 0x0AC:
    case 0x0B4:
    case 0x0B8:
      if (!bin_ran_) prediction.exact(0xFFFFFFFF, 0);
      break;
    case 0x010:
      irq_.enable(sample_cycle, prediction);
      break;
    case 0x014:
      faults_.status(sample_cycle, prediction);
      if (supervisor_quiet && cause_from_[5] > sample_cycle)
        prediction.exact(1u << 5, supervisor_.state() == SupervisorModel::State::kLocked ? 0 : 1);
      prediction.exact(0xFFFFFFC0u, 0);
      break;
    case 0x018:
    case 0x01C:
    case 0x030:
    case 0x084:
      prediction.exact(0xFFFFFFFF, 0);
      break;
    case 0x02C:
      prediction.exact(0xFFFFFFFF, wdog_load_);
      break;
    case 0x034:
      prediction.exact(0xFFFFFFFF, timestamp_at(first_cycle_, sample_cycle));
      break;
    case 0x050:
      prediction.exact(0x0000FFC0u, 0);
      break;
    case 0x080:
      supervisor_.link_status(sample_cycle, prediction);
      prediction.exact(0xFFFF000Cu, 0);
      break;
    case 0x088:
      supervisor_.cmd_status(sample_cycle, prediction);
      prediction.exact(0xFFFFF088u, 0);
      break;
    case 0x08C:
      prediction.exact(0xFFFFFFFF, scrub_ctrl_);
      break;
    default:
      if (address >= 0x060 && address < 0x078) faults_.time(static_cast<int>((address - 0x060) / 4), sample_cycle, prediction);
      if (address >= 0x100 && address < 0x160) {
        const Impedance& entry = impedance_[(address - 0x100) / 4];
        // a report changes the register at the end of its decision cycle
        if (entry.known && sample_cycle > entry.changed + 1 && !supervisor_.near_change(sample_cycle))
          prediction.exact(0xFFFFFFFF, entry.value);
      }
      break;
  }
  // a planted RAM fault can change any word that the host reads back
  if (address == 0x044 && cause_from_[0] <= sample_cycle) prediction.open(0xFFFFFFFF);
  return prediction;
}

void ReferenceModel::predict_response(RegisterPrediction& prediction, bool write, uint32_t address, uint32_t data,
                                      int strobe, uint64_t access_cycle) const {
  if (hypotheses_.empty() || access_cycle < first_cycle_) return;
  prediction.predicted = true;
  const RegisterInfo* info = register_at(address & 0xFFF);
  if (!info) {
    prediction.respond(true);
    return;
  }
  if (write) {
    if (info->access == 'R' || (strobe & 0xF) != 0xF) {
      prediction.respond(true);
      return;
    }
    if ((address == 0x01C && data != 0x434D4954) || (address == 0x030 && data != 0x4B49434B)) {
      prediction.respond(true);
      return;
    }
  }
  // cases 15 to 17, where the model knows ENABLE; TX_BUSY is left open
  if (write && address == 0x0A4) {
    const int delay = static_cast<int>(data & 0xFFF);
    const int offset = static_cast<int>(static_cast<int32_t>(data << 4) >> 20);
    prediction.respond((bin_ctrl_ & 1u) || delay > 2560 || offset < -1280 || offset > 1280);
    return;
  }
  if (write && address == 0x0A0) {
    prediction.respond((bin_ctrl_ & 1u) && (data & 1u) && (data & 0xF02u) != (bin_ctrl_ & 0xF02u));
    return;
  }
  if (write && address == 0x0B0) {
    if (!(bin_ctrl_ & 1u)) prediction.respond(true);
    return;
  }
  if (write && (address == 0x0BC || address == 0x0C0)) {
    prediction.respond(false);
    return;
  }
  int refused = 0;
  if (write && address == 0x084) {
    const int opcode = static_cast<int>((data >> 24) & 0xF);
    if (opcode != kCmdStatusPoll && opcode != kCmdMeasSetup) refused = 1;
    bool known = false;
    const bool full = supervisor_.queue_full(access_cycle, known);
    if (!refused && (!known || full)) refused = known ? 1 : -1;
  }
  if (refused != 1) {
    int common = -2;
    for (auto& hypothesis : hypotheses_) {
      const int own = hypothesis.refusal(access_cycle, write, address, data);
      common = common == -2 || common == own ? own : -1;
    }
    if (common == 1) refused = 1;
    else if (common == -1) refused = -1;
  }
  if (refused >= 0) prediction.respond(refused == 1);
}

void ReferenceModel::compare_access(RegisterPrediction& prediction, bool write, uint32_t data, bool error, int waits,
                                    uint64_t sample_cycle) {
  if (!prediction.predicted) return;

  // a write takes one access cycle and a read two, and a served COEF_DATA access three or more
  const bool coefficient = prediction.name.rfind("COEF_DATA", 0) == 0;
  if (!coefficient || (prediction.error_known && prediction.error)) {
    ++wait_states.compared;
    const int expected = write ? 0 : 1;
    if (waits == expected) ++wait_states.matched;
    else
      fail("host port, access with first access cycle " + std::to_string(sample_cycle) + ": " +
           (write ? "write to " : "read of ") + prediction.name + " took " + std::to_string(waits + 1) +
           " access cycles, the model expects " + std::to_string(expected + 1));
  } else if (prediction.error_known) {
    ++wait_states.compared;
    if (waits >= 2) ++wait_states.matched;
    else
      fail("host port: COEF_DATA access with first access cycle " + std::to_string(sample_cycle) + " took " +
           std::to_string(waits + 1) + " access cycles, the model expects 3 or more");
  }
  // STATUS.MUTED is mute_o in the setup cycle, where the line held still around it
  if (!write && prediction.name.rfind("STATUS (", 0) == 0) {
    int before = -1;
    bool still = true;
    for (auto& entry : mute_history_) {
      if (entry.first + 1 < sample_cycle || entry.first > sample_cycle + 1) continue;
      if (before >= 0 && before != entry.second) still = false;
      before = entry.second;
    }
    if (before >= 0 && still) prediction.exact(1u << 2, static_cast<uint32_t>(before));
  }
  const std::string text = prediction.check(write, data, error);
  if (std::getenv("BLW_MODEL_DEBUG") && !prediction.name.empty())
    std::printf("MODEL DEBUG: %s %s in cycle %llu, data 0x%08X, %d access cycles%s\n", write ? "write to" : "read of",
                prediction.name.c_str(), static_cast<unsigned long long>(sample_cycle), data, waits + 1,
                error ? ", refused" : "");
  if (!prediction.error_known) {
    ++responses_open;
    if (std::getenv("BLW_MODEL_DEBUG"))
      std::printf("MODEL DEBUG: response of %s %s in cycle %llu left open\n", write ? "write to" : "read of",
                  prediction.name.c_str(), static_cast<unsigned long long>(sample_cycle));
  }
  if (prediction.error_known) {
    ++responses.compared;
    if (text.empty() || prediction.error == error) ++responses.matched;
  }
  if (!write && !error && prediction.value_known()) {
    std::string group = prediction.name.substr(0, prediction.name.find(' '));
    HostCount& count = reads[group];
    ++count.compared;
    if (text.empty()) ++count.matched;
  }
  if (!text.empty()) fail("host port, access with first access cycle " + std::to_string(sample_cycle) + ": " + text);
}

}  // namespace blw
