// Top-level tests
#include "tests.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <map>

#include "blw_chain.h"
#include "blw_crc.h"
#include "fault_inject.h"
#include "probe.h"
#include "tests_common.h"

namespace blw {

namespace {

// Timebase figures: the slot phase whose PDM line level is the last bit of a 24 kHz sample, the
// compute tick, and the limit on D, from that bit to the start of the list's first frame
constexpr int kLastBitPhase = 259;
constexpr double kBitToFrameLimit = 2400.0;

MapSpec nofm_spec(int n, int m, int frame_slots) {
  MapSpec spec;
  spec.strategy = kNofM;
  spec.channels = m;
  spec.n_select = n;
  spec.frame_slots = frame_slots;
  return spec;
}

// boot, commit and run until the first pulse
bool bring_up(Harness& h, const MapDesc& map, uint64_t timeout = 40 * kMs) {
  h.boot();
  if (!h.commit(map)) return false;
  h.start_run();
  const bool stim = h.wait_for_stim(timeout);
  h.expect(stim, "stimulation starts within " + std::to_string(timeout / kMs) + " ms of RUN");
  return stim;
}

std::vector<uint32_t> drain_events(Harness& h) {
  std::vector<uint32_t> events;
  const int count = static_cast<int>(h.read(kRegEventCount) & 0x3F);
  for (int i = 0; i < count; ++i) events.push_back(h.read(kRegEventData));
  return events;
}

bool has_event(const std::vector<uint32_t>& events, int code) {
  for (uint32_t entry : events)
    if (static_cast<int>(entry >> 24) == code) return true;
  return false;
}

void write_recording(Harness& h, const std::string& name, const FilterBank& bank, const MapDesc& map,
                     double amplitude, double hz, uint64_t from_cycle, double tolerance_db = 0.25) {
  std::ofstream coefs(h.options.out_dir + "/" + name + "_coefs.txt");
  for (size_t i = 0; i < bank.re.size(); ++i) coefs << bank.re[i] << " " << bank.im[i] << "\n";
  std::ofstream image(h.options.out_dir + "/" + name + "_map.txt");
  for (uint32_t word : build_image(map)) image << word << "\n";
  std::ofstream frames(h.options.out_dir + "/" + name + "_frames.csv");
  frames << "start_cycle,slot,kind,first_slot,electrode,level,phase_width,phase_gap,muted\n";
  for (auto& frame : h.frames) {
    if (frame.start_cycle < from_cycle) continue;
    frames << frame.start_cycle << "," << frame.slot << "," << frame.kind() << "," << frame.first_slot() << ","
           << frame.electrode() << "," << frame.level() << "," << frame.phase_width() << "," << frame.phase_gap()
           << "," << frame.mute_at_start << "\n";
  }
  std::ofstream input(h.options.out_dir + "/" + name + "_input.txt");
  input << amplitude << " " << hz << " " << h.arg("fe_gain_db", "0") << " " << tolerance_db << "\n";
}

}  // namespace

// Model self-test: the formats and the checkers must both accept good data and reject bad data
int test_model_selftest(Harness& h) {
  const uint8_t digits[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  h.expect(crc16_bytes(digits, 9) == 0x29B1, "CRC-16 check value 0x29B1");
  h.expect(crc32_bytes(digits, 9) == 0xCBF43926u, "CRC-32 check value 0xCBF43926");

  const std::vector<uint8_t> chips = encode_forward(0x9, stim_body(7, 123, 20, 4));
  h.expect(chips.size() == 128, "forward frame is 128 chips");
  uint16_t sync = 0;
  for (int i = 0; i < 16; ++i) sync = static_cast<uint16_t>((sync << 1) | chips[i]);
  h.expect(sync == kSyncChips, "sync chips lead the frame");
  FwdFrame decoded = decode_forward(chips.data() + 16);
  h.expect(decoded.crc_ok && decoded.kind() == kFrameStim && decoded.first_slot() && decoded.electrode() == 7 &&
               decoded.level() == 123 && decoded.phase_width() == 20 && decoded.phase_gap() == 4,
           "STIM frame round trip");
  std::vector<uint8_t> broken = chips;
  broken[40] ^= 1;
  broken[41] ^= 1;
  h.expect(!decode_forward(broken.data() + 16).crc_ok, "a flipped data bit fails the CRC");
  h.expect(encode_back(kBtAck, 3, 2).size() == 96, "back frame is 96 chips");

  const MapDesc map = make_map(cis_spec(8, 8));
  h.expect(check_map(map).empty(), "builder makes a valid CIS map");
  h.expect(build_image(decode_image(build_image(map))) == build_image(map), "map image round trip");
  MapDesc bad = map;
  bad.frame_slots = 7;
  h.expect(check_map(bad) == "frame length", "model rejects F below P");
  bad = map;
  bad.elec[bad.chan[0].electrode].t_level = 200;
  h.expect(check_map(bad) == "T above C", "model rejects T above C");
  h.expect(check_map(make_map(nofm_spec(8, 20, 8))).empty(), "builder makes a valid 8-of-20 map");
  MapSpec slope = cis_spec(8, 8);
  slope.win_width_db = 5.0;
  h.expect(!check_map(make_map(slope)).empty(), "model rejects a window below its minimum or a slope above 16");
  bad = map;
  bad.elec[bad.chan[2].electrode].charge_limit = 100u * bad.phase_width - 1;
  h.expect(check_map(bad) == "charge floor", "model rejects a charge limit below 100 x phase_width");
  bad = map;
  bad.cmd_timeout = 31;
  h.expect(check_map(bad) == "cmd timeout", "model rejects cmd_timeout below 32");

  // a synthetic stream of the map, then the same stream with one fault each
  auto run_stream = [&](int fault) {
    Scoreboard board;
    SafetyChecker safety;
    board.quiet = fault != 0;
    safety.quiet = fault != 0;
    board.add_map(map, 0);
    safety.maps.push_back(map);
    safety.map_cycles.push_back(0);
    const MapDerived d = derive(map);
    long slot = 10;
    for (int frame = 0; frame < 20; ++frame) {
      for (int i = 0; i < map.frame_slots; ++i, ++slot) {
        FwdFrame f;
        f.crc_ok = true;
        f.slot = slot;
        f.start_cycle = static_cast<uint64_t>(slot) * kSlotCycles;
        const int chan = d.order_chan[i];
        int electrode = map.chan[chan].electrode;
        int level = 100;
        if (fault == 1 && frame == 10 && i == 3) level = map.elec[electrode].c_level + 1;
        if (fault == 2 && frame == 10 && i == 3) electrode = map.chan[d.order_chan[2]].electrode;
        f.nibble = (i == 0 ? 8 : 0) | kFrameStim;
        f.body = stim_body(electrode, level, map.phase_width, map.phase_gap);
        if (fault == 3 && frame == 10 && i == 5) f.nibble = i == 0 ? 8 : 0;
        safety.check(f, 0);
        board.on_frame(f);
      }
    }
    board.finish();
    return std::make_pair(board.errors(), static_cast<int>(safety.errors.size()));
  };
  const auto clean = run_stream(0);
  h.expect(clean.first == 0 && clean.second == 0, "scoreboard and implant accept a correct stream");
  const auto above_c = run_stream(1);
  h.expect(above_c.first > 0 && above_c.second > 0, "a level above C is caught by both");
  const auto repeat = run_stream(2);
  h.expect(repeat.first > 0 && repeat.second > 0, "a repeated electrode is caught by both");
  const auto missing = run_stream(3);
  h.expect(missing.first > 0, "a missing CIS pulse is caught by the scoreboard");

  // a recording at the model's own levels, which chain_model.py must accept on its own arithmetic
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  MapSpec spec = cis_spec(12, 12);
  for (int c = 0; c < 12; ++c) spec.electrodes.push_back(22 - 2 * c);
  const MapDesc tone_map = make_map(spec);
  const MapDerived derived = derive(tone_map);
  const EnvelopePrediction prediction = tone_prediction(bank, 0.1, 1000.0, 0.0);
  int inside = 0;
  for (int round = 0; round < 20; ++round) {
    for (int i = 0; i < 12; ++i) {
      const int chan = derived.order_chan[i];
      const double low = level_double(tone_map, derived, chan, prediction.low[chan]);
      const double high = level_double(tone_map, derived, chan, prediction.high[chan]);
      FwdFrame frame;
      frame.crc_ok = true;
      frame.slot = round * 12 + i;
      frame.start_cycle = static_cast<uint64_t>(frame.slot) * kSlotCycles;
      frame.nibble = (i == 0 ? 8 : 0) | kFrameStim;
      const int level = static_cast<int>(std::lround((low + high) / 2.0));
      frame.body = stim_body(tone_map.chan[chan].electrode, level, tone_map.phase_width, tone_map.phase_gap);
      inside += level >= std::floor(low) && level <= std::ceil(high);
      h.frames.push_back(frame);
    }
  }
  h.expect(inside == 240, "model levels fall inside the model range");
  write_recording(h, "model_selftest", bank, tone_map, 0.1, 1000.0, 0);
  h.frames.clear();
  return test_reference_selftest(h);
}

int test_boot_commit_run(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 8));
  if (!bring_up(h, map)) return 1;
  h.run_slots(400);
  const uint32_t status = h.read(kRegStatus);
  h.expect(status & kStatusMapValid, "STATUS.MAP_VALID set");
  h.expect(!(status & kStatusMuted), "STATUS.MUTED clear while stimulating");
  const MapImage image = build_image(map);
  bool same = true;
  for (int word : {0, 1, 32, 56, 80, 104, 127}) same = same && h.read(kRegMapActive + 4u * word) == image[word];
  h.expect(same, "MAP_ACTIVE reads the committed image");
  h.expect(h.safety.stats.stim >= 300, "at least 300 STIM frames in 400 slots");
  h.expect(h.scoreboard.playing_frames >= 40, "at least 40 playing frames scored");
  return 0;
}

// The supervisor locks with the implant model after reset: RELOCK, relock ack, four valid back frames
int test_link_lock(Harness& h) {
  h.boot();
  const uint64_t start = h.cycle;
  uint32_t link = 0;
  const bool locked = h.run_until(
      [&] {
        link = h.read(kRegLinkStatus);
        return (link & 3) == 2;
      },
      20 * kMs);
  std::printf("link_lock: LINK_STATUS 0x%08X after %.2f ms, %ld RELOCK frames, %ld back frames sent\n", link,
              (h.cycle - start) / 61440.0, h.implant.relock_commands, h.implant.back_frames);
  h.expect(locked, "link locked within 20 ms of reset");
  h.expect(h.implant.relock_commands >= 1, "RELOCK sent while the link is lost");
  const uint32_t faults = h.read(kRegFaultStatus);
  h.expect(locked == !(faults & (1u << kFaultLinkLoss)), "FAULT_STATUS link-loss bit follows the link state");
  const std::vector<uint32_t> events = drain_events(h);
  for (uint32_t event : events) std::printf("link_lock: event 0x%08X\n", event);
  h.expect(!locked || has_event(events, 0x31), "LinkLocked logged");
  h.expect(!has_event(events, 0x34), "no back-telemetry CRC error logged");
  return 0;
}

int test_cis_basic(Harness& h) {
  const double amplitude = std::pow(10.0, -20.0 / 20.0);
  const double hz = 1000.0;
  const double fe_gain = std::pow(10.0, std::stod(h.arg("fe_gain_db", "0")) / 20.0);
  h.pdm.source.set_tone(amplitude, hz);
  h.pdm.rear.gain = 1.0;

  FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  MapSpec spec = cis_spec(12, 12);
  for (int c = 0; c < 12; ++c) spec.electrodes.push_back(22 - 2 * c);
  spec.win_base_dbfs = -66.0;
  spec.win_width_db = 66.0;
  const MapDesc map = make_map(spec);

  h.boot();
  h.load_coefficients(bank.words(), std::vector<int>(bank.stream.begin(), bank.stream.end()));
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");

  // the smoother and the decimators settle before levels are scored
  h.run_slots(240);
  EnvelopePrediction prediction = tone_prediction(bank, amplitude * fe_gain, hz, 0.25);
  prediction.from_cycle = h.cycle;
  h.scoreboard.set_prediction(prediction);
  const uint64_t scored_from = h.cycle;
  h.run_slots(600);
  h.expect(h.scoreboard.levels_scored >= 500, "at least 500 levels scored against the chain model");
  h.expect(h.scoreboard.level_outside == 0, "every level within one step of the double-precision model");
  std::printf("cis_basic: %ld levels scored, %ld outside one step, worst %.2f steps beyond the model range\n",
              h.scoreboard.levels_scored, h.scoreboard.level_outside, h.scoreboard.level_worst);
  write_recording(h, "cis_basic", bank, map, amplitude * fe_gain, hz, scored_from);
  return 0;
}

// Review finding 3: a map at the loudness slope bound of 16 steps per dB, scored with a tight margin
int test_accuracy_bound(Harness& h) {
  const double amplitude = std::pow(10.0, -20.0 / 20.0);
  FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const int tone_channel = 10;
  const double hz = bank.center_hz[tone_channel];
  h.pdm.source.set_tone(amplitude, hz);

  const EnvelopePrediction exact = tone_prediction(bank, amplitude, hz, 0.0);
  const double peak_dbfs = (exact.high[tone_channel] - kFullScaleLog2) * kDbPerLog2;
  MapSpec spec = cis_spec(12, 12);
  spec.t_level = 20;
  spec.c_level = 220;
  spec.win_width_db = 12.55;
  spec.win_base_dbfs = peak_dbfs - 6.0;
  const MapDesc map = make_map(spec);
  std::printf("accuracy_bound: %.2f steps per dB, tone %.1f Hz on channel %d\n", steps_per_db(map), hz, tone_channel);
  h.expect(steps_per_db(map) > 15.5, "map sits at the slope bound");

  h.boot();
  h.load_coefficients(bank.words(), {});
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(240);
  const double tolerance_db = 0.03;
  EnvelopePrediction prediction = tone_prediction(bank, amplitude, hz, tolerance_db);
  prediction.from_cycle = h.cycle;
  h.scoreboard.set_prediction(prediction);
  const uint64_t scored_from = h.cycle;
  h.run_slots(400);
  h.expect(h.scoreboard.levels_scored >= 350, "at least 350 levels scored");
  h.expect(h.scoreboard.level_outside == 0, "every level within one step of the model at the slope bound");
  std::printf("accuracy_bound: %ld levels scored, %ld outside one step, worst %.2f steps beyond the model range\n",
              h.scoreboard.levels_scored, h.scoreboard.level_outside, h.scoreboard.level_worst);
  write_recording(h, "accuracy_bound", bank, map, amplitude, hz, scored_from, tolerance_db);
  return 0;
}

