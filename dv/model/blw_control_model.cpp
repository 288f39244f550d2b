// Event log, interrupt, watchdog and link supervisor as the host sees them
#include "blw_control_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace blw {

namespace {

uint64_t mix(uint64_t hash, uint64_t value) {
  hash ^= value + 0x9E3779B97F4A7C15ull + (hash << 6) + (hash >> 2);
  return hash;
}

const char* code_name(int code) {
  switch (code) {
    case kLogMapAccepted: return "MapAccepted";
    case kLogMapRejected: return "MapRejected";
    case kLogSwapCompute: return "SwapCompute";
    case kLogSwapPlayout: return "SwapPlayout";
    case kLogMicFlags: return "MicFlags";
    case kLogMicsBothOut: return "MicsBothOut";
    case kLogI2sSlip: return "I2sSlip";
    case kLogBfReset: return "BfReset";
    case kLogRamCorrected: return "RamCorrected";
    case kLogScrubCorrected: return "ScrubCorrected";
    case kLogPulseDropped: return "PulseDropped";
    case kLogListOverrun: return "ListOverrun";
    case kLogListPoisoned: return "ListPoisoned";
    case kLogLinkLost: return "LinkLost";
    case kLogLinkLocked: return "LinkLocked";
    case kLogCmdDone: return "CmdDone";
    case kLogCmdFailed: return "CmdFailed";
    case kLogBtCrcError: return "BtCrcError";
    case kLogImpDisable: return "ImpDisable";
    case kLogWatchdogFirst: return "WatchdogFirst";
    case kLogFaultRamDed: return "FaultRamDed";
    case kLogFaultMapCrc: return "FaultMapCrc";
    case kLogFaultLoudness: return "FaultLoudness";
    case kLogFaultFramer: return "FaultFramer";
    case kLogFaultWatchdog: return "FaultWatchdog";
    default: return "code";
  }
}

}  // namespace

std::string record_text(int code, uint32_t arg) {
  char text[64];
  std::snprintf(text, sizeof text, "%s (0x%02X) arg 0x%06X", code_name(code), code, arg);
  return text;
}

bool record_predicted(int code) {
  switch (code) {
    case kLogMapAccepted:
    case kLogMapRejected:
    case kLogSwapCompute:
    case kLogSwapPlayout:
    case kLogPulseDropped:
    case kLogListOverrun:
    case kLogListPoisoned:
    case kLogLinkLost:
    case kLogLinkLocked:
    case kLogCmdDone:
    case kLogCmdFailed:
    case kLogBtCrcError:
    case kLogImpDisable:
    case kLogWatchdogFirst:
    case kLogFaultWatchdog:
      return true;
    default:
      return false;
  }
}

bool DropHistory::dropped_since(uint64_t cycle) const {
  uint32_t base = 0;
  for (auto& entry : reads_)
    if (entry.first <= cycle) base = entry.second;
  const uint32_t now = reads_.empty() ? 0 : reads_.back().second;
  return now > base || base == 0xFFFF;
}

void RecordPrediction::add(const PredictedRecord& record) {
  auto at = pending_.end();
  while (at != pending_.begin() && std::prev(at)->earliest > record.earliest) --at;
  pending_.insert(at, record);
  // a test that never reads the log would grow the list without end
  while (pending_.size() > 512) {
    pending_.pop_front();
    ++overflowed;
  }
}

std::string RecordPrediction::missing(const PredictedRecord& record, const DropHistory& drops) {
  if (drops.dropped_since(record.earliest)) {
    ++possibly_dropped;
    return "";
  }
  return record_text(record.code, record.arg) + " predicted at slot " + std::to_string(timestamp_at(first_cycle, record.earliest)) +
         " to " + std::to_string(timestamp_at(first_cycle, record.latest)) + " is missing from the log";
}

void RecordPrediction::stall(uint64_t cycle) {
  for (auto& record : pending_)
    if (record.earliest <= cycle && record.latest >= cycle) ++record.latest;
}

int RecordPrediction::level_state(uint64_t cycle) const {
  bool possible = false;
  for (auto& record : pending_) {
    if (!record.optional && record.latest + 2 < cycle) return 1;
    possible = possible || record.earliest <= cycle + 2;
  }
  return possible ? -1 : 0;
}

int RecordPrediction::certain_before(uint64_t cycle) const {
  int count = 0;
  for (auto& record : pending_) count += !record.optional && record.latest < cycle;
  return count;
}

