// Top-level tests of the register map, resets, noise reduction and map modes
#include "tests_audit.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <initializer_list>
#include <map>
#include <string>
#include <vector>

#include "blw_chain.h"
#include "blw_crc.h"
#include "fault_inject.h"
#include "probe.h"
#include "tests_common.h"

namespace blw {

namespace {

constexpr uint32_t kCtrlImpAutoDisable = 1u << 3;
constexpr uint32_t kCtrlWdogEnable = 1u << 4;
constexpr uint32_t kKickKey = 0x4B49434B;

constexpr uint32_t kStatusCmdWaiting = 1u << 5;
constexpr uint32_t kStatusReleaseArmed = 1u << 6;
constexpr uint32_t kStatusCheckBusy = 1u << 9;
constexpr uint32_t kMapStatusSwapPending = 1u << 18;
constexpr uint32_t kMapStatusValid = 1u << 19;

constexpr uint32_t kIrqEvent = 1u << 0;
constexpr uint32_t kIrqFault = 1u << 1;
constexpr uint32_t kIrqMapDone = 1u << 2;
constexpr uint32_t kIrqWdog = 1u << 3;
constexpr uint32_t kIrqCmdDone = 1u << 4;
constexpr uint32_t kIrqLinkChange = 1u << 5;
constexpr uint32_t kIrqImpReport = 1u << 6;
constexpr uint32_t kIrqAll = 0x1FFF;

constexpr uint32_t kCmdLevelMask = 0x7;
constexpr uint32_t kCmdWaiting = 1u << 4;
constexpr uint32_t kCmdLastDone = 1u << 5;
constexpr uint32_t kCmdLastFailed = 1u << 6;

constexpr int kEvMapAccepted = 0x01;
constexpr int kEvMapRejected = 0x02;
constexpr int kEvPulseDropped = 0x20;
constexpr int kEvLinkLost = 0x30;
constexpr int kEvLinkLocked = 0x31;
constexpr int kEvCmdDone = 0x32;
constexpr int kEvCmdFailed = 0x33;
constexpr int kEvWatchdogFirst = 0x50;
constexpr int kEvFaultWatchdog = 0x84;

constexpr int kStateLost = 0;
constexpr int kStateLocked = 2;

// Back telemetry: a chip lasts 160 cycles, and the valid strobe of a frame comes 113 to 122 cycles
// after its last chip starts
constexpr uint64_t kBackChipCycles = 160;
constexpr uint64_t kBackFrameChips = 96;
constexpr uint64_t kBackDecisionCycles = 118;

// The receiver dates a frame by its first chip, which is on the line from phase 9 of the slot
constexpr uint64_t kFirstChipPhase = kFrameStartPhase + 1;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%X", value);
  return text;
}

int64_t sign_extend(int64_t value, int bits) {
  const int64_t mask = (int64_t{1} << bits) - 1;
  value &= mask;
  return (value & (int64_t{1} << (bits - 1))) ? value - (mask + 1) : value;
}

long count_code(const std::vector<LogEntry>& log, int code) {
  long count = 0;
  for (auto& entry : log) count += entry.code == code;
  return count;
}

bool wait_swap(Harness& h, uint64_t timeout) {
  return h.run_until([&] { return !(h.read(kRegMapStatus) & kMapStatusSwapPending); }, timeout);
}

// boot, commit, and run from a map already in use until the first pulse
bool bring_up(Harness& h, const MapDesc& map, uint32_t extra_ctrl = 0) {
  h.boot();
  if (!h.commit(map)) return false;
  h.expect(wait_swap(h, 20L * kSlotCycles), "the first map is in use within 20 slots of its verdict");
  h.start_run(extra_ctrl);
  const bool stim = h.wait_for_stim(40 * kMs);
  h.expect(stim, "stimulation starts within 40 ms of RUN");
  return stim;
}

// An access that must end with PSLVERR and read data 0
void expect_refused(Harness& h, bool write, uint32_t address, uint32_t data, int strobe, const std::string& what) {
  const ApbResult result = h.apb(write, address, data, strobe);
  h.expect(result.error, what + ": PSLVERR (" + (write ? "write " : "read ") + hex(address) + ")");
  if (!write) h.expect(result.data == 0, what + ": read data 0 with the error");
}

// APB outputs of the current cycle, settled with the clock low as the harness samples them
struct PinSample {
  int ready = 0;
  int error = 0;
  uint32_t data = 0;
};

PinSample settle(Harness& h) {
  h.top->clk_i = 0;
  h.top->eval();
  PinSample sample;
  sample.ready = h.top->pready_o;
  sample.error = h.top->pslverr_o;
  sample.data = h.top->prdata_o;
  return sample;
}

void bus_idle(Harness& h) {
  h.top->psel_i = 0;
  h.top->penable_i = 0;
}

// Holds the access phase for up to 10 cycles; the cycle in which PREADY came, or 0
uint64_t hold_until_ready(Harness& h, PinSample& completed) {
  uint64_t done = 0;
  for (int i = 0; i < 10 && !done; ++i) {
    const PinSample sample = settle(h);
    if (sample.ready) {
      done = h.cycle;
      completed = sample;
    }
    h.step();
  }
  bus_idle(h);
  return done;
}

// Frames from a cycle on, grouped into playing frames at each first_slot flag
std::vector<std::vector<FwdFrame>> playing_frames(const Harness& h, uint64_t from) {
  std::vector<std::vector<FwdFrame>> groups;
  for (auto& frame : h.frames) {
    if (frame.start_cycle < from) continue;
    if (frame.first_slot()) groups.emplace_back();
    if (!groups.empty()) groups.back().push_back(frame);
  }
  return groups;
}

// ---------------------------------------------------------------------------------------------
// Noise reduction and gain offsets, held against the formulas of the frame-half description

struct NoiseState {
  int64_t floor = 0;
  int64_t gain = 0;
};

// Which part of the target rule applied, and whether a slew limit held the gain back
enum NoiseTarget { kTargetOpen, kTargetSlope, kTargetFloor };
enum NoiseSlew { kSlewNone, kSlewUp, kSlewDown };

int64_t noise_step(const MapDesc& map, NoiseState& state, int64_t env, NoiseTarget& target_rule, NoiseSlew& slew) {
  state.floor = std::min<int64_t>(env, state.floor + map.nr_rise);
  const int64_t snr = env - state.floor;
  int64_t target = 0;
  target_rule = kTargetOpen;
  if (snr < map.nr_knee) {
    const int64_t cut = ((map.nr_knee - snr) * map.nr_slope + 128) >> 8;
    target = -std::min<int64_t>(cut, map.nr_floor);
    target_rule = cut >= map.nr_floor ? kTargetFloor : kTargetSlope;
  }
  const int64_t gap = target - state.gain;
  slew = kSlewNone;
  if (gap > map.nr_slew_up) {
    state.gain += map.nr_slew_up;
    slew = kSlewUp;
  } else if (gap < -static_cast<int64_t>(map.nr_slew_down)) {
    state.gain -= map.nr_slew_down;
    slew = kSlewDown;
  } else {
    state.gain = target;
  }
  return state.gain;
}

int loudness_level(const MapDesc& map, const MapDerived& derived, int chan, int64_t env, int64_t gain) {
  const ChanDesc& desc = map.chan[chan];
  if (desc.electrode >= kNumChannels) return 0;
  const ElecDesc& electrode = map.elec[desc.electrode];
  const int64_t x = env + gain + desc.gain_offset;
  const int64_t w = ((x - map.win_base) * map.win_recip) >> 12;
  const int64_t u = std::clamp<int64_t>(w, 0, 65536);
  const int i = static_cast<int>(u >> 11);
  const int64_t frac = u & 2047;
  const int64_t point = i == 32 ? map.loud_tab[32]
                                : map.loud_tab[i] + (((map.loud_tab[i + 1] - map.loud_tab[i]) * frac) >> 11);
  const int64_t raw = electrode.t_level + (((electrode.c_level - electrode.t_level) * point + 16384) >> 15);
  const int64_t level =
      std::min<int64_t>({raw, electrode.c_level, std::max(0, derived.charge_level[desc.electrode])});
  return static_cast<int>(std::max<int64_t>(0, level));
}

}  // namespace

