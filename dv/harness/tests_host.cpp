// Top-level tests of the host port, scored by the reference model's register view
#include "tests_host.h"

#include <cstdio>
#include <string>
#include <vector>

#include "tests_common.h"

namespace blw {

namespace {

constexpr uint32_t kKickKey = 0x4B49434B;
constexpr uint32_t kCtrlImpAutoDisable = 1u << 3;
constexpr int kMapWordsTotal = 128;
// filter words and then the two fitted paths of 64 taps
constexpr int kCoefWords = 24 * 64 + 2 * 64;

// Registers whose every read the model predicts at least in part, so a read of one that the model
// did not compare means the prediction went missing
const std::vector<uint32_t>& always_predicted() {
  static const std::vector<uint32_t> registers = {
      kRegId,        kRegCtrl,        kRegStatus,      kRegIrqStatus,  kRegIrqEnable,   kRegFaultStatus,
      kRegFaultClear, kRegMapCommit,  kRegElecDisable, kRegWdogLoad,   kRegWdogKick,    kRegTimestamp,
      kRegCoefAddr,  kRegStreamSel0,  kRegStreamSel1,  kRegEventCount, kRegLinkStatus,  kRegCmdPush,
      kRegCmdStatus, kRegScrubCtrl};
  return registers;
}

bool is_always_predicted(uint32_t address) {
  for (uint32_t known : always_predicted())
    if (known == address) return true;
  return false;
}

// Comparisons that the model has made so far
struct Tally {
  long responses = 0;
  long open = 0;
  long reads = 0;
  long mismatches = 0;
};

Tally tally(const Harness& h) {
  Tally counts;
  counts.responses = h.reference.responses.compared;
  counts.open = h.reference.responses_open;
  for (auto& entry : h.reference.reads) counts.reads += entry.second.compared;
  counts.mismatches = h.reference.errors();
  return counts;
}

// Accesses of one test step and what the model must have compared for them
class Step {
 public:
  Step(Harness& h, std::string name) : h_(h), name_(std::move(name)), before_(tally(h)) {}

  ApbResult access(bool write, uint32_t address, uint32_t data, int strobe = 0xF, int gap = 0) {
    const ApbResult result = h_.apb(write, address, data, strobe, gap);
    ++accesses_;
    if (!write && !result.error && is_always_predicted(address)) ++reads_;
    return result;
  }
  ApbResult read(uint32_t address, int gap = 0) { return access(false, address, 0, 0xF, gap); }
  ApbResult write(uint32_t address, uint32_t data, int gap = 0) { return access(true, address, data, 0xF, gap); }

  // Every access had a predicted response, apart from the few that the model leaves open for a
  // request that meets a state change in its own cycle, and every read of a register in the list
  // a predicted value.
  void close(long reads_elsewhere = 0, long open_allowed = 0) {
    const Tally after = tally(h_);
    const long responses = after.responses - before_.responses;
    const long open = after.open - before_.open;
    const long reads = after.reads - before_.reads;
    std::printf("%s: %ld accesses, %ld responses compared with the model and %ld left open, %ld reads compared, "
                "%ld mismatches\n",
                name_.c_str(), accesses_, responses, open, reads, after.mismatches - before_.mismatches);
    h_.expect(accesses_ > 0, name_ + ": the step made accesses");
    h_.expect(responses + open == accesses_ && open <= open_allowed,
              name_ + ": the model predicted the response of every access, with at most " +
                  std::to_string(open_allowed) + " left open");
    h_.expect(reads >= reads_ + reads_elsewhere, name_ + ": the model predicted a value for every read of a register it keeps");
  }