std::string RecordPrediction::match(const ObservedRecord& seen, const DropHistory& drops, bool open_code,
                                    MatchedRecord* out) {
  auto fits = [&](const PredictedRecord& record, bool timed) {
    if (record.code != seen.code || ((record.arg ^ seen.arg) & record.arg_mask)) return false;
    if (record.earliest >= seen.pop_cycle) return false;
    if (timed && seen.timed &&
        (seen.time < timestamp_at(first_cycle, record.earliest) || seen.time > timestamp_at(first_cycle, record.latest)))
      return false;
    return true;
  };
  auto found = std::find_if(pending_.begin(), pending_.end(), [&](const PredictedRecord& r) { return fits(r, true); });
  if (found == pending_.end()) {
    if (open_code) return "";
    std::string text = record_text(seen.code, seen.arg);
    if (seen.timed) text += " at slot " + std::to_string(seen.time);
    auto untimed = std::find_if(pending_.begin(), pending_.end(), [&](const PredictedRecord& r) { return fits(r, false); });
    if (untimed != pending_.end())
      return text + " carries a timestamp outside the predicted slots " +
             std::to_string(timestamp_at(first_cycle, untimed->earliest)) + " to " +
             std::to_string(timestamp_at(first_cycle, untimed->latest));
    return text + " is not predicted by the model";
  }

  // a prediction that had to be taken before the matched one should have come out first
  const PredictedRecord matched_record = *found;
  if (out) {
    out->found = true;
    out->earliest = matched_record.earliest;
  }
  std::string error;
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it == found) {
      ++it;
      continue;
    }
    if (it->latest < matched_record.earliest) {
      if (!it->optional && error.empty()) error = missing(*it, drops);
      it = pending_.erase(it);
      found = std::find_if(pending_.begin(), pending_.end(), [&](const PredictedRecord& r) {
        return r.code == matched_record.code && r.arg == matched_record.arg && r.earliest == matched_record.earliest;
      });
      continue;
    }
    ++it;
  }
  pending_.erase(found);
  ++matched;
  return error;
}

void RecordPrediction::make_optional(int low, int high) {
  for (auto& record : pending_)
    if (record.code >= low && record.code <= high) record.optional = true;
}

bool RecordPrediction::take_if_predicted(const ObservedRecord& seen) {
  auto found = std::find_if(pending_.begin(), pending_.end(), [&](const PredictedRecord& record) {
    return record.code == seen.code && !((record.arg ^ seen.arg) & record.arg_mask) && record.earliest < seen.pop_cycle;
  });
  if (found == pending_.end()) return false;
  pending_.erase(found);
  return true;
}

std::string RecordPrediction::settle(uint64_t before_cycle, const DropHistory& drops) {
  std::string error;
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->latest < before_cycle) {
      if (!it->optional && error.empty()) error = missing(*it, drops);
      it = pending_.erase(it);
    } else {
      ++it;
    }
  }
  return error;
}

uint64_t RecordPrediction::signature(uint64_t hash) const {
  for (auto& record : pending_) {
    hash = mix(hash, static_cast<uint64_t>(record.code) << 24 | record.arg);
    hash = mix(hash, record.earliest * 2 + record.optional);
  }
  return hash;
}

// Register predictions

void RegisterPrediction::range(uint32_t mask, uint32_t low, uint32_t high) {
  open(mask);
  Field field;
  field.mask = mask;
  field.low = low;
  field.high = high;
  fields.push_back(field);
}

void RegisterPrediction::open(uint32_t mask) {
  fields.erase(std::remove_if(fields.begin(), fields.end(), [&](const Field& field) { return field.mask & mask; }),
               fields.end());
}

std::string RegisterPrediction::check(bool write, uint32_t data, bool refused) const {
  char text[160];
  if (error_known && refused != error) {
    std::snprintf(text, sizeof text, "%s %s %s, the model expects %s", write ? "write to" : "read of", name.c_str(),
                  refused ? "ended with PSLVERR" : "completed without PSLVERR", error ? "an error response" : "no error");
    return text;
  }
  if (write) return "";
  if (refused) {
    if (data == 0) return "";
    std::snprintf(text, sizeof text, "refused read of %s returned 0x%08X instead of 0", name.c_str(), data);
    return text;
  }
  for (auto& field : fields) {
    int shift = 0;
    while (shift < 31 && !((field.mask >> shift) & 1)) ++shift;
    const uint32_t value = (data & field.mask) >> shift;
    if (value >= field.low && value <= field.high) continue;
    if (field.low == field.high)
      std::snprintf(text, sizeof text, "read of %s returned 0x%08X, field 0x%08X is %u, the model expects %u", name.c_str(),
                    data, field.mask, value, field.low);
    else
      std::snprintf(text, sizeof text, "read of %s returned 0x%08X, field 0x%08X is %u, the model expects %u to %u",
                    name.c_str(), data, field.mask, value, field.low, field.high);
    return text;
  }
  return "";
}