int test_noise_reduction(Harness& h) {
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const int tone_chan = 3;
  MapSpec spec = cis_spec(6, 6);
  spec.win_base_dbfs = -80.0;
  spec.win_width_db = 80.0;
  MapDesc map = make_map(spec);
  map.nr_knee = 8192;
  map.nr_rise = 4096;
  map.nr_slope = 192;
  map.nr_floor = 6144;
  map.nr_slew_up = 1024;
  map.nr_slew_down = 512;
  map.chan[tone_chan].gain_offset = -2048;
  map.chan[1].gain_offset = 4096;
  const std::string verdict = check_map(map);
  h.expect(verdict.empty(), "noise-reduction map is legal" + (verdict.empty() ? std::string() : ": " + verdict));
  const MapDerived derived = derive(map);

  std::array<NoiseState, kNumChannels> state{};
  std::array<int64_t, kNumChannels> env{};
  std::array<int64_t, kNumChannels> gain{};
  std::array<bool, kNumChannels> pending{};
  std::array<long, 3> targets{};
  std::array<long, 3> slews{};
  long noise_records = 0;
  long gain_errors = 0;
  long level_records = 0;
  long level_errors = 0;
  long tone_at_floor = 0;
  ProbeSubscription watch([&](const ProbeEvent& event) {
    const int c = event.chan;
    if (c < 0 || c >= kNumChannels) return;
    if (event.point == kProbeNoiseRed) {
      NoiseTarget target_rule = kTargetOpen;
      NoiseSlew slew = kSlewNone;
      const int64_t expected = noise_step(map, state[c], event.a, target_rule, slew);
      const int64_t got = sign_extend(event.b, 18);
      ++noise_records;
      ++targets[target_rule];
      ++slews[slew];
      tone_at_floor += c == tone_chan && got == -map.nr_floor;
      if (got != expected && ++gain_errors <= 8)
        std::printf("noise_reduction: cycle %llu channel %d env %lld gain %lld, expected %lld (floor %lld)\n",
                    static_cast<unsigned long long>(h.cycle), c, static_cast<long long>(event.a),
                    static_cast<long long>(got), static_cast<long long>(expected),
                    static_cast<long long>(state[c].floor));
      env[c] = event.a;
      gain[c] = got;
      pending[c] = true;
    } else if (event.point == kProbeLoudness && pending[c]) {
      pending[c] = false;
      const int expected = loudness_level(map, derived, c, env[c], gain[c]);
      ++level_records;
      const bool electrode_ok = map.chan[c].electrode >= kNumChannels || event.a == map.chan[c].electrode;
      if ((event.b != expected || !electrode_ok) && ++level_errors <= 8)
        std::printf("noise_reduction: cycle %llu channel %d electrode %lld level %lld, expected electrode %d level %d\n",
                    static_cast<unsigned long long>(h.cycle), c, static_cast<long long>(event.a),
                    static_cast<long long>(event.b), map.chan[c].electrode, expected);
    }
  });

  h.boot();
  h.load_coefficients(bank.words(), {});
  if (!h.commit(map)) return 1;
  h.expect(wait_swap(h, 20L * kSlotCycles), "map in use before RUN, so every pass runs under it");
  h.start_run();

  // silence, a tone on one channel, silence again and the tone once more
  h.run_slots(30L * map.frame_slots);
  h.pdm.source.set_tone(0.1, bank.center_hz[tone_chan]);
  h.run_slots(50L * map.frame_slots);
  h.pdm.source.kind = Source::kSilence;
  h.run_slots(15L * map.frame_slots);
  h.pdm.source.set_tone(0.1, bank.center_hz[tone_chan]);
  h.run_slots(10L * map.frame_slots);

  std::printf("noise_reduction: %ld gain records (targets open %ld, slope %ld, floor %ld; slewed up %ld, down %ld), %ld "
              "differ; %ld levels, %ld differ; tone channel at the floor in %ld passes; model compared %ld passes\n",
              noise_records, targets[kTargetOpen], targets[kTargetSlope], targets[kTargetFloor], slews[kSlewUp],
              slews[kSlewDown], gain_errors, level_records, level_errors, tone_at_floor, h.reference.passes_compared);
  h.expect(noise_records >= 24L * 90, "noise-reduction records of at least 90 passes seen by the probe");
  h.expect(gain_errors == 0, "every gain follows the floor, knee, slope, floor limit and slews of the specification");
  h.expect(level_errors == 0, "every level follows the loudness function with the gain and the channel's gain_offset");
  h.expect(targets[kTargetSlope] >= 3 && targets[kTargetFloor] >= 50 && slews[kSlewUp] >= 3 && slews[kSlewDown] >= 10,
           "the run reaches the slope, the attenuation floor and both slew limits");
  h.expect(tone_at_floor >= 10, "the steady tone is attenuated to nr_floor once the noise floor has caught up");
  h.expect(h.reference.passes_compared >= 80, "the reference model compared the passes");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Checker rules 1 to 16: each broken alone, and some together, on a map that plays meanwhile

namespace {

struct Verdict {
  bool done = false;
  bool accepted = false;
  int reason = -1;
  int index = -1;
};

Verdict commit_image(Harness& h, const MapImage& image) {
  for (int i = 0; i < kMapWords; ++i) h.write(kRegMapStaging + 4u * i, image[i]);
  h.write(kRegMapCommit, kCommitKey);
  Verdict verdict;
  uint32_t status = 0;
  verdict.done = h.run_until(
      [&] {
        status = h.read(kRegMapStatus);
        return !(status & kMapStatusBusy);
      },
      20000);
  verdict.accepted = status & kMapStatusAccepted;
  verdict.reason = static_cast<int>((status >> 2) & 0x1F);
  verdict.index = static_cast<int>((status >> 8) & 0xFF);
  return verdict;
}

struct RejectCase {
  const char* name;
  std::function<void(MapDesc&)> change;
  int reason;
  int index;
  bool bad_crc = false;
};

}  // namespace

int test_checker_reject(Harness& h) {
  MapSpec base_spec = cis_spec(8, 8);
  const MapDesc base = make_map(base_spec);
  const MapImage base_image = build_image(base);
  // channels 0 to 7 on electrodes 23 to 16, in order
  const std::vector<RejectCase> cases = {
      {"word 127 differs from the CRC", [](MapDesc&) {}, 1, 0, true},
      {"three channels", [](MapDesc& m) { for (int c = 3; c < 8; ++c) m.chan[c].enable = false; }, 2, 0},
      {"electrode 24 on channel 3", [](MapDesc& m) { m.chan[3].electrode = 24; }, 3, 3},
      {"channel 5 repeats the electrode of channel 2", [](MapDesc& m) { m.chan[5].electrode = m.chan[2].electrode; }, 3, 5},
      {"channel 6 on an electrode that is not enabled", [](MapDesc& m) { m.elec[m.chan[6].electrode].enable = false; }, 3, 6},
      {"electrode 24 on channels 3 and 6", [](MapDesc& m) { m.chan[3].electrode = 24; m.chan[6].electrode = 24; }, 3, 3},
      {"n-of-m with n = 0",
       [](MapDesc& m) {
         m.strategy = kNofM;
         m.n_select = 0;
       },
       4, 0},
      {"n-of-m with n above m (and P above F)",
       [](MapDesc& m) {
         m.strategy = kNofM;
         m.n_select = 9;
       },
       4, 0},
      {"channel 6 with order m", [](MapDesc& m) { m.chan[6].order = 8; }, 5, 6},
      {"channel 4 repeats the order of channel 1", [](MapDesc& m) { m.chan[4].order = m.chan[1].order; }, 5, 4},
      {"channel 2 with div_phase 2 at divider 2",
       [](MapDesc& m) {
         m.chan[2].div_code = 1;
         m.chan[2].div_phase = 2;
       },
       16, 2},
      {"F = 5 (and electrode rates too low)", [](MapDesc& m) { m.frame_slots = 5; }, 8, 0},
      {"F = 49", [](MapDesc& m) { m.frame_slots = 49; }, 8, 0},
      {"2 phase widths, gap and guard of 130 chips", [](MapDesc& m) { m.phase_width = 59; }, 9, 0},
      {"rate limit of the electrode of channel 3 at 2,999", [](MapDesc& m) { m.elec[m.chan[3].electrode].rate_limit = 2999; },
       10, 3},
      {"min_interval 9 above F x D of channel 1",
       [](MapDesc& m) {
         m.chan[0].div_code = 1;
         m.min_interval = 9;
       },
       11, 1},
      {"agg_rate_limit 23,999 for 24,000 pulses per second", [](MapDesc& m) { m.agg_rate_limit = 23999; }, 12, 0},
      {"win_recip off by two", [](MapDesc& m) { m.win_recip += 2; }, 13, 0},
      {"win_width below 8,192",
       [](MapDesc& m) {
         m.win_width = 8000;
         m.win_recip = 33554;
       },
       13, 0},
      {"nr_slope 257", [](MapDesc& m) { m.nr_slope = 257; }, 14, 0},
      {"table point 10 below point 9", [](MapDesc& m) { m.loud_tab[10] = m.loud_tab[9] - 1; }, 15, 10},
      {"table point 32 above 32,768", [](MapDesc& m) { m.loud_tab[32] = 32769; }, 15, 32},
      {"T above C on the electrode of channel 2", [](MapDesc& m) { m.elec[m.chan[2].electrode].t_level = 170; }, 6,
       21},
      {"slope above 16 steps per dB on the electrode of channel 4",
       [](MapDesc& m) {
         m.win_width = 8192;
         m.win_recip = 32768;
         m.elec[m.chan[4].electrode].t_level = 0;
         m.elec[m.chan[4].electrode].c_level = 250;
       },
       7, 19},
      {"nr_slope 257 and T above C",
       [](MapDesc& m) {
         m.nr_slope = 257;
         m.elec[m.chan[2].electrode].t_level = 170;
       },
       14, 0},
  };

  if (!bring_up(h, base)) return 1;
  h.run_slots(20);
  drain_log(h);
  h.write(kRegIrqStatus, kIrqAll);
  const uint64_t rejections_from = h.cycle;

  int passed = 0;
  for (const RejectCase& item : cases) {
    MapDesc map = base;
    item.change(map);
    MapImage image = build_image(map);
    if (item.bad_crc) image[127] ^= 1u << 9;
    else h.expect(!check_map(map).empty(), std::string(item.name) + ": the model's checker rejects the map as well");
    const Verdict verdict = commit_image(h, image);
    std::printf("checker_reject: %s, accepted %d, reason %d index %d, expected reason %d index %d\n", item.name,
                verdict.accepted, verdict.reason, verdict.index, item.reason, item.index);
    const bool right = verdict.done && !verdict.accepted && verdict.reason == item.reason && verdict.index == item.index;
    passed += right;
    h.expect(right, std::string(item.name) + ": rejected with reason " + std::to_string(item.reason) + " and index " +
                        std::to_string(item.index));
    if (verdict.accepted) {
      h.note(std::string(item.name) + ": accepted, waiting for its swap");
      wait_swap(h, 40L * kSlotCycles);
    }

    const uint32_t irq = h.read(kRegIrqStatus);
    h.expect(irq & kIrqMapDone, std::string(item.name) + ": IRQ_STATUS.MAP_DONE set by the verdict");
    h.write(kRegIrqStatus, kIrqMapDone);
    const std::vector<LogEntry> log = drain_log(h);
    long logged = 0;
    for (auto& entry : log)
      logged += entry.code == kEvMapRejected && entry.arg == static_cast<uint32_t>((item.reason << 8) | item.index);
    h.expect(logged == 1 && count_code(log, kEvMapAccepted) == 0 && count_code(log, 0x03) == 0,
             std::string(item.name) + ": one MapRejected with its reason and index, no swap");
    const uint32_t status = h.read(kRegStatus);
    h.expect(!(status & kStatusSwapPending) && h.read(kRegMapActive) == base_image[0] &&
                 h.read(kRegMapActive + 4u * 56) == base_image[56],
             std::string(item.name) + ": the map in use is unchanged");
  }
  const uint64_t rejections_to = h.cycle;
  h.run_slots(2L * base.frame_slots);
  h.expect(h.scoreboard.last_map_played == 0, "only the first map plays");
  // P = F, so every slot of the span carries a pulse of the first map
  const long span_slots = static_cast<long>((rejections_to - rejections_from) / kSlotCycles);
  const long span_stim = stim_to(h, -1, rejections_from + kSlotCycles, rejections_from + kSlotCycles * (span_slots + 1));
  std::printf("checker_reject: %ld STIM frames in the %ld slots of the rejections\n", span_stim, span_slots);
  h.expect(span_stim == span_slots, "stimulation goes on in every slot during the rejections");

  // an accepted map afterwards reports reason 0
  if (h.commit(base)) {
    const uint32_t status = h.read(kRegMapStatus);
    h.expect((status & kMapStatusAccepted) && ((status >> 2) & 0x1F) == 0 && ((status >> 8) & 0xFF) == 0,
             "an accepted map shows LAST_ACCEPTED with reason and index 0");
  }
  std::printf("checker_reject: %d of %zu rejections as specified\n", passed, cases.size());

  // reserved bits of the image are covered by the CRC and ignored by the datapath
  MapImage reserved = base_image;
  reserved[1] |= 0xFF000000u;
  reserved[3] |= 0xE0E0E0E0u;
  reserved[4] |= 0xFF000000u;
  reserved[6] |= 0xFE000000u;
  reserved[8] |= 0xFFFC0000u;
  reserved[15] |= 0xFFF00000u;
  for (int w = 21; w < 32; ++w) reserved[w] = 0xFFFFFFFFu ^ static_cast<uint32_t>(w);
  for (int e = 0; e < kNumChannels; ++e) reserved[80 + e] |= 0xFE000000u;
  reserved[120] |= 0xFFFF0000u;
  wait_swap(h, 40L * kSlotCycles);
  drain_log(h);
  const Verdict unsealed = commit_image(h, reserved);
  h.expect(!unsealed.accepted && unsealed.reason == 1, "reserved bits set after the CRC was computed are rejected by the CRC rule");
  reserved[127] = crc32_bytes(reinterpret_cast<const uint8_t*>(reserved.data()), 127 * 4);
  const uint64_t sealed_from = h.cycle;
  for (int i = 0; i < kMapWords; ++i) h.write(kRegMapStaging + 4u * i, reserved[i]);
  h.write(kRegMapCommit, kCommitKey);
  h.scoreboard.add_map(base, h.cycle);
  uint32_t verdict_status = 0;
  h.run_until([&] { return !((verdict_status = h.read(kRegMapStatus)) & kMapStatusBusy); }, 4000);
  h.expect(verdict_status & kMapStatusAccepted, "an image with reserved bits set and a matching CRC is accepted");
  h.expect(wait_swap(h, 40L * kSlotCycles), "its swap completes");
  h.run_slots(3L * base.frame_slots);
  bool stored = true;
  for (int w : {1, 3, 21, 31, 80, 120, 127}) stored = stored && h.read(kRegMapActive + 4u * w) == reserved[w];
  const std::vector<LogEntry> swap_log = drain_log(h);
  const long sealed_slots = static_cast<long>((h.cycle - sealed_from) / kSlotCycles) - 1;
  const long sealed_stim = stim_to(h, -1, sealed_from + kSlotCycles, sealed_from + kSlotCycles * (sealed_slots + 1));
  std::printf("checker_reject: image with reserved bits in use, %ld STIM frames in %ld slots\n", sealed_stim, sealed_slots);
  h.expect(stored, "MAP_ACTIVE holds the reserved bits as written");
  h.expect(count_code(swap_log, 0x03) == 1 && count_code(swap_log, 0x04) == 1, "the swap to it is logged");
  h.expect(sealed_stim == sealed_slots, "stimulation goes on in every slot, the reserved bits changing nothing");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Error responses of the host port, and the coefficient port's address and ECC behaviour

int test_apb_errors(Harness& h) {
  h.boot();
  h.run_slots(1);
  drain_log(h);

  // a rejected commit leaves one entry in the log, which erroneous accesses must not pop
  MapImage broken = build_image(make_map(cis_spec(8, 8)));
  broken[127] ^= 1;
  commit_image(h, broken);
  const uint32_t level = h.read(kRegEventCount) & 0x3F;
  h.expect(level >= 1, "a rejected commit leaves an entry in the log");

  // case 1: unmapped or unaligned addresses
  for (uint32_t address : {0x03Cu, 0x05Cu, 0x078u, 0x07Cu, 0x094u, 0x0C4u, 0x0CCu, 0x0ECu, 0x0FCu, 0x160u, 0x1FCu, 0x600u, 0xFFCu})
    expect_refused(h, false, address, 0, 0xF, "unmapped address");
  for (uint32_t address : {0x006u, 0x059u, 0x201u, 0x402u}) expect_refused(h, false, address, 0, 0xF, "unaligned address");
  expect_refused(h, true, 0x0FC, 0x1, 0xF, "write to an unmapped address");
  expect_refused(h, true, 0x005, kCtrlRun, 0xF, "unaligned write");
  h.expect((h.read(kRegEventCount) & 0x3F) == level, "a refused read of EVENT_DATA's neighbours pops nothing");

  // case 2: writes to read-only registers
  for (uint32_t address : std::initializer_list<uint32_t>{kRegId, kRegStatus, kRegFaultStatus, kRegMapStatus, kRegTimestamp, kRegFrameCount,
                           kRegEventCount, kRegEventTime, kRegEventData, kRegFaultTime, kRegFaultTime + 20, kRegLinkStatus,
                           kRegCmdStatus, kRegScrubStatus, kRegAcStatus, kRegAfcTapData, kRegAcCounts, kRegImpedance,
                           kRegImpedance + 92, kRegMapActive, kRegMapActive + 508})
    expect_refused(h, true, address, 0xFFFFFFFF, 0xF, "write to a read-only register");
  h.expect((h.read(kRegEventCount) & 0x3F) == level, "a refused write to EVENT_DATA pops nothing");
  h.expect(h.read(kRegId) == kBlockId && h.read(kRegMapActive) == 0, "read-only registers unchanged by refused writes");

  // case 3: strobes other than 4'hF
  for (int strobe : {0x0, 0x1, 0x7, 0xE}) expect_refused(h, true, kRegCtrl, kCtrlHostMute, strobe, "partial strobe");
  expect_refused(h, true, kRegWdogLoad, 0x55, 0x3, "partial strobe");
  h.expect(h.read(kRegCtrl) == 0 && h.read(kRegWdogLoad) == 0, "a write with partial strobes changes nothing");

  // write-only registers read 0 without an error
  for (uint32_t address : std::initializer_list<uint32_t>{kRegFaultClear, kRegMapCommit, kRegWdogKick, kRegCmdPush}) {
    const ApbResult result = h.apb(false, address, 0);
    h.expect(!result.error && result.data == 0, "read of write-only register " + hex(address) + " returns 0 without error");
  }
  // a wrong key starts nothing
  expect_refused(h, true, kRegMapCommit, kCommitKey ^ 1, 0xF, "MAP_COMMIT with a wrong key");
  h.expect(!(h.read(kRegMapStatus) & kMapStatusBusy) && (h.read(kRegEventCount) & 0x3F) == level,
           "a wrong commit key starts no check and logs nothing");
  drain_log(h);

  // unlisted bits read 0
  h.write(kRegIrqEnable, 0xFFFFFFFF);
  h.expect(h.read(kRegIrqEnable) == kIrqAll, "IRQ_ENABLE keeps bits 12:0 only");
  h.write(kRegIrqEnable, 0);
  h.write(kRegCoefAddr, 0x7FFFF005);
  h.expect(h.read(kRegCoefAddr) == 0x005, "COEF_ADDR keeps ADDRESS and AUTO_INCREMENT only");

  // case 9 and the auto increment
  h.write(kRegCoefAddr, 0xFFF);
  h.expect(h.read(kRegCoefAddr) == 0xFFF, "COEF_ADDR holds 4,095");
  expect_refused(h, false, kRegCoefData, 0, 0xF, "COEF_DATA read at address 4,095");
  h.write(kRegCoefAddr, 1664);
  expect_refused(h, false, kRegCoefData, 0, 0xF, "COEF_DATA read at address 1,664");
  expect_refused(h, true, kRegCoefData, 0x1111, 0xF, "COEF_DATA write at address 1,664");

  // the fitted-path words follow the filter words without a gap
  const uint32_t boundary_words[2] = {0x7FFF8001, 0xA5800001};
  h.write(kRegCoefAddr, 0x80000000u | 1535);
  h.write(kRegCoefData, boundary_words[0]);
  h.write(kRegCoefData, boundary_words[1]);
  h.expect(h.read(kRegCoefAddr) == (0x80000000u | 1537), "AUTO_INCREMENT steps from the filter words into the fitted paths");
  const uint32_t last_words[2] = {0x12345678, 0xFF7FFFFF};
  h.write(kRegCoefAddr, 0x80000000u | 1662);
  h.write(kRegCoefData, last_words[0]);
  h.write(kRegCoefData, last_words[1]);
  h.expect(h.read(kRegCoefAddr) == (0x80000000u | 1664), "AUTO_INCREMENT steps past the last word to 1,664");
  expect_refused(h, true, kRegCoefData, 0x2222, 0xF, "COEF_DATA write after the last word");
  h.expect(h.read(kRegCoefAddr) == (0x80000000u | 1664), "an access with an error does not increment the address");
  auto read_word = [&](uint32_t address) {
    h.write(kRegCoefAddr, address);
    return h.read(kRegCoefData);
  };
  h.expect(read_word(1535) == boundary_words[0] && read_word(1536) == boundary_words[1],
           "words 1,535 and 1,536 read back as written");
  h.expect(read_word(1662) == last_words[0] && read_word(1663) == last_words[1],
           "words 1,662 and 1,663 read back as written, bits 31:24 included");
  h.write(kRegCoefAddr, 0x80000000u | 20);
  h.read(kRegCoefData);
  h.expect(h.read(kRegCoefAddr) == (0x80000000u | 21), "a COEF_DATA read increments the address as well");

  // host reads of a word with one and with two flipped bits
  std::string reason;
  const int word = 1000;
  const uint32_t value = 0x0F0F1234;
  h.write(kRegCoefAddr, word);
  h.write(kRegCoefData, value);
  const bool single = flip_ram_bit(kCoefRam, word, 5, reason);
  h.expect(single, "single-bit injection: " + (single ? std::string("done") : reason));
  h.expect(h.read(kRegCoefData) == value, "a single-bit error is corrected on a host read");
  h.expect(!(h.read(kRegFaultStatus) & 0x1F), "no fault from a single-bit error");
  h.write(kRegCoefData, value);
  h.write(kRegIrqStatus, kIrqAll);
  drain_log(h);
  h.declare_outside_causes(kCauseRamDed);
  const bool two = flip_ram_bit(kCoefRam, word, 3, reason) && flip_ram_bit(kCoefRam, word, 17, reason);
  h.expect(two, "double-bit injection: " + (two ? std::string("done") : reason));
  const uint32_t raw = h.read(kRegCoefData);
  h.run_slots(1);
  std::printf("apb_errors: word %d written 0x%08X, read 0x%08X with two data bits flipped\n", word, value, raw);
  h.expect(raw == (value ^ 0x00020008u), "a double-bit error returns the uncorrected data bits");
  h.expect(h.read(kRegFaultStatus) & (1u << kFaultRamDed), "a host read that finds a double-bit error raises the RAM fault");
  h.expect(h.read(kRegIrqStatus) & kIrqFault, "IRQ_STATUS.FAULT set by the RAM fault");
  bool named = false;
  for (auto& entry : drain_log(h))
    named |= entry.code == kEvFaultRamDed && ((entry.arg >> 22) & 3) == 0 && static_cast<int>(entry.arg & 0xFFF) == word;
  h.expect(named, "FaultRamDed names coefficient word 1000");
  h.write(kRegCoefData, value);
  h.write(kRegFaultClear, 0x1F);
  h.expect(!(h.read(kRegFaultStatus) & 0x1F), "FAULT_CLEAR clears the RAM fault");

  // case 11: a stream field of 3
  h.write(kRegStreamSel0, 0x00000009);
  expect_refused(h, true, kRegStreamSel0, 0x0000000B, 0xF, "STREAM_SEL0 with a field of 3");
  expect_refused(h, true, kRegStreamSel1, 0x0000C000, 0xF, "STREAM_SEL1 with a field of 3");
  h.expect(h.read(kRegStreamSel0) == 0x9 && h.read(kRegStreamSel1) == 0, "refused stream selects change nothing");

  // case 13: opcodes other than STATUS_POLL and MEAS_SETUP
  for (uint32_t opcode : {0u, 1u, 4u, 9u, 15u})
    expect_refused(h, true, kRegCmdPush, (opcode << 24) | 0x42, 0xF, "CMD_PUSH with opcode " + std::to_string(opcode));
  h.expect((h.read(kRegCmdStatus) & kCmdLevelMask) == 0, "refused pushes queue nothing");

  // cases 7 and 10: coefficient access and stream selects while RUN is set
  h.write(kRegCtrl, kCtrlRun);
  h.write(kRegCoefAddr, word);
  expect_refused(h, false, kRegCoefData, 0, 0xF, "COEF_DATA read while RUN");
  expect_refused(h, true, kRegCoefData, 0x5555AAAA, 0xF, "COEF_DATA write while RUN");
  expect_refused(h, true, kRegStreamSel0, 0x1, 0xF, "STREAM_SEL0 write while RUN");
  expect_refused(h, true, kRegStreamSel1, 0x1, 0xF, "STREAM_SEL1 write while RUN");
  // the fitted-path words stay open while running
  h.write(kRegCoefAddr, 1600);
  const ApbResult fitted_write = h.apb(true, kRegCoefData, 0x00123456);
  const ApbResult fitted_read = h.apb(false, kRegCoefData, 0);
  h.expect(!fitted_write.error && !fitted_read.error && fitted_read.data == 0x00123456,
           "a fitted-path word is written and read back while RUN");
  h.write(kRegCoefAddr, word);
  h.write(kRegCtrl, 0);
  h.run_slots(1);
  h.expect(h.read(kRegCoefAddr) == static_cast<uint32_t>(word) && h.read(kRegCoefData) == value,
           "the coefficient is unchanged by the refused write");
  h.expect(h.read(kRegStreamSel0) == 0x9, "STREAM_SEL0 unchanged by the refused write");

  // a coefficient access while RUN is clear is served in a few cycles, and one that meets a pass that
  // was running when RUN was cleared waits for the end of that pass
  const ApbResult idle_read = h.apb(false, kRegCoefData, 0, 0xF, 0);
  h.expect(!idle_read.error && idle_read.data == value && idle_read.waits <= 8, "COEF_DATA served in a few cycles while idle");
  h.write(kRegStreamSel0, 0);
  if (!h.commit(make_map(cis_spec(6, 6)))) return 1;
  h.expect(wait_swap(h, 20L * kSlotCycles), "map in use");
  h.write(kRegCtrl, kCtrlRun);
  h.run_slots(7);
  h.expect(!h.frames.empty(), "frames on the link give the slot grid");
  if (h.frames.empty()) return 1;
  const uint64_t slot_zero = h.frames.front().start_cycle - kFirstChipPhase;
  const uint64_t first_tick = slot_zero + kComputePhase;
  const uint64_t tick = first_tick + ((h.cycle - first_tick) / (6ull * kSlotCycles) + 1) * 6ull * kSlotCycles;
  h.run_until([&] { return h.cycle + 1 >= tick + 100; }, 7L * kSlotCycles);
  h.apb(true, kRegCtrl, 0, 0xF, 0);
  const ApbResult held = h.apb(false, kRegCoefData, 0, 0xF, 0);
  std::printf("apb_errors: COEF_DATA read %lld cycles after a compute tick with RUN just cleared waited %d cycles\n",
              static_cast<long long>(held.done_cycle) - static_cast<long long>(tick), held.waits);
  h.expect(!held.error && held.data == value, "the held COEF_DATA read is served with the word");
  h.expect(held.waits >= 1200 && held.waits <= 1600, "the read waits for the end of the pass, about 1,540 cycles after its tick");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Interrupt causes, the STATUS and MAP_STATUS fields, command status and a run-time drop at issue

int test_status_events(Harness& h) {
  MapSpec spec = cis_spec(8, 10);
  const MapDesc map = make_map(spec);
  h.boot();
  drain_log(h);
  // the link starts lost, and whether that counts as a new fault for IRQ_STATUS.FAULT is left open
  uint32_t irq = h.read(kRegIrqStatus);
  std::printf("status_events: IRQ_STATUS 0x%X after reset\n", irq);
  h.expect((irq & ~(kIrqEvent | kIrqLinkChange | kIrqFault)) == 0, "no interrupt cause other than the link pending after reset");

  // MAP_DONE: accepted commit with only MAP_DONE enabled
  h.write(kRegIrqStatus, kIrqAll);
  h.write(kRegIrqEnable, kIrqMapDone);
  h.run(4);
  h.expect(!h.top->irq_o, "irq_o low with no enabled cause pending");
  if (!h.commit(map)) return 1;
  h.run(4);
  irq = h.read(kRegIrqStatus);
  h.expect((irq & kIrqMapDone) && h.top->irq_o, "MAP_DONE set by an accepted map and irq_o raised");
  h.write(kRegIrqStatus, kIrqAll & ~kIrqMapDone);
  h.expect(h.read(kRegIrqStatus) & kIrqMapDone, "writing 0 to MAP_DONE leaves it set");
  h.write(kRegIrqStatus, kIrqMapDone);
  h.run(4);
  h.expect(!(h.read(kRegIrqStatus) & kIrqMapDone) && !h.top->irq_o, "writing 1 clears MAP_DONE and irq_o falls");

  // CHECK_BUSY and MAP_DONE on a rejected map
  MapImage broken = build_image(map);
  broken[127] ^= 1;
  h.expect(wait_swap(h, 20L * kSlotCycles), "the first map is in use");
  for (int i = 0; i < kMapWords; ++i) h.write(kRegMapStaging + 4u * i, broken[i]);
  h.write(kRegMapCommit, kCommitKey);
  const ApbResult busy = h.apb(false, kRegStatus, 0, 0xF, 0);
  const ApbResult busy_map = h.apb(false, kRegMapStatus, 0, 0xF, 0);
  h.expect((busy.data & kStatusCheckBusy) && (busy_map.data & kMapStatusBusy), "STATUS.CHECK_BUSY and MAP_STATUS.CHECK_BUSY read 1 during the check");
  h.run_until([&] { return !(h.read(kRegMapStatus) & kMapStatusBusy); }, 4000);
  h.expect((h.read(kRegIrqStatus) & kIrqMapDone) && h.top->irq_o, "MAP_DONE set by a rejected map");
  h.expect(!(h.read(kRegStatus) & kStatusCheckBusy), "CHECK_BUSY clear after the verdict");
  h.write(kRegIrqStatus, kIrqAll);

  // LINK_CHANGE on the way to the lock, with STATUS.LINK_LOCKED following the state
  h.write(kRegIrqEnable, kIrqLinkChange);
  h.start_run();
  uint32_t link = 0;
  bool changed = false;
  long disagreements = 0;
  const bool locked = h.run_until(
      [&] {
        link = h.read(kRegLinkStatus);
        const uint32_t status = h.read(kRegStatus);
        const uint32_t again = h.read(kRegLinkStatus);
        if ((link & 3) == (again & 3)) disagreements += (((status & kStatusLinkLocked) != 0) != ((link & 3) == kStateLocked));
        if (!changed && (link & 3) != kStateLost) changed = (h.read(kRegIrqStatus) & kIrqLinkChange) && h.top->irq_o;
        return (link & 3) == kStateLocked;
      },
      30 * kMs);
  h.expect(locked, "link locked");
  h.expect(changed, "LINK_CHANGE set and irq_o raised when the state leaves lost");
  h.expect(disagreements == 0, "STATUS.LINK_LOCKED follows LINK_STATUS.STATE");
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(2L * map.frame_slots);

  // IMP_REPORT from the implant's reports, and STATUS while stimulating
  h.write(kRegIrqStatus, kIrqAll);
  h.write(kRegIrqEnable, kIrqImpReport);
  h.run_slots(12);
  h.expect((h.read(kRegIrqStatus) & kIrqImpReport) && h.top->irq_o, "IMP_REPORT set by an impedance report");
  uint32_t status = h.read(kRegStatus);
  const uint32_t map_status = h.read(kRegMapStatus);
  h.expect((status & kStatusReleaseArmed) && !(status & kStatusMuted) && !h.top->mute_o,
           "RELEASE_ARMED set and MUTED clear while stimulating");
  h.expect(((map_status >> 16) & 1) == ((status >> 7) & 1) && ((map_status >> 17) & 1) == ((status >> 8) & 1) &&
               (map_status & kMapStatusValid) && (status & kStatusMapValid) && !(map_status & kMapStatusSwapPending),
           "MAP_STATUS banks, MAP_VALID and SWAP_PENDING agree with STATUS");

  // EVENT is the log level and is not cleared by writing
  h.write(kRegIrqEnable, kIrqEvent);
  h.run(4);
  const bool events_waiting = (h.read(kRegEventCount) & 0x3F) != 0;
  h.expect(events_waiting, "the log holds the events of the lock");
  h.write(kRegIrqStatus, kIrqEvent);
  h.expect((h.read(kRegIrqStatus) & kIrqEvent) && h.top->irq_o, "EVENT stays set while the log holds entries");
  std::vector<LogEntry> log = drain_log(h);
  h.run(4);
  const uint32_t level_now = h.read(kRegEventCount) & 0x3F;
  h.expect(level_now == 0 && !(h.read(kRegIrqStatus) & kIrqEvent) && !h.top->irq_o, "EVENT and irq_o clear once the log is empty");
  h.expect(count_code(log, kEvLinkLocked) == 1, "LinkLocked logged once");

  // CMD_DONE and the numbers of the last command
  h.write(kRegIrqStatus, kIrqAll);
  h.write(kRegIrqEnable, kIrqCmdDone);
  const uint64_t push = h.cycle;
  h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdMeasSetup) << 24) | 0xABCDE);
  const bool done = h.run_until([&] { return (h.read(kRegCmdStatus) & (kCmdLastDone | kCmdLastFailed)) != 0; }, 20 * kMs);
  h.run(4);
  const uint32_t command = h.read(kRegCmdStatus);
  link = h.read(kRegLinkStatus);
  irq = h.read(kRegIrqStatus);
  int sequence = -1;
  int argument = -1;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= push && frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdMeasSetup) {
      sequence = frame.cmd_seq();
      argument = frame.cmd_arg();
    }
  std::printf("status_events: command seq %d arg 0x%X, CMD_STATUS 0x%X, LINK_STATUS 0x%X\n", sequence, argument, command,
              link);
  h.expect(done && (command & kCmdLastDone) && !(command & kCmdLastFailed), "the command is acknowledged");
  h.expect(argument == 0xABCDE, "the CMD frame carries the pushed argument");
  h.expect(sequence >= 0 && static_cast<int>((command >> 8) & 0xF) == sequence && static_cast<int>((link >> 4) & 0xF) == sequence,
           "CMD_STATUS.LAST_SEQ and LINK_STATUS.LAST_SEQ name the command's number");
  h.expect((command & kCmdLevelMask) == 0, "CMD_STATUS.LEVEL back to 0");
  h.expect((irq & kIrqCmdDone) && h.top->irq_o, "CMD_DONE set and irq_o raised");
  log = drain_log(h);
  long done_events = 0;
  for (auto& entry : log)
    done_events += entry.code == kEvCmdDone && entry.arg == static_cast<uint32_t>((sequence << 4) | kCmdMeasSetup);
  h.expect(done_events == 1, "CmdDone logged with the sequence in 7:4 and the opcode in 3:0");
  h.write(kRegIrqEnable, 0);

  // a run-time disable right after a boundary drops the entry of the last slot when it issues
  const MapDerived derived = derive(map);
  const int last_position = derived.pulses_per_frame - 1;
  const int electrode = map.chan[derived.order_chan[last_position]].electrode;
  const size_t seen = h.frames.size();
  h.run_until([&] { return h.frames.size() > seen && h.frames.back().first_slot(); }, 2L * map.frame_slots * kSlotCycles);
  const uint64_t boundary = h.frames.back().start_cycle;
  h.set_disable(1u << electrode);
  const uint64_t disabled_at = h.cycle;
  h.run_slots(2L * map.frame_slots);
  log = drain_log(h);
  long dropped = 0;
  long other_drops = 0;
  for (auto& entry : log) {
    if (entry.code != kEvPulseDropped) continue;
    if (entry.arg == static_cast<uint32_t>((2 << 8) | electrode)) ++dropped;
    else ++other_drops;
  }
  const long reached = stim_to(h, electrode, boundary + kSlotCycles);
  std::printf("status_events: electrode %d disabled %llu cycles after a boundary, %ld PulseDropped for it, %ld others, %ld "
              "STIM frames to it afterwards\n",
              electrode, static_cast<unsigned long long>(disabled_at - boundary), dropped, other_drops, reached);
  h.expect(dropped == 1 && other_drops == 0, "one PulseDropped with check 2 and the electrode, for the entry already listed");
  h.expect(reached == 0, "no STIM frame to the disabled electrode");
  h.set_disable(0);
  h.run_slots(2L * map.frame_slots);

  // Two swaps that move the electrodes of the last slots to the first, so min_interval (F here) drops
  // exactly four pulses at each new boundary. A staging write with its access phase in the boundary cycle
  // meets the pending swap and is refused, and one in the cycle after it is performed.
  MapDesc reversed = map;
  for (int c = 0; c < 8; ++c) reversed.chan[c].order = 7 - map.chan[c].order;
  h.expect(map.min_interval == map.frame_slots && reversed.min_interval == map.frame_slots, "both maps use min_interval = F");
  const uint64_t tick_base = (h.frames.back().start_cycle - kFirstChipPhase) % kSlotCycles;
  struct SwapCase {
    const MapDesc* target;
    int offset;
    std::array<int, 4> dropped;
  };
  const SwapCase swaps[2] = {{&reversed, 0, {16, 17, 18, 19}}, {&map, 1, {23, 22, 21, 20}}};
  const uint32_t staged_word = 0x5A5A0001;
  for (const SwapCase& swap : swaps) {
    drain_log(h);
    const int old_bank = (h.read(kRegStatus) >> 7) & 1;
    if (!h.commit(*swap.target)) return 1;
    uint64_t seen_at = 0;
    h.run_until(
        [&] {
          if (((h.read(kRegStatus) >> 7) & 1) == static_cast<uint32_t>(old_bank)) return false;
          seen_at = h.cycle;
          return true;
        },
        (map.frame_slots + 2L) * kSlotCycles);
    h.expect(seen_at != 0, "the compute side switches");
    const uint64_t boundary_tick = seen_at + 1 + (tick_base + kSlotCycles - (seen_at + 1) % kSlotCycles) % kSlotCycles;
    const uint64_t access = boundary_tick + static_cast<uint64_t>(swap.offset);
    h.run_until([&] { return h.cycle + 1 >= access; }, 2L * kSlotCycles);
    const ApbResult staged = h.apb(true, kRegMapStaging + 4 * 5, staged_word, 0xF, 0);
    const std::string label = "staging write " + std::to_string(swap.offset) + " cycles after the boundary slot tick: ";
    h.expect(staged.done_cycle - 1 == access, label + "access phase in the intended cycle");
    h.expect(staged.error == (swap.offset == 0), label + (swap.offset == 0 ? "refused while the swap is pending" : "performed"));
    h.run_slots(2L * map.frame_slots);
    const uint32_t staging = h.read(kRegMapStaging + 4 * 5);
    const MapImage old_image = build_image(swap.offset == 0 ? map : reversed);
    h.expect(staging == (swap.offset == 0 ? old_image[5] : staged_word), label + "staging bank word 5 as expected");
    log = drain_log(h);
    std::array<long, 24> drops{};
    long other = 0;
    for (auto& entry : log) {
      if (entry.code != kEvPulseDropped) continue;
      const int check = static_cast<int>((entry.arg >> 8) & 0xF);
      if (check == 3) ++drops[entry.arg & 0x1F];
      else ++other;
    }
    long right = 0;
    for (int electrode_dropped : swap.dropped) right += drops[electrode_dropped] == 1;
    long total = 0;
    for (long count : drops) total += count;
    std::printf("status_events: swap with the staging write %d cycles after the boundary (error %d), %ld PulseDropped "
                "with check 3 (%ld on the expected electrodes), %ld with another check\n",
                swap.offset, staged.error, total, right, other);
    h.expect(right == 4 && total == 4 && other == 0,
             "min_interval drops exactly the four pulses that come back too soon, with check 3 and their electrodes");
  }

  // impedance limits at their edges with IMP_AUTO_DISABLE set: only below imp_low and above imp_high
  const std::array<int, 4> edge_electrodes = {16, 17, 18, 19};
  const std::array<int, 4> edge_values = {map.imp_low - 1, map.imp_low, map.imp_high, map.imp_high + 1};
  for (int i = 0; i < 4; ++i) h.implant.options.impedance[edge_electrodes[i]] = edge_values[i];
  drain_log(h);
  h.write(kRegCtrl, kCtrlRun | kCtrlImpAutoDisable);
  uint32_t auto_mask = 0;
  const uint64_t watch_until = h.cycle + 80ull * kSlotCycles;
  while (h.cycle < watch_until) {
    const ApbResult read = h.apb(false, kRegElecAutoDisable, 0, 0xF, 0);
    if (read.data != auto_mask) {
      auto_mask = read.data;
      h.scoreboard.set_disable(h.disable_shadow | auto_mask, read.done_cycle - 2);
      h.safety.disable_history.push_back({read.done_cycle - 2, h.disable_shadow | auto_mask});
    }
  }
  bool reports_right = true;
  for (int i = 0; i < 4; ++i)
    reports_right = reports_right && (h.read(kRegImpedance + 4u * edge_electrodes[i]) & 0xFFF) ==
                                         (0xC00u | static_cast<uint32_t>(edge_values[i]));
  log = drain_log(h);
  long disables = 0;
  for (auto& entry : log) disables += entry.code == 0x35;
  std::printf("status_events: impedances %d, %d, %d and %d against limits %d and %d, ELEC_AUTO_DISABLE 0x%06X, %ld "
              "ImpDisable\n",
              edge_values[0], edge_values[1], edge_values[2], edge_values[3], map.imp_low, map.imp_high, auto_mask, disables);
  h.expect(reports_right, "IMPEDANCE holds each report with its valid and compliance bits");
  h.expect(auto_mask == ((1u << 16) | (1u << 19)), "only the reports below imp_low and above imp_high disable their electrodes");
  h.expect(disables == 2, "one ImpDisable for each of the two electrodes");
  for (int electrode_edge : edge_electrodes) h.implant.options.impedance[electrode_edge] = 50 + electrode_edge;
  h.write(kRegCtrl, kCtrlRun);
  h.write(kRegElecAutoDisable, auto_mask);
  h.scoreboard.set_disable(h.disable_shadow, h.cycle);
  h.safety.disable_history.push_back({h.cycle, h.disable_shadow});
  h.expect(h.read(kRegElecAutoDisable) == 0, "ELEC_AUTO_DISABLE cleared by writing 1");
  h.run_slots(2L * map.frame_slots);

  // HOST_MUTE drops RELEASE_ARMED and mutes
  h.write(kRegCtrl, kCtrlRun | kCtrlHostMute);
  h.run_slots(2);
  status = h.read(kRegStatus);
  h.expect(!(status & kStatusReleaseArmed) && (status & kStatusMuted) && h.top->mute_o,
           "HOST_MUTE clears RELEASE_ARMED and sets MUTED");
  const std::vector<LogEntry> mute_log = drain_log(h);
  long fault_entries = 0;
  for (auto& entry : mute_log) fault_entries += entry.code >= 0x80;
  h.expect(fault_entries == 0 && !(h.read(kRegFaultStatus) & 0x1F), "a host mute is not logged as a fault");
  h.write(kRegCtrl, kCtrlRun);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes after HOST_MUTE is cleared");
  h.expect(!(h.read(kRegStatus) & kStatusMuted), "MUTED clear again");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// A run-time disable written around the slot tick of a pulse on that electrode