// The auxiliary input alone, a tone from the I2S codec scored like cis_basic
int test_aux_tone(Harness& h) {
  const double amplitude = std::pow(10.0, -20.0 / 20.0);
  FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const double hz = bank.center_hz[4];
  h.i2s.source.set_tone(amplitude, hz);
  h.pdm.source.set_tone(0.3, bank.center_hz[1]);

  MapSpec spec = cis_spec(8, 8);
  MapDesc map = make_map(spec);
  map.input_src = 1;

  h.boot();
  h.load_coefficients(bank.words(), {});
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(240);
  EnvelopePrediction prediction = tone_prediction(bank, amplitude, hz, 0.25);
  prediction.from_cycle = h.cycle;
  h.scoreboard.set_prediction(prediction);
  h.run_slots(400);
  h.expect(h.scoreboard.levels_scored >= 350, "at least 350 levels scored against the chain model");
  h.expect(h.scoreboard.level_outside == 0, "every level within one step of the double-precision model");
  return 0;
}

int test_nofm_basic(Harness& h) {
  // zero coefficients after reset give every channel the same envelope
  EnvelopePrediction tied;
  tied.active = true;
  tied.all_tied = true;
  h.scoreboard.set_prediction(tied);

  const MapDesc all = make_map(nofm_spec(8, 8, 8));
  if (!bring_up(h, all)) return 1;
  h.run_slots(300);
  const long first_stims = h.safety.stats.stim;
  h.expect(first_stims >= 250, "n = m with tied envelopes stimulates every slot");

  const MapDesc some = make_map(nofm_spec(4, 10, 8));
  h.commit(some);
  h.run_slots(400);
  h.expect(h.scoreboard.last_map_played == 1, "the 4-of-10 map plays after the swap");
  h.expect(h.safety.stats.stim - first_stims >= 150, "4-of-10 frames carry pulses");
  return 0;
}

int test_rate_24k(Harness& h) {
  MapSpec spec = cis_spec(6, 6);
  spec.phase_width = 24;
  spec.phase_gap = 8;
  if (!bring_up(h, make_map(spec))) return 1;
  h.run_slots(60);
  const uint64_t from = h.cycle;
  h.run_slots(1200);
  long pulses = 0;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= from && frame.start_cycle < from + 1200ull * kSlotCycles) pulses += frame.kind() == kFrameStim;
  const double rate = pulses / (1200.0 / 24000.0);
  std::printf("rate_24k: %ld pulses in 50 ms, %.0f pulses per second, %ld overlaps\n", pulses, rate,
              h.safety.stats.overlaps);
  h.expect(pulses == 1200, "6-channel CIS at F = 6 reaches 24,000 pulses per second");
  h.expect(h.safety.stats.overlaps == 0, "zero overlaps");
  return 0;
}