// Faults

void FaultModel::reset(uint64_t first_cycle) {
  first_cycle_ = first_cycle;
  classes_ = {};
}

void FaultModel::raise(int fault_class, uint64_t from, uint64_t to) {
  Class& entry = classes_[fault_class];
  if (fault_class < 5 && !entry.sticky) {
    entry.sticky = true;
    entry.settle = std::max(entry.settle, to + 2);
  }
  if (!entry.armed) return;
  entry.armed = false;
  entry.previous_low = entry.time_low;
  entry.previous_high = entry.time_high;
  entry.time_low = timestamp_at(first_cycle_, from);
  entry.time_high = timestamp_at(first_cycle_, to + 1);
  entry.settle = std::max(entry.settle, to + 2);
}

void FaultModel::open(int fault_class, uint64_t from) {
  classes_[fault_class].open_from = std::min(classes_[fault_class].open_from, from);
}

void FaultModel::clear(uint64_t edge, uint32_t data) {
  for (int fault_class = 0; fault_class < 6; ++fault_class) {
    if (!((data >> fault_class) & 1)) continue;
    Class& entry = classes_[fault_class];
    // A fault that may land in the cycle of the clear wins it, so both the bit and the time are
    // open until the next clear.
    if (entry.settle > edge) {
      entry.time_known = false;
      entry.sticky_known = false;
      entry.armed = true;
      continue;
    }
    entry.sticky = false;
    entry.sticky_known = true;
    entry.armed = true;
    entry.time_known = true;
  }
}

void FaultModel::status(uint64_t cycle, RegisterPrediction& prediction) const {
  for (int fault_class = 0; fault_class < 5; ++fault_class) {
    const Class& entry = classes_[fault_class];
    if (cycle >= entry.open_from || !entry.sticky_known || cycle < entry.settle) continue;
    prediction.exact(1u << fault_class, entry.sticky ? 1 : 0);
  }
}

void FaultModel::time(int fault_class, uint64_t cycle, RegisterPrediction& prediction) const {
  const Class& entry = classes_[fault_class];
  if (cycle >= entry.open_from || !entry.time_known) return;
  // until the fault has surely landed a read can still find the old time
  if (cycle < entry.settle)
    prediction.range(0xFFFFFFFF, std::min(entry.previous_low, entry.time_low), std::max(entry.previous_high, entry.time_high));
  else
    prediction.range(0xFFFFFFFF, entry.time_low, entry.time_high);
}

// Link supervisor

void SupervisorModel::reset(uint64_t first_cycle, uint64_t until) {
  first_cycle_ = first_cycle;
  quiet_until_ = until;
  state_ = State::kLost;
  certain_ = true;
  const uint64_t frame_span = static_cast<uint64_t>(kBtFrameChips - 1) * kBtChipCycles;
  // a frame that ends before the reset does is lost, and one that is on the line as it ends may
  // still be taken whole or in part
  pending_.erase(std::remove_if(pending_.begin(), pending_.end(),
                                [&](const Pending& frame) { return frame.last_chip + kBtChipCycles < until; }),
                 pending_.end());
  for (auto& frame : pending_)
    if (frame.last_chip < until + frame_span) frame.partial = true;
  // the first RELOCK goes at the 37th slot tick counted from the first cycle out of reset
  schedule_known_ = true;
  command_due_ = Due();
  relock_due_ = Due();
  late_retry_ = LateRetry();
  skip_command_frame_ = false;
  make_due(relock_due_, until, slot_at_or_after(until) + 36);
  relock_seq_ = -1;
  relock_waiting_ = false;
  valid_count_ = 0;
  silence_ = 0;
  last_valid_ = 0;
  failed_in_row_ = 0;
  command_ = Command();
  state_changed_ = until;
  last_loss_ = 0;
  handoff_open_until_ = 0;
  valid_low_ = 0;
  valid_high_ = 0;
  partial_since_valid_ = false;
  valid_changed_ = until;
  queue_level_ = 0;
  queue_known_ = true;
  last_push_ = 0;
  finish_from_ = 0;
  finish_to_ = 0;
  // the block reset clears CMD_STATUS, and whether a soft reset does is not specified
  last_known_ = until == first_cycle;
  last_done_ = false;
  last_failed_ = false;
  last_seq_ = 0;
}

void SupervisorModel::set_state(State state, uint64_t cycle) {
  if (state == state_) return;
  const State was = state_;
  state_ = state;
  state_changed_ = cycle;
  // a lost link sends RELOCK in the next free slot, and a locked one the head of the queue
  if (state == State::kLost) {
    command_due_.cancel = std::min(command_due_.cancel, cycle + 1);
    make_due(relock_due_, cycle + 1, slot_at_or_after(cycle + 1));
  } else {
    relock_due_.cancel = std::min(relock_due_.cancel, cycle + 1);
  }
  if (state == State::kLocked && was != State::kLocked && queue_level_ > 0 && !command_.active) host_due(cycle + 1);
}

