// Top-level tests of events and the scrubber across the soft datapath reset
#include "tests_reset.h"

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "blw_chain.h"
#include "fault_inject.h"
#include "probe.h"
#include "tests_common.h"

namespace blw {

namespace {

constexpr int kEvLinkLost = 0x30;
constexpr int kEvCmdDone = 0x32;
constexpr int kEvBtCrcError = 0x34;
constexpr int kEvScrubCorrected = 0x41;

constexpr uint32_t kCmdLastDone = 1u << 5;
constexpr int kLinkLocked = 2;

int count_code(const std::vector<LogEntry>& log, int code) {
  int count = 0;
  for (auto& entry : log) count += entry.code == code;
  return count;
}

void print_entries(const char* test, const std::vector<LogEntry>& log) {
  for (auto& entry : log) std::printf("%s:   event 0x%02X arg 0x%06X at slot %u\n", test, entry.code, entry.arg, entry.time);
}

bool wait_locked(Harness& h) {
  const bool locked = h.run_until(
      [&] {
        h.run(256);
        return (h.read(kRegLinkStatus) & 3) == kLinkLocked;
      },
      40 * kMs);
  h.expect(locked, "the link locks again after the soft reset");
  return locked;
}

// The hook mask changes in the cycle given, from the per-cycle callback, so that an APB
// transfer in flight does not hold it back.
class HookSchedule {
 public:
  explicit HookSchedule(Harness& h) : h_(h), saved_(h.on_receiver_ports) {
    h_.on_receiver_ports = [this](int bit, int enable) {
      if (saved_) saved_(bit, enable);
      if (pending_ && h_.cycle == at_) {
        set_probe_hooks(mask_);
        pending_ = false;
      }
    };
  }
  ~HookSchedule() { h_.on_receiver_ports = saved_; }
  HookSchedule(const HookSchedule&) = delete;
  HookSchedule& operator=(const HookSchedule&) = delete;

  void set(uint64_t cycle, uint32_t mask) {
    at_ = cycle;
    mask_ = mask;
    pending_ = true;
  }