namespace {

// Decimators and band-pass filters as the specification gives them
constexpr int kPdmPeriod = 20;
constexpr int kCicOrder = 4;
constexpr int kCicRate = 32;
constexpr int kBandTaps = 128;
constexpr int kStoredTaps = 64;
constexpr double kStepAmplitude = 0.3;

// The testbench's second-order modulator passes a step with a group delay of one PDM period
// (signal transfer 0.25 / (1 - 1.25 z^-1 + 0.5 z^-2)). It lies before the port, so it is taken off too.
constexpr double kMicDelayCycles = kPdmPeriod;

// A table of the generated coefficient package, which the specification names as the decimators' taps
bool read_tap_table(const std::string& name, std::vector<long>& taps, std::string& reason) {
  std::string path = __FILE__;
  const size_t cut = path.rfind("dv/harness/");
  if (cut == std::string::npos) {
    reason = "source tree not found from " + path;
    return false;
  }
  path = path.substr(0, cut) + "rtl/pkg/blw_coef_pkg.sv";
  std::ifstream file(path);
  if (!file) {
    reason = "cannot read " + path;
    return false;
  }
  taps.clear();
  std::string line;
  bool inside = false;
  while (std::getline(file, line)) {
    if (!inside) {
      inside = line.find(" " + name + "[") != std::string::npos && line.find("'{") != std::string::npos;
      continue;
    }
    if (line.find("};") != std::string::npos) break;
    const size_t mark = line.find("'sd");
    if (mark == std::string::npos) {
      reason = "unparsed line in " + name + ": " + line;
      return false;
    }
    const long magnitude = std::stol(line.substr(mark + 3));
    taps.push_back(line.find('-') < mark ? -magnitude : magnitude);
  }
  if (taps.empty()) reason = "table " + name + " not found in " + path;
  return !taps.empty();
}

bool symmetric(const std::vector<long>& taps) {
  for (size_t k = 0; k < taps.size(); ++k)
    if (taps[k] != taps[taps.size() - 1 - k]) return false;
  return true;
}

// group delay of a symmetric filter in samples, its centre of mass
double centroid(const std::vector<long>& taps) {
  double moment = 0.0;
  double sum = 0.0;
  for (size_t k = 0; k < taps.size(); ++k) {
    moment += static_cast<double>(k) * static_cast<double>(taps[k]);
    sum += static_cast<double>(taps[k]);
  }
  return moment / sum;
}

struct SpecDelays {
  double decimator_cycles = 0.0;
  double decimator_span_cycles = 0.0;
  std::array<double, 3> tree_samples{};
  double band_samples = 0.0;
};

// The two middle taps at one half: a linear-phase low-pass that passes the step at unit gain
std::vector<long> step_taps() {
  std::vector<long> taps(kBandTaps, 0);
  taps[kBandTaps / 2 - 1] = 16384;
  taps[kBandTaps / 2] = 16384;
  return taps;
}

// Coefficient words of every channel, channel * 64 + tap with taps 0 to 63 stored
std::vector<uint32_t> step_coefficients() {
  const std::vector<long> taps = step_taps();
  std::vector<uint32_t> words;
  for (int c = 0; c < kNumChannels; ++c)
    for (int j = 0; j < kStoredTaps; ++j) words.push_back(static_cast<uint32_t>(taps[j]) & 0xFFFFu);
  return words;
}

bool spec_delays(Harness& h, SpecDelays& delays) {
  std::vector<long> first;
  std::vector<long> second;
  std::vector<long> tree;
  std::string reason;
  const bool read = read_tap_table("DecHb1", first, reason) && read_tap_table("DecHb2", second, reason) &&
                    read_tap_table("TreeHb", tree, reason);
  h.expect(read, "decimator and tree taps read from the coefficient package" + (read ? std::string() : ": " + reason));
  if (!read) return false;
  const std::vector<long> band = step_taps();
  const bool linear = symmetric(first) && symmetric(second) && symmetric(tree) && symmetric(band);
  h.expect(linear, "every filter in the chain is symmetric, so its group delay is constant");

  // CIC at the PDM rate, the first half-band at 96 kHz and the second at 48 kHz
  const double cic_bits = kCicOrder * (kCicRate - 1) / 2.0;
  delays.decimator_cycles = kMicDelayCycles + cic_bits * kPdmPeriod + centroid(first) * kSlotCycles / 4.0 +
                            centroid(second) * kSlotCycles / 2.0;
  delays.decimator_span_cycles = delays.decimator_cycles;
  // the 6 kHz stream runs the same filter again with its taps dilated by two
  delays.tree_samples = {0.0, centroid(tree), 3.0 * centroid(tree)};
  delays.band_samples = centroid(band);
  std::printf("group delays from the specification's taps: microphone model %.0f cycles, decimator %.0f cycles (%.4f slots "
              "with the microphone), tree %.1f and %.1f samples, band-pass %.1f samples times the stride\n",
              kMicDelayCycles, delays.decimator_cycles - kMicDelayCycles, delays.decimator_cycles / kSlotCycles,
              delays.tree_samples[1], delays.tree_samples[2], delays.band_samples);
  return linear;
}

struct LatencyChannel {
  int chan = 0;
  int electrode = 0;
  int position = -1;
  int stream = 0;
  int divider = 1;
  double delay_cycles = 0.0;
  double span_cycles = 0.0;
  double threshold = 0.0;
  double settled = 0.0;
  double bound_cycles = 0.0;
  uint64_t quiet_from = 0;
  double worst_cycles = -1.0e18;
  long responses = 0;
};

struct LatencySetup {
  std::string test;
  std::string name;
  MapDesc map;
  int pulses = 0;
  bool nofm = false;
  std::vector<LatencyChannel> channels;
  int onsets = 0;
  double d_upper = -1.0;
  double d_lower = -1.0;
  int resolution = 0;
  double offset_low = 0.0;
  double offset_high = 0.0;
  uint64_t silent_since = 0;
};

int high_level(const LatencyChannel& channel) { return static_cast<int>(std::floor(channel.threshold)) + 1; }

// Every enabled channel with its delays, thresholds and bound. The window runs from about a quarter
// to 1.25 times the step, a level step is 0.07 dB, and the window is moved by a fraction of a step so
// that half the step falls exactly halfway between two levels. The level rounds half up, so the first
// level above that point is reached exactly when the envelope passes half the step.
LatencySetup latency_setup(const std::string& test, const std::string& name, MapSpec spec, const SpecDelays& delays,
                           const std::vector<int>& streams) {
  spec.env_alpha = 65535;
  spec.t_level = 20;
  spec.c_level = 220;
  spec.win_base_dbfs = 20.0 * std::log10(kStepAmplitude / 4.0);
  spec.win_width_db = 20.0 * std::log10(5.0);
  const double half_log2 = kFullScaleLog2 + std::log2(kStepAmplitude / 2.0);
  MapDesc trial = make_map(spec);
  const double level = level_double(trial, derive(trial), 0, half_log2);
  spec.win_base_dbfs += (level - std::floor(level) - 0.5) / (spec.c_level - spec.t_level) * spec.win_width_db;
  LatencySetup setup;
  setup.test = test;
  setup.name = name;
  setup.map = make_map(spec);
  const MapDerived derived = derive(setup.map);
  setup.pulses = derived.pulses_per_frame;
  setup.nofm = setup.map.strategy == kNofM;
  const int frame_slots = setup.map.frame_slots;
  for (int c = 0; c < kNumChannels; ++c) {
    const ChanDesc& desc = setup.map.chan[c];
    if (!desc.enable) continue;
    LatencyChannel channel;
    channel.chan = c;
    channel.electrode = desc.electrode;
    channel.stream = streams.empty() ? 0 : streams[c];
    channel.divider = divider(desc);
    if (!setup.nofm)
      for (size_t i = 0; i < derived.order_chan.size(); ++i)
        if (derived.order_chan[i] == c) channel.position = static_cast<int>(i);
    const double stride = static_cast<double>(1 << channel.stream);
    channel.delay_cycles = delays.decimator_cycles +
                           (delays.tree_samples[channel.stream] + delays.band_samples * stride) * kSlotCycles;
    channel.span_cycles = delays.decimator_span_cycles + (delays.tree_samples[channel.stream] + 0.5 * stride) * kSlotCycles;
    channel.threshold = level_double(setup.map, derived, c, half_log2);
    channel.settled = level_double(setup.map, derived, c, kFullScaleLog2 + std::log2(kStepAmplitude));
    // the two-frame target holds for divider 1, a slower channel has its own bound
    channel.bound_cycles = channel.divider == 1
                               ? 2.0 * frame_slots * kSlotCycles
                               : static_cast<double>(channel.divider * frame_slots + setup.pulses - 1) * kSlotCycles +
                                     kBitToFrameLimit;
    setup.channels.push_back(channel);
  }
  return setup;
}

// Start of the list that a frame belongs to: the last frame with first_slot at or before it
uint64_t list_start(const Harness& h, uint64_t frame_cycle) {
  for (auto it = h.frames.rbegin(); it != h.frames.rend(); ++it)
    if (it->start_cycle <= frame_cycle && it->first_slot()) return it->start_cycle;
  return 0;
}

// Start of a recent list that carries the channel: any list for divider 1, else one where it pulsed
uint64_t reference_list(const Harness& h, const LatencyChannel& channel) {
  for (auto it = h.frames.rbegin(); it != h.frames.rend(); ++it) {
    if (channel.divider == 1 && it->first_slot()) return it->start_cycle;
    if (channel.divider > 1 && it->kind() == kFrameStim && it->electrode() == channel.electrode)
      return list_start(h, it->start_cycle);
  }
  return 0;
}

struct OnsetResult {
  bool complete = false;
  std::map<int, uint64_t> first_high;
  std::map<int, uint64_t> list;
};

// The earliest onset at which every channel still sees silence before its own delayed onset
uint64_t ready_cycle(const Harness& h, const LatencySetup& setup) {
  uint64_t ready = h.cycle + kSlotCycles;
  for (auto& channel : setup.channels) {
    const double lead = static_cast<double>((channel.divider * setup.map.frame_slots + 2) * kSlotCycles);
    const double earliest = static_cast<double>(channel.quiet_from) - channel.delay_cycles + lead;
    if (earliest > static_cast<double>(ready)) ready = static_cast<uint64_t>(std::ceil(earliest));
  }
  return ready;
}

// One step on both microphones at cycle onset, held until every channel has answered within its bound
// and has settled, then silence. Each channel is timed from onset plus its own group delays.
OnsetResult run_onset(Harness& h, LatencySetup& setup, uint64_t onset) {
  OnsetResult result;
  double hold = 0.0;
  double collect = 0.0;
  for (auto& channel : setup.channels) {
    const double settle = static_cast<double>((channel.divider * setup.map.frame_slots + 2) * kSlotCycles);
    hold = std::max(hold, channel.bound_cycles + 2.0 * kSlotCycles + channel.span_cycles + settle);
  }
  const uint64_t off = onset + static_cast<uint64_t>(hold);
  for (auto& channel : setup.channels)
    collect = std::max(collect, static_cast<double>(off) + channel.delay_cycles - channel.span_cycles);

  h.pdm.source.kind = Source::kDc;
  h.pdm.source.amplitude = kStepAmplitude;
  h.pdm.source.onset_seconds = static_cast<double>(onset) / kClockHz;
  h.run_until([&] { return h.cycle >= off; }, off - h.cycle + 1);
  h.pdm.source.kind = Source::kSilence;
  h.pdm.source.onset_seconds = -1.0;
  setup.silent_since = h.cycle;
  const uint64_t collect_cycle = static_cast<uint64_t>(collect) + 1;
  h.run_until([&] { return h.cycle >= collect_cycle; }, collect_cycle - h.cycle + 1);
  ++setup.onsets;

  int answered = 0;
  bool problem = false;
  for (auto& channel : setup.channels) {
    const double arrival = static_cast<double>(onset) + channel.delay_cycles;
    const double settled_until = static_cast<double>(off) + channel.delay_cycles - channel.span_cycles;
    const int high = high_level(channel);
    long quiet_pulses = 0;
    bool early_high = false;
    uint64_t first_high = 0;
    int settled_level = -1;
    for (auto& frame : h.frames) {
      if (frame.kind() != kFrameStim || frame.electrode() != channel.electrode || frame.start_cycle < channel.quiet_from) continue;
      const double start = static_cast<double>(frame.start_cycle);
      if (start < arrival) {
        ++quiet_pulses;
        early_high |= frame.level() >= high;
      } else if (start < settled_until) {
        if (!first_high && frame.level() >= high) first_high = frame.start_cycle;
        settled_level = frame.level();
      }
    }
    // a list plays up to the channel's bound after its samples, so the silence shows that much later
    channel.quiet_from =
        static_cast<uint64_t>(static_cast<double>(off) + channel.delay_cycles + channel.span_cycles + channel.bound_cycles) + 1;
    if (setup.nofm && !first_high && !early_high) continue;

    const std::string label = setup.test + ": " + setup.name + ", electrode " + std::to_string(channel.electrode);
    if (early_high || (!setup.nofm && quiet_pulses == 0)) {
      h.expect(false, label + ": quiet before its onset (" + std::to_string(quiet_pulses) + " pulses, one at or above " +
                          std::to_string(high) + ")");
      problem = true;
      continue;
    }
    if (!first_high) {
      h.expect(false, label + ": a pulse at or above level " + std::to_string(high) + " within " +
                          std::to_string(channel.bound_cycles / kSlotCycles) + " slots of its onset");
      problem = true;
      continue;
    }
    if (std::abs(settled_level - channel.settled) > 2.0) {
      char text[160];
      std::snprintf(text, sizeof text, ": the whole step settles at level %d against %.1f from the chain, so the "
                    "threshold does not sit at half the step", settled_level, channel.settled);
      h.expect(false, label + text);
      problem = true;
      continue;
    }
    const double latency = static_cast<double>(first_high) - arrival;
    channel.worst_cycles = std::max(channel.worst_cycles, latency);
    ++channel.responses;
    ++answered;
    result.first_high[channel.chan] = first_high;
    result.list[channel.chan] = list_start(h, first_high);
  }
  if (setup.nofm && !problem && answered != setup.pulses) {
    h.expect(false, setup.test + ": " + setup.name + ": " + std::to_string(answered) + " electrodes answered the step, P = " +
                        std::to_string(setup.pulses));
    problem = true;
  }
  result.complete = !problem;
  return result;
}

struct AimResult {
  int landed = -1;
  double arrival = 0.0;
  uint64_t target = 0;
  uint64_t list = 0;
};

// An onset placed so that the aimed channel's delayed onset falls offset cycles after the last PDM bit
// of the newest sample of a list that carries it. landed is 0 when that list answered, 1 when the next
// one that carries the channel did.
AimResult aim_onset(Harness& h, LatencySetup& setup, const LatencyChannel& aim, double offset) {
  AimResult aimed;
  const uint64_t period = static_cast<uint64_t>(aim.divider * setup.map.frame_slots) * kSlotCycles;
  uint64_t target = reference_list(h, aim);
  if (!target) {
    h.expect(false, setup.test + ": " + setup.name + ": a list that carries electrode " + std::to_string(aim.electrode));
    return aimed;
  }
  const uint64_t ready = ready_cycle(h, setup);
  const double last_bit_to_list = static_cast<double>(kSlotCycles + kFrameStartPhase - kLastBitPhase);
  auto onset_for = [&](uint64_t list) {
    return static_cast<double>(list) - last_bit_to_list + offset - aim.delay_cycles;
  };
  while (onset_for(target) < static_cast<double>(ready)) target += period;
  const uint64_t onset = static_cast<uint64_t>(std::llround(onset_for(target)));
  const OnsetResult result = run_onset(h, setup, onset);
  aimed.arrival = static_cast<double>(onset) + aim.delay_cycles;
  aimed.target = target;
  if (!result.complete) return aimed;
  // n-of-m picks among tied channels, so any electrode of the list tells where the step landed
  auto list = result.list.find(aim.chan);
  if (list != result.list.end()) aimed.list = list->second;
  else if (setup.nofm && !result.list.empty()) aimed.list = result.list.begin()->second;
  else return aimed;
  for (auto& entry : result.list)
    if (setup.nofm && entry.second < aimed.list) aimed.list = entry.second;
  if (aimed.list == target) aimed.landed = 0;
  else if (aimed.list == target + period) aimed.landed = 1;
  return aimed;
}

// Onsets at random phases of the aimed channel's period, then a bisection on the phase at which its
// answer moves to the next list: an onset just after that phase is the worst case. D lies between
// the list start less the last onset that still made the list, and the same for the first that missed.
void latency_sweep(Harness& h, LatencySetup& setup, int aim_index, int random_onsets, std::mt19937& random) {
  const LatencyChannel aim = setup.channels[aim_index];
  const double period = static_cast<double>(aim.divider * setup.map.frame_slots * kSlotCycles);
  for (int k = 0; k < random_onsets; ++k)
    aim_onset(h, setup, aim, (std::uniform_real_distribution<double>(0.0, 1.0)(random) - 0.5) * period);

  // a narrow bracket first, since the answer should move within a few PDM bits of phase L, and each
  // side widened on its own if it did not land where it should
  const double widths[3] = {80.0, 320.0, 1280.0};
  double low = -widths[0];
  double high = widths[0];
  AimResult before = aim_onset(h, setup, aim, low);
  for (int w = 1; w < 3 && before.landed != 0; ++w) {
    low = -widths[w];
    before = aim_onset(h, setup, aim, low);
  }
  AimResult after = aim_onset(h, setup, aim, high);
  for (int w = 1; w < 3 && after.landed != 1; ++w) {
    high = widths[w];
    after = aim_onset(h, setup, aim, high);
  }
  const bool bracketed = before.landed == 0 && after.landed == 1;
  h.expect(bracketed, setup.test + ": " + setup.name + ": the answer of electrode " + std::to_string(aim.electrode) +
                          " moves to the next list between onsets " + std::to_string(static_cast<int>(low)) + " and " +
                          std::to_string(static_cast<int>(high)) + " cycles around the last PDM bit of a list's newest sample");
  if (!bracketed) return;
  while (high - low > 24.0) {
    const double middle = std::floor((low + high) / 2.0);
    const AimResult probe = aim_onset(h, setup, aim, middle);
    if (probe.landed == 0) {
      low = middle;
      before = probe;
    } else if (probe.landed == 1) {
      high = middle;
      after = probe;
    } else {
      h.expect(false, setup.test + ": " + setup.name + ": onset at " + std::to_string(static_cast<int>(middle)) +
                          " cycles answered in the list it aimed at or the next");
      return;
    }
  }
  setup.d_upper = static_cast<double>(before.list) - before.arrival;
  setup.d_lower = static_cast<double>(after.list) - period - after.arrival;
  setup.resolution = static_cast<int>(high - low);
  setup.offset_low = low;
  setup.offset_high = high;
}

// Worst case per channel against its bound, and D against its limit
void latency_report(Harness& h, const LatencySetup& setup) {
  const int frame_slots = setup.map.frame_slots;
  double worst_fast = -1.0e18;
  for (auto& channel : setup.channels) {
    if (setup.nofm && channel.responses == 0) continue;
    const double worst = channel.worst_cycles / kSlotCycles;
    const std::string label = setup.test + ": " + setup.name + ", electrode " + std::to_string(channel.electrode);
    if (channel.divider == 1) {
      worst_fast = std::max(worst_fast, worst);
      h.expect(channel.worst_cycles <= channel.bound_cycles, label + ": worst case within two frames");
    } else {
      std::printf("%s: %s, electrode %d with divider %d, worst %.3f slots against its own bound of (%d x %d + %d - 1) "
                  "slots plus %.0f cycles = %.3f slots\n",
                  setup.test.c_str(), setup.name.c_str(), channel.electrode, channel.divider, worst, channel.divider,
                  frame_slots, setup.pulses, kBitToFrameLimit, channel.bound_cycles / kSlotCycles);
      h.expect(channel.worst_cycles <= channel.bound_cycles, label + ": worst case within its divider's bound");
    }
  }
  std::printf("%s: %s, worst %.3f slots beyond the group delays against 2F = %d, D %.0f cycles (the list changes between "
              "%.0f and %.0f cycles before its first frame) against %.0f, %d onsets\n",
              setup.test.c_str(), setup.name.c_str(), worst_fast, 2 * frame_slots, setup.d_upper, setup.d_lower,
              setup.d_upper, kBitToFrameLimit, setup.onsets);
  h.expect(setup.d_upper > 0.0, setup.test + ": " + setup.name + ": D measured");
  h.expect(setup.d_upper <= kBitToFrameLimit, setup.test + ": " + setup.name + ": D within 2,400 cycles");
}

// Every channel must hear the silence since silent_since before its next onset
void carry_silence(const Harness& h, LatencySetup& setup, uint64_t silent_since) {
  setup.silent_since = silent_since;
  for (auto& channel : setup.channels)
    channel.quiet_from = std::max(h.cycle, static_cast<uint64_t>(static_cast<double>(silent_since) + channel.delay_cycles +
                                                                  channel.span_cycles + channel.bound_cycles) + 1);
}

// Commit a case while the previous one plays, wait for its lists, and carry the silence over
void latency_commit(Harness& h, LatencySetup& setup, bool first, uint64_t silent_since) {
  h.pdm.source.kind = Source::kSilence;
  h.pdm.source.onset_seconds = -1.0;
  h.commit(setup.map);
  if (first) {
    h.start_run();
    h.expect(h.wait_for_stim(40 * kMs), setup.test + ": stimulation starts");
  }
  h.run_until([&] { return !(h.read(kRegMapStatus) & (1u << 18)); }, 100ull * kSlotCycles);
  h.run_slots(2L * setup.map.frame_slots);
  carry_silence(h, setup, silent_since);
}

// The aimed channel: the slowest divider, and of those the one latest in the frame
int latency_aim(const LatencySetup& setup) {
  int aim = 0;
  for (size_t i = 0; i < setup.channels.size(); ++i)
    if (setup.channels[i].divider > setup.channels[aim].divider ||
        (setup.channels[i].divider == setup.channels[aim].divider && setup.channels[i].position > setup.channels[aim].position))
      aim = static_cast<int>(i);
  return aim;
}

}  // namespace

// Latency from the ports: a step on both microphones timed to the first pulse above half the step on
// every electrode, less the decimator and band-pass group delays of the specification's taps. The
// plusarg +map picks one map (cis6, cis24, nofm8 or divider8), and without it all four run in turn.
int test_latency_onset(Harness& h) {
  SpecDelays delays;
  if (!spec_delays(h, delays)) return 1;
  std::mt19937 random(h.options.seed + 11u);
  const int random_onsets = std::stoi(h.arg("onsets", "2"));
  const std::string selected = h.arg("map", "");

  // the slow channel takes the last slot of the frame, where its bound is reached
  MapSpec divided = cis_spec(6, 6);
  divided.order = {0, 1, 2, 3, 4, 5};
  divided.div_code = {0, 0, 0, 0, 0, 3};
  divided.div_phase = {0, 0, 0, 0, 0, 5};
  struct LatencyMap {
    std::string key;
    std::string name;
    MapSpec spec;
  };
  const std::vector<LatencyMap> maps = {{"cis6", "6-channel CIS, F = 6", cis_spec(6, 6)},
                                        {"cis24", "24-channel CIS, F = 24", cis_spec(24, 24)},
                                        {"nofm8", "8-of-20, F = 8", nofm_spec(8, 20, 8)},
                                        {"divider8", "6-channel CIS, F = 6, divider 8 in the last slot", divided}};
  std::vector<LatencySetup> setups;
  for (auto& map : maps)
    if (selected.empty() || selected == map.key)
      setups.push_back(latency_setup("latency_onset", map.name, map.spec, delays, {}));
  if (setups.empty()) {
    h.expect(false, "latency_onset: +map=" + selected + " names one of cis6, cis24, nofm8 and divider8");
    return 1;
  }

  h.boot();
  h.load_coefficients(step_coefficients(), {});
  uint64_t silent_since = h.cycle;
  bool first = true;
  for (auto& setup : setups) {
    latency_commit(h, setup, first, silent_since);
    first = false;
    latency_sweep(h, setup, latency_aim(setup), random_onsets, random);
    latency_report(h, setup);
    silent_since = setup.silent_since;
  }
  return 0;
}

namespace {

constexpr int kEvMapAccepted = 0x01;
constexpr int kEvMapRejected = 0x02;
constexpr int kEvPulseDropped = 0x20;
constexpr int kEvListOverrun = 0x21;
constexpr int kEvCmdDone = 0x32;
constexpr int kRejBusy = 17;

long count_events(const std::vector<uint32_t>& events, int code) {
  long count = 0;
  for (uint32_t entry : events) count += static_cast<int>(entry >> 24) == code;
  return count;
}

// Worst distance of a frame start from the slot grid of the first frame at or after from
long worst_grid_offset(const Harness& h, uint64_t from) {
  long worst = 0;
  bool anchored = false;
  uint64_t anchor = 0;
  for (auto& frame : h.frames) {
    if (frame.start_cycle < from) continue;
    if (!anchored) {
      anchor = frame.start_cycle;
      anchored = true;
    }
    const long phase = static_cast<long>((frame.start_cycle - anchor) % kSlotCycles);
    worst = std::max(worst, std::min(phase, kSlotCycles - phase));
  }
  return worst;
}

// The next compute tick at least lead cycles ahead, from the start of the last list seen on the link
uint64_t next_compute_tick(const Harness& h, int frame_slots, uint64_t lead) {
  uint64_t list = 0;
  for (auto it = h.frames.rbegin(); it != h.frames.rend() && !list; ++it)
    if (it->first_slot()) list = it->start_cycle;
  if (!list) return 0;
  uint64_t tick = list_tick_of(list);
  while (tick < h.cycle + lead) tick += static_cast<uint64_t>(frame_slots) * kSlotCycles;
  return tick;
}

// Runs until the access phase of a zero-gap APB write falls in cycle at
void run_to_access(Harness& h, uint64_t at) {
  h.run_until([&] { return h.cycle + 2 >= at; }, at > h.cycle ? at - h.cycle : 1);
}

}  // namespace