long SupervisorModel::slot_at_or_after(uint64_t cycle) const {
  if (cycle <= first_cycle_) return 0;
  return static_cast<long>((cycle - first_cycle_ + kSlotCycles - 1) / kSlotCycles);
}

void SupervisorModel::make_due(Due& due, uint64_t cycle, long low, long play) {
  due.active = true;
  due.low = low;
  due.high = low + play;
  due.from = cycle;
  due.cancel = UINT64_MAX;
}

void SupervisorModel::host_due(uint64_t cycle, long play) {
  if (state_ != State::kLocked) return;
  make_due(command_due_, cycle, slot_at_or_after(cycle), play);
}

std::string SupervisorModel::check_due(Due& due, const char* what, long slot, uint64_t tick, bool sent, bool free) {
  const bool active = due.active && tick >= due.from && tick < due.cancel && slot >= due.low;
  if (sent) {
    ++command_slots_checked;
    if (!active) {
      if (due.active && slot < due.low)
        return std::string(what) + " in slot " + std::to_string(slot) + ", due from slot " + std::to_string(due.low);
      return std::string(what) + " in slot " + std::to_string(slot) + " where the model has none due";
    }
    due.active = false;
    return "";
  }
  if (!active) return "";
  // a slot that carries a pulse moves the latest slot on
  if (!free && slot >= due.high) due.high = slot + 1;
  if (free && slot > due.high) {
    ++command_slots_checked;
    due.active = false;
    return std::string(what) + " due from slot " + std::to_string(due.low) + " did not go out by free slot " +
           std::to_string(slot);
  }
  return "";
}

std::string SupervisorModel::slot_frame(long slot, bool command, bool relock, bool free, int seq, int opcode) {
  const uint64_t tick = first_cycle_ + static_cast<uint64_t>(slot) * kSlotCycles;
  if (late_retry_.active && tick > late_retry_.ack) late_retry_.active = false;
  if (late_retry_.active && command && !relock && seq == late_retry_.seq && opcode == late_retry_.opcode &&
      slot >= late_retry_.low) {
    late_retry_.active = false;
    skip_command_frame_ = true;
    ++command_slots_checked;
    return "";
  }
  if (!certain_) schedule_known_ = false;
  if (!schedule_known_) return "";
  std::string error = check_due(relock_due_, "RELOCK", slot, tick, command && relock, free);
  const std::string host = check_due(command_due_, "host command", slot, tick, command && !relock, free);
  return error.empty() ? host : error;
}

void SupervisorModel::count_valid(bool valid, uint64_t cycle, bool certain) {
  if (std::getenv("BLW_MODEL_DEBUG"))
    std::printf("MODEL DEBUG: back frame count in cycle %llu: %s\n", static_cast<unsigned long long>(cycle),
                !certain ? "open" : valid ? "valid" : "reset");
  valid_changed_ = cycle;
  if (!certain) {
    valid_low_ = 0;
    valid_high_ = std::min(255, valid_high_ + 1);
  } else if (valid) {
    valid_low_ = std::min(255, valid_low_ + 1);
    valid_high_ = std::min(255, valid_high_ + 1);
  } else {
    valid_low_ = 0;
    valid_high_ = 0;
  }
}

void SupervisorModel::push(uint64_t edge) {
  // the push enters the queue at the end of the cycle after its access, and the head can go
  // from the first slot tick after that
  if (queue_level_ == 0 && !command_.active) host_due(edge + 2);
  ++queue_level_;
  last_push_ = edge;
}

void SupervisorModel::finish_command(bool done, int seq, int opcode, uint64_t from, uint64_t to) {
  const uint32_t arg = static_cast<uint32_t>(seq << 4 | opcode);
  record(done ? kLogCmdDone : kLogCmdFailed, arg, from, to);
  irq(kIrqBitCmdDone, from, done ? from + 3 : to);
  if (queue_level_ > 0) --queue_level_;
  else queue_known_ = false;
  last_done_ = done;
  last_failed_ = !done;
  last_seq_ = seq;
  last_known_ = true;
  finish_from_ = from;
  finish_to_ = to;
  if (done && command_due_.active && command_due_.retry) {
    late_retry_.active = true;
    late_retry_.seq = seq;
    late_retry_.opcode = opcode;
    late_retry_.low = command_due_.low;
    late_retry_.ack = from + 1;
  }
  // the next command can go from the first slot tick after the cycle of the end
  command_due_ = Due();
  if (queue_level_ > 0) host_due(from + 2);
}