 private:
  Harness& h_;
  std::function<void(int, int)> saved_;
  uint64_t at_ = 0;
  uint32_t mask_ = 0;
  bool pending_ = false;
};

struct HeldEvents {
  uint64_t corrupted = 0;
  int channel = -1;
  long crc_errors = 0;
  bool command_done = false;
};

// With the log stalled: one loudness mismatch, one corrupted back frame and one acknowledged
// command, so the loudness unit holds a fault and the supervisor two events of its own
bool plant_held_events(Harness& h, HeldEvents& held) {
  set_probe_hooks(kHookEventStall);
  h.run(4);

  // loudness mismatch, one record only
  ProbeSubscription watch([&](const ProbeEvent& event) {
    if (event.point == kProbeLoudness && !held.corrupted && (probe_hooks() & kHookLoudnessCorrupt)) {
      held.corrupted = h.cycle;
      held.channel = event.chan;
      set_probe_hooks(kHookEventStall);
    }
  });
  set_probe_hooks(kHookEventStall | kHookLoudnessCorrupt);
  h.run_until([&] { return held.corrupted != 0; }, 3L * 8 * kSlotCycles);
  set_probe_hooks(kHookEventStall);
  h.expect(held.corrupted != 0, "a loudness record passed while the mismatch hook was set");

  // one corrupted back frame
  const long errors_before = h.implant.back_errors_injected;
  h.implant.options.back_error_rate = 1.0;
  h.run_until([&] { return h.implant.back_errors_injected > errors_before; }, 20L * kSlotCycles);
  h.implant.options.back_error_rate = 0.0;
  held.crc_errors = h.implant.back_errors_injected - errors_before;

  // a status poll that the implant acknowledges
  const uint32_t before = h.read(kRegCmdStatus);
  h.write(kRegCmdPush, static_cast<uint32_t>(kCmdStatusPoll) << 24);
  held.command_done = h.run_until(
      [&] {
        h.run(256);
        const uint32_t status = h.read(kRegCmdStatus);
        return (status & kCmdLastDone) && ((status >> 8) & 0xF) != ((before >> 8) & 0xF);
      },
      20 * kMs);
  h.expect(held.crc_errors == 1, "one corrupted back frame while the log was stalled");
  h.expect(held.command_done, "the status poll is acknowledged while the log is stalled");
  h.expect((h.read(kRegLinkStatus) & 3) == kLinkLocked, "the link stays locked while the events are planted");
  h.expect(!(h.read(kRegFaultStatus) & (1u << kFaultLoudness)),
           "no FAULT_STATUS bit before the log takes the fault");
  return held.corrupted != 0 && held.crc_errors == 1 && held.command_done;
}

// Every planted event is logged or counted in DROPPED, and the fault sets its bit and time
void score_held_events(Harness& h, const HeldEvents& held, const std::vector<LogEntry>& log, uint32_t dropped,
                       const std::string& label) {
  const int loud = count_code(log, kEvFaultLoudness);
  const int crc = count_code(log, kEvBtCrcError);
  const int done = count_code(log, kEvCmdDone);
  const int lost = count_code(log, kEvLinkLost);
  const int missing = 3 - loud - crc - done;
  std::printf("soft_reset_events: %s: logged FaultLoudness %d, BtCrcError %d, CmdDone %d, LinkLost %d, "
              "DROPPED +%u\n",
              label.c_str(), loud, crc, done, lost, dropped);
  h.expect(loud == 1, label + ": the held FaultLoudness is logged after the soft reset");
  h.expect(crc == 1, label + ": the held BtCrcError is logged after the soft reset");
  h.expect(done == 1, label + ": the held CmdDone is logged after the soft reset");
  h.expect(lost == 1, label + ": the soft reset of a locked link logs one LinkLost");
  h.expect(static_cast<int>(dropped) == (missing > 0 ? missing : 0), label + ": DROPPED counts exactly the planted events that are not logged");

  const uint32_t faults = h.read(kRegFaultStatus);
  const uint32_t fault_time = h.read(kRegFaultTime + 4 * kFaultLoudness);
  h.expect(faults & (1u << kFaultLoudness), label + ": FAULT_STATUS shows the loudness fault");
  for (auto& entry : log) {
    if (entry.code != kEvFaultLoudness) continue;
    h.expect(static_cast<int>(entry.arg) == held.channel, label + ": FaultLoudness names the corrupted channel");
    h.expect(fault_time != 0 && entry.time >= fault_time && entry.time <= fault_time + 1,
             label + ": FAULT_TIME of the loudness fault is the slot in which it was logged");
  }
}

}  // namespace

// Events that datapath units hold when a soft reset starts
int test_soft_reset_events(Harness& h) {
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  h.pdm.source.set_tone(0.1, bank.center_hz[4]);
  // two idle slots per frame, so the status poll can go out
  const MapDesc map = make_map(cis_spec(8, 10));
  h.boot();
  h.load_coefficients(bank.words(), std::vector<int>(bank.stream.begin(), bank.stream.end()));
  if (!h.commit(map)) return 1;
  h.start_run();
  if (!h.wait_for_stim(40 * kMs)) {
    h.expect(false, "stimulation starts within 40 ms of RUN");
    return 1;
  }
  h.run_slots(40);
  drain_log(h);
  h.declare_outside_causes(kCauseLoudness);
  HookSchedule schedule(h);

  // held through the whole reset: the log takes nothing until well after it
  {
    HeldEvents held;
    if (!plant_held_events(h, held)) return 1;
    const uint32_t dropped_before = h.read(kRegEventCount) >> 16;
    soft_reset_at(h, h.cycle + 3, kCtrlRun);
    wait_soft_reset_end(h);
    h.run(40);
    set_probe_hooks(0);
    h.run(200);
    const std::vector<LogEntry> log = drain_log(h);
    if (h.options.verbose) print_entries("soft_reset_events", log);
    score_held_events(h, held, log, (h.read(kRegEventCount) >> 16) - dropped_before, "stalled through the reset");
    wait_locked(h);
    h.write(kRegFaultClear, 0x1F);
    h.run_slots(4);
    drain_log(h);
  }

  // the log starts taking in cycle R, the soft reset's access cycle a = R + offset acts from
  // a + 1, so the log has taken at most offset + 1 events when the datapath reset starts
  const std::vector<int> offsets = {-2, -1, 0, 1, 2};
  for (int offset : offsets) {
    HeldEvents held;
    if (!plant_held_events(h, held)) return 1;
    const uint32_t dropped_before = h.read(kRegEventCount) >> 16;
    h.run(2);
    const uint64_t release = h.cycle + 8;
    // the mask read in cycle release - 1 takes effect at its rising edge
    schedule.set(release - 1, 0);
    soft_reset_at(h, static_cast<uint64_t>(static_cast<int64_t>(release) + offset), kCtrlRun);
    wait_soft_reset_end(h);
    h.run(200);
    h.expect(probe_hooks() == 0, "the log was released");
    const std::vector<LogEntry> log = drain_log(h);
    if (h.options.verbose) print_entries("soft_reset_events", log);
    score_held_events(h, held, log, (h.read(kRegEventCount) >> 16) - dropped_before,
                      "soft reset at offset " + std::to_string(offset));
    wait_locked(h);
    h.write(kRegFaultClear, 0x1F);
    h.run_slots(4);
    drain_log(h);
  }
  set_probe_hooks(0);

  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes after the last soft reset");
  h.run_slots(10);
  return 0;
}

// ---------------------------------------------------------------------------------------------
// The scrubber stopped by a soft reset while a read waits for the RAM

namespace {

constexpr uint32_t kScrubEnable = 1u;
constexpr int kPlantedWord = 1000;

// Waits for SWEEPS to pass a value, then checks that the planted word was corrected once
void score_scrub_after_reset(Harness& h, uint32_t scrub_ctrl, uint32_t sweeps_from, uint64_t timeout,
                             const std::string& label) {
  h.expect(h.read(kRegScrubCtrl) == scrub_ctrl, label + ": SCRUB_CTRL is kept by the soft reset");
  const bool swept = h.run_until([&] { return (h.read(kRegScrubStatus) >> 16) >= sweeps_from + 2; }, timeout);
  const uint32_t status = h.read(kRegScrubStatus);
  std::vector<LogEntry> log = drain_log(h);
  int named = 0;
  for (auto& entry : log)
    named += entry.code == kEvScrubCorrected && ((entry.arg >> 22) & 3) == 0 && static_cast<int>(entry.arg & 0xFFF) == kPlantedWord;
  std::printf("scrub_soft_reset: %s: SCRUB_STATUS 0x%08X, %d ScrubCorrected for word %d, %d FaultRamDed\n", label.c_str(),
              status, named, kPlantedWord, count_code(log, kEvFaultRamDed));
  h.expect(swept, label + ": the scrubber completes two more sweeps after the soft reset");
  h.expect((status & 0xFFFF) == 1, label + ": CORRECTED counts the planted word once");
  h.expect(named == 1, label + ": one ScrubCorrected names the planted word");
  h.expect(count_code(log, kEvFaultRamDed) == 0 && !(h.read(kRegFaultStatus) & (1u << kFaultRamDed)),
           label + ": no RAM fault");
}

}  // namespace

int test_scrub_soft_reset(Harness& h) {
  std::string reason;

  // stopped, no map, INTERVAL 0, soft reset 500 to 504 cycles after the enable
  for (int distance = 500; distance <= 504; ++distance) {
    const std::string label = "stopped, soft reset " + std::to_string(distance) + " cycles after the enable";
    h.boot();
    const bool planted = flip_ram_bit(kCoefRam, kPlantedWord, 7, reason);
    h.expect(planted, "single-bit error planted: " + (planted ? std::string("done") : reason));
    if (!planted) return 1;
    h.run(3);
    const uint64_t enable = h.cycle + 1;
    h.apb(true, kRegScrubCtrl, kScrubEnable, 0xF, 0);
    soft_reset_at(h, enable + static_cast<uint64_t>(distance), 0);
    wait_soft_reset_end(h);
    score_scrub_after_reset(h, kScrubEnable, 0, 400000, label);
  }

  // running with a locked link: soft resets at several phases of a pass, with INTERVAL 64
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  h.pdm.source.set_tone(0.1, 1000.0);
  const MapDesc map = make_map(cis_spec(8, 8));
  h.boot();
  h.load_coefficients(bank.words(), std::vector<int>(bank.stream.begin(), bank.stream.end()));
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(10);
  drain_log(h);
  const uint32_t scrub_ctrl = (64u << 16) | kScrubEnable;
  h.write(kRegScrubCtrl, scrub_ctrl);
  h.run_slots(3);
  const bool planted = flip_ram_bit(kCoefRam, kPlantedWord, 7, reason);
  h.expect(planted, "single-bit error planted while running: " + (planted ? std::string("done") : reason));
  if (!planted) return 1;
  const uint32_t sweeps = h.read(kRegScrubStatus) >> 16;
  const uint32_t corrected_before = h.read(kRegScrubStatus) & 0xFFFF;
  // compute ticks from FRAME_COUNT, which the soft reset keeps
  const uint32_t frames_before = h.read(kRegFrameCount);
  h.run_until([&] { return h.read(kRegFrameCount) != frames_before; }, 2L * map.frame_slots * kSlotCycles);
  const uint64_t frame_cycles = static_cast<uint64_t>(map.frame_slots) * kSlotCycles;
  const uint64_t first_tick = h.cycle / kSlotCycles * kSlotCycles + kComputePhase;
  constexpr int kRunningResets = 24;
  for (int index = 0; index < kRunningResets; ++index) {
    const uint64_t tick = first_tick + ((h.cycle + 200 - first_tick) / frame_cycles + 1) * frame_cycles;
    soft_reset_at(h, tick + 50 + 61 * static_cast<uint64_t>(index), kCtrlRun);
    wait_soft_reset_end(h);
  }
  h.expect(wait_locked(h) && h.wait_for_stim(40 * kMs), "stimulation resumes after the soft resets");
  std::printf("scrub_soft_reset: running: SWEEPS %u, CORRECTED %u before the soft resets\n", sweeps, corrected_before);
  h.expect(h.read(kRegScrubCtrl) == scrub_ctrl, "running: SCRUB_CTRL is kept by the soft resets");
  const bool swept = h.run_until([&] { return (h.read(kRegScrubStatus) >> 16) >= sweeps + 1; }, 600000);
  const uint32_t status = h.read(kRegScrubStatus);
  std::printf("scrub_soft_reset: running: SCRUB_STATUS 0x%08X after the soft resets\n", status);
  h.expect(swept, "running: the scrubber completes a sweep after the soft resets");
  h.expect((status & 0xFFFF) <= corrected_before + 1, "running: the planted word is counted at most once");
  h.expect(!(h.read(kRegFaultStatus) & 0x1F), "running: no sticky fault");
  h.run_slots(4);
  return 0;
}

const std::vector<TestEntry>& reset_test_table() {
  static const std::vector<TestEntry> table = {
      {"soft_reset_events", test_soft_reset_events, 12000000},
      {"scrub_soft_reset", test_scrub_soft_reset, 12000000},
  };
  return table;
}

}  // namespace blw
