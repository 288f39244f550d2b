// Top-level tests of host commands around a link loss and a late ack
#include "tests_link.h"

#include <cstdio>
#include <string>
#include <vector>

#include "tests_common.h"

namespace blw {

namespace {

constexpr uint32_t kCmdLevelMask = 0x7;
constexpr uint32_t kCmdWaiting = 1u << 4;
constexpr uint32_t kCmdLastDone = 1u << 5;
constexpr uint32_t kCmdLastFailed = 1u << 6;
constexpr uint32_t kIrqAll = 0x1FFF;

constexpr int kEvLinkLost = 0x30;
constexpr int kEvLinkLocked = 0x31;
constexpr int kEvCmdDone = 0x32;
constexpr int kEvCmdFailed = 0x33;

constexpr uint32_t kStateLost = 0;
constexpr uint32_t kStateLocked = 2;

constexpr uint64_t kBackChipCycles = 160;
constexpr uint64_t kBackFrameChips = 96;
constexpr uint64_t kBackFrameCycles = kBackChipCycles * kBackFrameChips;
constexpr uint64_t kFirstChipPhase = kFrameStartPhase + 1;

constexpr uint32_t kMeasSetupWord = (static_cast<uint32_t>(kCmdMeasSetup) << 24) | 0xA5;

struct BackFrame {
  uint64_t start = 0;
  uint32_t head = 0;
};

struct SlotGrid {
  uint64_t tick0 = 0;
  long slot0 = 0;
  long slot_of(uint64_t cycle) const { return slot0 + static_cast<long>((cycle - tick0) / kSlotCycles); }
  uint64_t tick(long slot) const { return tick0 + static_cast<uint64_t>(slot - slot0) * kSlotCycles; }
  uint64_t phase(uint64_t cycle) const { return (cycle - tick0) % kSlotCycles; }
};

SlotGrid grid_of(const Harness& h) {
  const FwdFrame& frame = h.frames.back();
  return {frame.start_cycle - kFirstChipPhase, frame.slot};
}

// The strobe comes 113 cycles after the last chip starts, plus the wait from two cycles later to
// the next sample enable (slot phase a multiple of 10)
uint64_t valid_strobe(const SlotGrid& grid, uint64_t start) {
  const uint64_t last_chip = start + (kBackFrameChips - 1) * kBackChipCycles;
  const uint64_t wait = (10 - (last_chip + 2 - grid.tick0) % 10) % 10;
  return last_chip + 113 + wait;
}

// slot of the only IDLE frame among the last F, or -1
long idle_slot(const Harness& h, int frame_slots) {
  if (h.frames.size() < static_cast<size_t>(frame_slots)) return -1;
  long idle = -1;
  int count = 0;
  for (size_t i = h.frames.size() - static_cast<size_t>(frame_slots); i < h.frames.size(); ++i)
    if (h.frames[i].kind() == kFrameIdle) {
      idle = h.frames[i].slot;
      ++count;
    }
  return count == 1 ? idle : -1;
}

std::vector<FwdFrame> command_frames(const Harness& h, uint64_t from, int opcode, int arg = -1) {
  std::vector<FwdFrame> found;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= from && frame.kind() == kFrameCmd && frame.cmd_opcode() == opcode &&
        (arg < 0 || frame.cmd_arg() == arg))
      found.push_back(frame);
  return found;
}

const FwdFrame* frame_in_slot(const Harness& h, long slot) {
  for (auto it = h.frames.rbegin(); it != h.frames.rend(); ++it)
    if (it->slot == slot) return &*it;
  return nullptr;
}

long executions(const Harness& h, size_t from, int opcode) {
  long count = 0;
  for (size_t i = from; i < h.implant.executed.size(); ++i) count += h.implant.executed[i].second == opcode;
  return count;
}

long count_record(const std::vector<LogEntry>& log, int code, long arg = -1) {
  long count = 0;
  for (auto& entry : log) count += entry.code == code && (arg < 0 || entry.arg == static_cast<uint32_t>(arg));
  return count;
}

// index of the first record of a code, or the log size
size_t first_record(const std::vector<LogEntry>& log, int code) {
  for (size_t i = 0; i < log.size(); ++i)
    if (log[i].code == code) return i;
  return log.size();
}

bool bring_up(Harness& h, const MapDesc& map) {
  h.boot();
  if (!h.commit(map)) return false;
  h.start_run();
  const bool stim = h.wait_for_stim(40 * kMs);
  h.expect(stim, "stimulation starts within 40 ms of RUN");
  return stim;
}

}  // namespace