bool SupervisorModel::near_change(uint64_t cycle) const {
  if (cycle <= state_changed_ + 2 || cycle <= valid_changed_ + 2) return true;
  if (!pending_.empty() && pending_.front().decision <= cycle + 2) return true;
  // timeouts and missing frames come at slot ticks
  const uint64_t phase = (cycle - first_cycle_) % kSlotCycles;
  return phase <= 2 || phase + 1 >= static_cast<uint64_t>(kSlotCycles);
}

void SupervisorModel::link_status(uint64_t cycle, RegisterPrediction& prediction) const {
  if (!certain_ || cycle < first_cycle_ || near_change(cycle)) return;
  prediction.exact(0x3, state_ == State::kLost ? 0 : state_ == State::kRelocking ? 1 : 2);
  prediction.range(0xFF00, static_cast<uint32_t>(valid_low_), static_cast<uint32_t>(valid_high_));
  // LAST_SEQ follows the host commands only
  if (last_known_ && !(cycle >= finish_from_ && cycle <= finish_to_ + 2) && cycle >= handoff_open_until_)
    prediction.exact(0xF0, static_cast<uint32_t>(last_seq_));
}

void SupervisorModel::cmd_status(uint64_t cycle, RegisterPrediction& prediction) const {
  if (!queue_known_ || cycle < handoff_open_until_) return;
  const bool finishing = cycle >= finish_from_ && cycle <= finish_to_ + 2;
  // a push reaches the queue a few cycles after its write, at a time the specification does not give
  const bool pushing = last_push_ && cycle <= last_push_ + kPushCycles;
  const uint32_t level = static_cast<uint32_t>(queue_level_);
  uint32_t low = level;
  uint32_t high = level;
  if (pushing && low > 0) --low;
  if (finishing) ++high;
  prediction.range(0x7, low, high);
  if (high == 0) prediction.exact(1u << 4, 0);
  if (finishing || !last_known_) return;
  prediction.exact(1u << 5, last_done_ ? 1 : 0);
  prediction.exact(1u << 6, last_failed_ ? 1 : 0);
  prediction.exact(0xF00, static_cast<uint32_t>(last_seq_));
}

bool SupervisorModel::queue_full(uint64_t cycle, bool& known) const {
  const bool finishing = cycle >= finish_from_ && cycle <= finish_to_ + 2;
  const bool pushing = last_push_ && cycle <= last_push_ + kPushCycles;
  known = queue_known_ && !finishing && !pushing && cycle >= handoff_open_until_;
  return queue_level_ >= 4;
}

void SupervisorModel::record(int code, uint32_t arg, uint64_t from, uint64_t to, bool optional) {
  PredictedRecord record;
  record.code = code;
  record.arg = arg;
  record.earliest = from;
  record.latest = to;
  record.optional = optional || !certain_;
  if (on_record) on_record(record);
}

void SupervisorModel::irq(int bit, uint64_t from, uint64_t to) {
  if (on_irq) on_irq(bit, from, to);
}

void SupervisorModel::back_frame(uint32_t head, bool corrupted, uint64_t start_cycle) {
  const uint64_t frame_span = static_cast<uint64_t>(kBtFrameChips - 1) * kBtChipCycles;
  if (start_cycle + frame_span < quiet_until_) return;
  Pending frame;
  frame.partial = start_cycle < quiet_until_;
  frame.kind = static_cast<int>((head >> 20) & 0xF);
  frame.seq = static_cast<int>((head >> 16) & 0xF);
  frame.payload = static_cast<int>(head & 0xFFFF);
  frame.corrupted = corrupted;
  frame.last_chip = start_cycle + static_cast<uint64_t>(kBtFrameChips - 1) * kBtChipCycles;
  // the receiver decides 113 cycles after the last chip starts, plus the wait for the next sample enable
  const uint64_t wait = (10 - (frame.last_chip + 2 - first_cycle_) % 10) % 10;
  frame.decision = frame.last_chip + 113 + wait;
  pending_.push_back(frame);
}

void SupervisorModel::line_off(uint64_t cycle) {
  const uint64_t frame_span = static_cast<uint64_t>(kBtFrameChips - 1) * kBtChipCycles;
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->decision <= cycle) {
      ++it;
      continue;
    }
    // A frame cut after its sync ends in chips of 0, which is a Manchester violation, so the
    // receiver may report it as a CRC error a pair of chips later.
    const uint64_t start = it->last_chip - frame_span;
    if (cycle > start + static_cast<uint64_t>(kSyncLength) * kBtChipCycles) {
      record(kLogBtCrcError, 0, cycle, cycle + 3 * kBtChipCycles + kTakeCycles, true);
      count_valid(false, cycle, false);
      if (state_ == State::kRelocking) certain_ = false;
    }
    it = pending_.erase(it);
  }
}