int test_disable_race(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 10));
  if (!bring_up(h, map)) return 1;
  h.run_slots(2L * map.frame_slots);
  drain_log(h);

  // a disable written around the slot tick of a pulse: before it the scheduler drops the pulse, in the
  // tick cycle the framer sends IDLE without a fault, after it the pulse goes out
  const MapDerived derived = derive(map);
  const int race_position = 3;
  const int race_electrode = map.chan[derived.order_chan[race_position]].electrode;
  const int deltas[5] = {-2, -1, 0, 1, 2};
  for (int delta : deltas) {
    const size_t known = h.frames.size();
    h.run_until([&] { return h.frames.size() > known && h.frames.back().first_slot(); }, 2L * map.frame_slots * kSlotCycles);
    const uint64_t list_start = h.frames.back().start_cycle;
    const uint64_t tick = list_start - kFirstChipPhase + static_cast<uint64_t>(race_position) * kSlotCycles;
    drain_log(h);
    const uint64_t access = tick + static_cast<uint64_t>(static_cast<int64_t>(delta));
    h.run_until([&] { return h.cycle + 1 >= access; }, 4L * kSlotCycles);
    const ApbResult write = h.apb(true, kRegElecDisable, 1u << race_electrode, 0xF, 0);
    h.disable_shadow = 1u << race_electrode;
    h.scoreboard.set_disable(h.disable_shadow, write.done_cycle);
    h.safety.disable_history.push_back({write.done_cycle, h.disable_shadow});
    h.run_slots(race_position + 2L);
    const FwdFrame* slot_frame = nullptr;
    for (auto& frame : h.frames)
      if (frame.start_cycle == tick + kFirstChipPhase) slot_frame = &frame;
    const std::vector<LogEntry> log = drain_log(h);
    long race_drops = 0;
    for (auto& entry : log) race_drops += entry.code == kEvPulseDropped && entry.arg == static_cast<uint32_t>((2 << 8) | race_electrode);
    const bool stim = slot_frame && slot_frame->kind() == kFrameStim && slot_frame->electrode() == race_electrode;
    const bool idle = slot_frame && slot_frame->kind() == kFrameIdle;
    const uint32_t faults = h.read(kRegFaultStatus);
    std::printf("disable_race: disable of electrode %d written %d cycles from the slot tick of its pulse (access at %lld): "
                "%s, %ld PulseDropped, FAULT_STATUS 0x%X\n",
                race_electrode, delta, static_cast<long long>(write.done_cycle - 1) - static_cast<long long>(tick),
                stim ? "STIM" : idle ? "IDLE" : "no frame", race_drops, faults);
    const std::string label = "disable " + std::to_string(delta) + " cycles from the slot tick: ";
    h.expect(write.done_cycle - 1 == access, label + "access phase in the intended cycle");
    h.expect(!(faults & (1u << kFaultFramer)) && count_code(log, kEvFaultFramer) == 0, label + "no framer fault");
    if (delta < 0) h.expect(idle && race_drops == 1, label + "the scheduler drops the pulse and logs PulseDropped");
    else if (delta == 0) h.expect(idle && race_drops == 0, label + "the framer sends IDLE without an event");
    else h.expect(stim && race_drops == 0, label + "the pulse already issued goes out");
    h.set_disable(0);
    h.write(kRegFaultClear, 0x1F);
    h.run_slots(map.frame_slots);
  }

  h.expect(h.wait_for_stim(20 * kMs), "stimulation goes on");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// A pass held for more than a frame: its own list and the next are late, and each logs its overrun