int test_map_swap(Harness& h) {
  MapSpec first_spec = cis_spec(8, 8);
  for (int c = 0; c < 8; ++c) first_spec.electrodes.push_back(c);
  const MapDesc first = make_map(first_spec);
  if (!bring_up(h, first)) return 1;
  h.run_slots(100);
  drain_events(h);

  // a different map, written while the first plays
  MapSpec second_spec = cis_spec(10, 10);
  for (int c = 0; c < 10; ++c) {
    second_spec.electrodes.push_back(4 + c);
    second_spec.order.push_back(9 - c);
  }
  second_spec.phase_width = 30;
  const MapDesc second = make_map(second_spec);
  const MapImage image = build_image(second);
  for (int i = 0; i < kMapWords; ++i) h.write(kRegMapStaging + 4u * i, image[i]);
  h.write(kRegMapCommit, kCommitKey);
  const uint64_t commit_cycle = h.cycle;
  h.scoreboard.add_map(second, commit_cycle);

  // a second commit at once meets the check or the pending swap: refused with RejBusy, the first goes on
  const ApbResult busy_commit = h.apb(true, kRegMapCommit, kCommitKey, 0xF, 0);
  h.expect(!busy_commit.error, "commit while the check runs or the swap is pending completes without PSLVERR");
  const ApbResult refused = h.apb(true, kRegMapStaging + 20, 0x12345678, 0xF, 0);
  h.expect(refused.error, "staging write refused while the check runs or the swap is pending");
  const ApbResult active = h.apb(true, kRegMapActive, 0, 0xF, 0);
  h.expect(active.error, "write to MAP_ACTIVE refused");
  const ApbResult bad_key = h.apb(true, kRegMapCommit, 0x1234, 0xF, 0);
  h.expect(bad_key.error, "MAP_COMMIT with a wrong key is refused");
  uint32_t status = 0;
  h.run_until([&] { status = h.read(kRegMapStatus); return !(status & 1); }, 100000);
  h.expect(status & kMapStatusAccepted, "second map accepted");
  if (!(status & kMapStatusAccepted)) h.scoreboard.drop_last_map();
  if (status & kMapStatusAccepted) {
    h.safety.maps.push_back(second);
    h.safety.map_cycles.push_back(commit_cycle);
  }

  // once more while the swap is pending: MAP_STATUS now shows the busy rejection
  const bool pending = h.read(kRegMapStatus) & (1u << 18);
  h.expect(pending, "swap still pending after the check");
  if (pending) {
    const ApbResult pending_commit = h.apb(true, kRegMapCommit, kCommitKey, 0xF, 0);
    const uint32_t busy_status = h.read(kRegMapStatus);
    std::printf("map_swap: MAP_STATUS 0x%08X after a commit while the swap is pending\n", busy_status);
    h.expect(!pending_commit.error, "commit while the swap is pending completes without PSLVERR");
    h.expect(!(busy_status & kMapStatusAccepted) && static_cast<int>((busy_status >> 2) & 0x1F) == kRejBusy &&
                 ((busy_status >> 8) & 0xFF) == 0,
             "MAP_STATUS shows LAST_ACCEPTED 0, LAST_REASON 17 (RejBusy) and REASON_INDEX 0");
    h.expect(busy_status & (1u << 18), "the pending swap goes on after the refused commit");
  }
  const bool swapped = h.run_until([&] { return !(h.read(kRegMapStatus) & (1u << 18)); }, 200 * kSlotCycles);
  h.expect(swapped, "swap completes");
  const std::vector<uint32_t> events = drain_events(h);
  long busy_rejections = 0;
  for (uint32_t entry : events)
    busy_rejections += static_cast<int>(entry >> 24) == kEvMapRejected && (entry & 0x1FFF) == (kRejBusy << 8);
  h.expect(busy_rejections == (pending ? 2 : 1), "each busy commit logs MapRejected with reason 17 and index 0");
  h.expect(count_events(events, kEvMapAccepted) == 1, "the checked map logs MapAccepted once");
  h.expect(count_events(events, kEvSwapCompute) == 1 && count_events(events, kEvSwapPlayout) == 1,
           "one SwapCompute and one SwapPlayout");
  h.run_slots(200);
  h.expect(h.scoreboard.last_map_played == 1, "frames of the second map play");
  const ApbResult free_bank = h.apb(true, kRegMapStaging, 0, 0xF, 0);
  h.expect(!free_bank.error, "staging bank writable once both sides switched");

  // swap back in the same frame as a run-time disable of one of its electrodes
  const MapImage again = build_image(first);
  for (int i = 0; i < kMapWords; ++i) h.write(kRegMapStaging + 4u * i, again[i]);
  h.write(kRegMapCommit, kCommitKey);
  const uint64_t third_cycle = h.cycle;
  h.scoreboard.add_map(first, third_cycle);
  h.set_disable(1u << 5);
  h.run_until([&] { status = h.read(kRegMapStatus); return !(status & 1); }, 100000);
  h.expect(status & kMapStatusAccepted, "third map accepted");
  if (!(status & kMapStatusAccepted)) h.scoreboard.drop_last_map();
  if (status & kMapStatusAccepted) {
    h.safety.maps.push_back(first);
    h.safety.map_cycles.push_back(third_cycle);
  }
  h.run_slots(300);
  h.expect(h.scoreboard.last_map_played == 2, "frames of the third map play");
  long electrode_five = 0;
  for (auto& frame : h.frames)
    if (frame.start_cycle > third_cycle + kSlotCycles && frame.kind() == kFrameStim && frame.electrode() == 5)
      ++electrode_five;
  h.expect(electrode_five == 0, "disabled electrode 5 gets no pulse one slot after the write");
  h.set_disable(0);
  h.run_slots(100);
  return 0;
}

// Review finding 14: at P = F the first entry of a new list issues under the map that switches at the
// same slot tick, so a swap that raises a C level and enables an electrode plays with no fault
int test_swap_raise_c(Harness& h) {
  const int raised = 2;
  const int added = 6;
  const int raised_c = 200;
  // the raised C takes the first slot and the new electrode the second, which issue at the swap's own
  // boundary, and no electrode moves to an earlier slot, so no pulse meets min_interval
  MapSpec low_spec = cis_spec(6, 6);
  low_spec.electrodes = {raised, 1, 0, 3, 4, 5};
  low_spec.t_level = 20;
  low_spec.c_level = 140;
  low_spec.win_base_dbfs = -60.0;
  low_spec.win_width_db = 20.0;
  const MapDesc low = make_map(low_spec);
  MapSpec high_spec = low_spec;
  high_spec.electrodes = {raised, added, 0, 3, 4, 1};
  MapDesc high = make_map(high_spec);
  high.elec[raised].c_level = raised_c;
  high.elec[raised].charge_limit = 0xFFFFFF;
  MapSpec back_spec = low_spec;
  back_spec.electrodes = {raised, 5, 0, 3, 4, 1};
  const MapDesc back = make_map(back_spec);
  h.expect(!low.elec[added].enable && high.elec[added].enable && !back.elec[added].enable,
           "the raising map enables an electrode that the others leave disabled");

  // a loud step sits above every window, so each pulse is at its electrode's C
  h.pdm.source.kind = Source::kDc;
  h.pdm.source.amplitude = kStepAmplitude;
  h.boot();
  h.load_coefficients(step_coefficients(), {});
  if (!h.commit(low)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(60);
  drain_events(h);
  const uint64_t from = h.cycle;
  const size_t mute_edges = h.mute_edges.size();

  const MapDesc* maps[3] = {&high, &back, &high};
  for (const MapDesc* map : maps) {
    if (!h.commit(*map)) return 1;
    h.expect(h.run_until([&] { return !(h.read(kRegMapStatus) & (1u << 18)); }, 20ull * kSlotCycles), "swap completes");
    h.run_slots(30);
  }
  const uint64_t until = h.cycle;

  // every slot carries its pulse, at the C of a map that enables its electrode
  long stim = 0;
  long other = 0;
  long wrong_level = 0;
  long raised_at_new_c = 0;
  long new_lists = 0;
  long new_lists_right = 0;
  int last_raised_level = -1;
  for (size_t i = 0; i < h.frames.size(); ++i) {
    const FwdFrame& frame = h.frames[i];
    if (frame.start_cycle < from + kSlotCycles) continue;
    if (frame.kind() != kFrameStim) {
      ++other;
      continue;
    }
    ++stim;
    bool allowed = false;
    for (const MapDesc* map : std::initializer_list<const MapDesc*>{&low, &high, &back})
      allowed |= map->elec[frame.electrode()].enable && map->elec[frame.electrode()].c_level == frame.level();
    wrong_level += !allowed;
    if (frame.electrode() != raised) continue;
    const int previous_level = last_raised_level;
    last_raised_level = frame.level();
    if (frame.level() != raised_c) continue;
    ++raised_at_new_c;
    // the first list of the raising map: its first two frames carry the raised C and the new electrode
    if (previous_level == raised_c) continue;
    ++new_lists;
    new_lists_right += frame.first_slot() && i + 1 < h.frames.size() && h.frames[i + 1].kind() == kFrameStim &&
                       h.frames[i + 1].electrode() == added;
  }
  const long slots = static_cast<long>((until - from) / kSlotCycles);
  const long offset = worst_grid_offset(h, from);
  const uint32_t faults = h.read(kRegFaultStatus);
  const std::vector<uint32_t> events = drain_events(h);
  std::printf("swap_raise_c: %ld STIM and %ld other frames in %ld slots over three swaps at P = F, %ld pulses at the "
              "raised C, %ld of %ld first lists right, worst frame start %ld cycles off the slot grid, FAULT_STATUS 0x%X\n",
              stim, other, slots, raised_at_new_c, new_lists_right, new_lists, offset, faults);
  h.expect(other == 0 && stim >= slots - 2, "every slot carries a pulse across the swaps");
  h.expect(wrong_level == 0, "every pulse at the C of a map that enables its electrode");
  h.expect(new_lists == 2 && new_lists_right == 2,
           "both swaps to the raising map play the raised C and the new electrode in the first two slots of its first list");
  h.expect(!(faults & 0x1F), "no sticky fault");
  h.expect(h.mute_edges.size() == mute_edges, "mute_o stays low across the swaps");
  h.expect(count_events(events, kEvPulseDropped) == 0, "no pulse dropped at issue");
  h.expect(count_events(events, kEvSwapPlayout) == 3, "three playout switches logged");
  h.expect(offset <= kBitCycles, "every frame start within one link bit of the slot grid");
  return 0;
}

// Review finding 17: a soft reset and a fault mute in mid-pass log no overrun, because the rule is armed
// only for a list whose pass started after the last soft reset or flush
int test_midpass_no_overrun(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 8));
  if (!bring_up(h, map)) return 1;
  h.run_slots(40);
  drain_events(h);

  // soft datapath reset 700 cycles into a pass
  uint64_t tick = next_compute_tick(h, map.frame_slots, 2 * kSlotCycles);
  h.expect(tick != 0, "a list seen on the link before the soft reset");
  if (!tick) return 1;
  run_to_access(h, tick + 700);
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
  const ApbResult soft = h.apb(true, kRegCtrl, kCtrlRun | kCtrlSoftReset, 0xF, 0);
  const uint64_t soft_cycle = soft.done_cycle;
  h.expect(!soft.error, "SOFT_RESET written");
  std::printf("midpass_no_overrun: soft reset %lld cycles after the compute tick\n",
              static_cast<long long>(soft_cycle) - static_cast<long long>(tick));
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes after the soft reset");
  h.run_slots(4L * map.frame_slots);
  std::vector<uint32_t> events = drain_events(h);
  h.expect(count_events(events, kEvListOverrun) == 0, "no ListOverrun after a soft reset in mid-pass");
  h.expect(!(h.read(kRegFaultStatus) & 0x1F), "no sticky fault after the soft reset");

  // map CRC fault from a bank bit flip, so the mute lands in mid-pass
  const std::string model = h.options.model_name;
  std::string reason;
  const int compute_bank = static_cast<int>((h.read(kRegStatus) >> 7) & 1);
  tick = next_compute_tick(h, map.frame_slots, 2 * kSlotCycles);
  h.run_until([&] { return h.cycle >= tick + 200; }, tick + 201 - h.cycle);
  const uint64_t flip_cycle = h.cycle;
  // no unit reads word 25, so the stage values stay scored
  h.declare_outside_causes(kCauseMapCrc, false);
  const bool flipped = flip_map_bit(model, compute_bank, 25, 3, reason);
  h.expect(flipped, "map bank injection: " + (flipped ? std::string("done") : reason));
  if (!flipped) return 1;
  h.run_slots(2);
  const uint64_t muted = mute_rise_after(h, flip_cycle);
  std::printf("midpass_no_overrun: fault mute %lld cycles after the compute tick\n",
              static_cast<long long>(muted) - static_cast<long long>(tick));
  h.expect(muted > tick && muted < tick + 1500, "the fault mute falls in mid-pass");
  flip_map_bit(model, compute_bank, 25, 3, reason);
  h.write(kRegFaultClear, 0x1F);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes once the word is restored and the fault cleared");
  h.run_slots(4L * map.frame_slots);
  events = drain_events(h);
  for (uint32_t event : events)
    if (static_cast<int>(event >> 24) >= kEvPulseDropped) std::printf("midpass_no_overrun: event 0x%08X\n", event);
  h.expect(count_events(events, kEvListOverrun) == 0, "no ListOverrun after a fault mute in mid-pass");
  h.expect(has_event(events, kEvFaultMapCrc), "the map CRC fault is logged");
  return 0;
}