 private:
  Harness& h_;
  std::string name_;
  Tally before_;
  long accesses_ = 0;
  long reads_ = 0;
};

uint32_t pick(Harness& h, const std::vector<uint32_t>& choices) {
  return choices[std::uniform_int_distribution<size_t>(0, choices.size() - 1)(h.random)];
}

uint32_t random_word(Harness& h) { return static_cast<uint32_t>(h.random()); }

// A map whose first CIS channels sit on the given electrodes
MapDesc host_map(int channels, int frame_slots, int first_electrode) {
  MapSpec spec = cis_spec(channels, frame_slots);
  spec.electrodes.clear();
  for (int c = 0; c < channels; ++c) spec.electrodes.push_back((first_electrode + c) % kNumElectrodes);
  return make_map(spec);
}

bool wait_swap_done(Harness& h) {
  return h.run_until([&] { return !(h.read(kRegMapStatus) & (1u << 18)); }, 20L * kSlotCycles);
}

// Every register, every word of the map banks and of the per-electrode registers
std::vector<uint32_t> every_address() {
  std::vector<uint32_t> addresses;
  for (uint32_t address = 0; address < 0x094; address += 4) addresses.push_back(address);
  for (uint32_t address = kRegAcCtrl; address <= kRegAcCounts; address += 4) addresses.push_back(address);
  for (int e = 0; e < kNumElectrodes; ++e) addresses.push_back(kRegImpedance + 4u * e);
  for (int i = 0; i < kMapWordsTotal; ++i) addresses.push_back(kRegMapStaging + 4u * i);
  for (int i = 0; i < kMapWordsTotal; ++i) addresses.push_back(kRegMapActive + 4u * i);
  return addresses;
}

}  // namespace

// Random reads and writes over the whole register map with no idle cycle between them
int test_host_back_to_back(Harness& h) {
  h.boot();
  h.run_slots(2);

  const std::vector<uint32_t> writable = {kRegCtrl,     kRegIrqStatus,  kRegIrqEnable,  kRegFaultClear, kRegMapCommit,
                                          kRegElecDisable, kRegElecAutoDisable, kRegWdogLoad, kRegWdogKick,
                                          kRegCoefAddr, kRegCoefData,   kRegStreamSel0, kRegStreamSel1, kRegCmdPush,
                                          kRegScrubCtrl};
  const std::vector<uint32_t> addresses = every_address();
  const int count = std::stoi(h.arg("accesses", "3000"));

  Step step(h, "host_back_to_back");
  long writes = 0;
  long refused = 0;
  for (int i = 0; i < count; ++i) {
    const int kind = std::uniform_int_distribution<int>(0, 9)(h.random);
    ApbResult result;
    if (kind < 4) {
      result = step.read(pick(h, addresses));
    } else if (kind == 4) {
      // unmapped, unaligned or read-only targets, and partial strobes
      const uint32_t address = pick(h, addresses) + static_cast<uint32_t>(std::uniform_int_distribution<int>(0, 3)(h.random));
      const int strobe = std::uniform_int_distribution<int>(0, 15)(h.random);
      result = step.access(true, address, random_word(h), strobe);
      ++writes;
    } else {
      const uint32_t address = kind == 9 ? kRegMapStaging + 4u * std::uniform_int_distribution<uint32_t>(0, 127)(h.random)
                                         : pick(h, writable);
      uint32_t data = random_word(h);
      // keep the soft reset and the watchdog out, which the dedicated tests place
      if (address == kRegCtrl) data &= kCtrlRun | kCtrlHostMute | kCtrlImpAutoDisable;
      if (address == kRegWdogKick && (data & 1)) data = kKickKey;
      if (address == kRegMapCommit && (data & 0xF) == 0) data = kCommitKey;
      if (address == kRegCoefAddr) data &= 0x80000000u | (data & 0x40000000u ? 0xFFFu : 0x3FFu);
      if (address == kRegCmdPush) data = (data & 0xF0FFFFFFu) | (static_cast<uint32_t>(std::uniform_int_distribution<int>(4, 15)(h.random)) << 24);
      result = step.write(address, data);
      ++writes;
    }
    refused += result.error;
  }
  std::printf("host_back_to_back: %d accesses (%ld writes), %ld refused\n", count, writes, refused);
  // a staging write in the cycles around a verdict is left open
  step.close(0, count / 100);
  h.expect(refused > 0 && refused < count, "the sequence mixes served and refused accesses");
  return 0;
}

// A write to every register class and to every word of both map banks and the coefficient RAM, each
// read back
int test_host_register_classes(Harness& h) {
  h.boot();
  h.run_slots(2);

  {
    Step step(h, "register classes");
    // read and write
    step.write(kRegCtrl, kCtrlHostMute | kCtrlImpAutoDisable);
    step.write(kRegIrqEnable, 0xFFFFFFFF);
    step.write(kRegElecDisable, 0xFFFFFFFF);
    step.write(kRegWdogLoad, 0xFFFFFFFF);
    step.write(kRegCoefAddr, 0xFFFFFFFF);
    step.write(kRegStreamSel0, 0x66666666);
    step.write(kRegStreamSel1, 0x9999);
    step.write(kRegScrubCtrl, 0xFFFFFFFE);
    step.write(kRegAcCtrl, kAcCtrlRcvMute | kAcCtrlAfcFreeze);
    step.write(kRegAcVolume, 0xFFFFFFFF);
    step.write(kRegAfcTapAddr, 0xFFFFFFFF);
    // write 1 to clear
    step.write(kRegIrqStatus, 0xFFFFFFFF);
    step.write(kRegElecAutoDisable, 0xFFFFFFFF);
    step.write(kRegAcFault, 0xFFFFFFFF);
    // write only
    step.write(kRegFaultClear, 0xFFFFFFFF);
    step.write(kRegWdogKick, kKickKey);
    step.access(true, kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x123456);
    // read only, each refused
    for (uint32_t address : std::vector<uint32_t>{kRegId, kRegStatus, kRegFaultStatus, kRegMapStatus, kRegTimestamp,
                                                  kRegFrameCount, kRegEventCount, kRegEventTime, kRegEventData,
                                                  kRegLinkStatus, kRegCmdStatus, kRegScrubStatus, kRegAcStatus,
                                                  kRegAfcTapData, kRegAcCounts})
      step.write(address, 0xFFFFFFFF);
    for (int f = 0; f < 6; ++f) step.write(kRegFaultTime + 4u * f, 0xFFFFFFFF);
    for (int e = 0; e < kNumElectrodes; ++e) step.write(kRegImpedance + 4u * e, 0xFFFFFFFF);
    for (int i = 0; i < kMapWordsTotal; ++i) step.write(kRegMapActive + 4u * i, 0xFFFFFFFF);
    // everything read back
    for (uint32_t address : every_address()) step.read(address);
    step.close();
  }

  // the coefficient RAM, written whole with the address incrementing and read back the same way
  {
    Step step(h, "coefficient RAM");
    std::vector<uint32_t> words(kCoefWords);
    for (auto& word : words) word = random_word(h);
    step.write(kRegCoefAddr, 0x80000000u);
    for (uint32_t word : words) step.write(kRegCoefData, word);
    step.read(kRegCoefAddr);
    step.write(kRegCoefAddr, 0x80000000u);
    long served = 0;
    for (int i = 0; i < kCoefWords; ++i) served += !step.read(kRegCoefData).error;
    h.expect(served == kCoefWords, "every coefficient word read back");
    // one past the end is refused and does not move the address
    const ApbResult past_end = step.read(kRegCoefData);
    const ApbResult address = step.read(kRegCoefAddr);
    h.expect(past_end.error && address.data == (0x80000000u | kCoefWords),
             "a read past the last fitted-path word is refused and leaves the address");
    step.close(served);
  }

  // both map banks: a map into each, committed in turn, with the staging and compute views read whole
  const MapDesc first = host_map(6, 6, 0);
  const MapDesc second = host_map(8, 8, 10);
  for (const MapDesc* map : {&first, &second}) {
    Step step(h, map == &first ? "map bank of the first map" : "map bank of the second map");
    const MapImage image = build_image(*map);
    for (int i = 0; i < kMapWordsTotal; ++i) step.write(kRegMapStaging + 4u * i, image[i]);
    for (int i = 0; i < kMapWordsTotal; ++i) step.read(kRegMapStaging + 4u * i);
    step.write(kRegMapCommit, kCommitKey);
    h.scoreboard.add_map(*map, h.cycle);
    step.close();
    h.expect(wait_swap_done(h), "the committed map is swapped in");
    Step after(h, map == &first ? "views after the first swap" : "views after the second swap");
    for (int i = 0; i < kMapWordsTotal; ++i) after.read(kRegMapActive + 4u * i);
    for (int i = 0; i < kMapWordsTotal; ++i) after.read(kRegMapStaging + 4u * i);
    after.read(kRegMapStatus);
    after.read(kRegStatus);
    after.close();
  }
  return 0;
}

// A read of each register in the cycle after a write to it or to the register that drives it
int test_host_read_after_write(Harness& h) {
  struct Pair {
    const char* name;
    uint32_t write_address;
    uint32_t data;
    int strobe;
    uint32_t read_address;
  };
  const uint32_t push = (static_cast<uint32_t>(kCmdMeasSetup) << 24) | 0x00ABCD;
  const std::vector<Pair> pairs = {
      {"CTRL", kRegCtrl, kCtrlHostMute | kCtrlImpAutoDisable, 0xF, kRegCtrl},
      {"CTRL to STATUS", kRegCtrl, kCtrlHostMute, 0xF, kRegStatus},
      {"IRQ_ENABLE", kRegIrqEnable, 0x55, 0xF, kRegIrqEnable},
      {"IRQ_STATUS clear", kRegIrqStatus, 0x7F, 0xF, kRegIrqStatus},
      {"ELEC_DISABLE", kRegElecDisable, 0x00A5A5A5, 0xF, kRegElecDisable},
      {"ELEC_AUTO_DISABLE clear", kRegElecAutoDisable, 0x00FFFFFF, 0xF, kRegElecAutoDisable},
      {"WDOG_LOAD", kRegWdogLoad, 0x00012345, 0xF, kRegWdogLoad},
      {"WDOG_KICK to STATUS", kRegWdogKick, kKickKey, 0xF, kRegStatus},
      {"FAULT_CLEAR to FAULT_STATUS", kRegFaultClear, 0x3F, 0xF, kRegFaultStatus},
      {"FAULT_CLEAR to FAULT_TIME", kRegFaultClear, 0x3F, 0xF, kRegFaultTime + 20},
      {"COEF_ADDR", kRegCoefAddr, 0x80000123u, 0xF, kRegCoefAddr},
      {"COEF_ADDR to COEF_DATA", kRegCoefAddr, 0x00000123u, 0xF, kRegCoefData},
      {"COEF_DATA", kRegCoefData, 0x7FFF8001u, 0xF, kRegCoefData},
      {"COEF_ADDR with increment", kRegCoefAddr, 0x80000200u, 0xF, kRegCoefAddr},
      {"COEF_DATA to COEF_ADDR", kRegCoefData, 0x12345678u, 0xF, kRegCoefAddr},
      {"STREAM_SEL0", kRegStreamSel0, 0x24924924u, 0xF, kRegStreamSel0},
      {"STREAM_SEL1", kRegStreamSel1, 0x00009249u, 0xF, kRegStreamSel1},
      {"refused STREAM_SEL1", kRegStreamSel1, 0x0000C000u, 0xF, kRegStreamSel1},
      {"SCRUB_CTRL", kRegScrubCtrl, 0x00400001u, 0xF, kRegScrubCtrl},
      {"MAP_STAGING", kRegMapStaging + 4 * 77, 0xC0FFEE11u, 0xF, kRegMapStaging + 4 * 77},
      {"partial strobe to CTRL", kRegCtrl, kCtrlRun, 0x3, kRegCtrl},
      {"wrong commit key to MAP_STATUS", kRegMapCommit, kCommitKey ^ 0x100, 0xF, kRegMapStatus},
      {"CMD_PUSH to CMD_STATUS", kRegCmdPush, push, 0xF, kRegCmdStatus},
      {"CMD_PUSH to STATUS", kRegCmdPush, push, 0xF, kRegStatus},
      {"soft reset to CTRL", kRegCtrl, kCtrlSoftReset | kCtrlHostMute, 0xF, kRegCtrl},
  };

  auto run_pairs = [&](const std::string& phase) {
    Step step(h, "host_read_after_write, " + phase);
    for (const Pair& pair : pairs) {
      if (pair.write_address == kRegCtrl && (pair.data & kCtrlSoftReset))
        h.allow_cut_frame(h.cycle > kSlotCycles ? h.cycle - kSlotCycles : 0, h.cycle + 3 * kSlotCycles);
      const ApbResult written = step.access(true, pair.write_address, pair.data, pair.strobe, 2);
      const ApbResult read = step.read(pair.read_address);
      std::printf("host_read_after_write: %s, %s, write %s, read 0x%08X%s\n", phase.c_str(), pair.name,
                  written.error ? "refused" : "served", read.data, read.error ? " refused" : "");
      // the datapath reset and the history clearing end before the next pair
      if (pair.data & kCtrlSoftReset && pair.write_address == kRegCtrl) h.run(1200);
    }
    // the second push comes before the first has surely reached the queue
    step.close(0, 1);
  };

  // no map, link lost, then with a map playing and the link locked
  h.boot();
  h.run_slots(2);
  run_pairs("without a map");
  h.write(kRegCtrl, 0);
  h.write(kRegStreamSel0, 0);
  h.write(kRegStreamSel1, 0);
  h.write(kRegElecDisable, 0);
  h.set_disable(0);
  const MapDesc map = host_map(8, 8, 0);
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts within 40 ms of RUN");
  // COEF_DATA and STREAM_SEL are refused while RUN is 1, and the model predicts the refusals
  run_pairs("with a map playing");
  return 0;
}

// An access in the first cycle after each reset: setup in that cycle, and for the soft reset also
// the access phase in it
int test_host_reset_access(Harness& h) {
  struct Access {
    const char* name;
    bool write;
    uint32_t address;
    uint32_t data;
    uint32_t read_back;
  };
  const uint32_t push = (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x000042;
  const std::vector<Access> accesses = {
      {"ID read", false, kRegId, 0, kRegStatus},
      {"STATUS read", false, kRegStatus, 0, kRegStatus},
      {"CTRL write", true, kRegCtrl, kCtrlHostMute, kRegCtrl},
      {"CTRL read", false, kRegCtrl, 0, kRegCtrl},
      {"IRQ_ENABLE write", true, kRegIrqEnable, 0x7F, kRegIrqEnable},
      {"COEF_DATA read", false, kRegCoefData, 0, kRegCoefAddr},
      {"COEF_ADDR write", true, kRegCoefAddr, 0x80000005u, kRegCoefAddr},
      {"MAP_STAGING write", true, kRegMapStaging + 8, 0x5A5A0001u, kRegMapStaging + 8},
      {"CMD_PUSH write", true, kRegCmdPush, push, kRegCmdStatus},
      {"EVENT_COUNT read", false, kRegEventCount, 0, kRegEventCount},
      {"FAULT_STATUS read", false, kRegFaultStatus, 0, kRegFaultTime + 20},
      {"LINK_STATUS read", false, kRegLinkStatus, 0, kRegCmdStatus},
      {"TIMESTAMP read", false, kRegTimestamp, 0, kRegFrameCount},
  };

  h.boot();
  const MapDesc map = host_map(6, 6, 4);
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts within 40 ms of RUN");

  // soft reset in mid-traffic, with the access phase and then the setup phase in the first cycle after it
  for (int setup_first = 0; setup_first < 2; ++setup_first) {
    Step step(h, setup_first ? "soft reset, setup in the first cycle after" : "soft reset, access in the first cycle after");
    for (const Access& access : accesses) {
      h.run_slots(1);
      h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
      const ApbResult soft = step.write(kRegCtrl, kCtrlRun | kCtrlSoftReset, 1);
      // the datapath reset lasts 16 cycles from the cycle after the write
      const uint64_t first_after = soft.done_cycle + 16;
      const uint64_t setup = setup_first ? first_after : first_after - 1;
      h.run(setup - h.cycle);
      const ApbResult result = step.access(access.write, access.address, access.data);
      const ApbResult back = step.read(access.read_back);
      std::printf("host_reset_access: soft reset, %s with setup %lld cycles after the write: %s 0x%08X, then 0x%08X\n",
                  access.name, static_cast<long long>(setup - soft.done_cycle + 1), result.error ? "refused" : "served",
                  result.data, back.data);
      step.write(kRegCtrl, kCtrlRun, 1);
    }
    step.close();
  }

  // block reset: setup in the first cycle out of the internal reset, two cycles after rst_ni rises
  Step step(h, "block reset, setup in the first cycle after");
  for (const Access& access : accesses) {
    h.allow_cut_frame(h.cycle > kSlotCycles ? h.cycle - kSlotCycles : 0, h.cycle + 3 * kSlotCycles);
    h.hold_reset(8);
    h.release_reset();
    h.scoreboard.forget_maps();
    h.run(2);
    const ApbResult result = step.access(access.write, access.address, access.data);
    const ApbResult back = step.read(access.read_back);
    std::printf("host_reset_access: block reset, %s in the first cycle: %s 0x%08X, then 0x%08X\n", access.name,
                result.error ? "refused" : "served", result.data, back.data);
    h.run(200);
  }
  step.close();
  return 0;
}

const std::vector<TestEntry>& host_test_table() {
  static const std::vector<TestEntry> table = {
      {"host_back_to_back", test_host_back_to_back, 2000000},
      {"host_register_classes", test_host_register_classes, 2000000},
      {"host_read_after_write", test_host_read_after_write, 6000000},
      {"host_reset_access", test_host_reset_access, 6000000},
  };
  return table;
}

}  // namespace blw