int test_long_overrun(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 8));
  if (!bring_up(h, map)) return 1;
  h.run_slots(40);
  drain_log(h);

  // the compute tick of the list after the next boundary on the link
  const size_t known = h.frames.size();
  h.run_until([&] { return h.frames.size() > known && h.frames.back().first_slot(); }, 2L * map.frame_slots * kSlotCycles);
  const uint64_t frame_cycles = static_cast<uint64_t>(map.frame_slots) * kSlotCycles;
  const uint64_t seen_boundary = h.frames.back().start_cycle - kFirstChipPhase;
  const uint64_t tick = seen_boundary - kSlotCycles + kComputePhase + frame_cycles;
  const uint64_t boundary = tick - kComputePhase + kSlotCycles;

  // the MAC is held from 100 cycles into the pass until 1,300 cycles after the next compute tick
  h.run_until([&] { return h.cycle >= tick + 100; }, tick + 101 - h.cycle);
  set_probe_hooks(kHookFilterbankHold);
  const uint32_t list_number = h.read(kRegFrameCount);
  h.run_until([&] { return h.cycle >= tick + frame_cycles + 1300; }, frame_cycles + 1400);
  set_probe_hooks(0);
  h.run_slots(3L * map.frame_slots);

  long idle = 0;
  long stim = 0;
  long flags = 0;
  for (auto& frame : h.frames) {
    if (frame.start_cycle < boundary || frame.start_cycle >= boundary + 2 * frame_cycles) continue;
    idle += frame.kind() == kFrameIdle;
    stim += frame.kind() == kFrameStim;
    flags += frame.first_slot() &&
             ((frame.start_cycle - boundary - kFirstChipPhase) % frame_cycles == 0);
  }
  const std::vector<LogEntry> log = drain_log(h);
  std::vector<uint32_t> overruns;
  for (auto& entry : log)
    if (entry.code == 0x21) overruns.push_back(entry.arg);
  std::printf("long_overrun: list %u held past the next compute tick, %ld IDLE and %ld STIM frames in the two lists, "
              "%zu ListOverrun", list_number, idle, stim, overruns.size());
  for (uint32_t arg : overruns) std::printf(" %u", arg);
  std::printf("\n");
  h.expect(idle == 2L * map.frame_slots && stim == 0 && flags == 2, "both late lists play idle, each with its first_slot flag");
  h.expect(overruns.size() == 2 && overruns[0] == (list_number & 0xFFFFFF) && overruns[1] == ((list_number + 1) & 0xFFFFFF),
           "one ListOverrun for each late list, naming it");
  h.expect(first_stim_after(h, boundary + 2 * frame_cycles) != 0, "the list after them plays");
  h.expect(!(h.read(kRegFaultStatus) & 0x1F) && count_code(log, 0x22) == 0, "an overrun is no fault and poisons nothing");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// What each reset keeps and clears, the ports during a reset, and transfers that meet the block reset

int test_reset_state(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 8));
  h.boot();
  // channels 15 and 23 are not in the map, so their stream selects change nothing that plays
  h.write(kRegStreamSel0, 2u << 30);
  h.write(kRegStreamSel1, 1u << 14);
  h.write(kRegScrubCtrl, 100u << 16);
  if (!h.commit(map)) return 1;
  h.expect(wait_swap(h, 20L * kSlotCycles), "map in use");
  h.start_run(kCtrlImpAutoDisable);
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(24);

  // counters: one TIMESTAMP step per slot and one FRAME_COUNT step per frame, read at the same phase
  const ApbResult stamp_a = h.apb(false, kRegTimestamp, 0, 0xF, 0);
  const ApbResult count_a = h.apb(false, kRegFrameCount, 0, 0xF, 0);
  const uint64_t span = 4ull * map.frame_slots * kSlotCycles;
  const uint64_t setup_a = stamp_a.done_cycle - 2;
  h.run_until([&] { return h.cycle >= setup_a + span; }, span + 10);
  const ApbResult stamp_b = h.apb(false, kRegTimestamp, 0, 0xF, 0);
  const ApbResult count_b = h.apb(false, kRegFrameCount, 0, 0xF, 0);
  std::printf("reset_state: over %d slots TIMESTAMP %u -> %u, FRAME_COUNT %u -> %u\n", 4 * map.frame_slots, stamp_a.data,
              stamp_b.data, count_a.data, count_b.data);
  h.expect(stamp_b.data - stamp_a.data == static_cast<uint32_t>(4 * map.frame_slots), "TIMESTAMP counts every slot tick");
  h.expect(count_b.data - count_a.data == 4u, "FRAME_COUNT counts every compute tick, one per frame of F slots");

  // state that the soft reset must keep
  h.write(kRegIrqEnable, kIrqMapDone | kIrqLinkChange);
  h.set_disable(1u << 0);
  h.write(kRegCoefAddr, 0x123);
  h.declare_outside_causes(kCauseWatchdog);
  h.write(kRegWdogLoad, 1);
  h.write(kRegCtrl, kCtrlRun | kCtrlImpAutoDisable | kCtrlWdogEnable);
  h.expect(h.run_until([&] { return (h.read(kRegFaultStatus) & (1u << kFaultWatchdog)) != 0; }, 4L * kSlotCycles),
           "a watchdog fault to keep across the soft reset");
  h.write(kRegCtrl, kCtrlRun | kCtrlImpAutoDisable);
  h.write(kRegWdogLoad, 0x1234);
  h.run_slots(1);
  struct Kept {
    uint32_t address;
    const char* name;
    uint32_t mask;
    uint32_t value;
  };
  std::vector<Kept> kept = {
      {kRegCtrl, "CTRL", 0xFFFFFFFF, 0},
      {kRegIrqEnable, "IRQ_ENABLE", 0xFFFFFFFF, 0},
      {kRegFaultStatus, "FAULT_STATUS sticky bits", 0x1F, 0},
      {kRegElecDisable, "ELEC_DISABLE", 0xFFFFFFFF, 0},
      {kRegWdogLoad, "WDOG_LOAD", 0xFFFFFFFF, 0},
      {kRegCoefAddr, "COEF_ADDR", 0xFFFFFFFF, 0},
      {kRegStreamSel0, "STREAM_SEL0", 0xFFFFFFFF, 0},
      {kRegStreamSel1, "STREAM_SEL1", 0xFFFFFFFF, 0},
      {kRegScrubCtrl, "SCRUB_CTRL", 0xFFFFFFFF, 0},
      {kRegFaultTime + 4 * kFaultWatchdog, "FAULT_TIME[4]", 0xFFFFFFFF, 0},
      {kRegEventTime, "EVENT_TIME of the oldest entry", 0xFFFFFFFF, 0},
      {kRegMapStatus, "MAP_STATUS", 0xFFFFFFFF, 0},
      {kRegMapActive, "MAP_ACTIVE[0]", 0xFFFFFFFF, 0},
      {kRegMapActive + 4 * 127, "MAP_ACTIVE[127]", 0xFFFFFFFF, 0},
  };
  for (int c = 0; c < 8; ++c) kept.push_back({kRegImpedance + 4u * map.chan[c].electrode, "IMPEDANCE", 0xFFFFFFFF, 0});
  for (auto& item : kept) item.value = h.read(item.address) & item.mask;
  const uint32_t level_before = h.read(kRegEventCount) & 0x3F;
  h.expect(level_before > 0 && (kept[2].value & (1u << kFaultWatchdog)), "log entries and a sticky fault before the soft reset");
  const ApbResult stamp_before = h.apb(false, kRegTimestamp, 0, 0xF, 0);
  const ApbResult count_before = h.apb(false, kRegFrameCount, 0, 0xF, 0);

  // soft reset in mid-traffic, the outputs watched cycle by cycle
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
  const ApbResult soft = h.apb(true, kRegCtrl, kCtrlRun | kCtrlImpAutoDisable | kCtrlSoftReset, 0xF, 0);
  h.expect(!soft.error, "SOFT_RESET written");
  long pdm_high = 0;
  long link_high = 0;
  for (int i = 0; i < 16; ++i) {
    h.step();
    pdm_high += h.top->pdm_clk_o;
    link_high += h.top->link_tx_o;
  }
  std::printf("reset_state: during the soft reset pdm_clk_o high in %ld and link_tx_o high in %ld of 16 cycles\n", pdm_high,
              link_high);
  h.expect(pdm_high == 0 && link_high == 0, "pdm_clk_o and link_tx_o stay low while the datapath is in reset");
  const ApbResult first_after = h.apb(false, kRegLinkStatus, 0, 0xF, 0);
  h.expect(!first_after.error && (first_after.data & 3) == kStateLost && ((first_after.data >> 8) & 0xFF) == 0,
           "an access right after the soft reset is served, and the link restarts lost with VALID_FRAMES 0");
  for (auto& item : kept) {
    uint32_t expected = item.value;
    if (item.address == kRegCtrl) expected &= ~kCtrlSoftReset;
    const uint32_t now = h.read(item.address) & item.mask;
    h.expect(now == expected, std::string(item.name) + " kept by the soft reset (" + hex(item.value) + ", now " + hex(now) + ")");
  }
  h.expect((h.read(kRegEventCount) & 0x3F) >= level_before, "the event log keeps its entries");
  h.expect(h.read(kRegFaultStatus) & (1u << kFaultLinkLoss), "FAULT_STATUS shows the link loss after the soft reset");
  const ApbResult stamp_after = h.apb(false, kRegTimestamp, 0, 0xF, 0);
  const ApbResult count_after = h.apb(false, kRegFrameCount, 0, 0xF, 0);
  const uint64_t elapsed = stamp_after.done_cycle - stamp_before.done_cycle;
  const long stamp_step = static_cast<long>(stamp_after.data - stamp_before.data);
  const long count_step = static_cast<long>(count_after.data - count_before.data);
  std::printf("reset_state: TIMESTAMP %u -> %u and FRAME_COUNT %u -> %u over %llu cycles across the soft reset\n",
              stamp_before.data, stamp_after.data, count_before.data, count_after.data,
              static_cast<unsigned long long>(elapsed));
  h.expect(stamp_step >= static_cast<long>(elapsed / kSlotCycles) && stamp_step <= static_cast<long>(elapsed / kSlotCycles) + 1,
           "TIMESTAMP runs on through the soft reset");
  h.expect(count_step >= 0 && count_step <= 1, "FRAME_COUNT runs on through the soft reset");

  // back to stimulation
  h.write(kRegFaultClear, 0x1F);
  h.set_disable(0);
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes after the soft reset");
  h.run_slots(10);

  // soft reset while stopped: CMD_PUSH refused inside it, SOFT_RESET reads 1 for exactly 16 cycles,
  // and COEF_DATA refused until the history RAM is cleared 1,024 cycles after the reset ends
  h.write(kRegCtrl, 0);
  h.run_slots(4);
  const uint32_t probe_word = 0x0BADF00D;
  h.write(kRegCoefAddr, 7);
  h.write(kRegCoefData, probe_word);
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
  const ApbResult second = h.apb(true, kRegCtrl, kCtrlSoftReset, 0xF, 0);
  const uint64_t reset_start = second.done_cycle;
  const ApbResult push = h.apb(true, kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x11, 0xF, 0);
  h.expect(push.error, "CMD_PUSH refused while the datapath is in reset");
  // A read returns the value of its first access cycle and takes three cycles with its setup, so
  // one read is placed on the last reset cycle and the next one follows it at once.
  const ApbResult last = h.apb(false, kRegCtrl, 0, 0xF, static_cast<int>(reset_start + 14 - h.cycle));
  const uint64_t last_sampled = last.done_cycle - 1 - static_cast<uint64_t>(last.waits);
  const ApbResult after = h.apb(false, kRegCtrl, 0, 0xF, 0);
  const uint64_t after_sampled = after.done_cycle - 1 - static_cast<uint64_t>(after.waits);
  std::printf("reset_state: SOFT_RESET reads %u in the first access cycle %lld cycles after the write and %u %lld cycles after\n",
              (last.data >> 2) & 1, static_cast<long long>(last_sampled - reset_start),
              (after.data >> 2) & 1, static_cast<long long>(after_sampled - reset_start));
  h.expect(last_sampled == reset_start + 15 && (last.data & kCtrlSoftReset) && after_sampled <= reset_start + 18 &&
               !(after.data & kCtrlSoftReset),
           "SOFT_RESET reads 1 in the last of the 16 reset cycles and 0 after them");
  const ApbResult push_after = h.apb(true, kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x12, 0xF, 0);
  h.expect(!push_after.error, "CMD_PUSH served right after the soft reset ends");
  uint64_t first_served = 0;
  long refused = 0;
  ApbResult coef;
  for (int i = 0; i < 1000 && !first_served; ++i) {
    coef = h.apb(false, kRegCoefData, 0, 0xF, 0);
    if (coef.error) ++refused;
    else first_served = coef.done_cycle - 2 - static_cast<uint64_t>(coef.waits);
  }
  const long served_at = first_served ? static_cast<long>(first_served - reset_start) - 16 : -1;
  std::printf("reset_state: COEF_DATA refused %ld times, first served with its setup %ld cycles after the soft reset ended\n",
              refused, served_at);
  h.expect(refused > 0 && served_at >= 1020 && served_at <= 1030,
           "COEF_DATA refused until the history clearing ends 1,024 cycles after the soft reset");
  h.expect(!coef.error && coef.data == probe_word, "the coefficient survives the soft reset");

  // block reset with an ID read started inside it: held until the release, served one cycle late
  h.hold_reset(6);
  h.top->psel_i = 1;
  h.top->penable_i = 0;
  h.top->pwrite_i = 0;
  h.top->paddr_i = kRegId;
  h.top->pstrb_i = 0;
  h.step();
  h.top->penable_i = 1;
  int ready_in_reset = 0;
  for (int i = 0; i < 4; ++i) {
    ready_in_reset += settle(h).ready;
    h.step();
  }
  h.release_reset();
  h.scoreboard.forget_maps();
  h.safety.maps.clear();
  h.safety.map_cycles.clear();
  const uint64_t released = h.cycle;
  PinSample held;
  uint64_t done = hold_until_ready(h, held);
  std::printf("reset_state: ID read started in the reset completed %lld cycles after rst_ni rose, data 0x%08X\n",
              done ? static_cast<long long>(done - released) : -1LL, held.data);
  h.expect(ready_in_reset == 0, "PREADY low while the reset is asserted");
  // the request is captured in the first cycle out of reset and then runs its two access cycles
  h.expect(done == released + 4 && !held.error && held.data == kBlockId,
           "the held read completes in the third cycle out of reset, with the ID");

  // every register at its reset value; the first cycle out of reset is the slot tick of slot 0, which
  // TIMESTAMP has counted, and the first compute tick at phase 600 is still ahead
  struct ResetValue {
    uint32_t address;
    uint32_t value;
    uint32_t ignore;
  };
  std::vector<ResetValue> values = {
      {kRegTimestamp, 1, 0},   {kRegFrameCount, 0, 0},   {kRegId, kBlockId, 0},     {kRegCtrl, 0, 0},
      {kRegStatus, kStatusMuted, kStatusInitBusy},        {kRegIrqStatus, 0, kIrqFault},      {kRegIrqEnable, 0, 0},
      {kRegFaultStatus, 0x20, 0},                         {kRegMapStatus, 0, 0},      {kRegElecDisable, 0, 0},
      {kRegElecAutoDisable, 0, 0},                        {kRegWdogLoad, 0, 0},       {kRegCoefAddr, 0, 0},
      {kRegStreamSel0, 0, 0},  {kRegStreamSel1, 0, 0},   {kRegEventCount, 0, 0},    {kRegEventTime, 0, 0},
      {kRegEventData, 0, 0},   {kRegLinkStatus, 0, 0},   {kRegCmdStatus, 0, 0},     {kRegScrubCtrl, 0, 0},
      {kRegScrubStatus, 0, 0},
  };
  for (uint32_t f = 0; f < 6; ++f) values.push_back({kRegFaultTime + 4 * f, 0, 0});
  for (uint32_t e = 0; e < 24; ++e) values.push_back({kRegImpedance + 4 * e, 0, 0});
  for (uint32_t w = 0; w < kMapWords; ++w) {
    values.push_back({kRegMapActive + 4 * w, 0, 0});
    values.push_back({kRegMapStaging + 4 * w, 0, 0});
  }
  long wrong = 0;
  for (auto& item : values) {
    const uint32_t now = h.read(item.address) & ~item.ignore;
    if (now != item.value) {
      ++wrong;
      h.expect(false, "register " + hex(item.address) + " reads " + hex(now) + " after the block reset, not " + hex(item.value));
    }
  }
  std::printf("reset_state: %zu registers read after the block reset, %ld not at their reset value\n", values.size(), wrong);
  h.run_until([&] { return !(h.read(kRegStatus) & kStatusInitBusy); }, 4000);
  h.write(kRegCoefAddr, 7);
  h.expect(h.read(kRegCoefData) == 0, "the block reset zeroes the coefficient RAM");

  // block reset that cuts the access phase of a COEF_DATA read: held low, then refused by the RAM clearing
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
  h.top->psel_i = 1;
  h.top->penable_i = 0;
  h.top->pwrite_i = 0;
  h.top->paddr_i = kRegCoefData;
  h.step();
  h.top->penable_i = 1;
  h.top->rst_ni = 0;
  int ready_cut = 0;
  for (int i = 0; i < 6; ++i) {
    ready_cut += settle(h).ready;
    h.step();
  }
  h.release_reset();
  h.scoreboard.forget_maps();
  const uint64_t released_cut = h.cycle;
  PinSample cut;
  done = hold_until_ready(h, cut);
  std::printf("reset_state: COEF_DATA read cut by the reset completed %lld cycles after rst_ni rose, PSLVERR %d\n",
              done ? static_cast<long long>(done - released_cut) : -1LL, cut.error);
  h.expect(ready_cut == 0, "PREADY low through the reset that cut the access phase");
  h.expect(done == released_cut + 4 && cut.error && cut.data == 0,
           "the cut COEF_DATA read completes in the third cycle out of reset, refused while the RAMs are cleared");
  h.run_until([&] { return !(h.read(kRegStatus) & kStatusInitBusy); }, 4000);
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Accesses placed on the last cycle of each reset and of each RAM clearing, and on the cycle after