// Review finding 17: a pass held past its list's playout boundary logs one ListOverrun and its list plays idle
int test_late_pass(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 8));
  if (!bring_up(h, map)) return 1;
  h.run_slots(40);
  drain_events(h);

  const uint64_t tick = next_compute_tick(h, map.frame_slots, 2 * kSlotCycles);
  h.expect(tick != 0, "a list seen on the link before the late pass");
  if (!tick) return 1;
  const uint64_t boundary = tick - kComputePhase + kSlotCycles + kFrameStartPhase;
  // held from 100 to 1,300 cycles into the pass, so it ends after the boundary and before the next tick
  h.run_until([&] { return h.cycle >= tick + 100; }, tick + 101 - h.cycle);
  set_probe_hooks(kHookFilterbankHold);
  const uint32_t list_number = h.read(kRegFrameCount);
  h.run_until([&] { return h.cycle >= tick + 1300; }, tick + 1301 - h.cycle);
  set_probe_hooks(0);
  h.run_slots(3L * map.frame_slots);

  long idle = 0;
  long stim = 0;
  bool first_flag = false;
  for (auto& frame : h.frames) {
    if (frame.start_cycle < boundary || frame.start_cycle >= boundary + static_cast<uint64_t>(map.frame_slots) * kSlotCycles)
      continue;
    if (frame.start_cycle == boundary) first_flag = frame.first_slot();
    idle += frame.kind() == kFrameIdle;
    stim += frame.kind() == kFrameStim;
  }
  const std::vector<uint32_t> events = drain_events(h);
  long overruns = 0;
  long named = 0;
  for (uint32_t event : events) {
    if (static_cast<int>(event >> 24) >= kEvPulseDropped) std::printf("late_pass: event 0x%08X\n", event);
    if (static_cast<int>(event >> 24) != kEvListOverrun) continue;
    ++overruns;
    named += (event & 0xFFFFFF) == (list_number & 0xFFFFFF);
  }
  std::printf("late_pass: list %u held 1,200 cycles, %ld IDLE and %ld STIM frames in its slots, %ld ListOverrun\n",
              list_number, idle, stim, overruns);
  h.expect(overruns == 1 && named == 1, "one ListOverrun, naming the late list");
  h.expect(idle == map.frame_slots && stim == 0 && first_flag, "the late list's slots play idle, first_slot still marked");
  h.expect(first_stim_after(h, boundary + static_cast<uint64_t>(map.frame_slots) * kSlotCycles) != 0,
           "the next list plays");
  return 0;
}

// A command whose first acknowledgement is lost is sent again with its number and then acknowledged
int test_cmd_retry_ack(Harness& h) {
  const MapDesc map = make_map(cis_spec(6, 8));
  if (!bring_up(h, map)) return 1;
  h.run_slots(30);
  drain_events(h);
  const long received = h.implant.commands_received;
  const long executed = h.implant.commands_executed;
  const long duplicates = h.implant.duplicates;
  h.implant.options.drop_acks = true;
  const uint64_t push = h.cycle;
  h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x3C);
  const bool sent = h.run_until([&] { return h.implant.commands_received > received; }, 20 * kMs);
  h.expect(sent, "the command goes out in an idle slot");
  h.implant.options.drop_acks = false;
  const bool done = h.run_until([&] { return (h.read(kRegCmdStatus) & 0x60) != 0; }, 40 * kMs);
  const uint32_t status = h.read(kRegCmdStatus);
  std::vector<FwdFrame> polls;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= push && frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdStatusPoll) polls.push_back(frame);
  std::printf("cmd_retry_ack: %zu transmissions, CMD_STATUS 0x%X, %ld executed, %ld repeats seen by the implant\n",
              polls.size(), status, h.implant.commands_executed - executed, h.implant.duplicates - duplicates);
  h.expect(done && (status & (1u << 5)) && !(status & (1u << 6)), "the retried command is acknowledged (LAST_DONE)");
  h.expect(polls.size() == 2 && polls[0].cmd_seq() == polls[1].cmd_seq(), "sent twice with the same number");
  if (polls.size() == 2)
    h.expect(polls[1].slot - polls[0].slot >= map.cmd_timeout, "the retry comes cmd_timeout slots after the transmission");
  h.expect(h.implant.commands_executed == executed + 1 && h.implant.duplicates == duplicates + 1,
           "the implant executes it once and acknowledges the repeat");
  const std::vector<uint32_t> events = drain_events(h);
  h.expect(count_events(events, kEvCmdDone) == 1, "CmdDone logged once");
  return 0;
}

int test_resets(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 8));
  if (!bring_up(h, map)) return 1;
  h.run_slots(50);

  // block reset in mid-traffic
  h.run(std::uniform_int_distribution<int>(0, 2559)(h.random));
  h.hold_reset(7);
  h.release_reset();
  h.scoreboard.forget_maps();
  h.safety.maps.clear();
  h.safety.map_cycles.clear();
  const ApbResult first = h.apb(false, kRegStatus, 0, 0xF, 0);
  h.expect(first.error || !(first.data & kStatusMapValid), "first access after block reset: no map, or refused");
  const uint64_t after_reset = h.cycle;
  h.run_until([&] { return !(h.read(kRegStatus) & kStatusInitBusy); }, 40000);
  h.run_slots(40);
  h.expect(stim_after(h, after_reset + kSlotCycles) == 0, "no STIM frame after block reset without a map");
  h.expect(!(h.read(kRegCtrl) & kCtrlRun), "CTRL cleared by block reset");
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes after block reset and a new commit");
  h.run_slots(50);

  // soft datapath reset in mid-traffic, then the first access after it ends
  const uint32_t coef_probe = 0x0123ABCD;
  h.run(std::uniform_int_distribution<int>(400, 2400)(h.random));
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
  h.write(kRegCtrl, kCtrlRun | kCtrlSoftReset);
  const uint64_t soft_cycle = h.cycle;
  bool ended = false;
  for (int i = 0; i < 40 && !ended; ++i) ended = !(h.apb(false, kRegCtrl, 0, 0xF, 0).data & kCtrlSoftReset);
  h.expect(ended, "SOFT_RESET reads 0 within 40 back-to-back reads");
  const ApbResult active = h.apb(false, kRegMapActive + 4, 0, 0xF, 0);
  h.expect(!active.error && active.data == build_image(map)[1], "map bank kept across the soft reset");
  h.expect(h.read(kRegStatus) & kStatusMapValid, "map still valid after the soft reset");
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes after the soft reset");
  h.expect(first_stim_after(h, soft_cycle) != 0, "STIM frames after the soft reset");
  h.run_slots(50);

  // soft reset while stopped: coefficients survive and a coefficient access is served right after
  h.write(kRegCtrl, 0);
  h.run_slots(4);
  h.write(kRegCoefAddr, 5);
  h.write(kRegCoefData, coef_probe);
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
  h.write(kRegCtrl, kCtrlSoftReset);
  ended = false;
  for (int i = 0; i < 40 && !ended; ++i) ended = !(h.apb(false, kRegCtrl, 0, 0xF, 0).data & kCtrlSoftReset);
  h.expect(ended, "SOFT_RESET clears by itself");
  // the history RAM clear may still refuse the access, so retry until it is served
  ApbResult coef;
  for (int i = 0; i < 2000; ++i) {
    const ApbResult addr = h.apb(true, kRegCoefAddr, 5, 0xF, 0);
    coef = h.apb(false, kRegCoefData, 0, 0xF, 0);
    if (!addr.error && !coef.error) break;
  }
  h.expect(!coef.error && coef.data == coef_probe, "coefficient word kept across the soft reset");
  return 0;
}

