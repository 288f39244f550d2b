// Helpers shared by the top-level tests
#include "tests_common.h"

namespace blw {

std::vector<LogEntry> drain_log(Harness& h) {
  std::vector<LogEntry> entries;
  collect_log(h, entries);
  return entries;
}

void collect_log(Harness& h, std::vector<LogEntry>& log) {
  const int count = static_cast<int>(h.read(kRegEventCount) & 0x3F);
  for (int i = 0; i < count; ++i) {
    LogEntry entry;
    entry.time = h.read(kRegEventTime);
    const uint32_t data = h.read(kRegEventData);
    entry.code = static_cast<int>(data >> 24);
    entry.arg = data & 0xFFFFFF;
    log.push_back(entry);
  }
}

MapSpec cis_spec(int channels, int frame_slots) {
  MapSpec spec;
  spec.strategy = kCis;
  spec.channels = channels;
  spec.frame_slots = frame_slots;
  return spec;
}

long stim_to(const Harness& h, int electrode, uint64_t from, uint64_t to) {
  long count = 0;
  for (auto& frame : h.frames)
    count += frame.start_cycle >= from && frame.start_cycle < to && frame.kind() == kFrameStim &&
             (electrode < 0 || frame.electrode() == electrode);
  return count;
}

long stim_after(const Harness& h, uint64_t from) { return stim_to(h, -1, from); }

const FwdFrame* first_stim_frame(const Harness& h, uint64_t from) {
  for (auto& frame : h.frames)
    if (frame.start_cycle >= from && frame.kind() == kFrameStim) return &frame;
  return nullptr;
}

uint64_t first_stim_after(const Harness& h, uint64_t from) {
  const FwdFrame* frame = first_stim_frame(h, from);
  return frame ? frame->start_cycle : 0;
}

double mean_level(const Harness& h, int electrode, uint64_t from, uint64_t to) {
  double sum = 0.0;
  long count = 0;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= from && frame.start_cycle < to && frame.kind() == kFrameStim && frame.electrode() == electrode) {
      sum += frame.level();
      ++count;
    }
  return count ? sum / count : -1.0;
}

uint64_t mute_rise_after(const Harness& h, uint64_t from) {
  for (auto& edge : h.mute_edges)
    if (edge.first >= from && edge.second) return edge.first;
  return 0;
}

uint64_t list_tick_of(uint64_t boundary_frame_start) {
  return boundary_frame_start - kFrameStartPhase - static_cast<uint64_t>(kPlayoutDelaySlots) * kSlotCycles + kComputePhase;
}

uint64_t list_tick_before(const Harness& h, uint64_t stim_cycle) {
  uint64_t boundary = 0;
  for (auto& frame : h.frames)
    if (frame.start_cycle <= stim_cycle && frame.first_slot()) boundary = frame.start_cycle;
  return boundary ? list_tick_of(boundary) : 0;
}

void run_to(Harness& h, uint64_t cycle) {
  if (cycle > h.cycle) h.run(cycle - h.cycle);
}

uint64_t soft_reset_at(Harness& h, uint64_t access_cycle, uint32_t ctrl) {
  if (access_cycle < h.cycle + 1)
    h.abort_test("soft reset access cycle " + std::to_string(access_cycle) + " already passed");
  run_to(h, access_cycle - 1);
  h.allow_cut_frame(h.cycle > kSlotCycles ? h.cycle - kSlotCycles : 0, h.cycle + 3 * kSlotCycles);
  const uint64_t access = h.cycle + 1;
  const ApbResult result = h.apb(true, kRegCtrl, ctrl | kCtrlSoftReset, 0xF, 0);
  h.expect(!result.error, "soft reset write completes without PSLVERR");
  h.ctrl_shadow = ctrl;
  return access;
}

bool wait_soft_reset_end(Harness& h, const std::string& label) {
  bool ended = false;
  for (int i = 0; i < 40 && !ended; ++i) ended = !(h.apb(false, kRegCtrl, 0, 0xF, 0).data & kCtrlSoftReset);
  h.expect(ended, (label.empty() ? "" : label + ": ") + "SOFT_RESET clears by itself");
  return ended;
}

}  // namespace blw
