// Slot grid of one block of a binaural pair, with the follower's held and skipped phases
#include "blw_bin_timebase.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace blw {

namespace {

constexpr int kLastPhase = kBinSlotCycles - 1;
constexpr int kShortenPhase = 120;
constexpr int kHoldPhases[kBinPullInMax] = {100, 140, 180};

}  // namespace

void BinTimebaseModel::reset(uint64_t first_cycle) {
  const bool keep_debug = debug;
  *this = BinTimebaseModel();
  debug = keep_debug;
  history_.assign(kHistory, Snapshot());
  running_ = true;
  first_cycle_ = first_cycle;
}

void BinTimebaseModel::write_ctrl(uint64_t cycle, uint32_t value) {
  const bool was = ctrl_ & kBinCtrlEnable;
  const bool now = value & kBinCtrlEnable;
  ctrl_ = value & 0xF03u;
  if (now && !was) {
    enabled_from_ = cycle;
    link_.role = (value & kBinCtrlFollower) ? kBinFollower : kBinLeader;
    link_.down_slots = static_cast<int>((value >> 8) & 0xF);
    link_.enable();
    assembler_.clear();
    count_valid_ = false;
    learned_in_lock_ = false;
    far_state_ = 0;
    estimate_valid_ = false;
    leader_heard_ = false;
    step_wait_ = false;
    pending_.clear();
  } else if (!now && was) {
    enabled_from_ = UINT64_MAX;
    link_.disable();
    assembler_.clear();
    count_valid_ = false;
    learned_in_lock_ = false;
    estimate_valid_ = false;
    leader_heard_ = false;
    pending_.clear();
  }
}

void BinTimebaseModel::write_timing(uint32_t value) { timing_ = value & 0x0FFF0FFFu; }

// the cycle, from the start of the aligned slot, at which the sync of a frame from an aligned
// leader is decided, and that time reduced into one slot
int BinTimebaseModel::expected_delay() const {
  const int delay = static_cast<int>(timing_ & 0xFFF);
  const int offset = static_cast<int>(static_cast<int32_t>(timing_ << 4) >> 20);
  return kBinFirstChipPhase + kBinSyncDecision + delay - offset;
}

int BinTimebaseModel::expected_phase() const {
  return ((expected_delay() % kBinSlotCycles) + kBinSlotCycles) % kBinSlotCycles;
}

void BinTimebaseModel::far_frame(uint64_t start_cycle, uint64_t strobe_cycle, bool good, const BinFields& fields) {
  if (!running_ || enabled_from_ == UINT64_MAX || start_cycle < enabled_from_) return;
  const uint64_t decided = start_cycle + kBinSyncDecision;
  const Snapshot& seen = history_[decided % kHistory];
  // The move count is noted through a register, so the decision keeps the count of the cycle
  // before it. A sync decided in a held cycle thus still counts that cycle's hold as to come.
  const Snapshot& before = history_[(decided - 1) % kHistory];
  if (seen.cycle != decided || before.cycle != decided - 1) {
    ++frames_unmeasured;
    return;
  }
  Pending frame;
  frame.strobe_cycle = strobe_cycle;
  frame.take_cycle = strobe_cycle + kBinTakeCycles;
  frame.good = good;
  frame.fields = fields;
  frame.raw_error = bin_wrap_error(static_cast<long>(expected_phase()) - seen.phase);
  // our slot whose start lies nearest the leader's slot start plus OFFSET, before any later move;
  // a decision more than a slot after that start falls into a later slot of ours
  const long whole = (frame.raw_error - expected_phase() + seen.phase) / kBinSlotCycles;
  const long later = (expected_delay() - expected_phase()) / kBinSlotCycles;
  frame.aligned_slot = seen.slot + whole - later;
  frame.moves_at_decision = before.moves;
  frame.during_step = seen.step;
  frame.steps_at_decision = seen.steps_taken;
  pending_.push_back(frame);
}

bool BinTimebaseModel::good_strobe_in(uint64_t cycle) const {
  for (const Pending& frame : pending_)
    if (frame.good && frame.strobe_cycle == cycle) return true;
  return false;
}