// MEAS_SETUP waits for the idle slot s whose tick ends the locked state, by the silence timeout or
// by a status frame in which the implant says it is not locked
int test_cmd_at_link_loss(Harness& h) {
  const bool unlocked = h.arg("cause", "silence") == "unlocked";
  const bool whole_coil = h.arg("coil", "back") == "whole";
  const int strobe_phase = std::stoi(h.arg("strobe_phase", "1"));
  std::vector<BackFrame> back;
  auto previous = h.implant.on_back_frame;
  h.implant.on_back_frame = [&back, previous](uint32_t head, bool corrupted, uint64_t start) {
    if (previous) previous(head, corrupted, start);
    back.push_back({start, head});
  };

  MapDesc map = make_map(cis_spec(6, 7));
  map.bt_timeout = 14;
  map.cmd_timeout = 40;
  map.cmd_retries = std::stoi(h.arg("retries", "2"));
  // Reports are switched off so that the status frame with the locked bit 0 follows the
  // last heard forward frame by exactly one back frame.
  if (unlocked) h.implant.options.impedance_reports = false;
  if (!bring_up(h, map)) return 1;
  h.run_slots(30);
  h.write(kRegFaultClear, 1u << kFaultLinkLoss);
  h.write(kRegIrqStatus, kIrqAll);
  drain_log(h);

  const SlotGrid grid = grid_of(h);
  const long idle = idle_slot(h, map.frame_slots);
  if (idle < 0) h.abort_test("no single idle slot in the last frame");
  auto is_idle = [&](long slot) { return ((slot - idle) % map.frame_slots + map.frame_slots) % map.frame_slots == 0; };
  auto next_back = [&] {
    const size_t seen = back.size();
    if (!h.run_until([&] { return back.size() > seen; }, 2 * kBackFrameCycles)) h.abort_test("no back frame");
  };

  // Move the back frames so that each strobe falls at the chosen slot phase. It has to be
  // 1 mod 10, because the sample enable sits on multiples of 10.
  if (unlocked) {
    const uint64_t start_phase =
        ((static_cast<int64_t>(strobe_phase) - 113 - static_cast<int64_t>(kBackFrameCycles - kBackChipCycles)) % kSlotCycles +
         kSlotCycles) % kSlotCycles;
    if (start_phase % 10 != 8) h.abort_test("strobe phase " + std::to_string(strobe_phase) + " cannot be reached");
    next_back();
    h.implant.options.telemetry_loss = true;
    run_to(h, grid.tick(grid.slot_of(h.cycle) + 1) + start_phase);
    h.implant.options.telemetry_loss = false;
    next_back();
    if (grid.phase(back.back().start) != start_phase) h.abort_test("back frame not moved");
  }

  // pick the back frame that places the loss at the tick of an idle slot s
  long s = 0;
  uint64_t strobe = 0;
  for (int tries = 0; tries < 20 && s == 0; ++tries) {
    next_back();
    if (unlocked) {
      strobe = valid_strobe(grid, back.back().start + kBackFrameCycles);
      const long nearest = grid.slot_of(strobe + kSlotCycles / 2);
      if (is_idle(nearest)) s = nearest;
    } else {
      strobe = valid_strobe(grid, back[back.size() - 2].start);
      if (is_idle(grid.slot_of(strobe) + map.bt_timeout)) s = grid.slot_of(strobe) + map.bt_timeout;
    }
  }
  if (s == 0) h.abort_test("no back frame places the loss on an idle slot");
  if (unlocked) h.implant.options.forward_error_rate = 1.0;
  else if (whole_coil) h.implant.options.coil_off = true;
  else h.implant.options.telemetry_loss = true;
  const uint64_t tick = grid.tick(s);
  std::printf("cmd_at_link_loss: %s, strobe at phase %llu, loss expected at the tick of slot %ld (position %d of %d)\n",
              unlocked ? "status frame with the locked bit 0" : whole_coil ? "coil off" : "back link silent",
              static_cast<unsigned long long>(grid.phase(strobe)), s, map.frame_slots - 1, map.frame_slots);

  // push four slots before s, while every slot up to s carries a pulse
  const size_t executed_from = h.implant.executed.size();
  const long duplicates = h.implant.duplicates;
  int seq_at_s = -1;
  for (auto& frame : h.frames)
    if (frame.kind() == kFrameCmd) seq_at_s = (frame.cmd_seq() + 1) & 0xF;
  run_to(h, grid.tick(s - 4) + 1000);
  const uint64_t push = h.cycle;
  h.write(kRegCmdPush, kMeasSetupWord);
  run_to(h, grid.tick(s - 1) + 1000);
  const uint32_t waiting = h.read(kRegCmdStatus);
  const uint32_t link_before = h.read(kRegLinkStatus) & 3;
  run_to(h, tick + 400);
  const uint32_t link_after = h.read(kRegLinkStatus) & 3;
  std::printf("cmd_at_link_loss: CMD_STATUS 0x%X in slot s - 1, LINK_STATUS.STATE %u before and %u after the tick of s\n",
              waiting, link_before, link_after);
  h.expect((waiting & kCmdWaiting) && (waiting & kCmdLevelMask) == 1, "MEAS_SETUP waits behind the pulses (CMD_STATUS.WAITING)");
  h.expect(link_before == kStateLocked, "locked in slot s - 1");
  h.expect(link_after == kStateLost, "lost just after the tick of slot s");

  // the coil comes back ten slots later
  run_to(h, grid.tick(s + 10));
  h.implant.options.telemetry_loss = false;
  h.implant.options.coil_off = false;
  h.implant.options.forward_error_rate = 0.0;
  const bool ended = h.run_until(
      [&] {
        const uint32_t status = h.read(kRegCmdStatus);
        return (status & kCmdLevelMask) == 0 && (status & (kCmdLastDone | kCmdLastFailed));
      },
      200L * kSlotCycles);
  h.expect(ended, "MEAS_SETUP ends within 200 slots of the coil coming back");
  h.run_slots(map.cmd_timeout + 4L);
  const uint32_t status = h.read(kRegCmdStatus);
  const std::vector<LogEntry> log = drain_log(h);

  const FwdFrame* in_s = frame_in_slot(h, s);
  const std::vector<FwdFrame> sent = command_frames(h, push, kCmdMeasSetup, 0xA5);
  const std::vector<FwdFrame> relocks = command_frames(h, tick, kCmdRelock);
  const long runs = executions(h, executed_from, kCmdMeasSetup);
  std::printf("cmd_at_link_loss: slot s carries kind %d, MEAS_SETUP sent %zu times", in_s ? in_s->kind() : -1, sent.size());
  for (auto& frame : sent) std::printf(" (slot %ld, seq %d)", frame.slot, frame.cmd_seq());
  std::printf(", %zu RELOCK after the loss, executed %ld times, CMD_STATUS 0x%X\n", relocks.size(), runs, status);
  std::printf("cmd_at_link_loss: log");
  for (auto& entry : log) std::printf(" 0x%02X:%03X", entry.code, entry.arg);
  std::printf("\n");

  h.expect(h.implant.duplicates == duplicates, "the implant sees no repeated number");
  h.expect(count_record(log, kEvLinkLost) == 1 && first_record(log, kEvLinkLost) == 0, "one LinkLost, logged first");
  if (unlocked && strobe_phase < kSlotCycles / 2) {
    // the loss comes one cycle after the tick, so the command is on the link and fails with it
    const uint32_t arg = static_cast<uint32_t>(seq_at_s << 4 | kCmdMeasSetup);
    h.expect(in_s && in_s->kind() == kFrameCmd && in_s->cmd_opcode() == kCmdMeasSetup && in_s->cmd_seq() == seq_at_s,
             "MEAS_SETUP goes out in slot s with the next number, the tick being still locked");
    h.expect(sent.size() == 1, "never sent again");
    h.expect(runs == 0, "the deaf implant does not execute it");
    h.expect((status & kCmdLastFailed) && !(status & kCmdLastDone) && ((status >> 8) & 0xF) == static_cast<uint32_t>(seq_at_s),
             "CMD_STATUS shows LAST_FAILED with its number");
    h.expect(count_record(log, kEvCmdFailed, arg) == 1 && first_record(log, kEvCmdFailed) == 1 &&
                 count_record(log, kEvCmdDone) == 0,
             "CmdFailed right after LinkLost, and no CmdDone");
    return 0;
  }

  // a loss before the tick sends RELOCK in s, which is the first idle slot
  h.expect(!in_s || in_s->kind() != kFrameCmd || in_s->cmd_opcode() == kCmdRelock, "no host command goes out in slot s");
  h.expect(sent.size() == 1, "MEAS_SETUP goes out once");
  h.expect(runs == 1, "the implant executes MEAS_SETUP exactly once");
  int expected_seq = -1;
  if (!sent.empty()) {
    for (auto& frame : relocks)
      if (frame.start_cycle < sent.front().start_cycle) expected_seq = (frame.cmd_seq() + 1) & 0xF;
    h.expect(!relocks.empty() && sent.front().start_cycle > relocks.front().start_cycle,
             "MEAS_SETUP goes out after the re-lock");
    h.expect(sent.front().cmd_seq() == expected_seq, "it takes the number after the last RELOCK");
  }
  const uint32_t arg = static_cast<uint32_t>(expected_seq << 4 | kCmdMeasSetup);
  h.expect((status & kCmdLastDone) && !(status & kCmdLastFailed) && ((status >> 8) & 0xF) == static_cast<uint32_t>(expected_seq & 0xF),
           "CMD_STATUS shows LAST_DONE with the new number");
  h.expect(count_record(log, kEvCmdFailed) == 0 && count_record(log, kEvCmdDone, arg) == 1 &&
               first_record(log, kEvLinkLocked) < first_record(log, kEvCmdDone),
           "CmdDone after LinkLocked, and no CmdFailed");
  return 0;
}

