// Top-level tests
#include "tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <map>

#include "blw_chain.h"
#include "blw_crc.h"
#include "fault_inject.h"

namespace blw {

namespace {

constexpr uint64_t kMs = 61440;

MapSpec cis_spec(int channels, int frame_slots) {
  MapSpec spec;
  spec.strategy = kCis;
  spec.channels = channels;
  spec.frame_slots = frame_slots;
  return spec;
}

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

long stim_after(const Harness& h, uint64_t from) {
  long count = 0;
  for (auto& frame : h.frames) count += frame.start_cycle >= from && frame.kind() == kFrameStim;
  return count;
}

uint64_t first_stim_after(const Harness& h, uint64_t from) {
  for (auto& frame : h.frames)
    if (frame.start_cycle >= from && frame.kind() == kFrameStim) return frame.start_cycle;
  return 0;
}

uint64_t mute_rise_after(const Harness& h, uint64_t from) {
  for (auto& edge : h.mute_edges)
    if (edge.first >= from && edge.second) return edge.first;
  return 0;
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
  return 0;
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
  const double hz = 1500.0;
  h.i2s.source.set_tone(amplitude, hz);
  h.pdm.source.set_tone(0.3, 440.0);

  FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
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

// The compute tick is not visible at the ports, so latency is taken from the slot grid and the
// specified playout delay of two slots: a sample that arrives just after compute tick k waits F - 1 slots
int test_latency(Harness& h) {
  struct Case {
    const char* name;
    MapSpec spec;
  };
  std::vector<Case> cases = {{"6-channel CIS, F = 6", cis_spec(6, 6)},
                             {"24-channel CIS, F = 24", cis_spec(24, 24)},
                             {"8-of-20, F = 8", nofm_spec(8, 20, 8)}};
  int index = 0;
  for (auto& entry : cases) {
    const MapDesc map = make_map(entry.spec);
    if (index > 0) {
      h.scoreboard.forget_maps();
      h.safety.maps.clear();
      h.safety.map_cycles.clear();
    }
    const size_t first_group = h.scoreboard.history().size();
    if (!bring_up(h, map)) return 1;
    h.run_slots(20L * map.frame_slots);
    int worst = 0;
    long groups = 0;
    const auto& history = h.scoreboard.history();
    for (size_t g = first_group; g < history.size(); ++g) {
      int last = -1;
      for (size_t i = 0; i < history[g].frames.size(); ++i)
        if (history[g].frames[i].kind() == kFrameStim) last = static_cast<int>(i);
      if (last < 0) continue;
      ++groups;
      worst = std::max(worst, last + map.frame_slots + 1);
    }
    std::printf("latency: %s, worst case %d slots against 2F = %d, over %ld frames\n", entry.name, worst,
                2 * map.frame_slots, groups);
    h.expect(groups >= 10, std::string(entry.name) + ": at least 10 frames measured");
    h.expect(worst <= 2 * map.frame_slots, std::string(entry.name) + ": worst case within two frames");
    ++index;
  }
  return 0;
}

// Latency from the ports: a step on both microphones at a random phase of the frame, every filter tap but
// tap 0 zero, so the only group delay left is the decimator's, which the front-end specification fixes
int test_latency_onset(Harness& h) {
  // fourth-order CIC at rate 32, then half-bands of 19 taps at 96 kHz and 63 taps at 48 kHz
  const double decimator_delay_slots = (4.0 * 31.0 / 2.0) / 128.0 + 9.0 / 4.0 + 31.0 / 2.0;
  std::vector<uint32_t> words(24 * 128, 0);
  for (int c = 0; c < 24; ++c) words[c * 128] = 32767;

  struct Case {
    const char* name;
    MapSpec spec;
  };
  std::vector<Case> cases = {{"6-channel CIS, F = 6", cis_spec(6, 6)},
                             {"24-channel CIS, F = 24", cis_spec(24, 24)},
                             {"8-of-20, F = 8", nofm_spec(8, 20, 8)}};
  h.boot();
  h.load_coefficients(words, {});
  h.start_run();
  std::mt19937 random(h.options.seed + 11u);
  bool first = true;
  for (auto& entry : cases) {
    entry.spec.env_alpha = 65535;
    // the level threshold sits at half the step, where the decimator's linear-phase rise crosses it
    entry.spec.win_base_dbfs = 20.0 * std::log10(0.15) - 10.0;
    entry.spec.win_width_db = 20.0;
    const MapDesc map = make_map(entry.spec);
    h.pdm.source.kind = Source::kSilence;
    h.commit(map);
    if (first) h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
    first = false;
    h.run_slots(4L * map.frame_slots + 40);

    // eight onsets across the frame, then four around the worst of them
    const int middle = (map.elec[map.chan[0].electrode].t_level + map.elec[map.chan[0].electrode].c_level) / 2;
    double worst = 0.0;
    double worst_offset = 0.0;
    int measured = 0;
    int onsets = 0;
    auto measure = [&](double offset) {
      ++onsets;
      h.pdm.source.kind = Source::kSilence;
      h.pdm.source.onset_seconds = -1.0;
      h.run_slots(map.frame_slots + 24);
      // start each onset from the same point of the frame grid, the last boundary seen
      uint64_t boundary = 0;
      for (auto it = h.frames.rbegin(); it != h.frames.rend(); ++it)
        if (it->first_slot()) {
          boundary = it->start_cycle;
          break;
        }
      const uint64_t onset = boundary + static_cast<uint64_t>((map.frame_slots + offset) * kSlotCycles);
      h.run_until([&] { return h.cycle >= onset; }, 2ull * map.frame_slots * kSlotCycles);
      h.pdm.source.kind = Source::kDc;
      h.pdm.source.amplitude = 0.3;
      h.pdm.source.onset_seconds = static_cast<double>(onset) / kClockHz;
      h.run_slots(2L * map.frame_slots + 24);
      std::map<int, uint64_t> first_high;
      for (auto& frame : h.frames)
        if (frame.start_cycle >= onset && frame.kind() == kFrameStim && frame.level() > middle &&
            !first_high.count(frame.electrode()))
          first_high[frame.electrode()] = frame.start_cycle;
      if (static_cast<int>(first_high.size()) < derive(map).pulses_per_frame) return;
      ++measured;
      for (auto& entry_high : first_high) {
        const double latency = static_cast<double>(entry_high.second - onset) / kSlotCycles - decimator_delay_slots;
        if (latency > worst) {
          worst = latency;
          worst_offset = offset;
        }
      }
    };
    for (int k = 0; k < 8; ++k) measure((k + std::uniform_real_distribution<double>(0.0, 1.0)(random)) * map.frame_slots / 8.0);
    const double coarse = worst_offset;
    for (int k = 0; k < 4; ++k) {
      double offset = coarse + (k - 1.5) * map.frame_slots / 32.0;
      if (offset < 0.0) offset += map.frame_slots;
      measure(offset);
    }
    std::printf("latency_onset: %s, worst case %.1f slots beyond the decimator delay against 2F = %d, %d onsets\n",
                entry.name, worst, 2 * map.frame_slots, measured);
    h.expect(measured == onsets, std::string(entry.name) + ": every onset reached every electrode");
    h.pdm.source.onset_seconds = -1.0;
    // one slot of slack for where the step crosses the level threshold inside the decimator's rise
    h.expect(worst <= 2.0 * map.frame_slots + 1.0, std::string(entry.name) + ": worst case within two frames");
  }
  return 0;
}

int test_map_swap(Harness& h) {
  MapSpec first_spec = cis_spec(8, 8);
  for (int c = 0; c < 8; ++c) first_spec.electrodes.push_back(c);
  const MapDesc first = make_map(first_spec);
  if (!bring_up(h, first)) return 1;
  h.run_slots(100);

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
  const bool swapped = h.run_until([&] { return !(h.read(kRegMapStatus) & (1u << 18)); }, 200 * kSlotCycles);
  h.expect(swapped, "swap completes");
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
  const MapDesc map = make_map(cis_spec(8, 8));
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
    if (injected && word < 1024) injected = flip_ram_bit(kCoefRamLow, word, word % 39, reason);
  }
  if (injected) injected = flip_ram_bit(kCoefRamHigh, 17, 3, reason);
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

  // map bank bit flip: C of one electrode raised in the bank in use
  const int electrode = map.chan[0].electrode;
  h.write(kRegFaultClear, 0x1F);
  h.run_slots(200);
  const uint64_t flip_cycle = h.cycle;
  const bool map_flip = flip_map_bit(static_cast<int>((h.read(kRegStatus) >> 7) & 1), 56 + electrode, 15, reason);
  h.expect(map_flip, "map bank injection: " + (map_flip ? std::string("done") : reason));
  if (map_flip) {
    h.run_slots(20);
    h.expect(mute_rise_after(h, flip_cycle) != 0 && mute_rise_after(h, flip_cycle) <= flip_cycle + 2 * kSlotCycles,
             "map bank bit flip mutes within one slot of a CRC sweep");
    h.expect(h.read(kRegFaultStatus) & ((1u << kFaultMapCrc) | (1u << kFaultFramer)), "map fault logged");
    h.write(kRegFaultClear, 0x1F);
    h.run_slots(200);
  }
  return 0;
}

int test_coil_off(Harness& h) {
  if (!bring_up(h, make_map(cis_spec(8, 8)))) return 1;
  h.run_slots(100);
  const uint64_t off = h.cycle;
  h.implant.options.coil_off = true;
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
      {"latency", test_latency, 30000000},
      {"latency_onset", test_latency_onset, 40000000},
      {"map_swap", test_map_swap, 16000000},
      {"resets", test_resets, 30000000},
      {"faults", test_faults, 30000000},
      {"coil_off", test_coil_off, 16000000},
      {"commands", test_commands, 30000000},
      {"random", test_random, 20000000},
  };
  return table;
}

}  // namespace blw