// The down count and the slot of a frame follow its strobe, not the later take, so a tick
// between the two is counted after the strobe as the receiver counts it.
void BinTimebaseModel::pass_strobes(uint64_t cycle) {
  for (Pending& frame : pending_) {
    if (frame.strobe_seen || frame.strobe_cycle > cycle) continue;
    frame.strobe_seen = true;
    frame.strobe_slot = slot_;
    if (frame.good) link_.strobe_good();
  }
}

void BinTimebaseModel::take(const Pending& frame) {
  if (!frame.good) {
    link_.bad();
    assembler_.bad();
    return;
  }
  ++frames_measured;
  // a receiver takes state 3 (locked with linking on) as locked in every rule
  Pending taken = frame;
  taken.fields.state = std::min(taken.fields.state, static_cast<int>(kBinLocked));
  take_good(taken);
}

void BinTimebaseModel::take_good(const Pending& frame) {
  const bool from_leader = frame.fields.role == kBinLeader;
  if (from_leader) {
    estimate_valid_ = true;
    estimate_ = frame.raw_error;
    moves_at_decision_ = frame.moves_at_decision;
    if (!frame.during_step && frame.steps_at_decision == steps_taken_) step_wait_ = false;
  }
  leader_heard_ = from_leader;
  far_state_ = frame.fields.state;
  uint32_t far_count = 0;
  const bool whole_count = assembler_.good(frame.fields, frame.strobe_seen ? frame.strobe_slot : slot_, far_count);
  const bool follower = ctrl_ & kBinCtrlFollower;
  // A step moved after the decision shifts our numbering by one slot per wrap of the correction.
  const long unwrapped = frame.raw_error + (moves_ - frame.moves_at_decision);
  const long wraps = (unwrapped + kBinSlotCycles / 2 >= 0) ? (unwrapped + kBinSlotCycles / 2) / kBinSlotCycles
                                                          : -((kBinSlotCycles / 2 - 1 - unwrapped) / kBinSlotCycles);
  const long aligned = frame.aligned_slot - wraps;

  // A locked follower falls back to up when the leader's count no longer fits the learned
  // offset: count_low in every frame, and the whole count where the frame completes one.
  // The checks wait until the present lock has learned its offset.
  const bool was_locked = link_.status.state == kBinLocked;
  link_.good(frame.fields, phase_error(), !frame.strobe_seen);
  if (follower && was_locked && count_valid_ && learned_in_lock_ && from_leader &&
      link_.status.state == kBinLocked) {
    const uint32_t ours = slot_count(aligned);
    const bool low_differs = (ours ^ static_cast<uint32_t>(frame.fields.count_low)) & 0xFu;
    if (low_differs || (whole_count && far_count != ours)) {
      link_.count_mismatch();
      ++count_falls;
    }
  }
  if (link_.status.state != kBinLocked) learned_in_lock_ = false;
  if (link_.status.state == kBinLocked) {
    if (!follower) count_valid_ = true;
    else if (!learned_in_lock_ && whole_count && from_leader) {
      const uint32_t learned = far_count - static_cast<uint32_t>(aligned + 1);
      // a new lock that moves the shared count by more than one slot logs the change
      const int32_t change = static_cast<int32_t>(learned - offset_);
      if (count_valid_ && std::abs(change) > 1)
        link_.events.push_back({now_, kEvBinCountJump, static_cast<uint32_t>(change) & 0xFFFFFFu});
      offset_ = learned;
      count_valid_ = true;
      learned_in_lock_ = true;
    }
  }
  if (debug)
    std::printf("GRID DEBUG: cycle %llu slot %ld phase %d, good frame taken, raw error %d, moves since %ld, "
                "PHASE_ERROR %d, state %d\n",
                static_cast<unsigned long long>(now_), slot_, phase_, frame.raw_error, moves_ - frame.moves_at_decision,
                phase_error(), link_.status.state);
}