int test_faults(Harness& h) {
  std::string reason;
  // a narrow window so that a loud tone reaches C, and no charge clamp on channel 3 to hide a raised C
  MapSpec fault_spec = cis_spec(8, 8);
  fault_spec.win_base_dbfs = -70.0;
  fault_spec.win_width_db = 30.0;
  MapDesc map = make_map(fault_spec);
  map.elec[map.chan[3].electrode].charge_limit = 0xFFFFFF;
  FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  h.pdm.source.set_tone(0.1, 1000.0);

  // reference stream without faults, same seed
  std::vector<FwdFrame> reference;
  uint64_t inject_cycle = 0;
  {
    HarnessOptions options = h.options;
    options.test = h.options.test + "_reference";
    options.model_name = "REF";
    Harness clean(options);
    clean.pdm.source.set_tone(0.1, 1000.0);
    clean.boot();
    clean.load_coefficients(bank.words(), {});
    clean.commit(map);
    clean.start_run();
    clean.wait_for_stim(40 * kMs);
    clean.run_slots(100);
    inject_cycle = clean.cycle;
    clean.run_slots(200);
    reference = clean.frames;
    h.expect(clean.errors() == 0, "reference run is clean");
  }
  // DPI scope lookups go through the thread's context, which the reference model took over
  Verilated::threadContextp(h.context.get());

  // single-bit errors in every RAM: the link must not change at all
  h.boot();
  h.load_coefficients(bank.words(), {});
  h.commit(map);
  h.start_run();
  h.wait_for_stim(40 * kMs);
  h.run_until([&] { return h.cycle >= inject_cycle; }, 200 * kSlotCycles);
  bool injected = true;
  for (int word = 0; word < 1024 && injected; word += 3) {
    injected = flip_ram_bit(kHistRam, word, word % 24, reason);
    if (injected) injected = flip_ram_bit(kCoefRam, word, word % 39, reason);
  }
  if (injected) injected = flip_ram_bit(kCoefRam, 1535, 3, reason);
  h.expect(injected, "single-bit injection: " + (injected ? std::string("done") : reason));
  if (!injected) return 1;
  h.run_slots(200);
  long compared = 0;
  long differ = 0;
  std::map<long, const FwdFrame*> by_slot;
  for (auto& frame : reference) by_slot[static_cast<long>(frame.start_cycle)] = &frame;
  for (auto& frame : h.frames) {
    if (frame.start_cycle < inject_cycle) continue;
    auto match = by_slot.find(static_cast<long>(frame.start_cycle));
    if (match == by_slot.end()) continue;
    ++compared;
    differ += match->second->nibble != frame.nibble || match->second->body != frame.body;
  }
  std::printf("faults: %ld frames compared with the reference after single-bit errors, %ld differ\n", compared, differ);
  h.expect(compared >= 150, "at least 150 frames compared with the reference");
  h.expect(differ == 0, "single-bit RAM errors change nothing on the link");
  h.expect(!(h.read(kRegFaultStatus) & 0x1F), "no sticky fault from single-bit errors");
  const std::vector<uint32_t> corrected = drain_events(h);
  h.expect(has_event(corrected, 0x40) || has_event(corrected, 0x41), "corrected single-bit errors are logged");

  // double-bit errors in the 24 kHz history, then the early clear of review finding 7
  drain_events(h);
  const uint64_t ded_cycle = h.cycle;
  h.declare_outside_causes(kCauseRamDed);
  for (int word = 0; word < 256; ++word) {
    flip_ram_bit(kHistRam, word, 0, reason);
    flip_ram_bit(kHistRam, word, 1, reason);
  }
  h.run_until([&] { return h.mute_at(h.cycle); }, 60 * kSlotCycles);
  const uint64_t muted = mute_rise_after(h, ded_cycle);
  h.expect(muted != 0, "double-bit error mutes");
  const uint32_t faults = h.read(kRegFaultStatus);
  h.expect(faults & (1u << kFaultRamDed), "FAULT_STATUS shows the double-bit error");
  const uint32_t fault_time = h.read(kRegFaultTime + 4 * kFaultRamDed);
  const uint32_t now = h.read(kRegTimestamp);
  const long mute_slots = static_cast<long>((h.cycle - muted) / kSlotCycles);
  h.expect(static_cast<long>(now - fault_time) - mute_slots <= 1, "mute within one slot of the logged fault");
  h.expect(has_event(drain_events(h), kEvFaultRamDed), "double-bit error logged");

  // clear at once and again whenever a stale corrupted word raises the fault anew
  uint64_t last_clear = 0;
  int clears = 0;
  for (int round = 0; round < 40; ++round) {
    if (h.read(kRegFaultStatus) & (1u << kFaultRamDed)) {
      h.write(kRegFaultClear, 1u << kFaultRamDed);
      last_clear = h.cycle;
      ++clears;
    }
    h.run_slots(20);
    if (first_stim_after(h, muted) && h.cycle > last_clear + 100ull * kSlotCycles) break;
  }
  const uint64_t resumed = first_stim_after(h, muted);
  std::printf("faults: double-bit error muted %llu cycles after injection, timestamps %u (fault) and %u (read), "
              "%d clears, stimulation back %.2f ms after the last clear\n",
              static_cast<unsigned long long>(muted ? muted - ded_cycle : 0), fault_time, now, clears,
              resumed ? (static_cast<double>(resumed) - static_cast<double>(last_clear)) / 61440.0 : -1.0);
  h.expect(resumed != 0, "stimulation resumes once the corrupted words are overwritten and the fault cleared");
  bool early = false;
  for (auto& frame : h.frames)
    if (frame.kind() == kFrameStim && frame.start_cycle > muted && frame.start_cycle < last_clear + 2 * kSlotCycles)
      early = true;
  h.expect(!early, "no STIM frame between the mute and two slots after the last clear");

  // the list that plays first after the last clear must come from a pass that started after it
  h.expect(resumed == 0 || list_tick_before(h, resumed) > last_clear,
           "first list after the double-bit error was computed after the last clear");
  h.write(kRegFaultClear, 0x1F);
  h.run_slots(100);

  // map bank bit flip in a word that no unit reads, so only the CRC sweep can find it
  const std::string model = h.options.model_name;
  drain_events(h);
  const int compute_bank = static_cast<int>((h.read(kRegStatus) >> 7) & 1);
  uint64_t flip_cycle = h.cycle;
  h.declare_outside_causes(kCauseMapCrc, false);
  bool map_flip = flip_map_bit(model, compute_bank, 25, 3, reason);
  h.expect(map_flip, "map bank injection: " + (map_flip ? std::string("done") : reason));
  if (!map_flip) return 1;
  h.run_slots(4);
  uint64_t crc_mute = mute_rise_after(h, flip_cycle);
  h.expect(crc_mute != 0 && crc_mute <= flip_cycle + 2 * kSlotCycles,
           "bank bit flip mutes within one slot of one CRC sweep");
  h.expect(h.read(kRegFaultStatus) & (1u << kFaultMapCrc), "FAULT_STATUS shows the map CRC fault");
  std::vector<uint32_t> events = drain_events(h);
  h.expect(has_event(events, kEvFaultMapCrc), "map CRC fault logged");
  std::printf("faults: bank bit flip muted %llu cycles after injection\n",
              static_cast<unsigned long long>(crc_mute ? crc_mute - flip_cycle : 0));
  flip_map_bit(model, compute_bank, 25, 3, reason);
  h.write(kRegFaultClear, 0x1F);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes once the word is restored and the fault cleared");
  h.run_slots(40);

  // review finding 7: C raised by a flop upset in the bank, cleared at once, only committed-C levels play
  const int target_chan = 3;
  const int electrode = map.chan[target_chan].electrode;
  const int committed_c = map.elec[electrode].c_level;
  h.pdm.source.set_tone(0.3, bank.center_hz[target_chan]);
  h.run_slots(200);
  long at_c = 0;
  for (auto& frame : h.frames)
    at_c += frame.start_cycle > h.cycle - 20 * kSlotCycles && frame.kind() == kFrameStim &&
            frame.electrode() == electrode && frame.level() == committed_c;
  std::printf("faults: electrode %d mean level %.1f with the loud tone, C %d\n", electrode,
              mean_level(h, electrode, h.cycle - 20 * kSlotCycles, h.cycle), committed_c);
  h.expect(at_c > 0, "loud tone drives the target electrode to its C level");
  int c_bit = -1;
  for (int b = 7; b >= 0 && c_bit < 0; --b)
    if (!((committed_c >> b) & 1)) c_bit = 8 + b;
  const int bank_now = static_cast<int>((h.read(kRegStatus) >> 7) & 1);
  flip_cycle = h.cycle;
  h.declare_outside_causes(kCauseMapCrc);
  map_flip = flip_map_bit(model, bank_now, 56 + electrode, c_bit, reason);
  h.expect(map_flip, "C bit injection: " + (map_flip ? std::string("done") : reason));
  if (!map_flip) return 1;
  h.run_until([&] { return h.mute_at(h.cycle); }, 4 * kSlotCycles);
  flip_map_bit(model, bank_now, 56 + electrode, c_bit, reason);
  uint64_t c_clear = 0;
  for (int round = 0; round < 20; ++round) {
    if (h.read(kRegFaultStatus) & 0x1F) {
      h.write(kRegFaultClear, 0x1F);
      c_clear = h.cycle;
    }
    h.run_slots(2);
  }
  h.expect(c_clear != 0, "flipped C raised a fault that was cleared");
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes after the flipped C is cleared");
  const uint64_t c_muted = mute_rise_after(h, flip_cycle);
  h.expect(c_muted != 0 && c_muted <= flip_cycle + 2 * kSlotCycles, "flipped C mutes within one slot of one CRC sweep");
  const uint64_t c_resumed = c_muted ? first_stim_after(h, c_muted) : 0;
  h.run_slots(40);
  long above = 0;
  for (auto& frame : h.frames)
    above += frame.start_cycle > flip_cycle && frame.kind() == kFrameStim && frame.electrode() == electrode &&
             frame.level() > committed_c;
  h.expect(above == 0, "no STIM frame above the committed C after the C bit flip");
  std::printf("faults: C bit %d flipped at %llu, mute at %llu, last clear at %llu, first STIM at %llu from the list of %llu\n",
              c_bit, static_cast<unsigned long long>(flip_cycle), static_cast<unsigned long long>(c_muted),
              static_cast<unsigned long long>(c_clear), static_cast<unsigned long long>(c_resumed),
              static_cast<unsigned long long>(c_resumed ? list_tick_before(h, c_resumed) : 0));
  h.expect(c_resumed == 0 || list_tick_before(h, c_resumed) > c_clear,
           "first list after the C bit flip was computed after the clear");

  // framer check alone: C lowered in the playout bank after a swap, with the CRC made to match
  MapDesc second = map;
  second.phase_gap = map.phase_gap + 2;
  h.commit(second);
  h.expect(h.run_until([&] { return !(h.read(kRegMapStatus) & (1u << 18)); }, 100 * kSlotCycles), "swap completes");
  h.run_slots(3L * map.frame_slots);
  const int playout_bank = static_cast<int>((h.read(kRegStatus) >> 8) & 1);
  const MapDerived derived = derive(second);
  const int last_chan = derived.order_chan[derived.pulses_per_frame - 1];
  const int last_electrode = second.chan[last_chan].electrode;
  const size_t seen = h.frames.size();
  h.run_until([&] { return h.frames.size() > seen && h.frames.back().first_slot(); }, 2L * map.frame_slots * kSlotCycles);
  const uint64_t group_start = h.frames.back().start_cycle;
  MapImage image{};
  bool read_ok = true;
  for (int w = 0; w < kMapWords && read_ok; ++w) read_ok = read_map_word(model, playout_bank, w, image[w], reason);
  const uint32_t original_word = image[56 + last_electrode];
  const uint32_t original_crc = image[127];
  image[56 + last_electrode] &= ~0xFF00u;
  image[127] = crc32_bytes(reinterpret_cast<const uint8_t*>(image.data()), 127 * 4);
  h.declare_outside_causes(kCauseFramer);
  const bool framer_flip = read_ok && write_map_word(model, playout_bank, 56 + last_electrode, image[56 + last_electrode], reason) &&
                           write_map_word(model, playout_bank, 127, image[127], reason);
  h.expect(framer_flip, "C lowered in the playout bank: " + (framer_flip ? std::string("done") : reason));
  if (!framer_flip) return 1;
  const uint64_t framer_flip_cycle = h.cycle;
  h.run_slots(map.frame_slots + 2L);
  const uint64_t check_slot = group_start - kFrameStartPhase + static_cast<uint64_t>(derived.pulses_per_frame - 1) * kSlotCycles;
  const uint64_t framer_mute = mute_rise_after(h, framer_flip_cycle);
  std::printf("faults: framer check muted %lld cycles after the slot of electrode %d\n",
              static_cast<long long>(framer_mute) - static_cast<long long>(check_slot), last_electrode);
  h.expect(framer_mute >= check_slot && framer_mute <= check_slot + kSlotCycles, "framer check failure mutes within one slot");
  const uint32_t framer_faults = h.read(kRegFaultStatus);
  h.expect(framer_faults & (1u << kFaultFramer), "FAULT_STATUS shows the framer fault");
  h.expect(!(framer_faults & (1u << kFaultMapCrc)), "no map CRC fault, the image CRC still matches");
  events = drain_events(h);
  bool framer_logged = false;
  for (uint32_t entry : events)
    framer_logged |= (entry >> 24) == kEvFaultFramer && static_cast<int>((entry >> 8) & 0x1F) == last_electrode &&
                     static_cast<int>(entry & 0xFF) > 0;
  h.expect(framer_logged, "framer fault logged with the electrode and its level");
  long lowered = 0;
  for (auto& frame : h.frames)
    lowered += frame.start_cycle > framer_flip_cycle && frame.kind() == kFrameStim && frame.electrode() == last_electrode;
  h.expect(lowered == 0, "no STIM frame for the electrode whose C was lowered");
  write_map_word(model, playout_bank, 56 + last_electrode, original_word, reason);
  write_map_word(model, playout_bank, 127, original_crc, reason);
  h.write(kRegFaultClear, 0x1F);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes after the framer fault is cleared");
  h.run_slots(40);
  return 0;
}

int test_coil_off(Harness& h) {
  if (!bring_up(h, make_map(cis_spec(8, 8)))) return 1;
  h.run_slots(100);
  const uint64_t off = h.cycle;
  h.implant.options.coil_off = true;
  h.declare_outside_causes(kCauseLinkLoss);
  h.run(10 * kMs);
  const uint64_t muted = mute_rise_after(h, off);
  std::printf("coil_off: muted %.3f ms after the coil came off\n", muted ? (muted - off) / 61440.0 : -1.0);
  h.expect(muted != 0 && muted - off <= 2 * kMs, "coil-off muted within 2 ms");
  h.implant.options.coil_off = false;
  const uint64_t on = h.cycle;
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes");
  const uint64_t resumed = first_stim_after(h, on);
  std::printf("coil_off: stimulation resumed %.3f ms after the link came back\n", resumed ? (resumed - on) / 61440.0 : -1.0);
  h.expect(resumed != 0 && resumed - on <= 20 * kMs, "stimulation resumes within 20 ms of link restoration");
  h.run_slots(100);
  return 0;
}

// Review finding 1: with P = F a host command waits for an idle slot and no pulse is lost to it
int test_commands(Harness& h) {
  const MapDesc map = make_map(cis_spec(6, 6));
  if (!bring_up(h, map)) return 1;
  h.run_slots(60);
  const long commands_before = h.safety.stats.cmd;
  h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x123);
  h.run_slots(100);
  h.expect(h.read(kRegCmdStatus) & (1u << 4), "CMD_STATUS.WAITING while every slot carries a pulse");
  h.expect(h.read(kRegStatus) & (1u << 5), "STATUS.CMD_WAITING while every slot carries a pulse");
  h.expect(h.safety.stats.cmd == commands_before, "no command frame while P = F");

  // the implant reports impedance on the regular pulses
  for (int c = 0; c < 6; ++c) {
    const int electrode = map.chan[c].electrode;
    const uint32_t report = h.read(kRegImpedance + 4u * electrode);
    h.expect((report >> 11) & 1, "impedance report of electrode " + std::to_string(electrode) + " valid");
    h.expect((report & 0x3FF) == static_cast<uint32_t>(h.implant.options.impedance[electrode]) && ((report >> 10) & 1),
             "impedance and compliance of electrode " + std::to_string(electrode) + " as reported");
  }

  // a host mute frees the slots; the retry timer starts only at transmission
  const long executed_before = h.implant.commands_executed;
  h.write(kRegCtrl, kCtrlRun | kCtrlHostMute);
  bool done = h.run_until([&] { return (h.read(kRegCmdStatus) & 0x60) != 0; }, 30 * kMs);
  const uint32_t status = h.read(kRegCmdStatus);
  h.expect(done && (status & (1u << 5)) && !(status & (1u << 6)), "status poll acknowledged after HOST_MUTE");
  h.expect(h.implant.commands_executed - executed_before == 1, "status poll executed once by the implant");

  // lost acks: the command is repeated with its number, executed once, then fails
  h.implant.options.drop_acks = true;
  const long executed_mid = h.implant.commands_executed;
  const long duplicates_before = h.implant.duplicates;
  const uint64_t push_cycle = h.cycle;
  h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdMeasSetup) << 24) | 0x42);
  done = h.run_until([&] { return (h.read(kRegCmdStatus) & (1u << 6)) != 0; }, 80 * kMs);
  h.expect(done, "command fails after its retries run out");
  h.expect(h.implant.commands_executed - executed_mid == 1, "a retried command is executed once");
  h.expect(h.implant.duplicates - duplicates_before == map.cmd_retries, "every retry repeats the sequence number");
  std::vector<long> sent;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= push_cycle && frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdMeasSetup)
      sent.push_back(frame.slot);
  h.expect(static_cast<int>(sent.size()) == 1 + map.cmd_retries, "one send plus cmd_retries retries");
  for (size_t i = 1; i < sent.size(); ++i)
    h.expect(sent[i] - sent[i - 1] >= map.cmd_timeout, "retry no earlier than cmd_timeout slots after the send");
  h.implant.options.drop_acks = false;

  h.write(kRegCtrl, kCtrlRun);
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes after the host mute");
  h.run_slots(50);
  return 0;
}

int test_random(Harness& h) {
  std::mt19937 random(h.options.seed * 104729u + 7u);
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(random); };

  auto random_map = [&]() {
    for (;;) {
      MapSpec spec;
      spec.strategy = pick(0, 1) ? kNofM : kCis;
      spec.channels = pick(4, 24);
      if (spec.strategy == kNofM) spec.n_select = pick(1, spec.channels);
      const int pulses = spec.strategy == kCis ? spec.channels : spec.n_select;
      spec.frame_slots = pick(std::max(6, pulses), std::min(48, std::max(6, pulses) + 12));
      std::vector<int> electrodes(24);
      for (int e = 0; e < 24; ++e) electrodes[e] = e;
      std::shuffle(electrodes.begin(), electrodes.end(), random);
      spec.electrodes.assign(electrodes.begin(), electrodes.begin() + spec.channels);
      std::vector<int> order(spec.channels);
      for (int i = 0; i < spec.channels; ++i) order[i] = i;
      std::shuffle(order.begin(), order.end(), random);
      spec.order = order;
      for (int c = 0; c < spec.channels; ++c) {
        const int code = pick(0, 7) < 5 ? 0 : pick(1, spec.strategy == kCis ? 3 : 1);
        spec.div_code.push_back(code);
        spec.div_phase.push_back(pick(0, (1 << code) - 1));
      }
      spec.phase_width = pick(4, 50);
      spec.phase_gap = pick(0, 128 - 8 - 2 * spec.phase_width);
      spec.t_level = pick(10, 80);
      spec.c_level = pick(spec.t_level + 10, 220);
      spec.tight_charge = pick(0, 1);
      const MapDesc map = make_map(spec);
      if (check_map(map).empty()) return map;
    }
  };

  h.pdm.source.set_noise(0.05, h.options.seed);
  // odd seeds also corrupt one back frame in a hundred
  if (h.options.seed % 2) h.implant.options.back_error_rate = 0.01;
  FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  h.boot();
  h.load_coefficients(bank.words(), {});
  if (!h.commit(random_map())) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(60 * kMs), "stimulation starts");
  for (int round = 0; round < 4; ++round) {
    h.run_slots(pick(100, 400));
    const int action = pick(0, 2);
    if (action == 0) h.commit(random_map());
    else if (action == 1) h.set_disable(static_cast<uint32_t>(random()) & static_cast<uint32_t>(random()) & 0xFFFFFF);
    else h.set_disable(0);
  }
  h.run_slots(400);
  h.expect(h.safety.stats.overlaps == 0, "zero overlaps");
  h.expect(h.safety.stats.rate_violations + h.safety.stats.interval_violations == 0, "zero rate violations");
  h.expect(h.safety.stats.stim >= 100, "at least 100 pulses");
  return 0;
}