namespace {

// One access whose access phase starts in cycle access
ApbResult access_at(Harness& h, bool write, uint32_t address, uint32_t data, uint64_t access) {
  h.run_until([&] { return h.cycle + 1 >= access; }, access > h.cycle ? access - h.cycle : 1);
  const ApbResult result = h.apb(write, address, data, 0xF, 0);
  h.expect(result.done_cycle - 1 - static_cast<uint64_t>(result.waits) == access, "access phase in the intended cycle");
  return result;
}

}  // namespace

int test_reset_edges(Harness& h) {
  constexpr uint64_t kBlockClearCycles = 1536;
  constexpr uint64_t kSoftResetCycles = 16;
  constexpr uint64_t kHistoryClearCycles = 1024;

  // block reset: the clearing ends 1,536 cycles after the release, and an access in the next cycle is served
  struct BlockCase {
    const char* name;
    bool coefficient;
    int64_t offset;
  };
  const BlockCase block_cases[4] = {{"STATUS read in the last clearing cycle", false, -1},
                                    {"STATUS read in the cycle after the clearing", false, 0},
                                    {"COEF_DATA read in the last clearing cycle", true, -1},
                                    {"COEF_DATA read in the cycle after the clearing", true, 0}};
  for (const BlockCase& item : block_cases) {
    h.allow_cut_frame(h.cycle > kSlotCycles ? h.cycle - kSlotCycles : 0, h.cycle + 3 * kSlotCycles);
    h.hold_reset(8);
    h.release_reset();
    h.scoreboard.forget_maps();
    // the first cycle out of the internal reset, two cycles after rst_ni rises
    const uint64_t released = h.cycle + 2;
    const uint64_t cycle = released + kBlockClearCycles + static_cast<uint64_t>(item.offset);
    const std::string name = std::string("block reset, ") + item.name;
    if (item.coefficient) {
      const ApbResult read = access_at(h, false, kRegCoefData, 0, cycle);
      std::printf("reset_edges: %s, PSLVERR %d, data 0x%X, %d wait cycles\n", name.c_str(), read.error, read.data, read.waits);
      if (item.offset < 0) h.expect(read.error, name + ": refused while the RAMs are cleared");
      else h.expect(!read.error && read.data == 0, name + ": served, with the cleared word");
    } else {
      // a read returns the value of its first access cycle
      const ApbResult read = access_at(h, false, kRegStatus, 0, cycle);
      std::printf("reset_edges: %s, STATUS 0x%X\n", name.c_str(), read.data);
      h.expect(((read.data & kStatusInitBusy) != 0) == (item.offset < 0),
               name + (item.offset < 0 ? ": INIT_BUSY reads 1" : ": INIT_BUSY reads 0"));
    }
  }

  // soft reset: ports refused in its last cycle, CMD_PUSH served in the first cycle after it, and
  // COEF_DATA refused until the history clearing ends 1,024 cycles later
  h.run_until([&] { return !(h.read(kRegStatus) & kStatusInitBusy); }, 4000);
  const uint32_t word = 0x13572468;
  h.write(kRegCoefAddr, 9);
  h.write(kRegCoefData, word);
  struct SoftCase {
    const char* name;
    uint32_t address;
    int64_t offset;
    bool served;
  };
  const SoftCase soft_cases[6] = {
      {"CMD_PUSH in the last reset cycle", kRegCmdPush, static_cast<int64_t>(kSoftResetCycles) - 1, false},
      {"COEF_DATA in the last reset cycle", kRegCoefData, static_cast<int64_t>(kSoftResetCycles) - 1, false},
      {"CMD_PUSH in the first cycle after the reset", kRegCmdPush, static_cast<int64_t>(kSoftResetCycles), true},
      {"COEF_DATA in the first cycle after the reset", kRegCoefData, static_cast<int64_t>(kSoftResetCycles), false},
      {"COEF_DATA in the last history clearing cycle", kRegCoefData,
       static_cast<int64_t>(kSoftResetCycles + kHistoryClearCycles) - 1, false},
      {"COEF_DATA in the cycle after the history clearing", kRegCoefData,
       static_cast<int64_t>(kSoftResetCycles + kHistoryClearCycles), true},
  };
  for (const SoftCase& item : soft_cases) {
    h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
    const ApbResult soft = h.apb(true, kRegCtrl, kCtrlSoftReset, 0xF, 0);
    // the datapath reset runs in the 16 cycles from the cycle after the write
    const uint64_t first = soft.done_cycle;
    const bool push = item.address == kRegCmdPush;
    const ApbResult result = access_at(h, push, item.address, push ? (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x99 : 0,
                                       first + static_cast<uint64_t>(item.offset));
    const std::string name = std::string("soft reset, ") + item.name;
    std::printf("reset_edges: %s, PSLVERR %d, data 0x%X\n", name.c_str(), result.error, result.data);
    h.expect(result.error == !item.served, name + (item.served ? ": served" : ": refused"));
    if (item.served && !push) h.expect(result.data == word, name + ": the coefficient kept across the soft reset");
    h.run(kHistoryClearCycles + 200);
  }
  return 0;
}

// ---------------------------------------------------------------------------------------------
// The link loss timeout of the map (12 slots, and 0 and 40 both meaning 36), a command whose ack is
// pending at the loss, and a status frame in which the implant reports itself not locked

namespace {

struct BackFrame {
  uint64_t start = 0;
  uint32_t head = 0;
};

// The valid strobe of a back frame, in the middle of the receiver's window after its last chip starts
uint64_t back_decision(const BackFrame& frame) {
  return frame.start + (kBackFrameChips - 1) * kBackChipCycles + kBackDecisionCycles;
}

// Cycle at which LINK_STATUS first shows a state other than locked, 0 on time-out
uint64_t wait_unlocked(Harness& h, uint64_t timeout, uint32_t& stamp) {
  uint64_t lost = 0;
  h.run_until(
      [&] {
        if ((h.read(kRegLinkStatus) & 3) == kStateLocked) return false;
        lost = h.cycle;
        stamp = h.read(kRegTimestamp);
        return true;
      },
      timeout);
  return lost;
}

}  // namespace

int test_link_timeout(Harness& h) {
  std::vector<BackFrame> back;
  auto previous = h.implant.on_back_frame;
  h.implant.on_back_frame = [&back, previous](uint32_t head, bool corrupted, uint64_t start) {
    if (previous) previous(head, corrupted, start);
    back.push_back({start, head});
  };

  struct Case {
    int field;
    int slots;
  };
  const Case cases[3] = {{12, 12}, {0, 36}, {40, 36}};
  // two idle slots per frame, so a host command goes out while stimulating
  const MapDesc base = make_map(cis_spec(8, 10));
  bool first = true;
  for (const Case& item : cases) {
    const std::string name = "bt_timeout " + std::to_string(item.field);
    MapDesc map = base;
    map.bt_timeout = item.field;
    if (first) {
      if (!bring_up(h, map)) return 1;
    } else {
      if (!h.commit(map)) return 1;
      h.expect(wait_swap(h, 30L * kSlotCycles), name + ": swap completes");
    }
    h.run_slots(12);
    h.write(kRegFaultClear, 1u << kFaultLinkLoss);
    h.write(kRegIrqStatus, kIrqAll);
    drain_log(h);

    // the first case also sends a command whose ack the implant withholds
    const uint32_t pending_arg = 0x777;
    const long received = h.implant.commands_received;
    if (first) {
      h.implant.options.drop_acks = true;
      h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdMeasSetup) << 24) | pending_arg);
      h.expect(h.run_until([&] { return h.implant.commands_received > received; }, 20L * kSlotCycles),
               name + ": the command reaches the implant");
    }

    // the coil comes off just as a back frame starts, so the frame before it is the last valid one
    const size_t seen = back.size();
    h.run_until([&] { return back.size() > seen; }, 20000);
    h.declare_outside_causes(kCauseLinkLoss);
    h.implant.options.coil_off = true;
    const uint64_t off = h.cycle;
    if (back.size() < 2) h.abort_test("no back frame seen");
    const uint64_t valid_at = back_decision(back[back.size() - 2]);
    uint32_t stamp = 0;
    const uint64_t lost = wait_unlocked(h, 50L * kSlotCycles, stamp);
    h.run_slots(2);
    const uint64_t muted = mute_rise_after(h, off);
    const double slots = lost ? (static_cast<double>(lost) - static_cast<double>(valid_at)) / kSlotCycles : -1.0;
    std::printf("link_timeout: %s, link lost %.3f slots after the last valid back frame (timeout %d slots), muted %.3f ms "
                "after the coil came off\n",
                name.c_str(), slots, item.slots, muted ? (muted - off) / static_cast<double>(kMs) : -1.0);
    h.expect(lost != 0 && slots > item.slots - 1 && slots <= item.slots + 0.02,
             name + ": link lost at the slot tick that completes " + std::to_string(item.slots) + " slots without a valid frame");
    h.expect(muted != 0 && muted <= lost + kSlotCycles, name + ": mute within one slot of the loss");
    h.expect(muted != 0 && muted - off <= 2 * kMs, name + ": coil-off muted within 2 ms");
    const uint32_t faults = h.read(kRegFaultStatus);
    const uint32_t fault_time = h.read(kRegFaultTime + 4 * kFaultLinkLoss);
    const uint32_t irq = h.read(kRegIrqStatus);
    h.expect(faults & (1u << kFaultLinkLoss), name + ": FAULT_STATUS shows the link loss");
    h.expect(fault_time + 1 >= stamp && fault_time <= stamp, name + ": FAULT_TIME[5] holds the TIMESTAMP of the loss");
    h.expect((irq & kIrqFault) && (irq & kIrqLinkChange), name + ": IRQ_STATUS.FAULT and LINK_CHANGE set");
    std::vector<LogEntry> log = drain_log(h);
    long lost_events = 0;
    for (auto& entry : log)
      lost_events += entry.code == kEvLinkLost && entry.arg == 0 && entry.time >= fault_time && entry.time <= fault_time + 1;
    h.expect(lost_events == 1, name + ": one LinkLost logged at the loss");

    h.implant.options.coil_off = false;
    const uint64_t on = h.cycle;
    h.expect(h.wait_for_stim(40 * kMs), name + ": stimulation resumes");
    const uint64_t resumed = first_stim_after(h, on);
    h.expect(resumed != 0 && resumed - on <= 20 * kMs, name + ": stimulation within 20 ms of the coil coming back");

    if (first) {
      // the command waiting for its ack at the loss fails and is never sent again
      h.run_slots(map.cmd_timeout + 4L);
      for (auto& entry : drain_log(h)) log.push_back(entry);
      int sequence = -1;
      long repeats = 0;
      for (auto& frame : h.frames)
        if (frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdMeasSetup && frame.cmd_arg() == static_cast<int>(pending_arg)) {
          if (frame.start_cycle < off) sequence = frame.cmd_seq();
          else ++repeats;
        }
      const uint32_t command = h.read(kRegCmdStatus);
      long failed = 0;
      for (auto& entry : log)
        failed += entry.code == kEvCmdFailed && entry.arg == static_cast<uint32_t>((sequence << 4) | kCmdMeasSetup);
      std::printf("link_timeout: command seq %d pending at the loss, %ld repeats after it, CMD_STATUS 0x%X, %ld CmdFailed\n",
                  sequence, repeats, command, failed);
      h.expect(repeats == 0, "the command pending at the loss is not sent again after the re-lock");
      h.expect((command & kCmdLastFailed) && static_cast<int>((command >> 8) & 0xF) == sequence && failed == 1,
               "the command pending at the loss fails, with CmdFailed and LAST_FAILED");
      h.implant.options.drop_acks = false;
    }
    first = false;
  }

  // the implant stops hearing us but keeps answering: the first status frame that says so drops the link
  h.run_slots(12);
  drain_log(h);
  const size_t before_deaf = back.size();
  const uint64_t deaf = h.cycle;
  h.declare_outside_causes(kCauseLinkLoss);
  h.implant.options.forward_error_rate = 1.0;
  uint32_t stamp = 0;
  const uint64_t lost = wait_unlocked(h, 120L * kSlotCycles, stamp);
  h.implant.options.forward_error_rate = 0.0;
  const BackFrame* telling = nullptr;
  long frames_before = 0;
  for (size_t i = before_deaf; i < back.size() && !telling; ++i) {
    const uint32_t kind = (back[i].head >> 20) & 0xF;
    if (kind == kBtStatus && !(back[i].head & 1)) telling = &back[i];
    else ++frames_before;
  }
  const long offset = telling && lost ? static_cast<long>(lost) - static_cast<long>(back_decision(*telling)) : -1;
  std::printf("link_timeout: implant deaf from cycle %llu, %ld valid back frames first, link lost %ld cycles after the "
              "decision of the status frame with the locked bit 0\n",
              static_cast<unsigned long long>(deaf), frames_before, offset);
  h.expect(telling != nullptr, "the implant sends a status frame with the locked bit 0");
  h.expect(lost != 0 && offset >= -10 && offset <= 30, "that status frame returns the supervisor to lost at once");
  const std::vector<LogEntry> log = drain_log(h);
  h.expect(count_code(log, kEvLinkLost) == 1 && count_code(log, 0x34) == 0, "one LinkLost and no back-telemetry CRC error");
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes once the implant hears us again");
  h.implant.on_back_frame = previous;
  return 0;
}