// The ack of STATUS_POLL arrives while its retry waits for an idle slot, with MEAS_SETUP queued behind it
int test_cmd_late_ack(Harness& h) {
  std::vector<BackFrame> back;
  auto previous = h.implant.on_back_frame;
  h.implant.on_back_frame = [&back, previous](uint32_t head, bool corrupted, uint64_t start) {
    if (previous) previous(head, corrupted, start);
    back.push_back({start, head});
  };
  MapDesc map = make_map(cis_spec(6, 6));
  map.cmd_timeout = 32;
  map.cmd_retries = 1;
  if (!bring_up(h, map)) return 1;
  h.run_slots(30);
  h.write(kRegIrqStatus, kIrqAll);
  drain_log(h);

  // the poll goes out while the host mutes
  h.write(kRegCtrl, kCtrlRun | kCtrlHostMute);
  h.run_slots(2);
  const size_t executed_from = h.implant.executed.size();
  const long duplicates = h.implant.duplicates;
  const long received = h.implant.commands_received;
  h.implant.options.hold_replies = true;
  const uint64_t push = h.cycle;
  h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x2C);
  h.expect(h.run_until([&] { return h.implant.commands_received > received; }, 20L * kSlotCycles),
           "STATUS_POLL goes out while muted");
  const std::vector<FwdFrame> first = command_frames(h, push, kCmdStatusPoll, 0x2C);
  if (first.empty()) h.abort_test("STATUS_POLL not seen");
  const long poll_slot = first.front().slot;
  const int poll_seq = first.front().cmd_seq();

  // MEAS_SETUP queued and stimulation back, so the retry will wait
  const size_t held_from = back.size();
  h.write(kRegCmdPush, kMeasSetupWord);
  h.write(kRegCtrl, kCtrlRun);
  h.run_until([&] { return back.size() >= held_from + 7; }, 8 * kBackFrameCycles);
  h.implant.options.hold_replies = false;
  const SlotGrid grid = grid_of(h);
  const uint64_t retry_due = grid.tick(poll_slot + map.cmd_timeout + 1);
  const bool acked = h.run_until([&] { return (h.read(kRegCmdStatus) & kCmdLastDone) != 0; }, 2 * kBackFrameCycles);
  const uint64_t ack = h.cycle;
  const uint32_t after_ack = h.read(kRegCmdStatus);
  const long pulses = stim_to(h, -1, retry_due, ack);
  const long slots_waited = static_cast<long>((ack - retry_due) / kSlotCycles);
  std::printf("cmd_late_ack: STATUS_POLL seq %d in slot %ld, retry due from slot %ld, ack seen %ld slots later with %ld "
              "pulses in them, CMD_STATUS 0x%X\n",
              poll_seq, poll_slot, poll_slot + map.cmd_timeout + 1, slots_waited, pulses, after_ack);
  h.expect(acked, "the late ack completes STATUS_POLL");
  h.expect(ack > retry_due && pulses >= slots_waited, "every slot from the retry's on carries a pulse until the ack");
  h.expect((after_ack & kCmdLevelMask) == 1 && (after_ack & kCmdWaiting) && ((after_ack >> 8) & 0xF) == static_cast<uint32_t>(poll_seq),
           "LAST_DONE for the poll, MEAS_SETUP waiting");

  // MEAS_SETUP goes out at the next mute with the next number
  h.write(kRegCtrl, kCtrlRun | kCtrlHostMute);
  h.run_until([&] { return (h.read(kRegCmdStatus) & kCmdLevelMask) == 0; }, 40L * kSlotCycles);
  h.run_slots(4);
  const uint32_t status = h.read(kRegCmdStatus);
  const std::vector<LogEntry> log = drain_log(h);
  const std::vector<FwdFrame> polls = command_frames(h, push, kCmdStatusPoll, 0x2C);
  const std::vector<FwdFrame> setups = command_frames(h, push, kCmdMeasSetup, 0xA5);
  const int next_seq = (poll_seq + 1) & 0xF;
  std::printf("cmd_late_ack: %zu STATUS_POLL and %zu MEAS_SETUP frames, MEAS_SETUP seq %d, CMD_STATUS 0x%X\n", polls.size(),
              setups.size(), setups.empty() ? -1 : setups.front().cmd_seq(), status);
  h.expect(polls.size() == 1, "no retry frame of STATUS_POLL");
  h.expect(setups.size() == 1 && setups.front().cmd_seq() == next_seq, "MEAS_SETUP goes out once with the next number");
  h.expect(executions(h, executed_from, kCmdStatusPoll) == 1 && executions(h, executed_from, kCmdMeasSetup) == 1 &&
               h.implant.duplicates == duplicates,
           "the implant executes each command once");
  h.expect((status & kCmdLastDone) && ((status >> 8) & 0xF) == static_cast<uint32_t>(next_seq), "LAST_DONE for MEAS_SETUP");
  h.expect(count_record(log, kEvCmdDone, poll_seq << 4 | kCmdStatusPoll) == 1 &&
               count_record(log, kEvCmdDone, next_seq << 4 | kCmdMeasSetup) == 1 && count_record(log, kEvCmdFailed) == 0,
           "CmdDone for each, no CmdFailed");
  h.write(kRegCtrl, kCtrlRun);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes");
  return 0;
}