void BinTimebaseModel::request(int silent) {
  move_ = Move::kNone;
  extra_ = 0;
  extra_done_ = 0;
  shorten_ = false;
  const bool follower = (ctrl_ & kBinCtrlEnable) && (ctrl_ & kBinCtrlFollower);
  if (!follower || link_.status.state == kBinDown || !leader_heard_ || !estimate_valid_) return;
  const int error = phase_error();
  const bool outside = std::abs(error) > kBinLockWindow;
  const bool stimulating = !silent;
  const int gap = bin_step_cycles(error);
  if (!stimulating && outside && !step_wait_) {
    move_ = Move::kStep;
    extra_ = gap;
    ++steps;
    ++steps_taken_;
    step_wait_ = true;
  } else if (stimulating && outside) {
    move_ = Move::kPullIn;
    extra_ = std::min(kBinPullInMax, gap);
  } else if (link_.status.state == kBinLocked && error != 0) {
    move_ = Move::kTrack;
    if (error < 0) {
      extra_ = 1;
      ++track_longer;
    } else {
      shorten_ = true;
      ++track_shorter;
    }
  }
}

bool BinTimebaseModel::settled(uint64_t cycle) const {
  constexpr uint64_t kMargin = 8;
  if (last_take_ + kMargin >= cycle || last_tick_ + kMargin >= cycle || last_move_ + kMargin >= cycle) return false;
  if (!pending_.empty() && pending_.front().take_cycle <= cycle + kMargin) return false;
  return phase_ + static_cast<int>(kMargin) < kBinSlotCycles;
}

int BinTimebaseModel::clock(uint64_t cycle, int silent) {
  if (!running_ || cycle < first_cycle_) return 1;

  // worth of this cycle, from the move that led into it
  int worth = 1;
  if (held_cycles_ > 0) worth = 0;
  if (phase_ == kShortenPhase + 1 && shorten_ && extra_done_ == 1) worth = 2;

  // what a sync decided in this cycle notes, and the frames whose strobe has been taken
  Snapshot& now = history_[cycle % kHistory];
  now.cycle = cycle;
  now.phase = phase_;
  now.moves = moves_;
  now.step = move_ == Move::kStep;
  now.steps_taken = steps_taken_;
  now.slot = slot_;
  now_ = cycle;
  link_.now = cycle;
  while (!pending_.empty() && pending_.front().take_cycle <= cycle) {
    last_take_ = cycle;
    state_before_take_ = link_.status.state;
    count_valid_before_take_ = count_valid_;
    offset_before_take_ = offset_;
    count_was_leaders_ = count_is_leaders();
    take(pending_.front());
    pending_.pop_front();
  }

  // slot tick: one request for the slot it starts, then the down count
  if (phase_ == 0 && held_cycles_ == 0) {
    last_tick_ = cycle;
    request(silent);
    // a good strobe in this cycle comes after the tick, which is then none of its ticks
    if (good_strobe_in(cycle)) link_.strobe_good();
    else link_.slot_tick();
  }
  pass_strobes(cycle);

  // the phase of the next cycle
  held_cycles_ = 0;
  if (phase_ == kLastPhase) {
    // a step ends its hold in the first cycle in which the block stimulates
    if (move_ == Move::kStep && extra_done_ < extra_ && silent) {
      ++extra_done_;
      ++moves_;
      ++step_cycles;
      last_move_ = cycle;
      held_cycles_ = 1;
      return worth;
    }
    phase_ = 0;
    ++slot_;
    return worth;
  }
  if (move_ == Move::kPullIn || (move_ == Move::kTrack && !shorten_)) {
    for (int k = 0; k < kBinPullInMax; ++k) {
      if (phase_ != kHoldPhases[k] || extra_done_ != k || k >= extra_) continue;
      ++extra_done_;
      ++moves_;
      last_move_ = cycle;
      if (move_ == Move::kPullIn) ++pull_in_cycles;
      held_cycles_ = 1;
      return worth;
    }
  }
  if (shorten_ && phase_ == kShortenPhase - 1 && extra_done_ == 0) {
    extra_done_ = 1;
    --moves_;
    last_move_ = cycle;
    phase_ = kShortenPhase + 1;
    return worth;
  }
  ++phase_;
  return worth;
}

}  // namespace blw