// ---------------------------------------------------------------------------------------------
// The command queue: four entries, a full queue refused, order, CmdDone and CmdFailed arguments,
// and the re-lock after 15 failed commands in a row

namespace {

// Pushes one command, retrying a push that finds the previous one not yet taken
bool push_command(Harness& h, uint32_t opcode, uint32_t argument) {
  for (int attempt = 0; attempt < 4; ++attempt) {
    const ApbResult result = h.apb(true, kRegCmdPush, (opcode << 24) | argument, 0xF, 20);
    if (!result.error) return true;
    h.run(200);
  }
  return false;
}

}  // namespace

int test_command_queue(Harness& h) {
  MapDesc map = make_map(cis_spec(6, 6));
  map.cmd_timeout = 32;
  map.cmd_retries = 0;
  if (!bring_up(h, map)) return 1;
  h.run_slots(12);
  drain_log(h);

  // four commands wait while every slot carries a pulse, and a fifth is refused
  const uint64_t first_push = h.cycle;
  int pushed = 0;
  for (int i = 0; i < 4; ++i) pushed += push_command(h, i % 2 ? kCmdMeasSetup : kCmdStatusPoll, 0x100 + i);
  // WAITING shows once the supervisor has met a slot that carries a pulse
  h.run_slots(2);
  uint32_t command = h.read(kRegCmdStatus);
  h.expect(pushed == 4 && (command & kCmdLevelMask) == 4 && (command & kCmdWaiting) && (h.read(kRegStatus) & kStatusCmdWaiting),
           "four commands queued and waiting (CMD_STATUS " + hex(command) + ")");
  expect_refused(h, true, kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x1FF, 0xF,
                 "CMD_PUSH with four commands queued");
  h.expect((h.read(kRegCmdStatus) & kCmdLevelMask) == 4, "the refused push leaves four commands");

  h.write(kRegCtrl, kCtrlRun | kCtrlHostMute);
  const bool drained = h.run_until(
      [&] {
        command = h.read(kRegCmdStatus);
        return (command & kCmdLevelMask) == 0 && (command & (kCmdLastDone | kCmdLastFailed));
      },
      40 * kMs);
  h.run_slots(2);
  std::vector<FwdFrame> sent;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= first_push && frame.kind() == kFrameCmd && frame.cmd_opcode() != kCmdRelock) sent.push_back(frame);
  bool in_order = sent.size() == 4;
  for (size_t i = 0; i < sent.size() && in_order; ++i)
    in_order = sent[i].cmd_arg() == static_cast<int>(0x100 + i) &&
               sent[i].cmd_opcode() == static_cast<int>(i % 2 ? kCmdMeasSetup : kCmdStatusPoll);
  h.expect(drained && (command & kCmdLastDone), "the queue drains once the host mutes, the last command acknowledged");
  h.expect(in_order, "the four commands go out once each, in push order with their arguments");
  std::vector<LogEntry> log = drain_log(h);
  std::vector<uint32_t> done_args;
  for (auto& entry : log)
    if (entry.code == kEvCmdDone) done_args.push_back(entry.arg);
  bool args_right = done_args.size() == sent.size();
  for (size_t i = 0; i < done_args.size() && args_right; ++i)
    args_right = done_args[i] == static_cast<uint32_t>((sent[i].cmd_seq() << 4) | sent[i].cmd_opcode());
  h.expect(args_right, "one CmdDone per command with its sequence and opcode");
  if (!sent.empty())
    h.expect(static_cast<int>((command >> 8) & 0xF) == sent.back().cmd_seq(), "CMD_STATUS.LAST_SEQ names the last command");

  // 15 host commands fail in a row; the 15th drops the link to lost and it re-locks
  const long relocks = h.implant.relock_commands;
  h.declare_outside_causes(kCauseLinkLoss);
  h.implant.options.drop_acks = true;
  int failures = 0;
  int failures_at_loss = -1;
  bool failure_seen = false;
  uint32_t failure_arg = 0;
  std::vector<LogEntry> link_log;
  int next = 0;
  const uint64_t limit = h.cycle + 60 * kMs;
  while (h.cycle < limit && failures_at_loss < 0) {
    if (next < 15 && (h.read(kRegCmdStatus) & kCmdLevelMask) < 2) {
      push_command(h, kCmdStatusPoll, 0x200 + static_cast<uint32_t>(next));
      ++next;
    }
    h.run_slots(1);
    for (auto& entry : drain_log(h)) {
      link_log.push_back(entry);
      if (entry.code != kEvCmdFailed) continue;
      ++failures;
      if (!failure_seen) failure_arg = entry.arg;
      failure_seen = true;
    }
    if ((h.read(kRegLinkStatus) & 3) != kStateLocked) failures_at_loss = failures;
  }
  h.implant.options.drop_acks = false;
  int first_failed_seq = -1;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= first_push && frame.kind() == kFrameCmd && frame.cmd_arg() == 0x200) {
      first_failed_seq = frame.cmd_seq();
      break;
    }
  std::printf("command_queue: link left the locked state after %d failed commands, first CmdFailed arg 0x%X\n",
              failures_at_loss, failure_arg);
  h.expect(failure_arg == static_cast<uint32_t>((first_failed_seq << 4) | kCmdStatusPoll),
           "CmdFailed carries the sequence and opcode of the failed command");
  h.expect(failures_at_loss == 15, "the link drops to lost with the 15th failed command in a row, not before");
  const bool relocked = h.run_until([&] { return (h.read(kRegLinkStatus) & 3) == kStateLocked; }, 40 * kMs);
  h.expect(relocked && h.implant.relock_commands > relocks, "the supervisor re-locks with a RELOCK");
  for (auto& entry : drain_log(h)) link_log.push_back(entry);
  h.expect(count_code(link_log, kEvLinkLost) == 1 && count_code(link_log, kEvLinkLocked) == 1,
           "one LinkLost and one LinkLocked logged");

  // a command after the re-lock is executed, not taken for a repeat
  const long executed = h.implant.commands_executed;
  const long duplicates = h.implant.duplicates;
  push_command(h, kCmdMeasSetup, 0x300);
  const bool done = h.run_until([&] { return (h.read(kRegCmdStatus) & kCmdLastDone) != 0; }, 20 * kMs);
  h.expect(done && h.implant.commands_executed == executed + 1 && h.implant.duplicates == duplicates,
           "the implant executes the next command after the re-lock");
  h.write(kRegFaultClear, 0x1F);
  h.write(kRegCtrl, kCtrlRun);
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// RELOCK timing after reset and while the implant is silent

namespace {

std::vector<FwdFrame> relock_frames(const Harness& h, uint64_t from) {
  std::vector<FwdFrame> found;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= from && frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdRelock) found.push_back(frame);
  return found;
}

}  // namespace

