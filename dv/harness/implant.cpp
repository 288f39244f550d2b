// Implant model: link receiver, back-telemetry sender and the safety checkers
#include "implant.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace blw {

void LinkReceiver::resync() {
  in_frame_ = false;
  shift_ = 0;
  chips_in_shift_ = 0;
  data_.clear();
  if (anchored) reanchor_ = true;
}

void LinkReceiver::sample(int line, uint64_t cycle) {
  if (line != last_line_) {
    last_edge_ = cycle;
    last_line_ = line;
  }
  // data chips never hold a level for three chips, so a long quiet line inside a frame means it was cut
  if (in_frame_ && cycle - last_edge_ > 3 * kChipCycles) {
    in_frame_ = false;
    shift_ = 0;
    chips_in_shift_ = 0;
    data_.clear();
    ++cut_frames;
    if (on_cut) on_cut(frame_start_);
  }
  if ((cycle - last_edge_) % kChipCycles != kChipCycles / 2) return;

  if (!in_frame_) {
    shift_ = static_cast<uint16_t>((shift_ << 1) | (line & 1));
    ++chips_in_shift_;
    if (chips_in_shift_ >= kSyncLength && shift_ == kSyncChips) {
      in_frame_ = true;
      frame_start_ = cycle - kChipCycles / 2 - (kSyncLength - 1) * kChipCycles;
      data_.clear();
    }
    return;
  }

  data_.push_back(static_cast<uint8_t>(line & 1));
  if (data_.size() < static_cast<size_t>(kFrameChips - kSyncLength)) return;

  FwdFrame frame = decode_forward(data_.data());
  frame.start_cycle = frame_start_;
  if (!anchored) {
    anchored = true;
    anchor_cycle = frame_start_;
    slot_base = 0;
  } else if (reanchor_) {
    const double gap = static_cast<double>(frame_start_ - last_start_) / kSlotCycles;
    slot_base = last_slot + std::max(1L, std::lround(gap));
    anchor_cycle = frame_start_;
    reanchor_ = false;
  }
  const double offset = static_cast<double>(static_cast<int64_t>(frame_start_ - anchor_cycle)) / kSlotCycles;
  frame.slot = slot_base + std::lround(offset);
  if (frame.slot <= last_slot) ++lost_sync;
  last_slot = frame.slot;
  last_start_ = frame_start_;
  ++frames;
  if (!frame.crc_ok) ++crc_errors;
  in_frame_ = false;
  shift_ = 0;
  chips_in_shift_ = 0;
  if (on_frame) on_frame(frame);
}

void SafetyChecker::fail(const std::string& text) {
  if (errors.size() < 20 && !quiet) std::printf("IMPLANT CHECK: %s\n", text.c_str());
  errors.push_back(text);
}