namespace {

constexpr uint32_t kIrqFault = 1u << 1;
constexpr uint32_t kIrqLinkChange = 1u << 5;
constexpr uint32_t kLinkLossBit = 1u << kFaultLinkLoss;
constexpr uint64_t kSoftResetCycles = 16;

// TIMESTAMP in any cycle, from one read whose first access cycle is known
struct SlotClock {
  SlotGrid grid;
  uint64_t read_cycle = 0;
  uint32_t read_value = 0;
  uint32_t at(uint64_t cycle) const {
    return read_value + static_cast<uint32_t>(grid.slot_of(cycle - 1) - grid.slot_of(read_cycle - 1));
  }
  long slot_at_or_after(uint64_t cycle) const { return grid.slot_of(cycle) + (grid.phase(cycle) ? 1 : 0); }
};

SlotClock calibrate(Harness& h, const SlotGrid& grid) {
  SlotClock clock;
  clock.grid = grid;
  clock.read_cycle = h.cycle + 1;
  clock.read_value = h.apb(false, kRegTimestamp, 0, 0xF, 0).data;
  return clock;
}

std::vector<int> offset_list(const std::string& text) {
  std::vector<int> offsets;
  size_t from = 0;
  while (from < text.size()) {
    const size_t comma = text.find(',', from);
    offsets.push_back(std::stoi(text.substr(from, comma - from)));
    if (comma == std::string::npos) break;
    from = comma + 1;
  }
  return offsets;
}

}  // namespace