void SupervisorModel::command_frame(int seq, int opcode, long slot, uint64_t cycle) {
  if (opcode == kCmdRelock) {
    if (state_ != State::kLost && certain_ && error.empty())
      error = "RELOCK sent at slot " + std::to_string(slot) + " while the supervisor model holds the link " +
              (state_ == State::kLocked ? "locked" : "relocking");
    if (state_ != State::kLost) irq(kIrqBitLinkChange, cycle - kSlotCycles, cycle);
    set_state(State::kLost, cycle);
    certain_ = true;
    relock_seq_ = seq;
    relock_waiting_ = true;
    valid_count_ = 0;
    make_due(relock_due_, cycle, slot + 36);
    return;
  }
  // A command taken at the tick of its slot while still locked is on the link even when the
  // loss comes later in that slot. The model only sees the frame a slot later, so it fails the
  // command here, in the cycle of that loss and right after its LinkLost.
  const uint64_t tick = first_cycle_ + static_cast<uint64_t>(slot) * kSlotCycles;
  if (state_ == State::kLost && last_loss_ == state_changed_ && last_loss_ >= tick && !skip_command_frame_) {
    const bool failed_at_loss = last_known_ && last_failed_ && last_seq_ == seq && finish_from_ == state_changed_;
    if (!failed_at_loss) finish_command(false, seq, opcode, state_changed_, state_changed_ + 1 + kTakeCycles);
    command_ = Command();
    command_due_ = Due();
    return;
  }

  // a command that goes unanswered is sent again from the slot after its timeout
  const bool retry = command_.active && seq == command_.seq && opcode == command_.opcode;
  const bool retry_left = (retry ? command_.sends + 1 : 1) <= settings_.cmd_retries;
  command_due_ = Due();
  if (retry_left) {
    make_due(command_due_, cycle, slot + settings_.cmd_timeout + 1);
    command_due_.retry = true;
  }
  if (skip_command_frame_) {
    skip_command_frame_ = false;
    return;
  }
  if (command_.active && seq == command_.seq && opcode == command_.opcode) {
    ++command_.sends;
    command_.last_send_slot = slot;
    return;
  }
  command_ = Command();
  command_.active = true;
  command_.seq = seq;
  command_.opcode = opcode;
  command_.sends = 1;
  command_.last_send_slot = slot;
}

void SupervisorModel::lose(uint64_t from, uint64_t to) {
  set_state(State::kLost, from);
  last_loss_ = from;
  // A host command that was due at the tick of this slot may be on the link, and the model
  // learns it only from the frame, so CMD_STATUS and LAST_SEQ stay open until it is decoded.
  const long slot = static_cast<long>((from - first_cycle_) / kSlotCycles);
  const uint64_t tick = first_cycle_ + static_cast<uint64_t>(slot) * kSlotCycles;
  if (!command_.active && command_due_.active && slot >= command_due_.low && tick >= command_due_.from &&
      tick < command_due_.cancel)
    handoff_open_until_ = tick + 2 * kSlotCycles;
  ++losses;
  record(kLogLinkLost, 0, from, to);
  if (on_fault) on_fault(5, from, to);
  irq(kIrqBitFault, from, to);
  irq(kIrqBitLinkChange, from, to);
  // a command that waits for its ack fails, at a time the specification leaves open
  // a command waiting for its ack fails in the same cycle, offered right after LinkLost, and does
  // not count toward the failures in a row
  if (command_.active) {
    finish_command(false, command_.seq, command_.opcode, from, to + kTakeCycles);
    command_ = Command();
  }
}