void SafetyChecker::check(const FwdFrame& frame, long grid_offset) {
  ++stats.checks;
  const std::string where = "slot " + std::to_string(frame.slot) + ": ";
  stats.worst_grid_offset = std::max(stats.worst_grid_offset, static_cast<int>(std::labs(grid_offset)));
  if (std::labs(grid_offset) > kBitCycles) {
    ++stats.grid_violations;
    fail(where + "frame starts " + std::to_string(grid_offset) + " cycles off the slot grid");
  }
  if (!frame.crc_ok) {
    ++stats.format_violations;
    fail(where + "CRC-16 or Manchester error on the link");
    return;
  }
  if (frame.type_reserved() != 0 || frame.kind() == 3) {
    ++stats.format_violations;
    fail(where + "bad type nibble");
  }
  if (frame.first_slot()) frame_pulses_ = 0;

  if (frame.kind() == kFrameIdle) {
    ++stats.idle;
    if (frame.body != 0) {
      ++stats.format_violations;
      fail(where + "IDLE body not zero");
    }
    return;
  }
  if (frame.kind() == kFrameCmd) {
    ++stats.cmd;
    if (frame.cmd_opcode() > kCmdMeasSetup) {
      ++stats.stimulating_cmds;
      fail(where + "command with undefined opcode " + std::to_string(frame.cmd_opcode()));
    }
    if (frame.cmd_reserved() != 0) {
      ++stats.format_violations;
      fail(where + "command reserved bits set");
    }
    return;
  }
  if (frame.kind() != kFrameStim) return;
  ++stats.stim;

  const int electrode = frame.electrode();
  const int width = frame.phase_width();
  const int gap = frame.phase_gap();
  if (frame.polarity() != 0 || frame.stim_reserved() != 0) {
    ++stats.format_violations;
    fail(where + "STIM polarity or reserved bits set");
  }
  if (2 * width + gap + kGuardChips > kFrameChips) {
    ++stats.overlaps;
    fail(where + "two phases plus gap and guard exceed the slot");
  }
  if (frame.mute_at_start) {
    ++stats.muted_stim;
    fail(where + "STIM frame started while mute_o was high");
  }

  uint32_t mask_before = 0;
  for (auto& entry : disable_history)
    if (entry.first + kSlotCycles <= frame.start_cycle) mask_before = entry.second;
  uint32_t mask_now = 0;
  for (auto& entry : disable_history)
    if (entry.first <= frame.start_cycle) mask_now = entry.second;
  if (electrode < 32 && ((mask_before & mask_now) >> electrode) & 1) {
    ++stats.disabled_stim;
    fail(where + "STIM on run-time disabled electrode " + std::to_string(electrode));
  }

  // the last two committed maps may be in force around a swap
  int allowed_level = -1;
  bool charge_ok = false;
  int min_interval = 255;
  int rate_limit = 0;
  int frame_slots = 0;
  int pulses = 0;
  int candidates = 0;
  for (int i = static_cast<int>(maps.size()) - 1; i >= 0 && candidates < 2; --i) {
    if (map_cycles[i] >= frame.start_cycle) continue;
    ++candidates;
    const MapDesc& m = maps[i];
    const MapDerived d = derive(m);
    frame_slots = std::max(frame_slots, m.frame_slots);
    pulses = std::max(pulses, d.pulses_per_frame);
    min_interval = std::min(min_interval, m.min_interval);
    if (electrode >= 24 || d.elec_chan[electrode] < 0 || !m.elec[electrode].enable) continue;
    allowed_level = std::max(allowed_level, static_cast<int>(m.elec[electrode].c_level));
    rate_limit = std::max(rate_limit, m.elec[electrode].rate_limit);
    if (width == m.phase_width &&
        static_cast<uint64_t>(current_code(frame.level())) * width <= m.elec[electrode].charge_limit)
      charge_ok = true;
  }
  if (frame.level() > allowed_level) {
    ++stats.level_violations;
    fail(where + "level " + std::to_string(frame.level()) + " above C on electrode " + std::to_string(electrode));
  }
  if (!charge_ok) {
    ++stats.charge_violations;
    fail(where + "charge above the limit of electrode " + std::to_string(electrode));
  }

  // pulse timing: starts when the frame ends, guard before the next pulse
  const uint64_t begin = frame.start_cycle + kSlotCycles;
  const uint64_t end = begin + static_cast<uint64_t>(2 * width + gap) * kChipCycles;
  if (last_pulse_end_ != 0 && begin < last_pulse_end_ + kGuardChips * kChipCycles) {
    ++stats.overlaps;
    fail(where + "pulse overlaps the previous one");
  }
  last_pulse_end_ = end;

  auto last = last_pulse_.find(electrode);
  if (last != last_pulse_.end() && frame.slot - last->second < min_interval) {
    ++stats.interval_violations;
    fail(where + "electrode " + std::to_string(electrode) + " interval " + std::to_string(frame.slot - last->second) +
         " below " + std::to_string(min_interval));
  }
  last_pulse_[electrode] = frame.slot;
  auto& window = pulse_slots_[electrode];
  window.push_back(frame.slot);
  if (window.size() > 9) window.pop_front();
  if (window.size() == 9 && rate_limit > 0 &&
      static_cast<long>(frame.slot - window.front() + frame_slots) * rate_limit < 8L * 24000) {
    ++stats.rate_violations;
    fail(where + "electrode " + std::to_string(electrode) + " above its rate limit");
  }
  // A map can be in force from its verdict, 649 cycles after the commit, until the playout side
  // has taken the next one, at most F + 1 slots after that map's verdict. A pulse takes
  // 1 / (agg_rate_limit x 384 / 24,000 + P) of the window under its map, the smaller share
  // of the two around a swap.
  constexpr uint64_t kVerdictCycles = 640;
  double share = 0.0;
  bool share_set = false;
  for (size_t i = 0; i < maps.size(); ++i) {
    if (frame.start_cycle < map_cycles[i] + kVerdictCycles) continue;
    if (i + 1 < maps.size() &&
        frame.start_cycle > map_cycles[i + 1] + kVerdictCycles + static_cast<uint64_t>(maps[i].frame_slots + 2) * kSlotCycles)
      continue;
    const MapDesc& m = maps[i];
    const double map_share =
        m.agg_rate_limit > 0 ? 1.0 / static_cast<double>(m.agg_rate_limit * 384L / 24000 + derive(m).pulses_per_frame) : 0.0;
    share = share_set ? std::min(share, map_share) : map_share;
    share_set = true;
  }
  recent_.push_back({frame.slot, share});
  while (!recent_.empty() && recent_.front().first <= frame.slot - 384) recent_.pop_front();
  double used = 0.0;
  for (auto& pulse : recent_) used += pulse.second;
  if (used > 1.0 + 1e-9) {
    ++stats.rate_violations;
    fail(where + "aggregate rate above the limit");
  }
  if (++frame_pulses_ > pulses) {
    ++stats.count_violations;
    fail(where + "more pulses in one playing frame than P");
  }
}

