// Helpers shared by the top-level tests
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "harness.h"

namespace blw {

constexpr uint64_t kMs = 61440;

// Timebase: the compute tick's slot phase, and slots from it to the playout boundary of its list
constexpr int kComputePhase = 600;
constexpr int kPlayoutDelaySlots = 1;

constexpr int kEvSwapCompute = 0x03;
constexpr int kEvSwapPlayout = 0x04;
constexpr int kEvMicFlags = 0x10;
constexpr int kEvMicsBothOut = 0x11;

struct LogEntry {
  uint32_t time = 0;
  int code = 0;
  uint32_t arg = 0;
};

// Reads the event log empty, each entry with its slot time
std::vector<LogEntry> drain_log(Harness& h);
void collect_log(Harness& h, std::vector<LogEntry>& log);

MapSpec cis_spec(int channels, int frame_slots);

// STIM frames that start in [from, to), on one electrode or, with a negative one, on any
long stim_to(const Harness& h, int electrode, uint64_t from, uint64_t to = UINT64_MAX);
long stim_after(const Harness& h, uint64_t from);
// First STIM frame that starts at or after from, and its start cycle (nullptr or 0 when there is none)
const FwdFrame* first_stim_frame(const Harness& h, uint64_t from);
uint64_t first_stim_after(const Harness& h, uint64_t from);
// Mean level of an electrode's STIM frames that start in [from, to), -1 when there is none
double mean_level(const Harness& h, int electrode, uint64_t from, uint64_t to);
// First rise of mute_o at or after from, 0 when there is none
uint64_t mute_rise_after(const Harness& h, uint64_t from);
// Compute tick of the list that starts playing with the boundary frame at this cycle
uint64_t list_tick_of(uint64_t boundary_frame_start);
// Compute tick of the list that a STIM frame at this cycle belongs to, 0 when no boundary frame precedes it
uint64_t list_tick_before(const Harness& h, uint64_t stim_cycle);

// Runs until h.cycle is the given cycle, or not at all if it has passed
void run_to(Harness& h, uint64_t cycle);
// Writes CTRL with the soft reset so that its access cycle is the given one, and returns it.
// A cycle that has passed ends the test.
uint64_t soft_reset_at(Harness& h, uint64_t access_cycle, uint32_t ctrl);
// Reads CTRL until SOFT_RESET has cleared itself, within 40 reads
bool wait_soft_reset_end(Harness& h, const std::string& label = "");

}  // namespace blw