void SupervisorModel::decide(const Pending& frame, uint64_t cycle, const Settings& settings) {
  (void)settings;
  const int reported = frame.payload >> 11;
  const uint32_t report = 0x800u | static_cast<uint32_t>(frame.payload & 0x7FF);
  if (frame.partial) {
    if (frame.kind == kBtImpedance && reported < kNumElectrodes && on_impedance) on_impedance(reported, report, cycle, false);
    count_valid(false, cycle, false);
    partial_since_valid_ = true;
    return;
  }
  ++frames_decided;
  const uint64_t to = cycle + kTakeCycles;
  if (frame.corrupted) {
    record(kLogBtCrcError, 0, cycle - 1, to);
    count_valid(false, cycle);
    if (state_ == State::kRelocking) {
      set_state(State::kLost, cycle);
      irq(kIrqBitLinkChange, cycle - 1, cycle + 2);
    }
    return;
  }
  silence_ = 0;
  last_valid_ = cycle;
  partial_since_valid_ = false;
  count_valid(true, cycle);
  if (frame.kind == kBtImpedance && reported < kNumElectrodes) {
    irq(kIrqBitImpReport, cycle - 1, cycle + 2);
    if (on_impedance) on_impedance(reported, report, cycle, true);
  }
  const bool unlocked_status = frame.kind == kBtStatus && !(frame.payload & 1);
  switch (state_) {
    case State::kLost:
      if (frame.kind == kBtRelockAck && frame.seq == relock_seq_ && relock_waiting_) {
        set_state(State::kRelocking, cycle);
        valid_count_ = 0;
        relock_waiting_ = false;
        relock_due_.cancel = std::min(relock_due_.cancel, cycle + 1);
        irq(kIrqBitLinkChange, cycle - 1, cycle + 2);
      }
      break;
    case State::kRelocking:
      if (unlocked_status) {
        set_state(State::kLost, cycle);
        irq(kIrqBitLinkChange, cycle - 1, cycle + 2);
      } else if (++valid_count_ >= 4) {
        set_state(State::kLocked, cycle);
        ++locks;
        record(kLogLinkLocked, 0, cycle - 1, to);
        irq(kIrqBitLinkChange, cycle - 1, cycle + 2);
      }
      break;
    case State::kLocked:
      if (unlocked_status) {
        lose(cycle - 1, to);
      } else if (frame.kind == kBtAck && command_.active && frame.seq == command_.seq &&
                 (frame.payload & 0xF) == command_.opcode) {
        finish_command(true, command_.seq, command_.opcode, cycle - 1, to);
        command_ = Command();
        failed_in_row_ = 0;
      }
      break;
  }
}

void SupervisorModel::clock(uint64_t cycle, const Settings& settings) {
  settings_ = settings;
  while (!pending_.empty() && pending_.front().decision <= cycle) {
    const Pending frame = pending_.front();
    pending_.pop_front();
    decide(frame, cycle, settings);
  }
  if (cycle < first_cycle_ || cycle < quiet_until_ || (cycle - first_cycle_) % kSlotCycles != 0) return;

  // the link is lost at the timeout-th slot tick after the last valid strobe, and a strobe in
  // the cycle of a tick restarts the count instead
  const long slot = static_cast<long>((cycle - first_cycle_) / kSlotCycles);
  if (last_valid_ != cycle) ++silence_;
  // the eighth slot tick without a valid frame counts as a missing frame
  // and a cut frame that the receiver may have taken leaves it open
  if (silence_ == 8) count_valid(false, cycle, !partial_since_valid_);
  if (state_ != State::kLost && silence_ >= settings.timeout_slots) {
    if (state_ == State::kLocked) {
      lose(cycle - 1, cycle + kTakeCycles);
    } else {
      set_state(State::kLost, cycle);
      irq(kIrqBitLinkChange, cycle - 1, cycle + 2);
    }
  }

  // The slot of the transmission is the first of the cmd_timeout slots, so with no retry left
  // the command fails at the slot tick of slot s + cmd_timeout.
  if (command_.active && slot - command_.last_send_slot >= settings.cmd_timeout &&
      command_.sends >= 1 + settings.cmd_retries) {
    const uint64_t from = cycle - 1;
    const uint64_t to = cycle + kTakeCycles;
    finish_command(false, command_.seq, command_.opcode, from, to);
    command_ = Command();
    // the sixteenth number would come round while the implant still remembers it, so the
    // fifteenth failure in a row drops the link and re-locks
    if (++failed_in_row_ >= 15) {
      failed_in_row_ = 0;
      if (state_ == State::kLocked) lose(from, to);
      else if (state_ == State::kRelocking) set_state(State::kLost, from);
    }
  }
}

// Watchdog

void WatchdogModel::reset() {
  pending_ = false;
  enable_ = false;
  period_ = 1;
  count_ = 0;
  first_seen_ = false;
  stopped_ = false;
}

// A kick or an enable in the cycle of an expiring tick restarts the count, and the expiry is
// not counted. The model takes a write after the tick of its cycle, so it cancels the expiry.
void WatchdogModel::restart(uint64_t edge) {
  if (pending_ && pending_cycle_ == edge) pending_ = false;
  count_ = 0;
}

void WatchdogModel::ctrl(bool enable, uint64_t edge) {
  if (enable && !enable_) {
    restart(edge);
    first_seen_ = false;
  }
  if (!enable) {
    pending_ = pending_ && pending_cycle_ != edge;
    first_seen_ = false;
    stopped_ = false;
  }
  enable_ = enable;
}