int test_relock_period(Harness& h) {
  // the implant hears every RELOCK but cannot answer
  h.implant.options.telemetry_loss = true;
  h.boot();
  h.declare_outside_causes(kCauseLinkLoss);
  h.run_slots(150);
  // the first frame after the reset starts in slot 0
  const uint64_t slot_zero = h.frames.empty() ? 0 : h.frames.front().start_cycle - kFirstChipPhase;
  const std::vector<FwdFrame> relocks = relock_frames(h, 0);
  const long first_slot =
      relocks.empty() ? -1 : static_cast<long>((relocks[0].start_cycle - kFirstChipPhase - slot_zero + kSlotCycles / 2) / kSlotCycles);
  long spacing_wrong = 0;
  long numbering_wrong = 0;
  std::vector<long> spacing;
  for (size_t i = 1; i < relocks.size(); ++i) {
    const uint64_t apart = relocks[i].start_cycle - relocks[i - 1].start_cycle;
    spacing.push_back(static_cast<long>(apart / kSlotCycles));
    spacing_wrong += apart != 36ull * kSlotCycles;
    numbering_wrong += relocks[i].cmd_seq() != ((relocks[i - 1].cmd_seq() + 1) & 0xF);
  }
  std::printf("relock_period: %zu RELOCK frames in 150 slots, the first in slot %ld after the reset, numbers", relocks.size(),
              first_slot);
  for (auto& frame : relocks) std::printf(" %d", frame.cmd_seq());
  std::printf(", slots apart");
  for (long apart : spacing) std::printf(" %ld", apart);
  std::printf("\n");
  h.expect(relocks.size() >= 3, "RELOCK repeated while the implant is silent");
  h.expect(first_slot >= 36 && first_slot <= 37, "the first RELOCK after 36 quiet slots");
  h.expect(spacing_wrong == 0, "RELOCK repeated every 36 slots");
  h.expect(numbering_wrong == 0 && !relocks.empty() && relocks[0].cmd_seq() == 0 && relocks[0].cmd_arg() == 0,
           "every RELOCK carries a new number, from 0 after the reset, and argument 0");
  h.expect((h.read(kRegLinkStatus) & 3) == kStateLost, "the link stays lost");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// The lock handshake frame by frame with a full command queue, VALID_FRAMES after a CRC error and
// after missing frames, and the loss timeout without a map

int test_link_relock(Harness& h) {
  std::vector<BackFrame> back;
  auto previous = h.implant.on_back_frame;
  h.implant.on_back_frame = [&back, previous](uint32_t head, bool corrupted, uint64_t start) {
    if (previous) previous(head, corrupted, start);
    back.push_back({start, head});
  };

  // four host commands fill the queue while the implant cannot answer: they wait, RELOCK does not
  h.implant.options.telemetry_loss = true;
  h.boot();
  h.declare_outside_causes(kCauseLinkLoss);
  int pushed = 0;
  for (int i = 0; i < 4; ++i) pushed += push_command(h, kCmdStatusPoll, 0x400 + static_cast<uint32_t>(i));
  h.run_slots(80);
  const uint32_t queued = h.read(kRegCmdStatus);
  long host_frames = 0;
  for (auto& frame : h.frames) host_frames += frame.kind() == kFrameCmd && frame.cmd_opcode() != kCmdRelock;
  const std::vector<FwdFrame> relocks = relock_frames(h, 0);
  std::printf("link_relock: %d commands pushed while lost, CMD_STATUS 0x%X, %zu RELOCK and %ld host command frames\n", pushed,
              queued, relocks.size(), host_frames);
  h.expect(pushed == 4 && (queued & kCmdLevelMask) == 4, "four host commands stay queued while the link is lost");
  h.expect(host_frames == 0, "no host command goes out while the link is lost");
  h.expect(relocks.size() >= 2, "RELOCK goes out with a full host queue");

  // the implant answers again: relocking at its relock ack, locked after four more valid frames
  const size_t answered_from = back.size();
  const long executed = h.implant.commands_executed;
  h.implant.options.telemetry_loss = false;
  uint64_t relocking = 0;
  uint64_t locked = 0;
  h.run_until(
      [&] {
        const ApbResult link = h.apb(false, kRegLinkStatus, 0, 0xF, 0);
        const uint64_t setup = link.done_cycle - 2;
        if ((link.data & 3) == 1 && !relocking) relocking = setup;
        if ((link.data & 3) == kStateLocked) locked = setup;
        return locked != 0;
      },
      60L * kSlotCycles);
  // the relock ack that moved the state, and the last RELOCK sent before it
  size_t ack = back.size();
  for (size_t i = answered_from; i < back.size(); ++i)
    if (((back[i].head >> 20) & 0xF) == kBtRelockAck && relocking && back_decision(back[i]) <= relocking + 20) ack = i;
  const bool framed = ack + 4 < back.size();
  int last_relock = -1;
  for (auto& frame : h.frames)
    if (framed && frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdRelock && frame.start_cycle < back[ack].start)
      last_relock = frame.cmd_seq();
  const long to_relocking = framed && relocking ? static_cast<long>(relocking) - static_cast<long>(back_decision(back[ack])) : -9999;
  const long to_locked = framed && locked ? static_cast<long>(locked) - static_cast<long>(back_decision(back[ack + 4])) : -9999;
  std::printf("link_relock: relocking %ld cycles after the relock ack's decision, locked %ld cycles after the fourth frame "
              "after it\n",
              to_relocking, to_locked);
  h.expect(framed && static_cast<int>((back[ack].head >> 16) & 0xF) == last_relock,
           "the relock ack carries the number of the last RELOCK");
  h.expect(to_relocking >= -10 && to_relocking <= 20, "relocking from the relock ack");
  h.expect(to_locked >= -10 && to_locked <= 20, "locked at the fourth valid frame after the relock ack, not counting the ack");

  // the queued commands go out after the lock, in order, each executed once
  const bool drained = h.run_until([&] { return (h.read(kRegCmdStatus) & kCmdLevelMask) == 0; }, 40 * kMs);
  h.run_slots(12);
  std::vector<int> arguments;
  for (auto& frame : h.frames)
    if (frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdStatusPoll) arguments.push_back(frame.cmd_arg());
  const bool in_order = arguments.size() == 4 && arguments[0] == 0x400 && arguments[1] == 0x401 && arguments[2] == 0x402 &&
                        arguments[3] == 0x403;
  h.expect(drained && in_order && h.implant.commands_executed == executed + 4,
           "the queued commands go out after the lock, in push order, each executed once");

  // VALID_FRAMES: counts valid frames, falls to 0 on a CRC error and after 8 slot ticks without a frame
  h.run_slots(24);
  const uint32_t counted = (h.read(kRegLinkStatus) >> 8) & 0xFF;
  drain_log(h);
  const long errors_before = h.implant.back_errors_injected;
  h.implant.options.back_error_rate = 1.0;
  h.run_until([&] { return h.implant.back_errors_injected > errors_before; }, 8L * kSlotCycles);
  h.implant.options.back_error_rate = 0.0;
  const BackFrame corrupted = back.back();
  h.run_until([&] { return h.cycle > back_decision(corrupted) + 30; }, 8L * kSlotCycles);
  const uint32_t after_error = h.read(kRegLinkStatus);
  const std::vector<LogEntry> log = drain_log(h);
  std::printf("link_relock: VALID_FRAMES %u before the corrupted frame, %u after it\n", counted, (after_error >> 8) & 0xFF);
  h.expect(counted >= 5, "VALID_FRAMES counts the valid frames");
  h.expect(((after_error >> 8) & 0xFF) == 0 && (after_error & 3) == kStateLocked, "a CRC error sets VALID_FRAMES to 0, the link stays locked");
  h.expect(count_code(log, 0x34) == 1, "one BtCrcError logged");
  h.run_slots(24);
  h.expect(((h.read(kRegLinkStatus) >> 8) & 0xFF) >= 3, "VALID_FRAMES counts again");

  // silence from the start of a frame, so the frame before it is the last valid one
  size_t silent_from = back.size();
  h.run_until([&] { return back.size() > silent_from; }, 8L * kSlotCycles);
  h.implant.options.telemetry_loss = true;
  uint64_t valid_at = back_decision(back[back.size() - 2]);
  uint64_t zero = 0;
  h.run_until(
      [&] {
        const ApbResult link = h.apb(false, kRegLinkStatus, 0, 0xF, 0);
        if (((link.data >> 8) & 0xFF) == 0) zero = link.done_cycle - 2;
        return zero != 0;
      },
      14L * kSlotCycles);
  const double zero_slots = zero ? (static_cast<double>(zero) - static_cast<double>(valid_at)) / kSlotCycles : -1.0;
  std::printf("link_relock: VALID_FRAMES fell to 0 %.3f slots after the last valid frame\n", zero_slots);
  h.expect(zero && zero_slots > 7.0 && zero_slots <= 8.02, "VALID_FRAMES falls to 0 at the eighth slot tick without a valid frame");
  h.expect((h.read(kRegLinkStatus) & 3) == kStateLocked, "the link stays locked within its timeout");

  // without a map the loss timeout is 36 slots
  h.implant.options.telemetry_loss = false;
  h.run_slots(30);
  silent_from = back.size();
  h.run_until([&] { return back.size() > silent_from; }, 8L * kSlotCycles);
  h.implant.options.telemetry_loss = true;
  valid_at = back_decision(back[back.size() - 2]);
  uint32_t stamp = 0;
  const uint64_t lost = wait_unlocked(h, 45L * kSlotCycles, stamp);
  const double lost_slots = lost ? (static_cast<double>(lost) - static_cast<double>(valid_at)) / kSlotCycles : -1.0;
  std::printf("link_relock: without a map the link was lost %.3f slots after the last valid frame\n", lost_slots);
  h.expect(lost && lost_slots > 35.0 && lost_slots <= 36.02, "without a map the link is lost after 36 slots without a valid frame");
  h.implant.options.telemetry_loss = false;
  h.run_slots(4);
  h.implant.on_back_frame = previous;
  return 0;
}

// ---------------------------------------------------------------------------------------------
// I2S words at the edges of the sample range and near zero

int test_i2s_format(Harness& h) {
  h.i2s.enabled = false;
  std::vector<std::pair<uint64_t, int64_t>> aux;
  ProbeSubscription watch([&](const ProbeEvent& event) {
    if (event.point == kProbeAux) aux.push_back({h.cycle, sign_extend(event.a, 24)});
  });
  h.i2s.source.kind = Source::kDc;
  h.i2s.source.amplitude = 0.0;

  // Boot holds rst_ni low for 16 cycles, and slot 0 starts two cycles after it rises.
  const uint64_t reset_start = h.cycle;
  h.boot();
  const uint64_t slot_zero = reset_start + 18;
  auto read_cycle = [&](long slot) { return slot_zero + static_cast<uint64_t>(slot) * kSlotCycles + 424; };
  h.run_slots(4);

  // Every push goes in at phase 423, so each read sees T = 0, the loop never moves the read
  // position off whole words, and every aux sample is one word taken whole. The first rising SCK
  // edge comes at t0, the 24th data edge of the first word at t0 + 1,000 and its push two cycles later.
  const int64_t earliest = static_cast<int64_t>(h.cycle) + 1;
  const int64_t wanted = static_cast<int64_t>(slot_zero) + 423 - 1002;
  const int64_t t0 = earliest + ((wanted - earliest) % kSlotCycles + kSlotCycles) % kSlotCycles;
  std::vector<std::pair<uint64_t, int64_t>> sent;
  h.i2s.on_word = [&](int32_t value) {
    sent.push_back({static_cast<uint64_t>(t0) + 1002 + sent.size() * kSlotCycles, value});
  };
  h.i2s.edge_offset = static_cast<int>(t0 % h.i2s.sck_half);
  h.i2s.sck = 0;
  h.i2s.ws = 0;
  h.i2s.sd = 0;
  h.i2s.bit_index = 0;
  h.run_until([&] { return h.cycle == static_cast<uint64_t>(t0); }, kSlotCycles);
  h.i2s.enabled = true;
  const long first_slot = static_cast<long>((static_cast<uint64_t>(t0) - slot_zero) / kSlotCycles);

  // the start read is the first whose cycle follows the 48th push
  h.run_until([&] { return sent.size() >= 48 && h.cycle > sent[47].first; }, 60L * kSlotCycles);
  long start_slot = first_slot;
  while (sent.size() >= 48 && read_cycle(start_slot) <= sent[47].first) ++start_slot;
  long words_at_start = 0;
  while (words_at_start < static_cast<long>(sent.size()) && sent[words_at_start].first < read_cycle(start_slot))
    ++words_at_start;

  // 24-bit words w, each of which is its own sample. The codec model's largest word is
  // 8388606, because it clamps its signal just below full scale.
  const std::array<std::pair<long, long>, 8> words = {
      std::make_pair(8388606L, 8388606L), std::make_pair(8388575L, 8388575L), std::make_pair(8388574L, 8388574L),
      std::make_pair(32L, 32L),           std::make_pair(1L, 1L),             std::make_pair(-1L, -1L),
      std::make_pair(-33L, -33L),         std::make_pair(-8388607L, -8388607L)};
  for (auto& word : words) {
    h.i2s.source.amplitude = static_cast<double>(word.first) / 8388607.0;
    h.run_slots(4);
  }

  // the last words come out 32 slots after their push
  h.i2s.source.amplitude = 0.0;
  h.run_slots(36);
  h.i2s.on_word = nullptr;
  const long last_slot = static_cast<long>((h.cycle - slot_zero) / kSlotCycles) - 1;

  // The read after the start delivers word W - 32 of the count at the start, and each later read
  // the next word.
  std::map<int64_t, std::pair<long, long>> by_word;
  long missing = 0;
  long zeros_wrong = 0;
  long compared = 0;
  long wrong = 0;
  for (long slot = first_slot + 1; slot <= last_slot; ++slot) {
    const uint64_t from = slot_zero + static_cast<uint64_t>(slot) * kSlotCycles;
    int found = 0;
    int64_t value = 0;
    for (auto& sample : aux)
      if (sample.first >= from && sample.first < from + kSlotCycles) {
        value = sample.second;
        ++found;
      }
    if (found != 1) {
      ++missing;
      continue;
    }
    if (slot <= start_slot) {
      zeros_wrong += value != 0;
      continue;
    }
    const long index = words_at_start - 33 + (slot - start_slot);
    if (index < 0 || index >= static_cast<long>(sent.size())) {
      ++missing;
      continue;
    }
    const int64_t expected = sent[static_cast<size_t>(index)].second;
    ++compared;
    wrong += value != expected;
    ++by_word[expected].first;
    by_word[expected].second += value == expected;
  }
  std::printf("i2s_format: resampler started at slot %ld after %ld words, %ld aux samples compared, %ld wrong\n",
              start_slot, words_at_start, compared, wrong);

  long words_wrong = 0;
  for (auto& word : words) {
    const std::pair<long, long> count = by_word[word.second];
    std::printf("i2s_format: word %ld, %ld of %ld aux samples equal %ld\n", word.first, count.second, count.first,
                word.second);
    words_wrong += count.first < 3 || count.second != count.first;
  }
  h.expect(missing == 0, "one aux sample in every slot");
  h.expect(zeros_wrong == 0, "aux stays 0 up to the start read");
  h.expect(wrong == 0, "every aux sample after the start is the word sent 32 slots before it, taken whole");
  h.expect(words_wrong == 0, "every edge word comes out at least three times, each time whole");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Watchdog edges: a period of 0, a kick after the first expiry, disable and enable, FAULT_TIME re-arm

namespace {

// Cycle in which the condition was first seen by back-to-back reads, 0 on time-out
uint64_t poll_until(Harness& h, uint32_t address, uint32_t mask, uint64_t timeout) {
  const uint64_t end = h.cycle + timeout;
  while (h.cycle < end) {
    const ApbResult result = h.apb(false, address, 0, 0xF, 0);
    if (result.data & mask) return result.done_cycle - 2;
  }
  return 0;
}

}  // namespace

int test_watchdog_edges(Harness& h) {
  h.boot();
  drain_log(h);
  h.declare_outside_causes(kCauseWatchdog);
  h.write(kRegIrqStatus, kIrqAll);

  // a load of 0 counts as 1: the first expiry one slot tick after the enable, the fault one later
  h.write(kRegWdogLoad, 0);
  const ApbResult enable = h.apb(true, kRegCtrl, kCtrlWdogEnable, 0xF, 0);
  const uint64_t first = poll_until(h, kRegIrqStatus, kIrqWdog, 3 * kSlotCycles);
  const uint64_t fault = poll_until(h, kRegFaultStatus, 1u << kFaultWatchdog, 3 * kSlotCycles);
  std::printf("watchdog_edges: load 0, first expiry %lld cycles after the enable, fault %lld cycles after it\n",
              first ? static_cast<long long>(first - enable.done_cycle) : -1LL,
              fault && first ? static_cast<long long>(fault - first) : -1LL);
  h.expect(first && first - enable.done_cycle <= static_cast<uint64_t>(kSlotCycles) + 4, "load 0: first expiry at the next slot tick");
  h.expect(first && fault && fault - first >= static_cast<uint64_t>(kSlotCycles) - 8 && fault - first <= static_cast<uint64_t>(kSlotCycles) + 8,
           "load 0: the fault one slot after the first expiry");
  h.run_slots(3);
  std::vector<LogEntry> log = drain_log(h);
  uint32_t first_time = 0;
  uint32_t fault_time = 0;
  for (auto& entry : log) {
    if (entry.code == kEvWatchdogFirst) first_time = entry.time;
    if (entry.code == kEvFaultWatchdog) fault_time = entry.time;
  }
  const uint32_t recorded = h.read(kRegFaultTime + 4 * kFaultWatchdog);
  h.expect(count_code(log, kEvWatchdogFirst) == 1 && count_code(log, kEvFaultWatchdog) == 1,
           "one WatchdogFirst and one watchdog fault, then the watchdog stops");
  h.expect(fault_time == first_time + 1, "the fault record one slot after WatchdogFirst");
  h.expect(recorded + 1 >= fault_time && recorded <= fault_time, "FAULT_TIME[4] holds the time of the fault");

  // the clear re-arms FAULT_TIME but leaves its value until the next occurrence
  h.write(kRegFaultClear, 1u << kFaultWatchdog);
  h.expect(!(h.read(kRegFaultStatus) & (1u << kFaultWatchdog)), "FAULT_CLEAR clears the watchdog fault");
  h.expect(h.read(kRegFaultTime + 4 * kFaultWatchdog) == recorded, "FAULT_TIME[4] keeps its value after the clear");

  // a kick restarts the count and clears the first-expiry state
  const uint32_t period = 3;
  h.write(kRegWdogLoad, period);
  h.write(kRegIrqStatus, kIrqAll);
  const ApbResult kick = h.apb(true, kRegWdogKick, kKickKey, 0xF, 0);
  const uint64_t expiry = poll_until(h, kRegIrqStatus, kIrqWdog, (period + 2) * kSlotCycles);
  const double expiry_slots = expiry ? static_cast<double>(expiry - kick.done_cycle) / kSlotCycles : -1.0;
  h.expect(expiry && expiry_slots > period - 1 && expiry_slots <= period + 0.01, "first expiry at the third slot tick after the kick");
  h.write(kRegWdogKick, kKickKey);
  h.run_slots(period + 1);
  log = drain_log(h);
  h.expect(count_code(log, kEvWatchdogFirst) == 2 && count_code(log, kEvFaultWatchdog) == 0,
           "after a kick the next expiry is a first expiry again, not a fault");
  h.run_slots(period + 1);
  log = drain_log(h);
  uint32_t second_fault = 0;
  for (auto& entry : log)
    if (entry.code == kEvFaultWatchdog) second_fault = entry.time;
  const uint32_t recorded_again = h.read(kRegFaultTime + 4 * kFaultWatchdog);
  std::printf("watchdog_edges: first fault at slot %u, second at slot %u, FAULT_TIME[4] %u then %u\n", fault_time, second_fault,
              recorded, recorded_again);
  h.expect(second_fault > fault_time, "a second expiry without a kick raises the fault again");
  h.expect(recorded_again + 1 >= second_fault && recorded_again <= second_fault,
           "the re-armed FAULT_TIME[4] records the new occurrence");
  h.write(kRegFaultClear, 1u << kFaultWatchdog);

  // setting WDOG_ENABLE starts the count from zero
  h.write(kRegCtrl, 0);
  h.write(kRegWdogKick, kKickKey);
  h.write(kRegCtrl, kCtrlWdogEnable);
  h.run(2 * kSlotCycles - 100);
  h.write(kRegCtrl, 0);
  h.run(kSlotCycles);
  drain_log(h);
  h.write(kRegIrqStatus, kIrqAll);
  const ApbResult again = h.apb(true, kRegCtrl, kCtrlWdogEnable, 0xF, 0);
  const uint64_t restart = poll_until(h, kRegIrqStatus, kIrqWdog, (period + 2) * kSlotCycles);
  const double restart_slots = restart ? static_cast<double>(restart - again.done_cycle) / kSlotCycles : -1.0;
  std::printf("watchdog_edges: enabled again after nearly 2 counted slots, first expiry %.3f slots later (period %u)\n", restart_slots,
              period);
  h.expect(restart && restart_slots > period - 1 && restart_slots <= period + 0.01,
           "the count restarts from zero when WDOG_ENABLE is set again");

  // disabled, nothing more happens
  h.write(kRegCtrl, 0);
  drain_log(h);
  h.run_slots(3L * period);
  log = drain_log(h);
  h.expect(count_code(log, kEvWatchdogFirst) == 0 && count_code(log, kEvFaultWatchdog) == 0, "a disabled watchdog raises nothing");
  h.write(kRegFaultClear, 0x1F);
  return 0;
}

// ---------------------------------------------------------------------------------------------
// A kick, an interrupt clear and a fault clear placed around the cycle of a watchdog expiry

namespace {

// Enables the watchdog away from a slot tick and returns the tick of its first expiry
uint64_t arm_watchdog(Harness& h, uint64_t tick_base, uint32_t period) {
  h.write(kRegCtrl, 0);
  h.write(kRegWdogLoad, period);
  h.write(kRegWdogKick, kKickKey);
  h.write(kRegIrqStatus, kIrqAll);
  drain_log(h);
  // the enable write lands near phase 1,000, far from both slot ticks around it
  const uint64_t phase = (h.cycle + kSlotCycles - tick_base) % kSlotCycles;
  h.run((1000 + kSlotCycles - phase) % kSlotCycles);
  const ApbResult enable = h.apb(true, kRegCtrl, kCtrlWdogEnable, 0xF, 0);
  const uint64_t first_tick = enable.done_cycle + (tick_base + kSlotCycles - enable.done_cycle % kSlotCycles) % kSlotCycles;
  return first_tick + static_cast<uint64_t>(period - 1) * kSlotCycles;
}

}  // namespace

int test_watchdog_race(Harness& h) {
  h.boot();
  h.run_slots(3);
  h.declare_outside_causes(kCauseWatchdog);
  h.expect(!h.frames.empty(), "frames on the link give the slot grid");
  if (h.frames.empty()) return 1;
  const uint64_t tick_base = (h.frames.front().start_cycle - kFirstChipPhase) % kSlotCycles;
  const uint32_t period = 2;
  const int deltas[5] = {-2, -1, 0, 1, 2};

  // a kick in the cycle in which the count expires restarts it, and the expiry is not counted
  for (int delta : deltas) {
    const uint64_t expiry = arm_watchdog(h, tick_base, period);
    const uint64_t access = expiry + static_cast<uint64_t>(static_cast<int64_t>(delta));
    h.run_until([&] { return h.cycle + 1 >= access; }, 3L * kSlotCycles * period);
    const ApbResult kick = h.apb(true, kRegWdogKick, kKickKey, 0xF, 0);
    h.run(kSlotCycles / 2);
    const bool counted = h.read(kRegIrqStatus) & kIrqWdog;
    // the next expiry shows whether the tick after the kick was counted
    uint64_t next = 0;
    h.run_until(
        [&] {
          const ApbResult read = h.apb(false, kRegIrqStatus, 0, 0xF, 0);
          if (read.data & kIrqWdog) next = read.done_cycle - 2;
          return next != 0;
        },
        static_cast<uint64_t>(period + 1) * kSlotCycles);
    if (counted) next = 0;
    const long next_slots = next ? static_cast<long>((next - expiry + kSlotCycles / 2) / kSlotCycles) : -1;
    std::printf("watchdog_race: kick %d cycles from the expiring tick (access at %lld), expiry counted %d, next expiry %ld "
                "slots after that tick\n",
                delta, static_cast<long long>(kick.done_cycle - 1) - static_cast<long long>(expiry), counted, next_slots);
    const std::string label = "kick " + std::to_string(delta) + " cycles from the expiry: ";
    h.expect(kick.done_cycle - 1 == access, label + "access phase in the intended cycle");
    h.expect(counted == (delta >= 1), label + (delta >= 1 ? "the expiry before it is counted" : "no expiry counted"));
    if (delta == 0) h.expect(next_slots == 2, label + "the count restarts, so the next expiry is a full period later");
    if (delta < 0) h.expect(next_slots == 1, label + "the expiring tick counts one after the kick");
  }

  // a cause and a clear of the same IRQ_STATUS bit in one cycle leave the bit set. The cycle in which
  // the expiry sets the bit is found first, from the first read that shows it, because the specification
  // leaves open how many cycles after the expiring tick that is.
  uint64_t shown = UINT64_MAX;
  for (int parity = 0; parity < 2; ++parity) {
    const uint64_t expiry = arm_watchdog(h, tick_base, period);
    h.run_until([&] { return h.cycle >= expiry - 6 + static_cast<uint64_t>(parity); }, 3L * kSlotCycles * period);
    for (int i = 0; i < 20; ++i) {
      const ApbResult read = h.apb(false, kRegIrqStatus, 0, 0xF, 0);
      if (read.data & kIrqWdog) {
        shown = std::min(shown, read.done_cycle - 2 - expiry);
        break;
      }
    }
  }
  h.expect(shown < 20, "IRQ_STATUS.WDOG shows within a few cycles of the expiring tick");
  if (shown >= 20) return 1;
  const uint64_t cause_offset = shown - 1;
  std::printf("watchdog_race: IRQ_STATUS.WDOG first reads 1 in the first access cycle %llu cycles after the expiring tick\n",
              static_cast<unsigned long long>(shown));
  for (int delta : {-1, 0, 1}) {
    const uint64_t expiry = arm_watchdog(h, tick_base, period);
    const uint64_t access = expiry + cause_offset + static_cast<uint64_t>(static_cast<int64_t>(delta));
    h.run_until([&] { return h.cycle + 1 >= access; }, 3L * kSlotCycles * period);
    const ApbResult clear = h.apb(true, kRegIrqStatus, kIrqWdog, 0xF, 0);
    h.run(kSlotCycles / 2);
    const bool still = h.read(kRegIrqStatus) & kIrqWdog;
    std::printf("watchdog_race: clear of IRQ_STATUS.WDOG %d cycles from the cycle that sets it (access at %lld), bit "
                "afterwards %d\n",
                delta, static_cast<long long>(clear.done_cycle - 1) - static_cast<long long>(expiry + cause_offset), still);
    const std::string label = "clear " + std::to_string(delta) + " cycles from the cause: ";
    h.expect(clear.done_cycle - 1 == access, label + "access phase in the intended cycle");
    h.expect(still == (delta <= 0), label + (delta <= 0 ? "the bit stays set" : "the bit is cleared"));
  }

  // a fault in the same cycle as its clear wins: the bit stays set, and the re-armed FAULT_TIME takes
  // the new occurrence. The cycle in which the second expiry sets the bit is found first.
  uint64_t fault_offset = UINT64_MAX;
  for (int parity = 0; parity < 2; ++parity) {
    h.write(kRegFaultClear, 1u << kFaultWatchdog);
    const uint64_t first = arm_watchdog(h, tick_base, period);
    const uint64_t fault_tick = first + static_cast<uint64_t>(period) * kSlotCycles;
    h.run_until([&] { return h.cycle >= fault_tick - 4 + static_cast<uint64_t>(parity); }, 3L * kSlotCycles * period);
    for (int i = 0; i < 40; ++i) {
      const ApbResult read = h.apb(false, kRegFaultStatus, 0, 0xF, 0);
      if (read.data & (1u << kFaultWatchdog)) {
        fault_offset = std::min(fault_offset, read.done_cycle - 2 - fault_tick);
        break;
      }
    }
  }
  h.expect(fault_offset < 60, "the watchdog fault shows in FAULT_STATUS within a few cycles of the second expiry");
  if (fault_offset >= 60) return 1;
  std::printf("watchdog_race: the watchdog fault first reads 1 in the setup cycle %llu cycles after the expiring tick\n",
              static_cast<unsigned long long>(fault_offset));
  for (int delta : {-1, 0, 1}) {
    const uint32_t time_before = h.read(kRegFaultTime + 4 * kFaultWatchdog);
    h.write(kRegWdogKick, kKickKey);
    const uint64_t kicked = h.cycle;
    const uint64_t next_first = kicked + (tick_base + kSlotCycles - kicked % kSlotCycles) % kSlotCycles +
                                static_cast<uint64_t>(period - 1) * kSlotCycles;
    const uint64_t next_fault = next_first + static_cast<uint64_t>(period) * kSlotCycles;
    // the clear lands one cycle before the bit shows, which is the cycle that sets it, or one earlier or later
    const uint64_t access = next_fault + fault_offset - 1 + static_cast<uint64_t>(static_cast<int64_t>(delta));
    h.run_until([&] { return h.cycle + 1 >= access; }, 4L * kSlotCycles * period);
    const ApbResult clear = h.apb(true, kRegFaultClear, 1u << kFaultWatchdog, 0xF, 0);
    h.run(kSlotCycles / 2);
    const bool set = h.read(kRegFaultStatus) & (1u << kFaultWatchdog);
    const uint32_t time_after = h.read(kRegFaultTime + 4 * kFaultWatchdog);
    std::printf("watchdog_race: FAULT_CLEAR %d cycles from the cycle that sets the fault (access at %lld), bit %d, "
                "FAULT_TIME[4] %u -> %u\n",
                delta, static_cast<long long>(clear.done_cycle - 1) - static_cast<long long>(next_fault + fault_offset - 1),
                set, time_before, time_after);
    const std::string label = "fault clear " + std::to_string(delta) + " cycles from the fault: ";
    h.expect(clear.done_cycle - 1 == access, label + "access phase in the intended cycle");
    if (delta <= 0)
      h.expect(set && time_after > time_before, label + "the fault wins, and FAULT_TIME records the new occurrence");
    else
      h.expect(!set && time_after == time_before, label + "the clear wins, and FAULT_TIME keeps its value");
  }
  h.write(kRegCtrl, 0);
  return 0;
}

// ---------------------------------------------------------------------------------------------
// A map verdict in the cycle of a compute tick, and one cycle before it

namespace {

// Writes the image and places the access phase of the commit in cycle access; returns when the bank
// used by the compute side changes, with the cycle of the first read that shows it
uint64_t commit_at(Harness& h, const MapDesc& map, uint64_t access, int old_bank, uint64_t timeout) {
  const MapImage image = build_image(map);
  for (int i = 0; i < kMapWords; ++i) h.write(kRegMapStaging + 4u * i, image[i]);
  h.run_until([&] { return h.cycle + 1 >= access; }, access > h.cycle ? access - h.cycle : 1);
  const ApbResult commit = h.apb(true, kRegMapCommit, kCommitKey, 0xF, 0);
  h.expect(!commit.error && commit.done_cycle - 1 == access, "commit access phase in the intended cycle");
  h.scoreboard.add_map(map, commit.done_cycle);
  h.safety.maps.push_back(map);
  h.safety.map_cycles.push_back(commit.done_cycle);
  uint64_t seen = 0;
  h.run_until(
      [&] {
        const ApbResult read = h.apb(false, kRegMapStatus, 0, 0xF, 0);
        if (((read.data >> 16) & 1) != static_cast<uint32_t>(old_bank) && (read.data & kMapStatusValid)) seen = read.done_cycle - 2;
        return seen != 0;
      },
      timeout);
  return seen;
}

}  // namespace

int test_commit_race(Harness& h) {
  h.boot();
  h.run_slots(2);
  h.expect(!h.frames.empty(), "frames on the link give the slot grid");
  if (h.frames.empty()) return 1;
  const uint64_t slot_zero = h.frames.front().start_cycle - kFirstChipPhase;
  // with no map and with an F = 6 map the compute ticks fall at phase 600 of every sixth slot from slot 0
  const uint64_t period = 6ull * kSlotCycles;
  auto tick_after = [&](uint64_t cycle) {
    const uint64_t first = slot_zero + kComputePhase;
    return first + ((cycle - first) / period + 1) * period;
  };
  const MapDesc first = make_map(cis_spec(6, 6));
  MapDesc second = first;
  second.phase_gap = first.phase_gap + 2;

  // verdict one cycle before the tick: this tick switches the compute side
  uint64_t tick = tick_after(h.cycle + 3000);
  uint64_t seen = commit_at(h, first, tick - 650, 0, 2 * period);
  std::printf("commit_race: verdict one cycle before a compute tick, compute side switched %lld cycles after it\n",
              seen ? static_cast<long long>(seen) - static_cast<long long>(tick) : -1LL);
  h.expect(seen > tick && seen <= tick + 20, "a verdict before the tick makes the swap at that tick");

  // verdict in the tick cycle: the swap waits for the next compute tick
  h.expect(wait_swap(h, 2 * period), "first swap completes");
  const int bank = (h.read(kRegStatus) >> 7) & 1;
  tick = tick_after(h.cycle + 3000);
  seen = commit_at(h, second, tick - 649, bank, 2 * period);
  std::printf("commit_race: verdict in the cycle of a compute tick, compute side switched %lld cycles after it\n",
              seen ? static_cast<long long>(seen) - static_cast<long long>(tick) : -1LL);
  h.expect(seen > tick + period && seen <= tick + period + 20, "a verdict in the tick cycle makes the swap at the next tick");
  h.expect(wait_swap(h, 2 * period), "second swap completes");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// The PDM clock against the slot phase, and the link line from the reset to the first frame

int test_port_timing(Harness& h) {
  h.hold_reset(16);
  h.release_reset();
  // the first cycle out of the internal reset is phase 0 of slot 0
  const uint64_t slot_zero = h.cycle + 2;
  std::vector<int> pdm;
  std::vector<int> line;
  for (int i = 0; i < 3 * kSlotCycles; ++i) {
    h.step();
    // registered outputs as they are during the cycle h.cycle
    pdm.push_back(h.top->pdm_clk_o);
    line.push_back(h.top->link_tx_o);
  }
  long pdm_wrong = 0;
  long line_early = 0;
  for (size_t i = 0; i < pdm.size(); ++i) {
    const uint64_t cycle = slot_zero - 1 + i;
    if (cycle < slot_zero) {
      pdm_wrong += pdm[i] != 0;
      line_early += line[i] != 0;
      continue;
    }
    const uint64_t phase = (cycle - slot_zero) % kSlotCycles;
    const uint64_t step = phase % 20;
    pdm_wrong += pdm[i] != (step >= 1 && step <= 10 ? 1 : 0);
    if (cycle - slot_zero < kFirstChipPhase) line_early += line[i] != 0;
  }
  // the sync pattern starts with a one, the first chip of the frame of slot 0
  const size_t first_chip = static_cast<size_t>(kFirstChipPhase + 1);
  std::printf("port_timing: pdm_clk_o off its phase pattern in %ld of %zu cycles, link_tx_o high %ld times before phase 9 "
              "of slot 0, first chip %d\n",
              pdm_wrong, pdm.size(), line_early, line[first_chip]);
  h.expect(pdm_wrong == 0, "pdm_clk_o is high exactly in phases 1 to 10 modulo 20 of every slot, and low in the reset");
  h.expect(line_early == 0 && line[first_chip] == 1,
           "link_tx_o stays low after the reset until the first chip of the frame of slot 0 at phase 9");
  h.expect(h.run_until([&] { return !h.frames.empty(); }, 2L * kSlotCycles), "the frame of slot 0 is received");
  if (!h.frames.empty())
    h.expect(h.frames.front().start_cycle == slot_zero + kFirstChipPhase && h.frames.front().kind() == kFrameIdle,
             "the first frame is an IDLE frame starting at phase 8 of slot 0");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Map extremes: 4 channels at F = 48, 1 of 24, 24 of 24, and the input and beamformer codes 3

int test_map_extremes(Harness& h) {
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const int tone_chan = 1;
  h.pdm.source.set_tone(0.1, bank.center_hz[tone_chan]);

  // four channels, one of them at divider 2, with input_src 3 and bf_mode 3 both meaning the default;
  // the fourth channel moves to filter 20, far from the microphone tone, and hears the aux tone
  const int aux_chan = 20;
  h.i2s.source.set_tone(0.1, bank.center_hz[aux_chan]);
  MapSpec four = cis_spec(4, 48);
  four.electrodes = {0, 1, 2, 3};
  four.div_code = {0, 0, 1, 0};
  four.div_phase = {0, 0, 1, 0};
  MapDesc sparse = make_map(four);
  sparse.chan[aux_chan] = sparse.chan[3];
  sparse.chan[3] = ChanDesc();
  sparse.input_src = 3;
  sparse.bf_mode = 3;
  MapSpec one_spec;
  one_spec.strategy = kNofM;
  one_spec.channels = 24;
  one_spec.n_select = 1;
  one_spec.frame_slots = 6;
  for (int c = 0; c < 24; ++c) one_spec.electrodes.push_back(c);
  const MapDesc one = make_map(one_spec);
  MapSpec all_spec = one_spec;
  all_spec.n_select = 24;
  all_spec.frame_slots = 24;
  const MapDesc all = make_map(all_spec);

  h.boot();
  h.load_coefficients(bank.words(), {});
  if (!h.commit(sparse)) return 1;
  h.expect(wait_swap(h, 20L * kSlotCycles), "map in use");
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(2L * sparse.frame_slots);
  uint64_t from = h.cycle;
  h.run_slots(3L * sparse.frame_slots);
  const double tone_level = mean_level(h, sparse.chan[tone_chan].electrode, from, h.cycle);
  const double aux_level = mean_level(h, sparse.chan[aux_chan].electrode, from, h.cycle);
  long bad_lists = 0;
  const auto sparse_lists = playing_frames(h, from);
  for (size_t i = 0; i + 1 < sparse_lists.size(); ++i) {
    long stim = 0;
    for (auto& frame : sparse_lists[i]) stim += frame.kind() == kFrameStim;
    bad_lists += static_cast<long>(sparse_lists[i].size()) != sparse.frame_slots || (stim != 3 && stim != 4);
  }
  std::printf("map_extremes: 4 channels at F = 48, %zu lists, microphone tone channel level %.1f, aux tone channel %.1f\n",
              sparse_lists.size(), tone_level, aux_level);
  h.expect(sparse_lists.size() >= 2 && bad_lists == 0, "4-channel lists of 48 slots with 3 or 4 pulses as the divider gives");
  const int aux_t = sparse.elec[sparse.chan[aux_chan].electrode].t_level;
  h.expect(tone_level > aux_level + 30.0 && aux_level <= aux_t + 5.0, "input_src 3 takes the microphones, as 0 does");

  // one of 24: each list carries exactly the channel of the tone
  if (!h.commit(one)) return 1;
  h.expect(wait_swap(h, 60L * kSlotCycles), "swap to 1 of 24");
  h.run_slots(3L * one.frame_slots);
  from = h.cycle;
  h.run_slots(8L * one.frame_slots);
  long lists = 0;
  long right = 0;
  for (auto& list : playing_frames(h, from)) {
    if (static_cast<int>(list.size()) != one.frame_slots) continue;
    ++lists;
    long stim = 0;
    bool tone = false;
    for (auto& frame : list) {
      stim += frame.kind() == kFrameStim;
      tone |= frame.kind() == kFrameStim && frame.electrode() == one.chan[tone_chan].electrode;
    }
    right += stim == 1 && tone && list[0].kind() == kFrameStim;
  }
  std::printf("map_extremes: 1 of 24, %ld of %ld lists with the single pulse on the tone channel in the first slot\n", right,
              lists);
  h.expect(lists >= 6 && right == lists, "1 of 24 picks the loudest channel, one pulse in the first slot of every list");

  // 24 of 24 at F = 24: every slot a pulse, every electrode once per list
  if (!h.commit(all)) return 1;
  h.expect(wait_swap(h, 60L * kSlotCycles), "swap to 24 of 24");
  h.run_slots(all.frame_slots + 2L);
  from = h.cycle;
  h.run_slots(3L * all.frame_slots);
  lists = 0;
  right = 0;
  for (auto& list : playing_frames(h, from)) {
    if (static_cast<int>(list.size()) != all.frame_slots) continue;
    ++lists;
    uint32_t electrodes = 0;
    long stim = 0;
    for (auto& frame : list)
      if (frame.kind() == kFrameStim) {
        ++stim;
        electrodes |= 1u << frame.electrode();
      }
    right += stim == 24 && electrodes == 0xFFFFFF;
  }
  std::printf("map_extremes: 24 of 24, %ld of %ld lists with every electrode once\n", right, lists);
  h.expect(lists >= 2 && right == lists, "24 of 24 stimulates every electrode once in every list");
  h.expect(h.safety.stats.overlaps == 0 && h.safety.stats.rate_violations == 0, "no overlap and no rate violation");
  return 0;
}

const std::vector<TestEntry>& audit_test_table() {
  static const std::vector<TestEntry> table = {
      {"noise_reduction", test_noise_reduction, 3000000},
      {"checker_reject", test_checker_reject, 3000000},
      {"apb_errors", test_apb_errors, 600000},
      {"status_events", test_status_events, 4000000},
      {"disable_race", test_disable_race, 3000000},
      {"long_overrun", test_long_overrun, 3000000},
      {"reset_state", test_reset_state, 4000000},
      {"reset_edges", test_reset_edges, 1000000},
      {"link_timeout", test_link_timeout, 6000000},
      {"relock_period", test_relock_period, 1000000},
      {"link_relock", test_link_relock, 3000000},
      {"command_queue", test_command_queue, 8000000},
      {"watchdog_edges", test_watchdog_edges, 600000},
      {"i2s_format", test_i2s_format, 600000},
      {"watchdog_race", test_watchdog_race, 1000000},
      {"commit_race", test_commit_race, 600000},
      {"port_timing", test_port_timing, 100000},
      {"map_extremes", test_map_extremes, 3000000},
  };
  return table;
}

}  // namespace blw