// A soft reset written around the cycle in which a status frame, the silence timeout or the 15th
// failed command ends the lock. Each loss must give one LinkLost.
int test_link_lost_soft_reset(Harness& h) {
  const std::string cause = h.arg("cause", "unlocked");
  if (cause != "unlocked" && cause != "silence" && cause != "commands") h.abort_test("unknown cause " + cause);
  const int strobe_phase = std::stoi(h.arg("strobe_phase", "411"));
  const std::vector<int> offsets = offset_list(h.arg("offsets", cause == "unlocked" ? "-2,-1,0,1,2" : "-1,0,1"));
  std::vector<BackFrame> back;
  auto previous = h.implant.on_back_frame;
  h.implant.on_back_frame = [&back, previous](uint32_t head, bool corrupted, uint64_t start) {
    if (previous) previous(head, corrupted, start);
    back.push_back({start, head});
  };
  auto next_back = [&] {
    const size_t seen = back.size();
    if (!h.run_until([&] { return back.size() > seen; }, 2 * kBackFrameCycles)) h.abort_test("no back frame");
  };

  MapDesc map = make_map(cis_spec(6, 8));
  map.bt_timeout = 12;
  map.cmd_timeout = 32;
  map.cmd_retries = 0;
  // Reports are switched off, so a back frame with nothing to answer is a status frame.
  h.implant.options.impedance_reports = false;
  h.boot();
  if (!h.commit(map)) return 1;
  h.run_slots(3);
  if (h.frames.empty()) h.abort_test("no forward frame before RUN");
  const SlotGrid grid = grid_of(h);

  // Move the back frames so that every valid strobe falls at the chosen slot phase, which keeps
  // a loss by a status frame and its record inside one slot.
  const uint64_t start_phase =
      ((static_cast<int64_t>(strobe_phase) - 113 - static_cast<int64_t>(kBackFrameCycles - kBackChipCycles)) % kSlotCycles +
       kSlotCycles) % kSlotCycles;
  if (start_phase % 10 != 8 || strobe_phase < 8 || strobe_phase > 2400)
    h.abort_test("strobe phase " + std::to_string(strobe_phase) + " cannot be used");
  next_back();
  h.implant.options.telemetry_loss = true;
  run_to(h, grid.tick(grid.slot_of(h.cycle) + 1) + start_phase);
  h.implant.options.telemetry_loss = false;
  next_back();
  if (grid.phase(back.back().start) != start_phase) h.abort_test("back frames not moved");

  h.start_run();
  if (!h.wait_for_stim(40 * kMs)) {
    h.expect(false, "stimulation starts within 40 ms of RUN");
    return 1;
  }
  h.run_slots(4);
  const SlotClock clock = calibrate(h, grid);

  for (const int offset : offsets) {
    const std::string label = cause + ", access at offset " + std::to_string(offset);
    if ((h.read(kRegLinkStatus) & 3) != kStateLocked) h.abort_test(label + ": not locked before the loss");
    h.write(kRegFaultClear, kLinkLossBit);
    h.write(kRegIrqStatus, kIrqAll);
    drain_log(h);
    const uint32_t dropped_before = h.read(kRegEventCount) >> 16;

    // the cycle that ends the lock: a strobe, or the slot tick of a timeout
    uint64_t anchor = 0;
    uint64_t back_cadence = 0;
    if (cause == "unlocked") {
      h.implant.options.forward_error_rate = 1.0;
      for (int frames = 0; frames < 4 && anchor == 0; ++frames) {
        next_back();
        if (back.back().head == 0) anchor = valid_strobe(grid, back.back().start);
      }
      if (anchor == 0) h.abort_test(label + ": no status frame with the locked bit 0");
    } else if (cause == "silence") {
      next_back();
      h.implant.options.telemetry_loss = true;
      back_cadence = back.back().start;
      const uint64_t last_valid = valid_strobe(grid, back[back.size() - 2].start);
      anchor = grid.tick(grid.slot_of(last_valid) + map.bt_timeout);
    } else {
      // with every ack lost, 15 status polls fail in a row, each at the tick of its slot + cmd_timeout
      const uint64_t from = h.cycle;
      h.implant.options.drop_acks = true;
      int pushed = 0;
      const uint64_t limit = h.cycle + 700L * kSlotCycles;
      while (command_frames(h, from, kCmdStatusPoll).size() < 15) {
        if (h.cycle > limit) h.abort_test(label + ": the 15th command did not go out");
        if (pushed < 15 && (h.read(kRegCmdStatus) & kCmdLevelMask) < 2) {
          h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | static_cast<uint32_t>(0x300 + pushed));
          ++pushed;
        }
        h.run_slots(1);
      }
      const std::vector<FwdFrame> sent = command_frames(h, from, kCmdStatusPoll);
      anchor = grid.tick(grid.slot_of(sent[14].start_cycle) + map.cmd_timeout);
    }
    const bool at_tick = cause != "unlocked";

    const uint64_t access = soft_reset_at(h, static_cast<uint64_t>(static_cast<int64_t>(anchor) + offset), kCtrlRun);
    h.implant.options.forward_error_rate = 0.0;
    h.implant.options.drop_acks = false;
    if (back_cadence) {
      // the implant speaks again on its old frame grid, after the reset has ended
      while (back_cadence < access + kSoftResetCycles + 4) back_cadence += kBackFrameCycles;
      run_to(h, back_cadence);
      h.implant.options.telemetry_loss = false;
    }

    wait_soft_reset_end(h, label);
    const uint32_t faults = h.read(kRegFaultStatus);
    const uint32_t irq = h.read(kRegIrqStatus);
    const uint32_t fault_time = h.read(kRegFaultTime + 4 * kFaultLinkLoss);
    const uint32_t state = h.read(kRegLinkStatus) & 3;

    // The lock ends with the anchor cycle when the write comes in that cycle or later, and with
    // the first reset cycle otherwise. At a tick the specification leaves open whether a loss by
    // the reset is stamped before or after the tick, and whether the supervisor's record is taken
    // in the tick cycle itself.
    const uint64_t loss = offset >= 0 ? anchor + 1 : access + 1;
    const uint32_t stamp_high = clock.at(loss + 1);
    const uint32_t fault_low = at_tick && offset < 0 ? clock.at(loss) : stamp_high;
    const uint32_t record_low = at_tick ? clock.at(anchor) : stamp_high;

    const bool relocked = h.run_until(
        [&] {
          h.run(256);
          return (h.read(kRegLinkStatus) & 3) == kStateLocked;
        },
        200L * kSlotCycles);
    const uint64_t locked_at = h.cycle;
    const bool resumed = h.wait_for_stim(40L * kSlotCycles);
    const uint32_t dropped = (h.read(kRegEventCount) >> 16) - dropped_before;
    const std::vector<LogEntry> log = drain_log(h);

    const std::vector<FwdFrame> relocks = command_frames(h, access, kCmdRelock);
    const long relock_due = clock.slot_at_or_after(access + 1 + kSoftResetCycles) + 36;
    const long relock_slot = relocks.empty() ? -1 : grid.slot_of(relocks.front().start_cycle);
    const uint64_t mute_rise = mute_rise_after(h, std::min(anchor, loss) - 1);
    const uint64_t muted_from = std::min(anchor, loss) + kSlotCycles;
    std::printf("link_lost_soft_reset: %s: loss cycle %llu (slot phase %llu), access cycle %llu, FAULT_STATUS 0x%02X, "
                "FAULT_TIME[5] %u (expected %u to %u), IRQ_STATUS 0x%04X, RELOCK in slot %ld (due %ld), log",
                label.c_str(), static_cast<unsigned long long>(anchor), static_cast<unsigned long long>(grid.phase(anchor)),
                static_cast<unsigned long long>(access), faults, fault_time, fault_low, stamp_high, irq, relock_slot,
                relock_due);
    for (auto& entry : log) std::printf(" 0x%02X:%03X@%u", entry.code, entry.arg, entry.time);
    std::printf("\n");

    int lost_records = 0;
    bool stamps_right = true;
    for (auto& entry : log)
      if (entry.code == kEvLinkLost) {
        ++lost_records;
        stamps_right = stamps_right && entry.time >= record_low && entry.time <= stamp_high;
      }
    h.expect(lost_records == 1, label + ": one LinkLost for the one loss (" + std::to_string(lost_records) + " logged)");
    h.expect(stamps_right, label + ": LinkLost carries the TIMESTAMP of the loss");
    h.expect(count_record(log, kEvLinkLocked) == 1 && first_record(log, kEvLinkLost) < first_record(log, kEvLinkLocked),
             label + ": one LinkLocked, after the LinkLost");
    h.expect(dropped == 0, label + ": DROPPED does not move");
    h.expect(state == kStateLost && (faults & kLinkLossBit), label + ": lost after the soft reset, FAULT_STATUS.LINK_LOSS set");
    h.expect(fault_time >= fault_low && fault_time <= stamp_high, label + ": FAULT_TIME[5] holds the TIMESTAMP of the loss");
    h.expect((irq & kIrqFault) && (irq & kIrqLinkChange), label + ": IRQ_STATUS.FAULT and LINK_CHANGE set");
    h.expect(mute_rise != 0 && mute_rise <= muted_from, label + ": mute_o rises within one slot of the loss");
    h.expect(stim_to(h, -1, muted_from, locked_at) == 0, label + ": no STIM frame until the re-lock");
    h.expect(relock_slot == relock_due, label + ": the first RELOCK goes out in the 37th slot after the reset");
    h.expect(relocked && resumed, label + ": the link locks again and stimulation resumes");
    // every record read here was compared with the model's prediction
    h.expect(h.reference.active() && h.reference.supervisor().certain(), label + ": the model follows the link");
    if (!relocked) return 1;
    h.run_slots(2);
  }
  return 0;
}

const std::vector<TestEntry>& link_test_table() {
  static const std::vector<TestEntry> table = {
      {"cmd_at_link_loss", test_cmd_at_link_loss, 8000000},
      {"cmd_late_ack", test_cmd_late_ack, 6000000},
      {"link_lost_soft_reset", test_link_lost_soft_reset, 8000000},
  };
  return table;
}

}  // namespace blw
