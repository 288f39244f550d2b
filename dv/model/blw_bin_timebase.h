// Slot grid of one block of a binaural pair, with the follower's held and skipped phases
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "blw_bin_model.h"

namespace blw {

// The receiver decides the sync 316 cycles after the first chip reaches bin_rx_i, and a
// frame from an aligned leader starts its first chip at phase 9.
constexpr int kBinSyncDecision = 316;
constexpr int kBinFirstChipPhase = 9;
// the corrected grid error and the state follow a good strobe after four registered steps
constexpr int kBinTakeCycles = 4;

// Predicts, cycle by cycle, the slot phase of a block from its binaural settings, the frames it
// receives and whether it stimulates. A follower asks at every slot tick for one adjustment, chosen by the
// rule of the specification from its own grid error estimate, and the model makes the same moves.
// Each cycle of the block is worth 0 (a held phase), 1 or 2 (a skipped phase) cycles of an
// unadjusted grid, which is the time the rest of the reference model runs on.
class BinTimebaseModel {
 public:
  void reset(uint64_t first_cycle);
  // BIN_CTRL and BIN_TIMING as a write that the block accepted leaves them
  void write_ctrl(uint64_t cycle, uint32_t value);
  void write_timing(uint32_t value);
  // a frame the block will decide on bin_rx_i: its first chip and its strobe, both in our cycles
  void far_frame(uint64_t start_cycle, uint64_t strobe_cycle, bool good, const BinFields& fields);
  // One cycle of the block; returns its worth in grid cycles. silent is 1 while the block does not
  // stimulate, which is mute_o high with rcv_en_o low, because a playing receiver counts as stimulating.
  int clock(uint64_t cycle, int silent);

  int phase() const { return phase_; }
  long slot() const { return slot_; }
  int phase_error() const { return estimate_valid_ ? bin_wrap_error(estimate_ + moves_ - moves_at_decision_) : 0; }
  const BinLinkModel& link() const { return link_; }
  // BinState and BinCountJump as the log should show them, with the cycle of the frame take
  const std::vector<BinEvent>& events() const { return link_.events; }
  bool estimate_valid() const { return estimate_valid_; }
  // the count a frame starting in this slot carries: the shared count once it is valid, TIMESTAMP before
  bool count_valid() const { return count_valid_; }
  uint32_t slot_count(long slot) const {
    const uint32_t timestamp = static_cast<uint32_t>(slot + 1);
    return count_valid_ && (ctrl_ & kBinCtrlFollower) ? timestamp + offset_ : timestamp;
  }
  // the same as they stood before the last frame take, for a frame that starts right after it
  int state_before_take() const { return state_before_take_; }
  uint32_t slot_count_before_take(long slot) const {
    const uint32_t timestamp = static_cast<uint32_t>(slot + 1);
    return count_valid_before_take_ && (ctrl_ & kBinCtrlFollower) ? timestamp + offset_before_take_ : timestamp;
  }
  bool count_was_leaders() const { return count_was_leaders_; }
  // the shared count is the leader's: on a leader while locked, on a follower once it learned
  // its offset since it last locked
  bool count_is_leaders() const {
    if (link_.status.state != kBinLocked) return false;
    return (ctrl_ & kBinCtrlFollower) ? learned_in_lock_ : true;
  }
  // state field of the last good far frame
  int far_state() const { return far_state_; }
  long count_falls = 0;
  // no frame is being taken and no slot tick is near, so STATE and PHASE_ERROR are steady
  bool settled(uint64_t cycle) const;
  // the last cycle in which a far frame was taken
  uint64_t last_take() const { return last_take_; }

  long steps = 0;
  long step_cycles = 0;
  long pull_in_cycles = 0;
  long track_longer = 0;
  long track_shorter = 0;
  long steps_refused = 0;
  long frames_measured = 0;
  bool debug = false;
  // frames whose sync decision was older than the kept history, and so not measured
  long frames_unmeasured = 0;

 private:
  enum class Move { kNone, kStep, kPullIn, kTrack };
  struct Pending {
    uint64_t strobe_cycle = 0;
    uint64_t take_cycle = 0;
    // the strobe has passed: it restarted the down count and fell in strobe_slot
    bool strobe_seen = false;
    long strobe_slot = 0;
    bool good = false;
    BinFields fields;
    int raw_error = 0;
    long moves_at_decision = 0;
    bool during_step = false;
    long steps_at_decision = 0;
    long aligned_slot = 0;
  };
  // what a sync decision in one cycle would note, kept for the frame's strobe about a slot later
  struct Snapshot {
    uint64_t cycle = UINT64_MAX;
    int phase = 0;
    long moves = 0;
    bool step = false;
    long steps_taken = 0;
    long slot = 0;
  };
  static constexpr size_t kHistory = 8192;
  void request(int silent);
  bool good_strobe_in(uint64_t cycle) const;
  void pass_strobes(uint64_t cycle);
  void take(const Pending& frame);
  void take_good(const Pending& frame);
  int expected_delay() const;
  int expected_phase() const;

  bool running_ = false;
  uint64_t now_ = 0;
  uint64_t last_take_ = 0;
  uint64_t last_move_ = 0;
  int state_before_take_ = 0;
  bool count_valid_before_take_ = false;
  uint32_t offset_before_take_ = 0;
  bool count_was_leaders_ = false;
  uint64_t last_tick_ = 0;
  uint64_t first_cycle_ = 0;
  int phase_ = 0;
  long slot_ = 0;
  bool holding_ = false;
  uint32_t ctrl_ = 0;
  uint32_t timing_ = 0;
  uint64_t enabled_from_ = UINT64_MAX;
  BinLinkModel link_;
  std::vector<Snapshot> history_;
  std::deque<Pending> pending_;

  // adjustment of the current slot
  Move move_ = Move::kNone;
  int extra_ = 0;
  int extra_done_ = 0;
  bool shorten_ = false;
  int held_cycles_ = 0;

  // grid error estimate of the last good frame from a leader
  bool estimate_valid_ = false;
  bool leader_heard_ = false;
  int estimate_ = 0;
  long moves_ = 0;
  long moves_at_decision_ = 0;
  long steps_taken_ = 0;
  bool step_wait_ = false;

  // shared count
  BinCountAssembler assembler_;
  bool count_valid_ = false;
  bool learned_in_lock_ = false;
  uint32_t offset_ = 0;
  int far_state_ = 0;
};

}  // namespace blw