namespace {

void score_tone(Harness& h, const FilterBank& bank, double amplitude, double hz, long settle, long slots, long minimum,
                const std::string& what) {
  h.run_slots(settle);
  EnvelopePrediction prediction = tone_prediction(bank, amplitude, hz, 0.25);
  prediction.from_cycle = h.cycle;
  h.scoreboard.set_prediction(prediction);
  const long scored = h.scoreboard.levels_scored;
  const long outside = h.scoreboard.level_outside;
  h.run_slots(slots);
  h.scoreboard.set_prediction(EnvelopePrediction());
  std::printf("%s: %ld levels scored, %ld outside one step\n", what.c_str(), h.scoreboard.levels_scored - scored,
              h.scoreboard.level_outside - outside);
  h.expect(h.scoreboard.levels_scored - scored >= minimum, what + ": at least " + std::to_string(minimum) + " levels scored");
  h.expect(h.scoreboard.level_outside == outside, what + ": every level within one step of the model");
}

// a scored tone proves little unless it lifts its channel well above T
void expect_driven(Harness& h, const MapDesc& map, int chan, long slots, const std::string& what) {
  const int electrode = map.chan[chan].electrode;
  const double level = mean_level(h, electrode, h.cycle - slots * kSlotCycles, h.cycle);
  std::printf("%s: electrode %d mean level %.1f, T %d, C %d\n", what.c_str(), electrode, level, map.elec[electrode].t_level,
              map.elec[electrode].c_level);
  h.expect(level > map.elec[electrode].t_level + 10, what + ": the tone lifts its channel at least 10 steps above T");
}

constexpr uint32_t kCtrlImpAutoDisable = 1u << 3;
constexpr uint32_t kCtrlWdogEnable = 1u << 4;
constexpr uint32_t kKickKey = 0x4B49434B;
constexpr int kEvI2sSlip = 0x12;
constexpr int kEvImpDisable = 0x35;
constexpr int kEvWatchdogFirst = 0x50;
constexpr int kEvFaultWatchdog = 0x84;
constexpr uint32_t kIrqFault = 1u << 1;
constexpr uint32_t kIrqWdog = 1u << 3;

}  // namespace

// Review finding 8: a dead front capsule still toggles its line, the mismatch rule must exclude it
int test_mic_health(Harness& h) {
  const double amplitude = 0.1;
  FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const double hz = bank.center_hz[4];
  h.pdm.source.set_tone(amplitude, hz);
  h.pdm.front.dead_capsule = true;
  MapDesc map = make_map(cis_spec(8, 8));
  map.bf_mode = 0;
  map.mic_mismatch = 16;
  map.mic_mismatch_hold = 8;
  map.mic_recovery_hold = 1024;

  h.boot();
  h.load_coefficients(bank.words(), {});
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(100);
  const std::vector<LogEntry> log = drain_log(h);
  bool front_out = false;
  bool rear_out = false;
  bool both_out = false;
  for (auto& entry : log) {
    if (entry.code == kEvMicFlags) {
      std::printf("mic_health: MicFlags 0x%02X at slot %u\n", entry.arg, entry.time);
      front_out |= ((entry.arg >> 6) & 1) && ((entry.arg >> 4) & 1);
      rear_out |= (entry.arg >> 7) & 1;
    }
    both_out |= entry.code == kEvMicsBothOut;
  }
  h.expect(front_out, "MicFlags names the front microphone excluded by the mismatch rule");
  h.expect(!rear_out, "the rear microphone is never excluded");
  h.expect(!both_out, "MicsBothOut never logged");
  // omni on the front would give silence, so levels that follow the tone prove omni on the rear
  score_tone(h, bank, amplitude, hz, 140, 300, 250, "mic_health rear omni");
  expect_driven(h, map, 4, 300, "mic_health rear omni");
  return 0;
}

// Auxiliary input through the I2S codec: levels follow the aux tone, and a codec far off the sample
// rate makes the resampler repeat and drop samples
int test_i2s(Harness& h) {
  FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const int loud_chan = 4;
  const double hz = bank.center_hz[loud_chan];
  h.i2s.source.set_tone(0.1, hz);
  h.pdm.source.set_tone(0.3, bank.center_hz[1]);
  MapDesc map = make_map(cis_spec(8, 8));
  map.input_src = 1;
  const int electrode = map.chan[loud_chan].electrode;

  h.boot();
  h.load_coefficients(bank.words(), {});
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");

  // The resampler holds the aux input 32 samples back, so every level change at the codec
  // reaches the envelope 32 slots later than at the microphones and needs that much more settling.
  const long settle = 140 + 32;
  const uint64_t loud_from = h.cycle + settle * kSlotCycles;
  score_tone(h, bank, 0.1, hz, settle, 240, 200, "i2s at -20 dBFS");
  const double loud = mean_level(h, electrode, loud_from, h.cycle);

  h.i2s.source.amplitude = 0.01;
  const uint64_t quiet_from = h.cycle + settle * kSlotCycles;
  score_tone(h, bank, 0.01, hz, settle, 240, 200, "i2s at -40 dBFS");
  const double quiet = mean_level(h, electrode, quiet_from, h.cycle);
  std::printf("i2s: electrode %d mean level %.1f at -20 dBFS, %.1f at -40 dBFS\n", electrode, loud, quiet);
  h.expect(quiet >= 0.0 && loud > quiet + 5.0, "the level follows the aux tone down");

  // A codec at half the rate lets the fill fall by half a sample per slot, from 32 to below 17
  // within about 30 slots, and one at twice the rate then lifts it above 46 as fast. The first two
  // fast slots are drained with the slow part because the fill only rises in them.
  std::array<std::array<long, 2>, 2> slips{};
  auto count_slips = [&](int part, const char* rate) {
    for (auto& entry : drain_log(h)) {
      if (entry.code != kEvI2sSlip) continue;
      std::printf("i2s: I2sSlip arg %u at slot %u, codec at %s\n", entry.arg, entry.time, rate);
      h.expect(entry.arg <= 1, "I2sSlip carries argument 0 or 1");
      ++slips[part][entry.arg == 1 ? 1 : 0];
    }
  };
  drain_log(h);
  h.i2s.sck_half = 40;
  h.run_slots(60);
  h.i2s.sck_half = 10;
  h.run_slots(2);
  count_slips(0, "half the rate");
  h.run_slots(58);
  h.i2s.sck_half = 20;
  h.run_slots(2);
  count_slips(1, "twice the rate");
  std::printf("i2s: half rate %ld repeats and %ld drops, twice the rate %ld repeats and %ld drops\n", slips[0][0],
              slips[0][1], slips[1][0], slips[1][1]);
  h.expect(slips[0][0] > 0, "a codec at half the rate is logged as I2sSlip with arg 0");
  h.expect(slips[0][1] == 0, "a codec at half the rate drops no sample");
  h.expect(slips[1][1] > 0, "a codec at twice the rate is logged as I2sSlip with arg 1");
  h.expect(slips[1][0] == 0, "a codec at twice the rate repeats no sample");
  h.run_slots(100);
  h.expect(stim_to(h, electrode, h.cycle - 80 * kSlotCycles) > 0, "stimulation goes on after the slips");
  return 0;
}

int test_watchdog(Harness& h) {
  if (!bring_up(h, make_map(cis_spec(8, 8)))) return 1;
  h.run_slots(20);
  const uint32_t period = 20;
  h.write(kRegIrqStatus, 0x7F);
  h.write(kRegIrqEnable, kIrqWdog);
  h.write(kRegWdogLoad, period);
  h.write(kRegCtrl, kCtrlRun | kCtrlWdogEnable);
  h.expect(h.apb(true, kRegWdogKick, 0x12345678).error, "a kick with a wrong key is refused");
  for (int i = 0; i < 8; ++i) {
    h.run_slots(period / 2);
    h.write(kRegWdogKick, kKickKey);
  }
  const uint64_t last_kick = h.cycle;
  h.declare_outside_causes(kCauseWatchdog);
  h.expect(!h.top->irq_o && !(h.read(kRegIrqStatus) & kIrqWdog), "no expiry while kicked");
  h.expect(mute_rise_after(h, last_kick - 80 * kSlotCycles) == 0, "no mute while kicked");

  const bool first = h.run_until([&] { return h.top->irq_o != 0; }, (period + 3) * kSlotCycles);
  const uint64_t first_cycle = h.cycle;
  const double first_slots = static_cast<double>(first_cycle - last_kick) / kSlotCycles;
  h.expect(first && first_slots >= period - 1 && first_slots <= period + 1, "first expiry one period after the kick");
  h.expect(h.read(kRegIrqStatus) & kIrqWdog, "IRQ_STATUS.WDOG set by the first expiry");
  h.expect(!(h.read(kRegFaultStatus) & (1u << kFaultWatchdog)), "no watchdog fault at the first expiry");
  h.expect(mute_rise_after(h, last_kick) == 0, "the first expiry does not mute");

  h.write(kRegIrqEnable, kIrqWdog | kIrqFault);
  h.run_slots(period + 3);
  const uint64_t muted = mute_rise_after(h, first_cycle);
  const double fault_slots = muted ? static_cast<double>(muted - first_cycle) / kSlotCycles : -1.0;
  std::printf("watchdog: first expiry %.2f slots after the last kick, mute %.2f slots after the first expiry\n",
              first_slots, fault_slots);
  h.expect(muted != 0 && fault_slots >= period - 1 && fault_slots <= period + 1,
           "second expiry mutes within one slot, one period after the first");
  h.expect(h.read(kRegFaultStatus) & (1u << kFaultWatchdog), "FAULT_STATUS shows the watchdog fault");
  h.expect(h.read(kRegIrqStatus) & kIrqFault, "IRQ_STATUS.FAULT set");
  h.expect(h.top->irq_o, "irq_o high");
  bool logged_first = false;
  bool logged_fault = false;
  for (auto& entry : drain_log(h)) {
    logged_first |= entry.code == kEvWatchdogFirst;
    logged_fault |= entry.code == kEvFaultWatchdog;
  }
  h.expect(logged_first && logged_fault, "WatchdogFirst and the watchdog fault logged");
  const uint64_t stopped = h.cycle;
  h.run_slots(10);
  h.expect(stim_after(h, muted) == 0, "no STIM frame after the watchdog fault");

  h.write(kRegCtrl, kCtrlRun);
  h.write(kRegFaultClear, 1u << kFaultWatchdog);
  h.write(kRegIrqStatus, 0x7F);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes once the watchdog is off and the fault cleared");
  h.expect(first_stim_after(h, stopped) != 0, "STIM frames after the clear");
  h.run_slots(20);
  return 0;
}

// Review finding 9: link events fill the log, then a double-bit error still leaves its record
int test_event_log(Harness& h) {
  if (!bring_up(h, make_map(cis_spec(8, 8)))) return 1;
  h.run_slots(20);
  std::map<int, int> codes;
  for (auto& entry : drain_log(h)) ++codes[entry.code];
  for (auto& entry : codes) std::printf("event_log: %d entries of code 0x%02X before the fill\n", entry.second, entry.first);
  const uint32_t dropped_before = h.read(kRegEventCount) >> 16;
  h.implant.options.back_error_rate = 1.0;
  h.declare_outside_causes(kCauseLinkLoss);
  uint32_t count = 0;
  h.run_until(
      [&] {
        h.run_slots(10);
        count = h.read(kRegEventCount);
        return (count & 0x3F) >= 28 && (count >> 16) >= 2;
      },
      200 * kMs);
  h.implant.options.back_error_rate = 0.0;
  std::printf("event_log: log full with %u entries, %u dropped, %u dropped before the fill, at %.2f ms\n", count & 0x3F,
              count >> 16, dropped_before, h.cycle / 61440.0);
  h.expect((count & 0x3F) == 28, "non-fault events stop at 28 entries (read " + std::to_string(count & 0x3F) + ")");
  h.expect((count >> 16) >= 2, "dropped events counted");
  h.expect(h.wait_for_stim(40 * kMs), "link back and stimulating");
  h.run_slots(20);

  std::string reason;
  const uint32_t before = h.read(kRegTimestamp);
  h.declare_outside_causes(kCauseRamDed);
  for (int word = 0; word < 256; ++word) {
    flip_ram_bit(kHistRam, word, 0, reason);
    flip_ram_bit(kHistRam, word, 1, reason);
  }
  h.run_slots(4);
  const uint32_t after = h.read(kRegTimestamp);
  const uint32_t faults = h.read(kRegFaultStatus);
  const uint32_t fault_time = h.read(kRegFaultTime + 4 * kFaultRamDed);
  count = h.read(kRegEventCount);
  h.expect(faults & (1u << kFaultRamDed), "FAULT_STATUS shows the double-bit error");
  h.expect(fault_time >= before && fault_time <= after, "FAULT_TIME falls between the injection and the read");
  h.expect((count & 0x3F) > 28 && (count & 0x3F) <= 32, "fault records take the reserved entries");
  const std::vector<LogEntry> log = drain_log(h);
  int records = 0;
  bool timed = false;
  int link_events = 0;
  for (size_t i = 0; i < log.size(); ++i) {
    if (i < 28) link_events += log[i].code >= 0x30 && log[i].code <= 0x34;
    if (log[i].code != kEvFaultRamDed) continue;
    ++records;
    if (records == 1) {
      std::printf("event_log: fault record 0x%06X at slot %u, FAULT_TIME %u\n", log[i].arg, log[i].time, fault_time);
      timed = log[i].time >= fault_time && log[i].time <= fault_time + 1 && ((log[i].arg >> 22) & 3) == 1;
    }
  }
  std::printf("event_log: %zu entries, %d link events among the first 28, %d fault records, %u dropped\n", log.size(),
              link_events, records, count >> 16);
  h.expect(link_events >= 20, "the log was filled by link events");
  h.expect(records >= 1, "the double-bit error has a record in a full log");
  h.expect(timed, "the record names the history RAM and carries the fault's timestamp");
  h.expect(h.read(kRegFaultStatus) & (1u << kFaultRamDed), "the sticky bit stays set after the log is read");
  h.write(kRegFaultClear, 1u << kFaultRamDed);
  return 0;
}