void WatchdogModel::kick(uint64_t edge) {
  restart(edge);
  first_seen_ = false;
  stopped_ = false;
}

void WatchdogModel::slot_tick(uint64_t cycle) {
  if (!enable_ || stopped_) return;
  if (++count_ < period_) return;
  count_ = 0;
  pending_ = true;
  pending_cycle_ = cycle;
}

void WatchdogModel::settle(uint64_t cycle) {
  if (!pending_ || cycle <= pending_cycle_) return;
  pending_ = false;
  ++expiries;
  PredictedRecord record;
  record.earliest = pending_cycle_ - 1;
  record.latest = pending_cycle_ + (first_seen_ ? kFaultTakeCycles : kTakeCycles);
  if (!first_seen_) {
    first_seen_ = true;
    record.code = kLogWatchdogFirst;
    if (on_irq) on_irq(kIrqBitWdog, record.earliest, record.latest);
  } else {
    stopped_ = true;
    record.code = kLogFaultWatchdog;
    if (on_irq) on_irq(kIrqBitFault, record.earliest, record.latest);
    if (on_fault) on_fault(4, record.earliest, record.latest);
  }
  if (on_record) on_record(record);
}

// Interrupt

void IrqModel::reset() {
  bits_ = {};
  enable_ = 0;
  enable_settle_ = 0;
  binaural_open = false;
  // the log level is not predicted; the lost link that a reset starts with is not a new fault
  bits_[kIrqBitEvent].known = false;
}

void IrqModel::cause(int bit, uint64_t from, uint64_t to) {
  Bit& b = bits_[bit];
  // a cause that is still to come, such as a check verdict behind a busy commit, is kept, so a
  // clear before it cannot leave the bit known clear
  const bool later_pending = b.set && b.cause_from > from;
  b.set = true;
  b.known = true;
  if (!later_pending) b.cause_from = from;
  b.cause_to = std::max(b.cause_to, to);
  b.settle = std::max(b.settle, to + 2);
}

void IrqModel::write_status(uint64_t edge, uint32_t data) {
  for (int bit = kIrqBitFault; bit < kIrqBitCount; ++bit) {
    if (!((data >> bit) & 1)) continue;
    Bit& b = bits_[bit];
    if (b.set && b.cause_from > edge + 1) continue;
    if (b.set && b.cause_to + 1 >= edge) {
      b.known = false;
      continue;
    }
    b.set = false;
    b.known = !((open_after_clear >> bit) & 1);
    b.settle = std::max(b.settle, edge + 3);
  }
}

void IrqModel::write_enable(uint64_t edge, uint32_t data) {
  enable_ = data & ((1u << kIrqEnableBits) - 1);
  enable_settle_ = edge + 3;
}

void IrqModel::status(uint64_t cycle, RegisterPrediction& prediction) const {
  if (event_state >= 0) prediction.exact(1u << kIrqBitEvent, static_cast<uint32_t>(event_state));
  for (int bit = kIrqBitFault; bit < kIrqBitCount; ++bit) {
    const Bit& b = bits_[bit];
    if (b.known && cycle >= b.settle) prediction.exact(1u << bit, b.set ? 1 : 0);
  }
}

void IrqModel::enable(uint64_t cycle, RegisterPrediction& prediction) const {
  (void)cycle;
  prediction.exact(0xFFFFFFFF, enable_);
}

std::string IrqModel::check(uint64_t cycle, int irq) {
  if (cycle < enable_settle_) {
    ++cycles_open;
    return "";
  }
  bool one = false;
  bool all_zero = true;
  int one_bit = -1;
  for (int bit = 0; bit < kIrqBitCount; ++bit) {
    if (!((enable_ >> bit) & 1)) continue;
    const Bit& b = bits_[bit];
    if (bit == kIrqBitEvent) {
      if (event_state < 0) {
        all_zero = false;
      } else if (event_state == 1) {
        one = true;
        all_zero = false;
        one_bit = bit;
      }
      continue;
    }
    if (!b.known || cycle < b.settle) {
      all_zero = false;
    } else if (b.set) {
      one = true;
      all_zero = false;
      one_bit = bit;
    }
  }
  if (binaural_open && ((enable_ >> kIrqBitCount) & 0xFu)) all_zero = false;
  if (acoustic_open && (enable_ & kIrqAcousticBits)) all_zero = false;
  if (!one && !all_zero) {
    ++cycles_open;
    return "";
  }
  ++cycles_checked;
  if (one && !irq) return "irq_o low while IRQ_STATUS bit " + std::to_string(one_bit) + " is pending and enabled";
  if (all_zero && irq) return "irq_o high while no enabled IRQ_STATUS bit is pending";
  return "";
}

}  // namespace blw