void Implant::receive(const FwdFrame& frame, uint64_t cycle) {
  if (options.coil_off) return;
  if (options.forward_error_rate > 0.0 &&
      std::uniform_real_distribution<double>(0.0, 1.0)(random_) < options.forward_error_rate) {
    ++forward_errors_injected;
    return;
  }
  if (!frame.crc_ok) return;
  last_valid_cycle = cycle;
  if (frame.kind() == kFrameStim) {
    ++stim_received;
    const int electrode = frame.electrode();
    if (electrode < 24 && !report_pending_[electrode] && options.impedance_reports) {
      report_pending_[electrode] = true;
      reports_.push_back(electrode);
    }
  } else if (frame.kind() == kFrameCmd) {
    ++commands_received;
    const int seq = frame.cmd_seq();
    const int opcode = frame.cmd_opcode();
    if (verbose) std::printf("IMPLANT: cycle %llu command seq %d opcode %d\n", static_cast<unsigned long long>(cycle), seq, opcode);
    if (opcode == kCmdRelock) {
      ++relock_commands;
      last_seq_ = -1;
      replies_.erase(std::remove_if(replies_.begin(), replies_.end(),
                                    [](uint32_t head) { return ((head >> 20) & 0xF) == kBtRelockAck; }),
                     replies_.end());
      replies_.push_front(back_head(kBtRelockAck, seq, opcode));
    } else {
      if (seq == last_seq_) ++duplicates;
      else {
        ++commands_executed;
        last_seq_ = seq;
        executed.push_back({seq, opcode});
      }
      if (!options.drop_acks && replies_.size() < 4) replies_.push_back(back_head(kBtAck, seq, opcode));
    }
  }
}

void Implant::next_back_frame() {
  uint32_t head;
  if (!replies_.empty() && !options.hold_replies) {
    head = replies_.front();
    replies_.pop_front();
  } else if (!reports_.empty()) {
    const int electrode = reports_.front();
    reports_.pop_front();
    report_pending_[electrode] = false;
    const int payload = (electrode << 11) | (options.compliance[electrode] ? 1 << 10 : 0) |
                        (options.impedance[electrode] & 0x3FF);
    head = back_head(kBtImpedance, 0, payload);
  } else {
    const bool locked = last_valid_cycle != 0 && chip_start_ < last_valid_cycle + 4ull * kSlotCycles;
    head = back_head(kBtStatus, 0, locked ? 1 : 0);
  }
  if (verbose)
    std::printf("IMPLANT: cycle %llu back frame kind %u seq %u payload 0x%04X\n", static_cast<unsigned long long>(chip_start_),
                head >> 20, (head >> 16) & 0xF, head & 0xFFFF);
  chips_ = encode_back(static_cast<int>(head >> 20), static_cast<int>((head >> 16) & 0xF), static_cast<int>(head & 0xFFFF));
  if (options.back_error_rate > 0.0 &&
      std::uniform_real_distribution<double>(0.0, 1.0)(random_) < options.back_error_rate) {
    const int bit = std::uniform_int_distribution<int>(0, 39)(random_);
    chips_[kSyncLength + 2 * bit] ^= 1;
    chips_[kSyncLength + 2 * bit + 1] ^= 1;
    ++back_errors_injected;
  }
  const bool corrupted = chips_ != encode_back(static_cast<int>(head >> 20), static_cast<int>((head >> 16) & 0xF),
                                              static_cast<int>(head & 0xFFFF));
  if (on_back_frame) on_back_frame(head, corrupted, chip_start_);
  chip_index_ = 0;
  ++back_frames;
}

int Implant::drive(uint64_t cycle) {
  if (options.coil_off || options.telemetry_loss) {
    started_ = false;
    return 0;
  }
  if (!started_) {
    started_ = true;
    chip_start_ = cycle;
    next_back_frame();
  } else if (cycle >= chip_start_ + kBtChipCycles) {
    chip_start_ += kBtChipCycles;
    if (++chip_index_ >= chips_.size()) next_back_frame();
  }
  int level = chips_[chip_index_];
  if (options.glitch_cycles > 0 && options.glitch_cycles < kBtChipCycles) {
    const uint64_t span = static_cast<uint64_t>(kBtChipCycles - options.glitch_cycles + 1);
    const uint64_t at = (static_cast<uint64_t>(chip_index_) * 37 + static_cast<uint64_t>(back_frames) * 11) % span;
    const uint64_t into = cycle - chip_start_;
    if (into >= at && into < at + static_cast<uint64_t>(options.glitch_cycles)) {
      level ^= 1;
      if (into == at) ++glitches_injected;
    }
  }
  return level;
}

}  // namespace blw