int test_impedance(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 8));
  if (!bring_up(h, map)) return 1;
  h.run_slots(40);
  const int quiet = map.chan[5].electrode;
  h.implant.options.impedance[quiet] = map.imp_low - 5;
  h.run_slots(120);
  h.expect(h.read(kRegElecAutoDisable) == 0, "no auto disable while IMP_AUTO_DISABLE is clear");
  h.expect((h.read(kRegImpedance + 4u * quiet) & 0xFFF) == (0x800u | 0x400u | static_cast<uint32_t>(map.imp_low - 5)),
           "IMPEDANCE shows the low report");
  h.implant.options.impedance[quiet] = 50;
  h.run_slots(20);

  h.write(kRegCtrl, kCtrlRun | kCtrlImpAutoDisable);
  h.run_slots(40);
  h.expect(h.read(kRegElecAutoDisable) == 0, "in-range reports disable nothing");
  drain_log(h);
  const int target = map.chan[2].electrode;
  h.implant.options.impedance[target] = map.imp_high + 50;
  uint64_t previous = h.cycle;
  uint32_t mask = 0;
  const bool seen = h.run_until(
      [&] {
        previous = h.cycle;
        mask = h.apb(false, kRegElecAutoDisable, 0, 0xF, 0).data;
        return mask != 0;
      },
      20 * kMs);
  h.expect(seen && mask == (1u << target), "ELEC_AUTO_DISABLE names exactly the out-of-range electrode");
  h.scoreboard.set_disable(h.disable_shadow | mask, previous);
  h.safety.disable_history.push_back({previous, h.disable_shadow | mask});
  h.run_slots(200);
  const long after = stim_to(h, target, previous + kSlotCycles);
  std::printf("impedance: electrode %d disabled near cycle %llu, %ld STIM frames to it afterwards\n", target,
              static_cast<unsigned long long>(previous), after);
  h.expect(after == 0, "no STIM frame to the auto-disabled electrode from the next slot on");
  h.expect(stim_after(h, previous + kSlotCycles) >= 150, "the other electrodes keep stimulating");
  bool logged = false;
  for (auto& entry : drain_log(h)) logged |= entry.code == kEvImpDisable && static_cast<int>(entry.arg & 0x1F) == target;
  h.expect(logged, "ImpDisable logged with the electrode");

  h.implant.options.impedance[target] = 50;
  h.run_slots(20);
  h.write(kRegElecAutoDisable, 1u << target);
  h.scoreboard.set_disable(h.disable_shadow, h.cycle);
  h.safety.disable_history.push_back({h.cycle, h.disable_shadow});
  const uint64_t cleared = h.cycle;
  h.run_slots(60);
  h.expect(h.read(kRegElecAutoDisable) == 0, "ELEC_AUTO_DISABLE cleared by writing 1");
  h.expect(stim_to(h, target, cleared) > 0, "the electrode is stimulated again after the clear");
  return 0;
}

// Channels on the 12 kHz and 6 kHz streams in the last two slots of the frame, where their worst case
// lies, each timed less the decimator, tree and band-pass group delays of its own stream. The plusarg
// +stream (24, 12 or 6) times the channels of one stream with the onsets aimed at them, so that an onset
// waits only for that stream's delay. Without it the three streams run in turn.
int test_multirate_latency(Harness& h) {
  SpecDelays delays;
  if (!spec_delays(h, delays)) return 1;
  std::vector<int> streams(kNumChannels, 0);
  streams[0] = 2;
  streams[1] = 1;
  MapSpec spec = cis_spec(6, 6);
  spec.order = {5, 4, 0, 1, 2, 3};
  const LatencySetup whole = latency_setup("multirate_latency", "6-channel CIS, F = 6, 6 and 12 kHz in the last two slots",
                                           spec, delays, streams);
  const int random_onsets = std::stoi(h.arg("onsets", "2"));
  std::mt19937 random(h.options.seed + 23u);
  const std::string selected = h.arg("stream", "");
  const char* keys[3] = {"24", "12", "6"};
  const char* names[3] = {"24 kHz", "12 kHz", "6 kHz"};

  std::vector<LatencySetup> setups;
  for (int s = 2; s >= 0; --s) {
    if (!selected.empty() && selected != keys[s]) continue;
    LatencySetup setup = whole;
    setup.name += ", " + std::string(names[s]) + " stream";
    setup.channels.clear();
    for (auto& channel : whole.channels)
      if (channel.stream == s) setup.channels.push_back(channel);
    setups.push_back(setup);
  }
  if (setups.empty()) {
    h.expect(false, "multirate_latency: +stream=" + selected + " names one of 24, 12 and 6");
    return 1;
  }

  h.boot();
  h.load_coefficients(step_coefficients(), streams);
  latency_commit(h, setups[0], true, h.cycle);
  uint64_t silent_since = setups[0].silent_since;
  for (auto& setup : setups) {
    carry_silence(h, setup, silent_since);
    latency_sweep(h, setup, latency_aim(setup), random_onsets, random);
    double worst = -1.0e18;
    for (auto& channel : setup.channels) worst = std::max(worst, channel.worst_cycles);
    std::printf("multirate_latency: %s stream, worst %.3f slots beyond its group delays against 2F = %d\n",
                names[setup.channels[0].stream], worst / kSlotCycles, 2 * setup.map.frame_slots);
    latency_report(h, setup);
    silent_since = setup.silent_since;
  }
  return 0;
}

// Second review, case 4: after a soft reset the supervisor numbers from 0 again, and the implant must still execute
int test_cmd_after_soft_reset(Harness& h) {
  const MapDesc map = make_map(cis_spec(8, 10));
  if (!bring_up(h, map)) return 1;
  h.run_slots(30);
  const uint32_t command = (static_cast<uint32_t>(kCmdMeasSetup) << 24) | 0x77;
  long executed = h.implant.commands_executed;
  h.write(kRegCmdPush, command);
  bool done = h.run_until([&] { return (h.read(kRegCmdStatus) & 0x60) != 0; }, 20 * kMs);
  h.expect(done && (h.read(kRegCmdStatus) & (1u << 5)), "first command acknowledged");
  h.expect(h.implant.commands_executed == executed + 1, "first command executed");

  const long relocks = h.implant.relock_commands;
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 4 * kSlotCycles);
  h.write(kRegCtrl, kCtrlRun | kCtrlSoftReset);
  const uint64_t soft = h.cycle;
  const bool locked = h.run_until(
      [&] { return h.implant.relock_commands > relocks && (h.read(kRegLinkStatus) & 3) == 2; }, 40 * kMs);
  h.expect(locked && h.implant.relock_commands > relocks, "link relocked with a RELOCK after the soft reset");
  h.expect(h.wait_for_stim(40 * kMs), "stimulation resumes");

  executed = h.implant.commands_executed;
  const long duplicates = h.implant.duplicates;
  h.write(kRegCmdPush, command);
  done = h.run_until([&] { return (h.read(kRegCmdStatus) & 0x60) != 0; }, 20 * kMs);
  const uint32_t status = h.read(kRegCmdStatus);
  int sequence = -1;
  int old_sequence = -2;
  for (auto& frame : h.frames)
    if (frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdMeasSetup) {
      if (frame.start_cycle > soft) sequence = frame.cmd_seq();
      else old_sequence = frame.cmd_seq();
    }
  h.expect(sequence == old_sequence, "the new command carries the number of the one before the reset, so the hazard is exercised");
  std::printf("cmd_after_soft_reset: command sequence %d before the soft reset, %d after, CMD_STATUS 0x%X\n", old_sequence,
              sequence, status);
  h.expect(done && (status & (1u << 5)) && !(status & (1u << 6)), "new command acknowledged");
  h.expect(h.implant.commands_executed == executed + 1, "the implant executes the command sent after the soft reset");
  h.expect(h.implant.duplicates == duplicates, "the implant did not take it for a repeat");
  h.run_slots(20);
  return 0;
}

// Review finding 1 at P = F: the poll waits without a lost pulse, goes out on a host mute, and times from transmission
int test_p_equals_f_commands(Harness& h) {
  const MapDesc map = make_map(cis_spec(6, 6));
  if (!bring_up(h, map)) return 1;
  h.run_slots(30);
  h.implant.options.drop_acks = true;
  const uint64_t push = h.cycle;
  h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x5A);
  const long wait_slots = 2L * map.cmd_timeout + 20;
  h.run_slots(wait_slots);
  const uint64_t mute = h.cycle;
  h.expect(h.read(kRegCmdStatus) & (1u << 4), "CMD_STATUS.WAITING while P = F");
  const long slots = static_cast<long>((mute - push) / kSlotCycles) - 2;
  long stim = 0;
  long other = 0;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= push + kSlotCycles && frame.start_cycle < push + (slots + 1) * kSlotCycles) {
      stim += frame.kind() == kFrameStim;
      other += frame.kind() != kFrameStim;
    }
  std::printf("p_equals_f_commands: %ld STIM and %ld other frames in %ld slots of waiting\n", stim, other, slots);
  h.expect(stim == slots && other == 0, "every slot carries its pulse while the poll waits");

  h.write(kRegCtrl, kCtrlRun | kCtrlHostMute);
  h.run_until([&] { return (h.read(kRegCmdStatus) & 0x60) != 0; }, 60 * kMs);
  std::vector<long> sent;
  for (auto& frame : h.frames)
    if (frame.start_cycle >= push && frame.kind() == kFrameCmd && frame.cmd_opcode() == kCmdStatusPoll) sent.push_back(frame.slot);
  h.expect(!sent.empty(), "the poll goes out once the host mutes");
  if (sent.size() >= 2) {
    std::printf("p_equals_f_commands: sent at slot %ld, first retry %ld slots later, cmd_timeout %d\n", sent[0],
                sent[1] - sent[0], map.cmd_timeout);
    h.expect(sent[1] - sent[0] >= map.cmd_timeout, "the retry timer starts at transmission, not at the push");
  }
  h.expect(static_cast<int>(sent.size()) == 1 + map.cmd_retries, "one send plus cmd_retries retries");
  h.expect(h.read(kRegCmdStatus) & (1u << 6), "the poll fails once the retries are used up");
  h.implant.options.drop_acks = false;

  // once more with acks, the poll executes once
  const long executed = h.implant.commands_executed;
  h.write(kRegCmdPush, (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x5B);
  const bool done = h.run_until([&] { return (h.read(kRegCmdStatus) & (1u << 5)) != 0; }, 20 * kMs);
  h.expect(done && h.implant.commands_executed == executed + 1, "a poll sent while muted is executed once");
  h.write(kRegCtrl, kCtrlRun);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes after the host mute");
  h.run_slots(20);
  return 0;
}

// Checker rules 17 and 18 against the model's own verdict
int test_checker_rules(Harness& h) {
  h.boot();
  struct Case {
    const char* name;
    MapDesc map;
    int reason;
    int index;
  };
  std::vector<Case> cases;
  MapDesc floor_map = make_map(cis_spec(8, 8));
  const int floor_electrode = floor_map.chan[4].electrode;
  floor_map.elec[floor_electrode].charge_limit = 100u * floor_map.phase_width - 1;
  cases.push_back({"charge limit one below 100 x phase_width", floor_map, 18, floor_electrode});
  MapDesc edge_map = make_map(cis_spec(8, 8));
  edge_map.elec[edge_map.chan[4].electrode].charge_limit = 100u * edge_map.phase_width;
  cases.push_back({"charge limit at 100 x phase_width", edge_map, 0, 0});
  MapDesc timeout_map = make_map(cis_spec(8, 8));
  timeout_map.cmd_timeout = 31;
  cases.push_back({"cmd_timeout 31", timeout_map, 19, 0});
  MapDesc timeout_edge = make_map(cis_spec(8, 8));
  timeout_edge.cmd_timeout = 32;
  cases.push_back({"cmd_timeout 32", timeout_edge, 0, 0});
  for (auto& entry : cases) {
    const bool model_accepts = check_map(entry.map).empty();
    h.expect(model_accepts == (entry.reason == 0), std::string("model verdict for ") + entry.name);
    int reason = -1;
    h.commit(entry.map, model_accepts, &reason);
    const uint32_t status = h.read(kRegMapStatus);
    const int index = static_cast<int>((status >> 8) & 0xFF);
    std::printf("checker_rules: %s, reason %d index %d\n", entry.name, reason, index);
    h.expect(reason == entry.reason, std::string(entry.name) + ": LAST_REASON " + std::to_string(entry.reason));
    if (entry.reason) h.expect(index == entry.index, std::string(entry.name) + ": REASON_INDEX " + std::to_string(entry.index));
    h.run_slots(20);
  }
  return 0;
}

const std::vector<TestEntry>& test_table() {
  static const std::vector<TestEntry> table = {
      {"model_selftest", test_model_selftest, 200000},
      {"link_lock", test_link_lock, 4000000},
      {"boot_commit_run", test_boot_commit_run, 12000000},
      {"cis_basic", test_cis_basic, 14000000},
      {"nofm_basic", test_nofm_basic, 12000000},
      {"aux_tone", test_aux_tone, 12000000},
      {"accuracy_bound", test_accuracy_bound, 12000000},
      {"rate_24k", test_rate_24k, 14000000},
      {"latency_onset", test_latency_onset, 80000000},
      {"map_swap", test_map_swap, 16000000},
      {"swap_raise_c", test_swap_raise_c, 8000000},
      {"midpass_no_overrun", test_midpass_no_overrun, 16000000},
      {"late_pass", test_late_pass, 8000000},
      {"cmd_retry_ack", test_cmd_retry_ack, 12000000},
      {"resets", test_resets, 30000000},
      {"faults", test_faults, 30000000},
      {"coil_off", test_coil_off, 16000000},
      {"commands", test_commands, 30000000},
      {"random", test_random, 20000000},
      {"mic_health", test_mic_health, 8000000},
      {"i2s", test_i2s, 10000000},
      {"watchdog", test_watchdog, 6000000},
      {"event_log", test_event_log, 16000000},
      {"impedance", test_impedance, 8000000},
      {"multirate_latency", test_multirate_latency, 80000000},
      {"cmd_after_soft_reset", test_cmd_after_soft_reset, 12000000},
      {"p_equals_f_commands", test_p_equals_f_commands, 16000000},
      {"checker_rules", test_checker_rules, 4000000},
  };
  return table;
}

}  // namespace blw
