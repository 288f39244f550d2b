// Top-level tests of the acoustic path
#include "tests_acoustic.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>

#include "acoustic.h"
#include "blw_ac_chain.h"
#include "blw_ac_model.h"
#include "blw_audio_model.h"
#include "blw_crc.h"
#include "blw_link_model.h"
#include "fault_inject.h"
#include "probe.h"
#include "tests_common.h"

namespace blw {

namespace {

constexpr double kRate = ReceiverModel::kRate;
constexpr uint64_t kSample = kAcSampleCycles;
// The receiver model's low-pass and the modulator's in-band noise move its level a little
// away from the modulator input, so the MPO is checked at the ports with this much room.
constexpr double kMpoMarginDb = 0.5;
// tones in the middle of the four bands of the default crossovers (400, 1,000 and 2,500 Hz)
constexpr double kBandTone[4] = {200.0, 630.0, 1580.0, 5000.0};
constexpr uint32_t kCtrlWdogEnable = 1u << 4;
constexpr uint32_t kKickKey = 0x4B49434B;
constexpr uint32_t kIrqWdog = 1u << 3;
constexpr int kEvFaultWatchdog = 0x84;
constexpr uint32_t kScrubEnable = 1u << 0;
// A quarter of full volume ramps up in 64 samples instead of 256, for tests where the level
// plays no part.
constexpr uint32_t kQuickVolume = kAcVolumeOne / 4;
// the bulk delay that leaves the block's own loop delay to the first few taps
constexpr int kLoopBulk = static_cast<int>(kBlockLoopDelaySamples);

double db(double value) { return 20.0 * std::log10(std::max(std::fabs(value), 1e-20)); }

bool require_receiver(Harness& h) {
  h.expect(kTopHasRcvPorts, "the top has the ports rcv_pdm_o and rcv_en_o");
  return kTopHasRcvPorts;
}

int receiver_enable(Harness& h) {
  int bit = 0;
  int enable = 0;
  read_rcv_ports(*h.top, bit, enable);
  return enable;
}

// falls of rcv_en_o at or after a cycle, and the first of them (0 when there is none)
long enable_falls(const Harness& h, uint64_t from, uint64_t* first = nullptr) {
  long count = 0;
  for (auto& edge : h.acoustic.receiver.enable_edges)
    if (edge.first >= from && edge.second == 0) {
      if (first && count == 0) *first = edge.first;
      ++count;
    }
  return count;
}

uint64_t enable_rise_after(const Harness& h, uint64_t from) {
  for (auto& edge : h.acoustic.receiver.enable_edges)
    if (edge.first >= from && edge.second) return edge.first;
  return 0;
}

// Runs with a receiver-sample force of the probe. The forward path's checker rightly flags a
// forced sample above the clamp, so assertions are off in the cycle of each forced sample and
// on in every other cycle. The sample's cycle is taken from the probe before the force.
bool run_forced(Harness& h, uint32_t hook, const std::function<bool()>& done, uint64_t timeout, uint64_t* forced_from = nullptr) {
  uint64_t last_valid = 0;
  bool forced = false;
  ProbeSubscription watch([&](const ProbeEvent& event) {
    if (event.point == kProbeRcvSample && Verilated::threadContextp() == h.context.get()) last_valid = h.cycle;
  });
  h.run_until([&] { return last_valid != 0; }, 2 * kSample);
  if (last_valid == 0) {
    h.expect(false, "the probe reports receiver samples before the force");
    return false;
  }
  set_probe_hooks(probe_hooks() | hook);
  if (forced_from) *forced_from = h.cycle;
  const uint64_t end = h.cycle + timeout;
  bool finished = false;
  while (h.cycle < end && !finished) {
    const bool sample_edge = (h.cycle - last_valid) % kSample == 0;
    if (sample_edge) h.context->assertOn(false);
    h.step();
    if (sample_edge) h.context->assertOn(true);
    forced = forced || sample_edge;
    finished = done && done();
  }
  set_probe_hooks(probe_hooks() & ~hook);
  // the hook's register lets one more forced sample through if its cycle comes first
  for (int i = 0; i < 4; ++i) {
    const bool sample_edge = (h.cycle - last_valid) % kSample == 0;
    if (sample_edge) h.context->assertOn(false);
    h.step();
    if (sample_edge) h.context->assertOn(true);
  }
  h.expect(forced, "a receiver sample was forced");
  return finished;
}

// Before a fault that the model does not see is planted, the log is read empty, because a
// record logged before the plant but read after it is no longer compared with the model.
void plant_outside(Harness& h) {
  drain_log(h);
  h.declare_acoustic_outside();
}

MapDesc electric_map() { return make_map(cis_spec(8, 8)); }

void use_acoustic(Harness& h, const AcMap& ac) {
  h.acoustic_on = true;
  h.map_image_hook = [ac](MapImage& image) { put_acoustic(image, ac); };
}

void load_fitted_paths(Harness& h, const std::array<std::vector<int32_t>, 2>& path) {
  h.write(kRegCoefAddr, 0x80000000u | kFitPathBase);
  long refused = 0;
  for (int mic = 0; mic < 2; ++mic)
    for (int32_t word : path[static_cast<size_t>(mic)]) refused += h.apb(true, kRegCoefData, static_cast<uint32_t>(word)).error;
  h.expect(refused == 0, "every fitted-path word accepted");
}

// Boots, commits the map with the acoustic fields, sets the volume, starts and waits until the
// receiver plays, stimulation runs and the volume ramp is over
bool bring_up_acoustic(Harness& h, const AcMap& ac, uint32_t volume = kAcVolumeOne,
                       const std::function<void()>& before_run = {}) {
  if (!require_receiver(h)) return false;
  use_acoustic(h, ac);
  h.boot();
  if (before_run) before_run();
  if (!h.commit(electric_map())) return false;
  h.write(kRegAcVolume, volume);
  const uint64_t run_cycle = h.cycle;
  h.start_run();
  const bool playing = h.run_until([&] { return receiver_enable(h) != 0; }, 20 * kMs);
  h.expect(playing, "rcv_en_o rises within 20 ms of RUN with the acoustic path on");
  if (!playing) return false;
  const bool stim = h.wait_for_stim(40 * kMs);
  h.expect(stim, "stimulation runs beside the receiver");
  const uint64_t ramp_end = enable_rise_after(h, run_cycle) + (std::min<uint32_t>(volume, kAcVolumeOne) / kAcVolumeStep + 4) * kSample;
  if (h.cycle < ramp_end) h.run(ramp_end - h.cycle);
  return playing && stim;
}

// Amplitude of a tone in the receiver's sound over a stretch, the receiver model's response taken out
double receiver_tone(Harness& h, uint64_t from, double seconds, double hz, double* phase = nullptr) {
  const ReceiverModel& receiver = h.acoustic.receiver;
  const size_t first = receiver.index_after(from);
  size_t count = static_cast<size_t>(seconds * kRate);
  // the window that ends at the last cycle run may not be complete yet
  if (first + count > receiver.sound.size() && first + count <= receiver.sound.size() + 2) count = receiver.sound.size() - first;
  if (count == 0 || first + count > receiver.sound.size()) return 0.0;
  return tone_amplitude(receiver.sound, first, count, kRate, hz, phase) / std::abs(ReceiverModel::response(hz));
}

// No receiver level above the MPO from a cycle on, and the level it reached
double check_mpo(Harness& h, int mpo, uint64_t from, const std::string& what) {
  const double peak = h.acoustic.receiver.peak(from, h.cycle);
  const double bound = mpo_fraction(mpo) * std::pow(10.0, kMpoMarginDb / 20.0);
  char text[200];
  std::snprintf(text, sizeof text, "%s: receiver peak %.2f dBFS, at most the MPO of %.2f dBFS plus %.1f dB", what.c_str(), db(peak),
                db(mpo_fraction(mpo)), kMpoMarginDb);
  h.expect(peak <= bound, text);
  return peak;
}

std::vector<LogEntry> entries_of(const std::vector<LogEntry>& log, int code) {
  std::vector<LogEntry> kept;
  for (auto& entry : log)
    if (entry.code == code) kept.push_back(entry);
  return kept;
}

// Reads the compute bank, changes one word, signs the image anew and writes both words back.
// The CRC sweep reads one word a cycle, so a sweep that had read the old word and then read the
// new CRC would fail. A write to FAULT_CLEAR restarts the sweep, and we patch the bank within
// the few cycles before it reaches the word.
bool patch_compute_bank(Harness& h, int word, uint32_t value, std::string& reason) {
  const int bank = static_cast<int>((h.read(kRegStatus) >> 7) & 1);
  h.apb(true, kRegFaultClear, 1u << kFaultRamDed, 0xF, 0);
  MapImage image{};
  for (int w = 0; w < kMapWords; ++w)
    if (!read_map_word(h.options.model_name, bank, w, image[static_cast<size_t>(w)], reason)) return false;
  image[static_cast<size_t>(word)] = value;
  sign_image(image);
  return write_map_word(h.options.model_name, bank, word, value, reason) &&
         write_map_word(h.options.model_name, bank, kMapWords - 1, image[kMapWords - 1], reason);
}

// The alignment RAM's macro model
const RamScope kAlignRam = {"alignment RAM", "TOP.blw_top.u_ac_path.u_align.u_ram.g_macro_256.u_macro", 256, 32};

// ------------------------------------------------------------------------------------------
// Double-precision model of the acoustic chain's static response, written from the specification

std::complex<double> butterworth(double hz, double corner, bool high) {
  const double x = std::tan(kPi * hz / 24000.0) / std::tan(kPi * corner / 24000.0);
  const std::complex<double> denominator(1.0 - x * x, std::sqrt(2.0) * x);
  return (high ? std::complex<double>(-x * x, 0.0) : std::complex<double>(1.0, 0.0)) / denominator;
}

std::array<std::complex<double>, 4> band_responses(const AcMap& ac, double hz) {
  const double f0 = crossover_hz(ac.xover[0]);
  const double f1 = crossover_hz(ac.xover[1]);
  const double f2 = crossover_hz(ac.xover[2]);
  auto low = [&](double corner) { return std::pow(butterworth(hz, corner, false), 2.0); };
  auto high = [&](double corner) { return std::pow(butterworth(hz, corner, true), 2.0); };
  // the all-pass with a section's own poles equals the sum of the fourth-order low and high pass
  auto all_pass = [&](double corner) { return low(corner) + high(corner); };
  const std::complex<double> l = low(f1) * all_pass(f2);
  const std::complex<double> u = high(f1) * all_pass(f0);
  return {l * low(f0), l * high(f0), u * low(f2), u * high(f2)};
}

// Steady amplitude at the band sum for a tone of this amplitude at the beam. The band detectors
// run sample by sample on the sine, as the specification's detector does, so their ripple counts.
double chain_output(const AcMap& ac, double hz, double amplitude) {
  const std::array<std::complex<double>, 4> bands = band_responses(ac, hz);
  constexpr int kSettle = 12000;
  constexpr int kMeasure = 4800;
  std::vector<double> sum(kMeasure, 0.0);
  for (int b = 0; b < 4; ++b) {
    const AcBand& band = ac.band[static_cast<size_t>(b)];
    const double gain = std::abs(bands[static_cast<size_t>(b)]) * amplitude;
    const double phase = std::arg(bands[static_cast<size_t>(b)]);
    double detector = -27.0;
    for (int n = 0; n < kSettle + kMeasure; ++n) {
      const double x = gain * std::cos(2.0 * kPi * hz * n / 24000.0 + phase);
      const double level = std::fabs(x) < std::exp2(-27.0) ? -27.0 : std::log2(std::fabs(x));
      const double diff = level - detector;
      detector += diff * std::exp2(-(diff > 0.0 ? band.attack_shift : band.release_shift));
      const double over = std::max(detector - band.threshold / 4096.0, 0.0);
      const double applied = band.gain / 4096.0 - over * band.slope / 256.0;
      if (n >= kSettle) sum[static_cast<size_t>(n - kSettle)] += x * std::exp2(applied);
    }
  }
  return tone_amplitude(sum, 0, sum.size(), 24000.0, hz);
}

AcDesc to_desc(const AcMap& ac) {
  AcDesc desc;
  desc.enable = ac.enable;
  desc.afc_adapt = ac.afc_adapt;
  desc.shift_hz = ac.shift_hz;
  desc.xover = ac.xover;
  desc.afc_bulk = ac.afc_bulk;
  desc.lim_release = ac.lim_release;
  desc.align_delay = ac.align_delay;
  desc.afc_mu = ac.afc_mu;
  desc.mpo = ac.mpo;
  desc.afc_tap_bound = ac.afc_tap_bound;
  desc.afc_guard_margin = ac.afc_guard_margin;
  desc.afc_guard_hold = ac.afc_guard_hold;
  desc.ovl_window = ac.ovl_window;
  for (size_t b = 0; b < ac.band.size(); ++b) {
    const AcBand& band = ac.band[b];
    desc.band[b] = {band.gain, band.threshold, band.slope, band.attack_shift, band.release_shift};
  }
  return desc;
}

double volume_fraction(uint32_t volume) { return std::min<uint32_t>(volume, kAcVolumeOne) / static_cast<double>(kAcVolumeOne); }

// Receiver level that the project's double-precision model of the chain expects for a
// microphone tone, with the block's rate changers
double expected_receiver(const AcMap& ac, double hz, double amplitude, uint32_t volume) {
  const double beam = amplitude * decimator_gain(hz);
  const acoustic::AcChainDouble chain(to_desc(ac));
  const double gain_db = chain.simulated_tone_gain_db(beam * 8388608.0, hz, volume_fraction(volume));
  return beam * std::pow(10.0, gain_db / 20.0) * interpolator_gain(hz);
}

// The same from the test's own chain, written apart from the model as a check on it
double independent_receiver(const AcMap& ac, double hz, double amplitude, uint32_t volume) {
  return chain_output(ac, hz, amplitude * decimator_gain(hz)) * interpolator_gain(hz) * volume_fraction(volume);
}

}  // namespace

// ------------------------------------------------------------------------------------------
// Self-test of the loop's parts, without the design

int test_ac_selftest(Harness& h) {
  const FeedbackPaths& paths = feedback_paths();
  h.expect(paths.problem.empty(), "feedback path files read whole" + (paths.problem.empty() ? std::string() : ": " + paths.problem));
  if (!paths.problem.empty()) return 1;
  const double closed = path_peak_db(kFitClosed);
  const double open = path_peak_db(kFitOpen);
  const double phone = path_peak_db(kFitPhone);
  std::printf("ac_selftest: feedback path peaks %.2f dB closed, %.2f dB open, %.2f dB telephone\n", closed, open, phone);
  h.expect(open - closed >= 10.0 && open - closed <= 15.0, "the open fit feeds back 10 to 15 dB more than the closed fit");
  h.expect(phone - open >= 10.0 && phone - open <= 20.0, "the telephone feeds back 10 to 20 dB more than the open fit");
  double worst_form = 0.0;
  double mic_difference = 0.0;
  for (int fit = 0; fit < kFits; ++fit)
    for (int mic = 0; mic < 2; ++mic)
      for (double hz = 200.0; hz <= 9000.0; hz += 100.0) {
        const double high = std::abs(taps_response(paths.high[fit][mic], kRate, hz));
        const double low = std::abs(taps_response(paths.low[fit][mic], 24000.0, hz));
        worst_form = std::max(worst_form, std::fabs(db(low / high)));
        if (mic == 1)
          mic_difference = std::max(mic_difference, std::fabs(db(high / std::abs(taps_response(paths.high[fit][0], kRate, hz)))));
      }
  std::printf("ac_selftest: 24 kHz forms within %.2f dB of the 96 kHz forms to 9 kHz, microphones up to %.1f dB apart\n",
              worst_form, mic_difference);
  h.expect(worst_form <= 0.5, "each 24 kHz form within 0.5 dB of its 96 kHz form to 9 kHz");
  h.expect(mic_difference >= 1.0, "the two microphones have different paths");

  // a -6 dBFS 1 kHz tone through a second-order modulator with 20-cycle bits
  AcousticLoop loop;
  loop.closed = true;
  loop.set_path(kFitOpen, 0.0);
  double first = 0.0;
  double second = 0.0;
  int bit = 0;
  const uint64_t cycles = 640ull * 12000;
  std::vector<double> fed;
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    if (cycle % 20 == 0) {
      const double input = 0.5 * std::sin(2.0 * kPi * 1000.0 * static_cast<double>(cycle) / kClockHz);
      const double feedback = bit ? 1.0 : -1.0;
      first += input - feedback;
      second += first - feedback;
      bit = second >= 0.0;
    }
    loop.clock(bit, 1, cycle);
    if (cycle % ReceiverModel::kDecimation == 0) fed.push_back(loop.fed_back(0, static_cast<double>(cycle) / kClockHz));
  }
  const double level = tone_amplitude(loop.receiver.sound, 2000, 8192, kRate, 1000.0) / std::abs(ReceiverModel::response(1000.0));
  std::printf("ac_selftest: receiver model reads the -6.02 dBFS tone at %.3f dBFS, group delay %.1f us at 1 kHz\n", db(level),
              ReceiverModel::group_delay_seconds(1000.0) * 1e6);
  h.expect(std::fabs(db(level / 0.5)) <= 0.05, "the receiver model reads a modulated tone within 0.05 dB");
  const double fed_level = tone_amplitude(fed, 2000, 8192, kRate, 1000.0);
  const double fed_expected = 0.5 * std::abs(loop.loop_response(0, 1000.0));
  std::printf("ac_selftest: fed-back tone at the front capsule %.2f dBFS, path response gives %.2f dBFS\n", db(fed_level),
              db(fed_expected));
  h.expect(std::fabs(db(fed_level / fed_expected)) <= 0.2, "the fed-back tone follows the path's response within 0.2 dB");

  // a path change 10 dB up at a given cycle
  AcousticLoop louder;
  louder.closed = true;
  louder.set_path(kFitClosed, 0.0);
  louder.change_path_at(640ull * 3000, kFitClosed, 10.0);
  std::vector<double> before;
  std::vector<double> after;
  for (uint64_t cycle = 0; cycle < 640ull * 6000; ++cycle) {
    const int tone_bit = std::sin(2.0 * kPi * 2000.0 * static_cast<double>(cycle) / kClockHz) >= 0.0;
    louder.clock(tone_bit, 1, cycle);
    if (cycle % ReceiverModel::kDecimation == 0) {
      const double value = louder.fed_back(1, static_cast<double>(cycle) / kClockHz);
      if (cycle >= 640ull * 1000 && cycle < 640ull * 2900) before.push_back(value);
      if (cycle >= 640ull * 3400) after.push_back(value);
    }
  }
  const double step = db(rms(after, 0, after.size()) / rms(before, 0, before.size()));
  std::printf("ac_selftest: a 10 dB path change moved the fed-back sound by %.2f dB, applied at cycle %llu\n", step,
              static_cast<unsigned long long>(louder.applied.empty() ? 0 : louder.applied.front().cycle));
  h.expect(std::fabs(step - 10.0) <= 0.1 && louder.applied.size() == 1, "a 10 dB path change applies once and moves the sound by 10 dB");

  // the analysis: a pure tone has no floor to speak of, and added noise of known power comes back
  std::vector<double> tone(16384);
  std::mt19937 generator(h.options.seed);
  std::normal_distribution<double> normal(0.0, 1.0);
  for (size_t n = 0; n < tone.size(); ++n) tone[n] = 0.5 * std::sin(2.0 * kPi * 1000.0 * static_cast<double>(n) / kRate);
  const ToneAnalysis clean = analyse_tone(tone, 0, 8192, 1000.0, 20.0, 10000.0);
  std::vector<double> noisy = tone;
  const double sigma = std::pow(10.0, -80.0 / 20.0);
  for (double& value : noisy) value += sigma * normal(generator);
  const ToneAnalysis dirty = analyse_tone(noisy, 0, 8192, 1000.0, 20.0, 10000.0);
  const double bin = kRate / 8192.0;
  const double band = 10000.0 - 9.0 * bin - 17.0 * bin;
  const double expected_noise = 10.0 * std::log10(sigma * sigma * band / (kRate / 2.0) / 0.5);
  std::printf("ac_selftest: analysis of a -6.02 dBFS tone: tone %.2f dB, floor %.1f dB; with noise %.1f dB (expected %.1f dB)\n",
              clean.tone_db, clean.noise_db, dirty.noise_db, expected_noise);
  h.expect(std::fabs(clean.tone_db + 6.02) <= 0.01 && clean.noise_db < -150.0, "the analysis finds the tone and no floor");
  h.expect(std::fabs(dirty.noise_db - expected_noise) <= 0.5, "the analysis measures added noise within 0.5 dB");

  // the fitted path's response against the path it was made from, rate changers included
  const auto fitted = fitted_path(kFitOpen, 0.0, kLoopBulk);
  std::vector<double> taps(fitted[0].begin(), fitted[0].end());
  for (double& tap : taps) tap /= 8388608.0;
  double worst_fit = 0.0;
  AcousticLoop reference;
  reference.set_path(kFitOpen, 0.0);
  for (double hz = 300.0; hz <= 8000.0; hz += 100.0) {
    const double want = std::abs(reference.loop_response(0, hz)) * interpolator_gain(hz) * decimator_gain(hz);
    if (want < std::pow(10.0, open / 20.0) / 10.0) continue;
    worst_fit = std::max(worst_fit, std::fabs(db(std::abs(taps_response(taps, 24000.0, hz)) / want)));
  }
  std::printf("ac_selftest: fitted path of the open fit within %.2f dB of its source to 8 kHz, where the path is within 20 dB "
              "of its peak; interpolator %.2f dB and decimator %.2f dB at 4 kHz\n",
              worst_fit, db(interpolator_gain(4000.0)), db(decimator_gain(4000.0)));
  h.expect(worst_fit <= 1.0, "the fitted path follows its source within 1 dB");
  h.expect(std::fabs(db(interpolator_gain(10000.0)) + 3.87) <= 0.05, "the interpolator's response at 10 kHz is the -3.87 dB of its specification");
  return 0;
}

// ------------------------------------------------------------------------------------------
// The path off, and its registers

int test_ac_off(Harness& h) {
  if (!require_receiver(h)) return 1;
  h.boot();
  const uint32_t offsets[] = {kRegAcCtrl, kRegAcVolume, kRegAcStatus, kRegAcFault, kRegAfcTapAddr, kRegAfcTapData, kRegAcCounts};
  // no double-bit error is known in either fitted path after reset, so both PATH_VALID bits are set
  for (uint32_t offset : offsets) {
    const uint32_t value = h.read(offset);
    const uint32_t expected = offset == kRegAcStatus ? kAcStatusPathValid0 | kAcStatusPathValid1 : 0;
    char text[120];
    std::snprintf(text, sizeof text, "register 0x%03X reads 0x%X after reset (read 0x%X)", offset, expected, value);
    h.expect(value == expected, text);
  }
  if (!h.commit(electric_map())) return 1;
  h.write(kRegAcVolume, 0x1FFFF);
  h.expect(h.read(kRegAcVolume) == 0xFFFF, "AC_VOLUME keeps bits 15:0");
  h.write(kRegAcCtrl, kAcCtrlRcvMute | kAcCtrlAfcFreeze | kAcCtrlAfcRestart);
  h.expect(h.read(kRegAcCtrl) == (kAcCtrlRcvMute | kAcCtrlAfcFreeze), "AC_CTRL keeps RCV_MUTE and AFC_FREEZE, AFC_RESTART reads 0");
  h.write(kRegAcCtrl, 0);
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts with the acoustic path off");
  h.pdm.source.set_tone(0.3, 1000.0);
  h.run(3 * kMs);
  const uint32_t status = h.read(kRegAcStatus);
  // RAMPING may show, because the applied volume stays at zero below the target while off
  char text[120];
  std::snprintf(text, sizeof text, "AC_STATUS shows the receiver neither enabled nor muted with the path off (read 0x%X)", status);
  h.expect((status & (kAcStatusRcvEnabled | kAcStatusRcvMuted | kAcStatusLimiting | kAcStatusAdapting0 | kAcStatusAdapting1)) == 0,
           text);
  h.expect(h.read(kRegAcFault) == 0, "no acoustic fault with the path off");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Latency from the microphones' sound to the receiver's, at 1 kHz with no alignment delay

int test_ac_latency(Harness& h) {
  AcMap ac;
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  const double onset = static_cast<double>(h.cycle + 2 * kMs) / kClockHz;
  h.pdm.source.set_tone(0.1, 1000.0);
  h.pdm.source.onset_seconds = onset;
  const uint64_t start = h.cycle;
  h.run(12 * kMs);
  const double settled = receiver_tone(h, h.cycle - 5 * kMs, 0.005, 1000.0);
  const ReceiverModel& receiver = h.acoustic.receiver;
  const double model_delay = ReceiverModel::group_delay_seconds(1000.0);
  double half_seconds = -1.0;
  const double threshold = 0.5 * settled * std::abs(ReceiverModel::response(1000.0));
  for (size_t i = receiver.index_after(start); i < receiver.sound.size(); ++i)
    if (std::fabs(receiver.sound[i]) >= threshold) {
      half_seconds = receiver.centre_cycle(i) / kClockHz - model_delay - onset;
      break;
    }
  // the phase delay, taken within the period that the onset points to
  double phase = 0.0;
  receiver_tone(h, h.cycle - 5 * kMs, 0.005, 1000.0, &phase);
  // the fit dates sample n at n / 96 kHz, the centre of its window is a little later
  const double offset = receiver.centre_cycle(0) / kClockHz;
  const double input_phase = -kPi / 2.0;
  double phase_delay = std::fmod(input_phase - phase + 2.0 * kPi * 1000.0 * offset + std::arg(ReceiverModel::response(1000.0)),
                                 2.0 * kPi) /
                       (2.0 * kPi * 1000.0);
  if (phase_delay < 0.0) phase_delay += 1e-3;
  if (half_seconds > 0.0) phase_delay += std::round((half_seconds - phase_delay) * 1000.0) * 1e-3;
  std::printf("ac_latency: tone of %.2f dBFS at the receiver; it reached half its amplitude %.3f ms after the sound started, "
              "phase delay %.3f ms (receiver model's %.1f us taken out)\n",
              db(settled), half_seconds * 1e3, phase_delay * 1e3, model_delay * 1e6);
  h.expect(settled > 0.0125, "the tone reaches the receiver");
  h.expect(half_seconds > 0.0 && half_seconds <= 4e-3, "the receiver's sound starts within 4 ms of the microphones' sound");
  h.expect(phase_delay > 0.0 && phase_delay <= 4e-3, "the receiver's phase delay at 1 kHz is within 4 ms");
  check_mpo(h, ac.mpo, start, "ac_latency");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Band gains and compression against the double-precision model

int test_ac_band_gain(Harness& h) {
  const bool full = h.arg("points", "ci") == "full";
  AcMap ac;
  const double gains_db[4] = {6.0, 0.0, 3.0, -3.0};
  for (int b = 0; b < 4; ++b) {
    AcBand& band = ac.band[static_cast<size_t>(b)];
    band.gain = log2_field(gains_db[b]);
    band.threshold = log2_field(-30.0);
    band.slope = b == 1 ? 0 : 128;
    // A band's tone also passes its neighbours, so their detectors must have settled on it
    // before we measure. A release of 16 samples settles within 3 ms, and the model runs the
    // same detectors, so their ripple is part of the expected value.
    band.attack_shift = 2;
    band.release_shift = 4;
  }
  const uint32_t volume = kAcVolumeOne / 2;
  if (!bring_up_acoustic(h, ac, volume)) return 1;
  // Points run from quiet to loud, because a band's detector takes 16 samples to rise but
  // the chain takes about 6 ms to clear a loud tone. The short form takes the two ends of
  // the 70 dB range on two bands each.
  std::vector<std::pair<int, double>> points;
  if (full) {
    for (double level = -75.0; level <= -5.0; level += 10.0)
      for (int b = 0; b < 4; ++b) points.push_back({b, level});
  } else {
    points = {{0, -75.0}, {2, -75.0}, {1, -5.0}, {3, -5.0}};
  }
  const uint64_t start = h.cycle;
  double worst = 0.0;
  double worst_models = 0.0;
  double lowest = 0.0;
  double highest = -400.0;
  for (const auto& point : points) {
    const int b = point.first;
    const double level = point.second;
    lowest = std::min(lowest, level);
    highest = std::max(highest, level);
    const double amplitude = std::pow(10.0, level / 20.0);
    // a fit over at least one period of the tone, after the receiver's delay of about 3 ms
    const double window = std::max(0.003, 1.0 / kBandTone[b]);
    h.pdm.source.set_tone(amplitude, kBandTone[b]);
    h.run(6 * kMs);
    const uint64_t from = h.cycle;
    h.run(static_cast<uint64_t>(window * kClockHz));
    const double seen = receiver_tone(h, from, window, kBandTone[b]);
    const double expected = expected_receiver(ac, kBandTone[b], amplitude, volume);
    const double independent = independent_receiver(ac, kBandTone[b], amplitude, volume);
    const double error = db(seen / expected);
    worst = std::max(worst, std::fabs(error));
    worst_models = std::max(worst_models, std::fabs(db(independent / expected)));
    std::printf("ac_band_gain: band %d, %.0f Hz at %.0f dBFS: receiver %.2f dBFS, model %.2f dBFS, %+.2f dB (the test's own "
                "chain %+.2f dB from the model)\n",
                b, kBandTone[b], level, db(seen), db(expected), error, db(independent / expected));
    char text[160];
    std::snprintf(text, sizeof text, "band %d at %.0f dBFS within 0.5 dB of the double-precision model (%+.2f dB)", b, level, error);
    h.expect(std::fabs(error) <= 0.5, text);
  }
  std::printf("ac_band_gain: %zu points over %.0f dB of input, worst %.2f dB from the model, the test's own chain within %.3f dB "
              "of the model\n",
              points.size(), highest - lowest, worst, worst_models);
  h.expect(worst_models <= 0.1, "the model and the test's own chain agree within 0.1 dB");
  check_mpo(h, ac.mpo, start, "ac_band_gain");
  return 0;
}

// ------------------------------------------------------------------------------------------
// In-band noise and distortion of the receiver for a -6 dBFS tone

int test_ac_noise(Harness& h) {
  const size_t count = static_cast<size_t>(std::stoul(h.arg("samples", "2048")));
  AcMap ac;
  // A -6 dBFS tone would pass the clamp, which holds samples at two thirds of the MPO
  // ceiling (-6.53 dBFS), only clipped, so the volume plays the microphones' -6 dBFS tone
  // 1.37 dB lower.
  const uint32_t volume = 28000;
  if (!bring_up_acoustic(h, ac, volume)) return 1;
  h.pdm.source.set_tone(0.5, 1000.0);
  h.run(4 * kMs);
  const uint64_t from = h.cycle;
  h.run(static_cast<uint64_t>(count) * ReceiverModel::kDecimation + kSample);
  const ReceiverModel& receiver = h.acoustic.receiver;
  const ToneAnalysis result = analyse_tone(receiver.sound, receiver.index_after(from), count, 1000.0, 20.0, 10000.0);
  std::printf("ac_noise: tone %.2f dBFS at the receiver, noise and distortion to 10 kHz %.1f dB below full scale, largest bin "
              "%.1f dB at %.0f Hz, %zu samples at 96 kHz\n",
              result.tone_db, -result.noise_db, result.worst_db, result.worst_hz, count);
  h.expect(result.valid, "the receiver record is long enough for the analysis");
  h.expect(result.tone_db > -9.0, "the tone reaches the receiver near its level");
  h.expect(result.noise_db <= -90.0, "in-band noise and distortion at least 90 dB below full scale");
  check_mpo(h, ac.mpo, from, "ac_noise");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Overdrive at every band's largest gain never takes the receiver above the MPO

int test_ac_mpo_overdrive(Harness& h) {
  AcMap ac;
  ac.mpo = mpo_field(-12.0);
  for (AcBand& band : ac.band) band.gain = kAcGainMaxQ12;
  if (!bring_up_acoustic(h, ac)) return 1;
  const uint64_t start = h.cycle;
  // 20 dB above the level that the largest gain takes to the MPO
  const double amplitude = mpo_fraction(ac.mpo) * std::pow(10.0, (20.0 - 40.0) / 20.0);
  double lowest_peak = 1.0;
  for (int b = 0; b < 4; ++b) {
    h.pdm.source.set_tone(amplitude, kBandTone[b]);
    const uint64_t from = h.cycle;
    h.run(5 * kMs);
    const double peak = h.acoustic.receiver.peak(from + 2 * kMs, h.cycle);
    lowest_peak = std::min(lowest_peak, peak);
    std::printf("ac_mpo_overdrive: band %d, %.0f Hz at %.1f dBFS: receiver peak %.2f dBFS, MPO %.2f dBFS\n", b, kBandTone[b],
                db(amplitude), db(peak), db(mpo_fraction(ac.mpo)));
  }
  h.pdm.source.set_noise(amplitude, h.options.seed);
  h.run(4 * kMs);
  const double peak = check_mpo(h, ac.mpo, start, "ac_mpo_overdrive");
  const double clamp = mpo_fraction(ac.mpo) * kAcClampScale / 65536.0;
  h.expect(lowest_peak >= clamp * std::pow(10.0, -1.0 / 20.0), "every band's tone drives the receiver to within 1 dB of the clamp");
  h.expect(h.read(kRegAcFault) == 0, "no acoustic fault in the overdrive");
  h.expect(enable_falls(h, start) == 0, "the receiver plays through the overdrive");
  std::printf("ac_mpo_overdrive: largest receiver level %.2f dBFS, clamp %.2f dBFS\n", db(peak), db(clamp));
  return 0;
}

// ------------------------------------------------------------------------------------------
// The closed loop from a fitted start above the gain at which the loop howls without the canceller

namespace {

struct LoopRun {
  double peak = 0.0;
  double last_rms = 0.0;
  bool limiting = false;
  long guard_resets = 0;
  bool muted = false;
  double seconds = 0.0;
};

// The forward gain is gain_db, of which the volume gives -6 dB to halve its ramp. A run with a
// howl level ends at the first millisecond in which the limiter is seen engaged or the last
// 5 ms of the receiver reach that RMS level.
LoopRun closed_loop_run(Harness& h, int fit, double gain_db, double scene, bool fitted, bool adapt, double seconds,
                        double howl_rms = 0.0) {
  LoopRun result;
  AcMap ac;
  ac.afc_bulk = kLoopBulk;
  ac.afc_adapt = adapt;
  ac.afc_mu = 16;
  const uint32_t volume = kAcVolumeOne / 2;
  for (AcBand& band : ac.band) band.gain = log2_field(gain_db - db(volume_fraction(volume)));
  h.acoustic.set_path(fit, 0.0);
  h.pdm.source.set_noise(scene, h.options.seed);
  const auto path = fitted_path(fit, 0.0, kLoopBulk);
  const bool up = bring_up_acoustic(h, ac, volume, [&] {
    if (fitted) load_fitted_paths(h, path);
  });
  if (!up) return result;
  h.acoustic.closed = true;
  const uint64_t start = h.cycle;
  const uint64_t end = start + static_cast<uint64_t>(seconds * kClockHz);
  const ReceiverModel& receiver = h.acoustic.receiver;
  bool howling = false;
  while (h.cycle < end && !howling) {
    h.run(kMs);
    const uint32_t status = h.read(kRegAcStatus);
    result.limiting = result.limiting || (status & kAcStatusLimiting);
    if (howl_rms > 0.0 && h.cycle >= start + 5 * kMs) {
      const size_t recent = receiver.index_after(h.cycle - 5 * kMs);
      howling = result.limiting || rms(receiver.sound, recent, receiver.sound.size() - recent) >= howl_rms;
    }
  }
  result.seconds = static_cast<double>(h.cycle - start) / kClockHz;
  result.peak = receiver.peak(start, h.cycle);
  const size_t last = receiver.index_after(h.cycle - 5 * kMs);
  result.last_rms = rms(receiver.sound, last, receiver.sound.size() - last);
  result.guard_resets = static_cast<long>(entries_of(drain_log(h), kEvAcGuardReset).size());
  result.muted = enable_falls(h, start) != 0;
  return result;
}

}  // namespace

int test_ac_stable(Harness& h) {
  int fit = kFitOpen;
  if (!fit_from_name(h.arg("fit", "open"), fit)) h.abort_test("+fit must be closed, open or phone");
  const double above = std::stod(h.arg("above_db", "6"));
  const double gain_db = -path_peak_db(fit) + above;
  const double seconds = std::stod(h.arg("seconds", "0.02"));
  // the scene is set so that the forward gain alone plays it at -35 dBFS RMS, well below the limiter
  const double expected = std::pow(10.0, -35.0 / 20.0);
  const double scene = expected / std::pow(10.0, gain_db / 20.0);
  const double howl = expected * std::pow(10.0, 10.0 / 20.0);
  std::printf("ac_stable: %s fit, path peak %.1f dB, forward gain %.1f dB, scene %.1f dBFS RMS\n", fit_name(fit), path_peak_db(fit),
              gain_db, db(scene));

  // without the canceller: no fitted path and no adaptation, so the estimate stays zero
  LoopRun off;
  {
    HarnessOptions options = h.options;
    options.test = h.options.test + "_off";
    options.model_name = "OFF";
    Harness bare(options);
    // a howl starts from the scene's level and may take a while to reach the limiter
    off = closed_loop_run(bare, fit, gain_db, scene, false, false, std::max(0.08, 2.0 * seconds), howl);
    std::printf("ac_stable: canceller off: receiver peak %.2f dBFS, last 5 ms at %.2f dBFS RMS, limiter %s, after %.0f ms\n",
                db(off.peak), db(off.last_rms), off.limiting ? "engaged" : "never engaged", off.seconds * 1e3);
  }
  Verilated::threadContextp(h.context.get());
  const LoopRun on = closed_loop_run(h, fit, gain_db, scene, true, true, seconds);
  std::printf("ac_stable: fitted start: receiver peak %.2f dBFS, last 5 ms at %.2f dBFS RMS (the forward gain alone gives "
              "%.2f dBFS), limiter %s, %ld guard resets\n",
              db(on.peak), db(on.last_rms), db(expected), on.limiting ? "engaged" : "never engaged", on.guard_resets);
  h.expect(off.limiting || off.last_rms >= howl,
           "without the canceller the loop howls at this gain, so the gain is above the canceller-off limit");
  h.expect(!on.limiting && on.last_rms <= expected * std::pow(10.0, 3.0 / 20.0),
           "from the fitted start the loop stays within 3 dB of the forward gain alone, the limiter never engaged");
  h.expect(on.guard_resets == 0 && !on.muted, "no guard reset and no mute in the stable run");
  check_mpo(h, kAcMpoCeiling, 0, "ac_stable");
  return 0;
}

// ------------------------------------------------------------------------------------------
// The cancellers adapt from zero taps in a stable loop, and their taps are read back and held
// against the computed fitted path

int test_ac_fit_measure(Harness& h) {
  int fit = kFitOpen;
  if (!fit_from_name(h.arg("fit", "open"), fit)) h.abort_test("+fit must be closed, open or phone");
  const double seconds = std::stod(h.arg("seconds", "0.1"));
  AcMap ac;
  ac.afc_bulk = kLoopBulk;
  ac.afc_adapt = true;
  ac.afc_mu = 128;
  // white noise held for each 48 kHz period, the same at both capsules
  const double level = 0.05;
  auto white = [level](double t) {
    uint64_t x = static_cast<uint64_t>(t * 48000.0) * 0x9E3779B97F4A7C15ull + 12345;
    x ^= x >> 31;
    x *= 0xBF58476D1CE4E5B9ull;
    x ^= x >> 29;
    return level * 1.7320508 * (2.0 * static_cast<double>(x >> 11) / 9007199254740992.0 - 1.0);
  };
  h.pdm.front.signal = white;
  h.pdm.rear.signal = white;
  // a forward gain 6 dB below the path's peak keeps the loop stable while the taps are still zero
  const double gain_db = std::min(0.0, -path_peak_db(fit) - 6.0);
  for (AcBand& band : ac.band) band.gain = log2_field(gain_db);
  h.acoustic.set_path(fit, 0.0);
  if (!bring_up_acoustic(h, ac)) return 1;
  h.acoustic.closed = true;
  h.run(static_cast<uint64_t>(seconds * kClockHz));
  h.write(kRegAcCtrl, kAcCtrlAfcFreeze);
  h.run(2 * kSample);
  h.write(kRegAfcTapAddr, kAfcTapAutoIncrement);
  std::array<std::vector<double>, 2> taps;
  for (int mic = 0; mic < 2; ++mic)
    for (int tap = 0; tap < kAfcTaps; ++tap)
      taps[static_cast<size_t>(mic)].push_back(static_cast<int32_t>(h.read(kRegAfcTapData)) / 8388608.0);
  const auto computed = fitted_path(fit, 0.0, kLoopBulk);
  for (int mic = 0; mic < 2; ++mic) {
    double error = 0.0;
    double energy = 0.0;
    int peak_tap = 0;
    int computed_peak = 0;
    for (int tap = 0; tap < kAfcTaps; ++tap) {
      const double want = computed[static_cast<size_t>(mic)][static_cast<size_t>(tap)] / 8388608.0;
      const double got = taps[static_cast<size_t>(mic)][static_cast<size_t>(tap)];
      error += (got - want) * (got - want);
      energy += want * want;
      if (std::fabs(got) > std::fabs(taps[static_cast<size_t>(mic)][static_cast<size_t>(peak_tap)])) peak_tap = tap;
      if (std::fabs(want) > std::fabs(computed[static_cast<size_t>(mic)][static_cast<size_t>(computed_peak)] / 8388608.0))
        computed_peak = tap;
    }
    const double misalignment = 10.0 * std::log10(std::max(error, 1e-30) / std::max(energy, 1e-30));
    std::printf("ac_fit_measure: %s fit, mic %d after %.0f ms of adaptation: misalignment %.1f dB against the computed path, "
                "largest tap %d (computed %d)\n",
                fit_name(fit), mic, seconds * 1e3, misalignment, peak_tap, computed_peak);
    h.expect(misalignment <= -10.0, "mic " + std::to_string(mic) + ": the adapted taps within -10 dB of the computed fitted path");
  }
  check_mpo(h, ac.mpo, 0, "ac_fit_measure");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Acoustic faults: each mutes the receiver within one sample and leaves the electric path running

namespace {

struct FaultSeen {
  uint64_t fall = 0;
  bool logged = false;
  bool sticky = false;
  bool irq = false;
  bool electric_ok = false;
};

// After a planted fault: the fall of rcv_en_o, the event, the sticky bit, the interrupt and the electric path
// The fault is found within `find` samples of its cause, and rcv_en_o must fall at the sample
// tick after the slot that the fault record is dated in.
FaultSeen observe_fault(Harness& h, uint64_t planted, uint32_t fault_bit, int event, const std::string& what, int find = 1) {
  FaultSeen seen;
  h.run_until([&] { return receiver_enable(h) == 0; }, static_cast<uint64_t>(find + 4) * kSample);
  // the receiver model notes an edge when it samples the pins of the next cycle
  h.run(2);
  enable_falls(h, planted, &seen.fall);
  const uint32_t faults = h.read(kRegAcFault);
  seen.sticky = faults & fault_bit;
  seen.irq = h.read(kRegIrqStatus) & kIrqAcFault;
  const uint32_t now_slot = h.read(kRegTimestamp);
  const uint64_t now_cycle = h.cycle;
  const std::vector<LogEntry> log = drain_log(h);
  const std::vector<LogEntry> records = entries_of(log, event);
  seen.logged = !records.empty();
  if (seen.logged && seen.fall) {
    const double fall_slot = static_cast<double>(now_slot) - static_cast<double>(now_cycle - seen.fall) / kSample;
    const double late = fall_slot - static_cast<double>(records.front().time);
    std::printf("%s: rcv_en_o fell %.2f slots after the slot of the fault record\n", what.c_str(), late);
    h.expect(late <= 1.05, what + ": rcv_en_o falls at the sample tick that ends the slot of the fault");
  }
  const uint64_t after = h.cycle;
  h.run(5 * kMs);
  seen.electric_ok = mute_rise_after(h, planted) == 0 && stim_after(h, after) > 0 && !(h.read(kRegFaultStatus) & 0x1F);
  if (!seen.fall) {
    const auto& edges = h.acoustic.receiver.enable_edges;
    std::printf("%s: no fall of rcv_en_o after cycle %llu; rcv_en_o %d now, last edge at cycle %llu to %d, AC_STATUS 0x%X\n",
                what.c_str(), static_cast<unsigned long long>(planted), receiver_enable(h),
                static_cast<unsigned long long>(edges.empty() ? 0 : edges.back().first), edges.empty() ? -1 : edges.back().second,
                h.read(kRegAcStatus));
  }
  const double delay = seen.fall ? static_cast<double>(seen.fall - planted) / kSample : -1.0;
  std::printf("%s: rcv_en_o fell %.2f samples after the fault was planted, AC_FAULT 0x%X, event 0x%02X %s\n", what.c_str(), delay,
              faults, event, seen.logged ? "logged" : "missing");
  h.expect(seen.fall != 0 && seen.fall <= planted + static_cast<uint64_t>(find + 1) * kSample + 16,
           what + ": rcv_en_o falls within one sample of the fault being found");
  h.expect(seen.sticky, what + ": AC_FAULT shows the fault");
  h.expect(seen.irq, what + ": IRQ_STATUS.AC_FAULT set");
  h.expect(seen.logged, what + ": the fault is logged");
  h.expect(seen.electric_ok, what + ": stimulation goes on with no mute_o and no electric fault");
  return seen;
}

struct OverloadBurst {
  bool muted = false;
  std::vector<LogEntry> overloads;
  std::vector<LogEntry> faults;
  uint32_t counts = 0;
  uint32_t ac_fault = 0;
};

// Forces 0.9 of full scale into the receiver until repeated overloads mute it. The log is read
// empty before AC_COUNTS, so every record of the burst is older than the count read.
OverloadBurst force_overloads(Harness& h) {
  OverloadBurst burst;
  burst.muted = run_forced(h, kHookRcvSampleHigh, [&] { return receiver_enable(h) == 0; }, 20 * kSample);
  h.run(2);
  const std::vector<LogEntry> log = drain_log(h);
  burst.overloads = entries_of(log, kEvAcOverload);
  burst.faults = entries_of(log, kEvFaultAcOverload);
  burst.counts = h.read(kRegAcCounts);
  burst.ac_fault = h.read(kRegAcFault);
  return burst;
}

// The k-th overload since the block reset logs k. A burst's AcOverload arguments therefore
// run on from the count before it and end at the count read after it, and a FaultAcOverload
// carries the argument of the AcOverload logged in its slot.
void check_arguments(Harness& h, const OverloadBurst& burst, uint32_t before, const std::string& what) {
  const uint32_t after = burst.counts & 0xFFFF;
  std::string args;
  for (auto& record : burst.overloads) args += " " + std::to_string(record.arg);
  args += " /";
  for (auto& record : burst.faults) args += " " + std::to_string(record.arg);
  std::printf("%s: AC_COUNTS.OVERLOADS %u before, %u after, AcOverload / FaultAcOverload arguments%s, AC_FAULT 0x%X\n",
              what.c_str(), before, after, args.c_str(), burst.ac_fault);

  h.expect(burst.muted, what + ": repeated overloads mute the receiver");
  h.expect(burst.overloads.size() >= 2, what + ": at least two AcOverload records");
  h.expect(after == before + burst.overloads.size(), what + ": AC_COUNTS.OVERLOADS grows by one per AcOverload record");
  uint32_t expected = before;
  for (auto& record : burst.overloads) {
    ++expected;
    if (record.arg != expected)
      std::printf("%s: AcOverload in slot %u logs %u, expected %u\n", what.c_str(), record.time, record.arg, expected);
    h.expect(record.arg == expected, what + ": every AcOverload argument is AC_COUNTS.OVERLOADS after its overload");
  }
  h.expect(!burst.faults.empty(), what + ": FaultAcOverload logged");
  for (auto& record : burst.faults) {
    bool paired = false;
    for (auto& overload : burst.overloads) paired = paired || (overload.time == record.time && overload.arg == record.arg);
    h.expect(paired, what + ": FaultAcOverload argument " + std::to_string(record.arg) +
                         " equals that of the AcOverload logged in its slot");
  }
  h.expect(burst.ac_fault & kAcFaultOverload, what + ": AC_FAULT shows OVERLOAD");
  h.expect(!(burst.ac_fault & kAcFaultMpo), what + ": the raised MPO kept the comparator quiet");
}

// Clears AC_FAULT and expects the receiver back with its volume ramp
void clear_and_resume(Harness& h, uint32_t bits, const std::string& what) {
  h.write(kRegAcFault, bits);
  const uint64_t cleared = h.cycle;
  const bool back = h.run_until([&] { return receiver_enable(h) != 0; }, 4 * kSample);
  const uint32_t status = h.read(kRegAcStatus);
  h.expect(back, what + ": the receiver plays again after AC_FAULT is cleared");
  h.expect(status & kAcStatusRamping, what + ": the volume ramps up again after the clear");
  h.expect(h.read(kRegAcFault) == 0, what + ": AC_FAULT reads 0 after the clear");
  (void)cleared;
}

}  // namespace

int test_ac_fault_mpo(Harness& h) {
  AcMap ac;
  ac.mpo = mpo_field(-6.0);
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  h.pdm.source.set_tone(0.05, 1000.0);
  h.run(2 * kMs);
  // The clamp holds every sample under the MPO and the comparator follows every MPO change
  // for the interpolator's length, so no stimulus at the ports raises an excess. The probe
  // forces the receiver sample to full scale between the clamp and the interpolator.
  uint64_t planted = h.cycle;
  plant_outside(h);
  run_forced(h, kHookRcvSampleForce, {}, kSample, &planted);
  // the forced sample waits for the next sample tick, and the half-band stage holds it back
  // for 2.5 samples more before the comparator sees it
  observe_fault(h, planted, kAcFaultMpo, kEvFaultAcMpo, "ac_fault_mpo", 4);
  clear_and_resume(h, kAcFaultMpo, "ac_fault_mpo");
  h.run(2 * kMs);
  return 0;
}

int test_ac_fault_overload(Harness& h) {
  AcMap ac;
  ac.ovl_window = 24000;
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  h.pdm.source.set_tone(0.05, 1000.0);
  h.run(2 * kMs);
  // No valid map lets the modulator overload: the clamp keeps its input below 0.71 of full
  // scale, where it is stable, and even with the MPO raised to 65,535 loud noise gave a single
  // overload in 20 ms. We raise the MPO in the compute bank (with the CRC signed anew), so that
  // the comparator stays quiet, and the probe forces the receiver sample to 0.9 of full scale.
  std::string reason;
  MapImage image = build_image(electric_map());
  put_acoustic(image, ac);
  const uint32_t raised = (image[22] & 0xFFFFu) | (0xFFFFu << 16);
  plant_outside(h);
  const bool planted_ok = patch_compute_bank(h, 22, raised, reason);
  h.expect(planted_ok, "MPO raised in the compute bank: " + (planted_ok ? std::string("done") : reason));
  if (!planted_ok) return 1;
  h.run(2 * kSample);
  const uint64_t planted = h.cycle;
  const bool fell = run_forced(h, kHookRcvSampleHigh, [&] { return receiver_enable(h) == 0; }, 20 * kSample);
  h.run(2);
  uint64_t fall = 0;
  enable_falls(h, planted, &fall);
  const uint32_t counts = h.read(kRegAcCounts);
  const uint32_t faults = h.read(kRegAcFault);
  const std::vector<LogEntry> log = drain_log(h);
  const auto overloads = entries_of(log, kEvAcOverload);
  const auto fault_records = entries_of(log, kEvFaultAcOverload);
  std::printf("ac_fault_overload: rcv_en_o fell %.2f samples after the force, %zu AcOverload and %zu FaultAcOverload events, "
              "AC_COUNTS 0x%08X, AC_FAULT 0x%X\n",
              fall ? static_cast<double>(fall - planted) / kSample : -1.0, overloads.size(), fault_records.size(), counts, faults);
  h.expect(fell, "repeated overloads mute the receiver");
  h.expect(!overloads.empty() && !fault_records.empty(), "the overloads and the fault are logged");
  h.expect((counts & 0xFFFF) >= 2, "AC_COUNTS counts at least two overloads");
  h.expect(faults & kAcFaultOverload, "AC_FAULT shows OVERLOAD");
  h.expect(!(faults & kAcFaultMpo), "the raised MPO kept the comparator quiet, so the fault is the overload alone");
  if (!fault_records.empty() && fall) {
    const uint32_t now_slot = h.read(kRegTimestamp);
    const double fall_slot = static_cast<double>(now_slot) - static_cast<double>(h.cycle - fall) / kSample;
    h.expect(fall_slot - static_cast<double>(fault_records.front().time) <= 1.05,
             "rcv_en_o falls at the sample tick that ends the slot of the fault");
  }
  const uint64_t after = h.cycle;
  h.run(3 * kMs);
  h.expect(mute_rise_after(h, planted) == 0 && stim_after(h, after) > 0, "stimulation goes on through the overload fault");
  return 0;
}

int test_ac_overload_soft_reset(Harness& h) {
  AcMap ac;
  ac.ovl_window = 24000;
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  h.pdm.source.set_tone(0.05, 1000.0);
  h.run(2 * kMs);
  h.expect(h.read(kRegAcCounts) == 0, "AC_COUNTS reads 0 before the first overload");

  // raised MPO, as in ac_fault_overload
  std::string reason;
  MapImage image = build_image(electric_map());
  put_acoustic(image, ac);
  const uint32_t raised = (image[22] & 0xFFFFu) | (0xFFFFu << 16);
  plant_outside(h);
  const bool planted_ok = patch_compute_bank(h, 22, raised, reason);
  h.expect(planted_ok, "MPO raised in the compute bank: " + (planted_ok ? std::string("done") : reason));
  if (!planted_ok) return 1;
  h.run(2 * kSample);

  // overloads before the soft reset
  const OverloadBurst first = force_overloads(h);
  check_arguments(h, first, 0, "before the soft reset");
  const uint32_t kept = first.counts;

  // soft reset
  h.run(std::uniform_int_distribution<int>(400, 2400)(h.random));
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
  const uint64_t soft = h.cycle;
  h.write(kRegCtrl, kCtrlRun | kCtrlSoftReset);
  wait_soft_reset_end(h);
  const ApbResult counts = h.apb(false, kRegAcCounts, 0, 0xF, 0);
  std::printf("AC_COUNTS 0x%08X before the soft reset, 0x%08X in the first access after it\n", kept, counts.data);
  h.expect(!counts.error && counts.data == kept, "AC_COUNTS kept across the soft reset");
  h.expect(h.read(kRegAcFault) & kAcFaultOverload, "AC_FAULT.OVERLOAD kept across the soft reset");

  // The kept fault holds the receiver muted until it is cleared.
  h.run(2 * kSample);
  h.expect(enable_rise_after(h, soft) == 0, "the receiver stays muted while AC_FAULT.OVERLOAD is set");
  clear_and_resume(h, kAcFaultOverload, "after the soft reset");
  h.run((kQuickVolume / kAcVolumeStep + 4) * kSample);
  h.expect((h.read(kRegAcCounts) & 0xFFFF) == (kept & 0xFFFF), "AC_COUNTS.OVERLOADS unchanged while the receiver plays again");

  // overloads after the soft reset
  const OverloadBurst second = force_overloads(h);
  check_arguments(h, second, kept & 0xFFFF, "after the soft reset");

  const bool stim = h.wait_for_stim(40 * kMs);
  h.expect(stim, "stimulation comes back after the soft reset");
  h.run(2 * kMs);
  return 0;
}

int test_ac_fault_align_ram(Harness& h) {
  AcMap ac;
  // with a delay the read reaches back to words written samples ago, where the flips wait
  ac.align_delay = 48;
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  h.pdm.source.set_tone(0.05, 1000.0);
  h.run(2 * kMs);
  const RamScope& ram = kAlignRam;
  std::string reason;
  plant_outside(h);
  const uint64_t planted = h.cycle;
  bool injected = true;
  for (int word = 0; word < 256 && injected; ++word) {
    injected = flip_ram_bit(ram, word, 0, reason);
    if (injected) injected = flip_ram_bit(ram, word, 1, reason);
  }
  h.expect(injected, "double-bit errors planted in the alignment RAM" + (injected ? std::string() : ": " + reason));
  if (!injected) return 1;
  observe_fault(h, planted, kAcFaultAlignRam, kEvFaultAcRam, "ac_fault_align_ram");
  // a read reaches back align_delay samples, so after that every word read was written after the flips
  h.run(static_cast<uint64_t>(ac.align_delay + 4) * kSample);
  clear_and_resume(h, kAcFaultAlignRam, "ac_fault_align_ram");
  h.run(2 * kMs);
  h.expect(!(h.read(kRegAcFault) & kAcFaultAlignRam), "no further RAM fault once every word is rewritten");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Review finding 36: a double-bit error in a fitted-path word while running, then its rewrite

int test_ac_fitted_path(Harness& h) {
  AcMap ac;
  ac.afc_bulk = kLoopBulk;
  const auto path = fitted_path(kFitOpen, 0.0, kLoopBulk);
  if (!bring_up_acoustic(h, ac, kQuickVolume, [&] { load_fitted_paths(h, path); })) return 1;
  h.pdm.source.set_tone(0.05, 1000.0);
  h.run(2 * kMs);
  h.expect((h.read(kRegAcStatus) & (kAcStatusPathValid0 | kAcStatusPathValid1)) == (kAcStatusPathValid0 | kAcStatusPathValid1),
           "both fitted paths valid after the start");
  drain_log(h);
  const int tap = 5;
  const uint32_t address = kFitPathBase + tap;
  std::string reason;
  plant_outside(h);
  const uint64_t planted = h.cycle;
  const bool injected = flip_ram_bit(kCoefRam, static_cast<int>(address), 0, reason) &&
                        flip_ram_bit(kCoefRam, static_cast<int>(address), 1, reason);
  h.expect(injected, "double-bit error planted in a fitted-path word" + (injected ? std::string() : ": " + reason));
  if (!injected) return 1;

  // the scrubber finds it: the path is marked and logged, and nothing else happens
  h.write(kRegScrubCtrl, kScrubEnable | (4u << 16));
  const bool marked = h.run_until([&] { return !(h.read(kRegAcStatus) & kAcStatusPathValid0); }, 60 * kMs);
  h.write(kRegScrubCtrl, 0);
  std::vector<LogEntry> log = drain_log(h);
  const auto errors = entries_of(log, kEvAcPathError);
  std::printf("ac_fitted_path: PATH_VALID of mic 0 cleared %.2f ms after the flips, %zu AcPathError events, first arg 0x%X\n",
              static_cast<double>(h.cycle - planted) / kMs, errors.size(), errors.empty() ? 0u : errors.front().arg);
  h.expect(marked, "the scrubber marks the fitted path of mic 0 invalid");
  h.expect(!errors.empty() && (errors.front().arg & 0x7F) == static_cast<uint32_t>(tap), "AcPathError logged with mic 0 and the tap");
  h.expect(h.read(kRegIrqStatus) & kIrqAcEvent, "IRQ_STATUS.AC_EVENT set by the path error");
  h.expect(entries_of(log, kEvFaultRamDed).empty() && !(h.read(kRegFaultStatus) & 0x1F),
           "a fitted-path error is no electric RAM fault");
  h.expect(h.read(kRegAcFault) == 0 && enable_falls(h, planted) == 0, "the receiver keeps playing while no load needs the path");
  h.expect(mute_rise_after(h, planted) == 0, "stimulation is not muted");

  // the host rewrites the word while the block runs, and a restart loads the mended path
  h.write(kRegCoefAddr, address);
  const ApbResult rewrite = h.apb(true, kRegCoefData, static_cast<uint32_t>(path[0][tap]));
  h.expect(!rewrite.error, "the host rewrites a fitted-path word while running");
  h.run(kSample);
  h.expect(h.read(kRegAcStatus) & kAcStatusPathValid0, "the rewrite clears the mark");
  h.write(kRegAcCtrl, kAcCtrlAfcRestart);
  h.run(4 * kSample);
  log = drain_log(h);
  h.expect(entries_of(log, kEvAcRestart).size() == 2, "AFC_RESTART reloads both paths (two AcRestart events)");
  h.expect(h.read(kRegAcFault) == 0 && enable_falls(h, planted) == 0, "no fault and no mute after the rewrite and the restart");

  // a restart that needs the path before the host has mended it mutes the receiver alone
  const bool again = flip_ram_bit(kCoefRam, static_cast<int>(address), 0, reason) &&
                     flip_ram_bit(kCoefRam, static_cast<int>(address), 1, reason);
  h.expect(again, "second double-bit error planted");
  const uint64_t restart = h.cycle;
  h.write(kRegAcCtrl, kAcCtrlAfcRestart);
  // the load reads 64 words in the filterbank's idle cycles, so the failure can take a few samples
  observe_fault(h, restart, kAcFaultPath, kEvFaultAcPath, "ac_fitted_path", 4);
  h.write(kRegCoefAddr, address);
  h.write(kRegCoefData, static_cast<uint32_t>(path[0][tap]));
  h.write(kRegAcCtrl, kAcCtrlAfcRestart);
  h.run(4 * kSample);
  clear_and_resume(h, kAcFaultPath, "ac_fitted_path");
  h.run(2 * kMs);
  h.expect(h.read(kRegAcFault) == 0, "no fault after the path is rewritten and reloaded");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Electric faults and coil-off leave the receiver playing; map CRC and the watchdog mute both

int test_ac_electric_faults(Harness& h) {
  AcMap ac;
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  // the tone needs about 3 ms to reach the receiver
  h.pdm.source.set_tone(0.1, 1000.0);
  h.run(6 * kMs);
  const double before = receiver_tone(h, h.cycle - 3 * kMs, 0.003, 1000.0);

  // double-bit errors in the 24 kHz history
  std::string reason;
  const uint64_t ded = h.cycle;
  h.declare_outside_causes(kCauseRamDed);
  for (int word = 0; word < 256; ++word) {
    flip_ram_bit(kHistRam, word, 0, reason);
    flip_ram_bit(kHistRam, word, 1, reason);
  }
  h.run_until([&] { return h.mute_at(h.cycle); }, 60 * kSlotCycles);
  h.run(3 * kMs);
  const double during = receiver_tone(h, h.cycle - 3 * kMs, 0.003, 1000.0);
  std::printf("ac_electric_faults: receiver tone %.2f dBFS before and %.2f dBFS after the RAM fault muted stimulation\n",
              db(before), db(during));
  h.expect(mute_rise_after(h, ded) != 0, "the history RAM fault mutes stimulation");
  h.expect(enable_falls(h, ded) == 0 && std::fabs(db(during / before)) <= 1.0, "the receiver keeps playing through the RAM fault");
  h.expect(h.read(kRegAcFault) == 0, "an electric fault sets no acoustic fault");
  for (int round = 0; round < 20 && (h.read(kRegFaultStatus) & 0x1F); ++round) {
    h.write(kRegFaultClear, 0x1F);
    h.run_slots(20);
  }

  // coil off
  const uint64_t off = h.cycle;
  h.implant.options.coil_off = true;
  h.declare_outside_causes(kCauseLinkLoss);
  h.run(6 * kMs);
  const double coil = receiver_tone(h, h.cycle - 3 * kMs, 0.003, 1000.0);
  std::printf("ac_electric_faults: receiver tone %.2f dBFS with the coil off\n", db(coil));
  h.expect(mute_rise_after(h, off) != 0, "coil-off mutes stimulation");
  h.expect(enable_falls(h, off) == 0 && std::fabs(db(coil / before)) <= 1.0, "the receiver keeps playing with the coil off");
  h.implant.options.coil_off = false;
  h.run(2 * kMs);
  return 0;
}

int test_ac_both_mute(Harness& h) {
  AcMap ac;
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  h.pdm.source.set_tone(0.1, 1000.0);
  h.run(2 * kMs);

  // a map bank bit flip in a reserved word, found by the CRC sweep
  std::string reason;
  const int bank = static_cast<int>((h.read(kRegStatus) >> 7) & 1);
  // the model cannot foresee the CRC failure, which mutes the receiver as well
  plant_outside(h);
  const uint64_t flip = h.cycle;
  h.declare_outside_causes(kCauseMapCrc, false);
  const bool flipped = flip_map_bit(h.options.model_name, bank, 29, 3, reason);
  h.expect(flipped, "map bank injection" + (flipped ? std::string() : ": " + reason));
  if (!flipped) return 1;
  h.run(3 * kSlotCycles);
  uint64_t fall = 0;
  enable_falls(h, flip, &fall);
  const uint64_t muted = mute_rise_after(h, flip);
  std::printf("ac_both_mute: map CRC: mute_o rose %llu and rcv_en_o fell %llu cycles after the flip\n",
              static_cast<unsigned long long>(muted ? muted - flip : 0), static_cast<unsigned long long>(fall ? fall - flip : 0));
  h.expect(muted != 0 && fall != 0, "a map CRC failure mutes both outputs");
  h.expect(fall != 0 && muted != 0 && fall <= muted + 2 * kSample, "rcv_en_o falls within one sample of the electric mute");
  h.expect(h.read(kRegFaultStatus) & (1u << kFaultMapCrc), "FAULT_STATUS shows the map CRC fault");
  flip_map_bit(h.options.model_name, bank, 29, 3, reason);
  h.write(kRegFaultClear, 0x1F);
  const uint64_t cleared = h.cycle;
  h.expect(h.run_until([&] { return receiver_enable(h) != 0; }, 10 * kMs), "the receiver plays again after the clear");
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes after the clear");
  (void)cleared;
  h.run(2 * kMs);

  // the second watchdog expiry
  const uint32_t period = 20;
  h.write(kRegWdogLoad, period);
  h.write(kRegCtrl, kCtrlRun | kCtrlWdogEnable);
  h.write(kRegWdogKick, kKickKey);
  const uint64_t kick = h.cycle;
  h.declare_outside_causes(kCauseWatchdog);
  h.run_until([&] { return h.read(kRegIrqStatus) & kIrqWdog; }, (period + 4) * kSlotCycles);
  const uint64_t first = h.cycle;
  h.run((period + 3) * kSlotCycles);
  uint64_t dog_fall = 0;
  enable_falls(h, first, &dog_fall);
  const uint64_t dog_mute = mute_rise_after(h, first);
  std::printf("ac_both_mute: watchdog: first expiry %.1f slots after the kick, mute_o %.1f and rcv_en_o %.1f slots after it\n",
              static_cast<double>(first - kick) / kSlotCycles, dog_mute ? static_cast<double>(dog_mute - first) / kSlotCycles : -1.0,
              dog_fall ? static_cast<double>(dog_fall - first) / kSlotCycles : -1.0);
  h.expect(enable_falls(h, kick) == 0 || dog_fall >= first, "the first expiry leaves the receiver playing");
  h.expect(dog_mute != 0 && dog_fall != 0 && dog_fall <= dog_mute + 2 * kSample, "the second expiry mutes both outputs");
  h.expect(h.read(kRegFaultStatus) & (1u << kFaultWatchdog), "FAULT_STATUS shows the watchdog fault");
  bool logged = false;
  for (auto& entry : drain_log(h)) logged |= entry.code == kEvFaultWatchdog;
  h.expect(logged, "the watchdog fault is logged");
  h.write(kRegCtrl, kCtrlRun);
  h.write(kRegFaultClear, 1u << kFaultWatchdog);
  h.expect(h.run_until([&] { return receiver_enable(h) != 0; }, 10 * kMs), "the receiver plays again after the watchdog is cleared");
  h.run(2 * kMs);
  return 0;
}

// ------------------------------------------------------------------------------------------
// Review finding 32: a mute at the telephone's gain leaves no digital loop

int test_ac_mute_loop(Harness& h) {
  const int fit = kFitPhone;
  const double gain_db = -path_peak_db(fit) + 10.0;
  AcMap ac;
  ac.afc_bulk = kLoopBulk;
  ac.afc_adapt = true;
  ac.afc_mu = 16;
  // half volume ramps in half the time, and the bands make up its 6 dB
  const uint32_t volume = kAcVolumeOne / 2;
  for (AcBand& band : ac.band) band.gain = log2_field(gain_db - db(volume_fraction(volume)));
  h.acoustic.set_path(fit, 0.0);
  const double scene = 0.003;
  h.pdm.source.set_noise(scene, h.options.seed);
  const auto path = fitted_path(fit, 0.0, kLoopBulk);
  if (!bring_up_acoustic(h, ac, volume, [&] { load_fitted_paths(h, path); })) return 1;
  h.acoustic.closed = true;

  std::vector<std::pair<uint64_t, double>> beam;
  ProbeSubscription watch([&](const ProbeEvent& event) {
    if (event.point == kProbeBeam) beam.push_back({h.cycle, static_cast<double>(event.a) / 8388608.0});
  });
  h.run(10 * kMs);
  const uint64_t mute = h.cycle;
  h.write(kRegAcCtrl, kAcCtrlRcvMute);
  h.run(20 * kMs);

  auto window_rms = [&](uint64_t from, uint64_t to) {
    double sum = 0.0;
    long count = 0;
    for (auto& sample : beam)
      if (sample.first >= from && sample.first < to) {
        sum += sample.second * sample.second;
        ++count;
      }
    return count ? std::sqrt(sum / count) : -1.0;
  };
  const double before = window_rms(mute - 10 * kMs, mute);
  double worst = 0.0;
  std::printf("ac_mute_loop: telephone path at %.1f dB of forward gain; beam RMS %.1f dBFS before the mute, after it:", gain_db,
              db(before));
  for (uint64_t from = mute + 5 * kMs; from + 5 * kMs <= h.cycle; from += 5 * kMs) {
    const double level = window_rms(from, from + 5 * kMs);
    worst = std::max(worst, level);
    std::printf(" %.1f", db(level));
  }
  std::printf(" dBFS; the scene is %.1f dBFS RMS\n", db(scene));
  h.expect(!beam.empty(), "the probe reports beamformer samples");
  h.expect(worst > 0.0 && worst <= 2.0 * scene, "after the mute the cancelled microphone signal stays at the scene's level");
  uint64_t fall = 0;
  enable_falls(h, mute, &fall);
  h.expect(fall != 0 && fall <= mute + 3 * kSample, "the host mute lowers rcv_en_o at the next sample tick");

  // the electric levels do not grow either
  double level_before = 0.0;
  double level_after = 0.0;
  const MapDesc map = electric_map();
  for (int c = 0; c < 8; ++c) {
    const int electrode = map.chan[static_cast<size_t>(c)].electrode;
    level_before = std::max(level_before, mean_level(h, electrode, mute - 10 * kMs, mute));
    level_after = std::max(level_after, mean_level(h, electrode, mute + 10 * kMs, h.cycle));
  }
  std::printf("ac_mute_loop: largest mean electrode level %.1f before and %.1f after the mute\n", level_before, level_after);
  h.expect(level_after <= level_before + 4.0, "no electrode level grows after the mute");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Review finding 34: a swap to a lower MPO in loud sound

int test_ac_mpo_swap(Harness& h) {
  AcMap ac;
  ac.mpo = mpo_field(-10.0);
  // 32 dB of gain and a quarter of full volume drive the 1 kHz tone to 0 dBFS before the limiter
  for (AcBand& band : ac.band) band.gain = log2_field(32.0);
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  const uint64_t start = h.cycle;
  h.pdm.source.set_tone(0.1, 1000.0);
  h.run(6 * kMs);
  check_mpo(h, ac.mpo, start, "ac_mpo_swap before the swap");
  AcMap lower = ac;
  lower.mpo = mpo_field(-12.0);
  use_acoustic(h, lower);
  if (!h.commit(electric_map())) return 1;
  const uint64_t swapped = h.cycle;
  h.run(6 * kMs);
  const double clamp = mpo_fraction(lower.mpo) * kAcClampScale / 65536.0;
  const double settled = h.acoustic.receiver.peak(swapped + 2 * kMs, h.cycle);
  std::printf("ac_mpo_swap: receiver peak %.2f dBFS after the swap, new MPO %.2f dBFS, its clamp %.2f dBFS\n", db(settled),
              db(mpo_fraction(lower.mpo)), db(clamp));
  h.expect(h.read(kRegAcFault) == 0, "no MPO fault through the swap");
  h.expect(entries_of(drain_log(h), kEvFaultAcMpo).empty(), "no FaultAcMpo logged");
  h.expect(enable_falls(h, start) == 0, "the receiver plays through the swap");
  check_mpo(h, lower.mpo, swapped + 2 * kMs, "ac_mpo_swap after the interpolator's length");
  h.expect(settled >= clamp * std::pow(10.0, -1.0 / 20.0), "the new clamp level is reached");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Block reset and soft reset in mid-traffic, each with an access in the first cycle after it

int test_ac_resets(Harness& h) {
  AcMap ac;
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  h.pdm.source.set_tone(0.1, 1000.0);
  h.run(3 * kMs);

  // block reset
  h.run(std::uniform_int_distribution<int>(0, 2559)(h.random));
  h.hold_reset(7);
  int bit = 1;
  int enable = 1;
  read_rcv_ports(*h.top, bit, enable);
  h.expect(!bit && !enable, "rcv_pdm_o and rcv_en_o low during the block reset");
  h.release_reset();
  h.scoreboard.forget_maps();
  h.safety.maps.clear();
  h.safety.map_cycles.clear();
  // the alignment RAM is cleared in the 256 cycles after every reset
  const ApbResult first = h.apb(false, kRegAcStatus, 0, 0xF, 0);
  h.expect(!first.error && first.data == (kAcStatusAlignInit | kAcStatusPathValid0 | kAcStatusPathValid1),
           "AC_STATUS shows ALIGN_INIT and both PATH_VALID in the first access after the block reset");
  h.expect(h.read(kRegAcCtrl) == 0 && h.read(kRegAcVolume) == 0 && h.read(kRegAcFault) == 0 && h.read(kRegAcCounts) == 0,
           "the block reset clears the acoustic registers");
  const uint64_t after_reset = h.cycle;
  h.run_until([&] { return !(h.read(kRegStatus) & kStatusInitBusy); }, 40000);
  h.run(2 * kMs);
  h.expect(enable_rise_after(h, after_reset) == 0, "no receiver without a map after the block reset");
  if (!h.commit(electric_map())) return 1;
  h.write(kRegAcVolume, 20000);
  h.write(kRegAcCtrl, kAcCtrlAfcFreeze);
  h.start_run();
  h.expect(h.run_until([&] { return receiver_enable(h) != 0; }, 20 * kMs), "the receiver plays again after a new commit");
  h.run(4 * kMs);

  // soft reset
  h.run(std::uniform_int_distribution<int>(400, 2400)(h.random));
  h.allow_cut_frame(h.cycle - kSlotCycles, h.cycle + 3 * kSlotCycles);
  const uint64_t soft = h.cycle;
  h.write(kRegCtrl, kCtrlRun | kCtrlSoftReset);
  bool ended = false;
  ApbResult served;
  for (int i = 0; i < 40 && !ended; ++i) {
    served = h.apb(false, kRegCtrl, 0, 0xF, 0);
    ended = !(served.data & kCtrlSoftReset);
  }
  h.expect(ended, "SOFT_RESET clears by itself");
  const ApbResult volume = h.apb(false, kRegAcVolume, 0, 0xF, 0);
  h.expect(!volume.error && volume.data == 20000, "AC_VOLUME kept across the soft reset, read in the first access after it");
  h.expect(h.read(kRegAcCtrl) == kAcCtrlAfcFreeze, "AC_CTRL kept across the soft reset");
  uint64_t fall = 0;
  enable_falls(h, soft, &fall);
  h.expect(fall != 0 && fall <= soft + 64, "rcv_en_o falls as the soft reset starts");
  const uint64_t rise = [&] {
    h.run_until([&] { return receiver_enable(h) != 0; }, 20 * kMs);
    h.run(2);
    return enable_rise_after(h, soft);
  }();
  h.expect(rise != 0, "the receiver plays again after the soft reset");
  h.expect(h.read(kRegAcStatus) & kAcStatusRamping, "the volume ramps up again after the soft reset");
  h.run(4 * kMs);
  return 0;
}

// ------------------------------------------------------------------------------------------
// Canceller strobes in the first cycle of a soft reset: a guard reset that AC_COUNTS counts and
// a load failure that sets AC_FAULT.PATH are logged or counted in DROPPED, whatever the phase

namespace {

// Slot ticks and phases
struct SlotGrid {
  uint64_t origin = 0;
  uint64_t phase(uint64_t cycle) const { return (cycle - origin) % kSlotCycles; }
  uint64_t slot(uint64_t cycle) const { return (cycle - origin) / kSlotCycles; }
  uint64_t at(uint64_t slot, uint64_t phase) const { return origin + slot * kSlotCycles + phase; }
  uint64_t next(uint64_t from, uint64_t phase) const {
    const uint64_t cycle = at(slot(from), phase);
    return cycle >= from ? cycle : cycle + kSlotCycles;
  }
};

namespace guard_soft_reset {

constexpr int kFrameSlots = 8;
constexpr double kToneHz = 1500.0;
// A fault event is taken within 17 cycles of its raise, so the log is read this long after a
// soft reset.
constexpr uint64_t kSettleCycles = 64;
constexpr long kReturnSlots = 200;

// slot ticks from the forward frames, which start their first chip at phase kFrameStartPhase + 1
bool slot_grid(Harness& h, SlotGrid& grid) {
  h.expect(!h.frames.empty(), "forward frames seen, so the slot grid is known");
  if (h.frames.empty()) return false;
  grid.origin = (h.frames.back().start_cycle - (kFrameStartPhase + 1)) % kSlotCycles;
  return true;
}

// A read in a strobe's own cycle still returns the old value, so a change between reads with
// access cycles a and b puts the strobe in a to b - 1. Returns those ranges as cycles.
std::vector<std::pair<uint64_t, uint64_t>> locate_strobes(Harness& h, uint32_t address, int shift, uint32_t mask,
                                                          uint64_t until) {
  std::vector<std::pair<uint64_t, uint64_t>> found;
  uint64_t last_access = h.cycle + 1;
  uint32_t last = (h.apb(false, address, 0, 0xF, 0).data >> shift) & mask;
  while (h.cycle < until) {
    const uint64_t access = h.cycle + 1;
    const uint32_t value = (h.apb(false, address, 0, 0xF, 0).data >> shift) & mask;
    if (value != last) found.push_back({last_access, access - 1});
    last = value;
    last_access = access;
  }
  return found;
}

// Narrows strobe ranges, given as offsets, by those of a poll that started at another offset
void merge_ranges(std::vector<std::pair<uint64_t, uint64_t>>& strobes, uint64_t first, uint64_t last) {
  for (auto& strobe : strobes)
    if (first <= strobe.second && last >= strobe.first) {
      strobe.first = std::max(strobe.first, first);
      strobe.second = std::min(strobe.second, last);
      return;
    }
  strobes.push_back({first, last});
}

// Writes RUN and SOFT_RESET with the access cycle given and waits for the reset to end
bool reset_with_access_at(Harness& h, uint64_t access) {
  soft_reset_at(h, access, kCtrlRun);
  return wait_soft_reset_end(h);
}

AcMap issue_map() {
  AcMap ac;
  ac.enable = true;
  ac.afc_adapt = true;
  ac.afc_tap_bound = 1;
  ac.afc_bulk = 1;
  ac.align_delay = 10;
  ac.afc_mu = 64;
  ac.mpo = 30000;
  return ac;
}

bool bring_up(Harness& h, const AcMap& ac) {
  if (!require_receiver(h)) return false;
  h.pdm.front.signal = [](double t) { return 0.3 * std::sin(2.0 * kPi * kToneHz * t); };
  h.pdm.rear.signal = [](double t) { return 0.25 * std::sin(2.0 * kPi * kToneHz * t); };
  use_acoustic(h, ac);
  h.boot();
  load_fitted_paths(h, fitted_path(kFitOpen, 0.0, ac.afc_bulk));
  if (!h.commit(make_map(cis_spec(6, kFrameSlots)))) return false;
  h.write(kRegAcVolume, kAcVolumeOne);
  h.start_run();
  const bool playing = h.run_until([&] { return receiver_enable(h) != 0; }, 20 * kMs);
  h.expect(playing, "rcv_en_o rises within 20 ms of RUN");
  h.run(2 * kMs);
  return playing;
}

long count_of(const std::vector<LogEntry>& log, int code, int arg = -1) {
  long count = 0;
  for (auto& entry : log) count += entry.code == code && (arg < 0 || static_cast<int>(entry.arg & 1) == arg);
  return count;
}

// AC_COUNTS read first and the log after it, at a phase where no strobe is due, so the records
// read belong to exactly the strobes that the count holds
struct Mark {
  uint32_t guard = 0;
  uint32_t overloads = 0;
  uint32_t dropped = 0;
  uint32_t faults = 0;
};

Mark take_mark(Harness& h, std::vector<LogEntry>& log) {
  Mark mark;
  const uint32_t counts = h.read(kRegAcCounts);
  mark.guard = counts >> 16;
  mark.overloads = counts & 0xFFFF;
  collect_log(h, log);
  mark.dropped = h.read(kRegEventCount) >> 16;
  mark.faults = h.read(kRegAcFault);
  return mark;
}

struct Trial {
  uint64_t phase = 0;
  long counted = 0;
  long logged = 0;
  long dropped = 0;
  long at_reset = 0;
  long slots = 0;
  bool back = false;
};

// Every guard reset and overload counted in a window is logged or dropped. The log is read
// every slot and each canceller holds one place per kind, so nothing else can be dropped. An
// AC_FAULT bit without its record needs a drop of its own, which the balance then leaves open.
bool check_window(Harness& h, const Mark& from, const Mark& to, const std::vector<LogEntry>& log,
                  const std::string& label, Trial& trial) {
  trial.counted = static_cast<long>(to.guard) - static_cast<long>(from.guard);
  trial.logged = count_of(log, kEvAcGuardReset);
  trial.dropped = static_cast<long>(to.dropped) - static_cast<long>(from.dropped);
  const long overloads = static_cast<long>(to.overloads) - static_cast<long>(from.overloads);
  const long overload_records = count_of(log, kEvAcOverload);
  long unlogged_faults = 0;
  const uint32_t faults = to.faults & ~from.faults;
  for (int bit = 0; bit < 4; ++bit) {
    const long records = count_of(log, kEvFaultAcMpo + bit);
    const bool set = faults & (1u << bit);
    if (set && records == 0) ++unlogged_faults;
    char text[200];
    std::snprintf(text, sizeof text, "%s: AC_FAULT bit %d %s and %ld code 0x%02X records; a fault record comes with its bit",
                  label.c_str(), bit, set ? "set" : "clear", records, kEvFaultAcMpo + bit);
    h.expect(set || records == 0, text);
  }
  const long missing = trial.counted + overloads - trial.logged - overload_records;
  const bool balanced = unlogged_faults ? missing <= trial.dropped - unlogged_faults : missing == trial.dropped;
  char text[320];
  std::snprintf(text, sizeof text,
                "%s: AC_COUNTS.GUARD_RESETS grew by %ld, %ld AcGuardReset records, DROPPED grew by %ld "
                "(overloads %ld counted, %ld logged); every counted guard reset is logged or counted in DROPPED",
                label.c_str(), trial.counted, trial.logged, trial.dropped, overloads, overload_records);
  h.expect(balanced, text);
  if (faults) {
    std::printf("ac_guard_soft_reset: %s: AC_FAULT 0x%X set in the window\n", label.c_str(), faults);
    h.write(kRegAcFault, faults);
  }
  return balanced;
}

bool both_mics(const std::vector<LogEntry>& log, size_t from) {
  bool front = false;
  bool rear = false;
  for (size_t i = from; i < log.size(); ++i)
    if (log[i].code == kEvAcGuardReset) {
      front = front || (log[i].arg & 1) == 0;
      rear = rear || (log[i].arg & 1) == 1;
    }
  return front && rear;
}

// Reads the log at the quiet phase of every slot until two slots in a row hold guard resets
// of both cancellers
bool wait_guard_resets(Harness& h, const SlotGrid& grid, uint64_t quiet, std::vector<LogEntry>& log, Mark& mark,
                       long& slots) {
  int in_row = 0;
  for (slots = 0; slots < kReturnSlots && in_row < 2; ++slots) {
    run_to(h, grid.next(h.cycle + 1, quiet));
    const size_t before = log.size();
    mark = take_mark(h, log);
    in_row = both_mics(log, before) ? in_row + 1 : 0;
  }
  return in_row == 2;
}

int guard_case(Harness& h, int margin, bool verbose) {
  const AcMap ac = issue_map();
  if (!bring_up(h, ac)) return 1;
  SlotGrid grid;
  if (!slot_grid(h, grid)) return 1;

  // guard resets of both cancellers in every slot
  std::vector<LogEntry> log;
  Mark mark;
  long slots = 0;
  const uint64_t settle_from = h.cycle;
  const bool steady = wait_guard_resets(h, grid, grid.phase(h.cycle), log, mark, slots);
  std::printf("ac_guard_soft_reset: guard resets of both cancellers in every slot %.1f ms after the receiver started\n",
              static_cast<double>(h.cycle - settle_from) / kMs + 2.0);
  h.expect(steady, "both cancellers make a guard reset in every slot");
  if (!steady) return 1;

  // The model runs a canceller's whole sequence in the cycle its reference arrives, so it counts
  // a guard reset some hundred cycles before the design's strobe, and also one that a soft reset
  // cuts off. We read AC_COUNTS in both places, so the acoustic registers and records are left
  // to the checks of this test.
  h.declare_acoustic_outside();

  // their strobes, from AC_COUNTS read back to back, one slot per start offset of the reads
  std::vector<std::pair<uint64_t, uint64_t>> strobes;
  size_t changes = 0;
  for (uint64_t shift = 0; shift < 3; ++shift) {
    run_to(h, grid.next(h.cycle + 1, 0) + shift);
    for (auto& range : locate_strobes(h, kRegAcCounts, 16, 0xFFFF, h.cycle + kSlotCycles - 16)) {
      const uint64_t first = grid.phase(range.first);
      merge_ranges(strobes, first, first + (range.second - range.first));
      ++changes;
    }
  }
  std::sort(strobes.begin(), strobes.end());
  std::string where;
  for (auto& strobe : strobes) where += " " + std::to_string(strobe.first) + " to " + std::to_string(strobe.second);
  std::printf("ac_guard_soft_reset: %zu AC_COUNTS changes in three slots, guard-reset strobes at phases%s\n", changes,
              where.c_str());
  h.expect(changes == 6 && strobes.size() == 2, "two guard-reset strobes per slot, each at a fixed slot phase");
  if (strobes.size() != 2) return 1;
  // the quiet phase lies half a slot from the strobes, so a mark never splits a strobe from its record
  const uint64_t quiet = (strobes[1].second + kSlotCycles / 2) % kSlotCycles;

  // A reset that starts in the strobe's cycle has its access cycle one earlier.
  std::vector<Trial> trials;
  std::vector<uint64_t> lost;
  run_to(h, grid.next(h.cycle + 1, quiet));
  log.clear();
  mark = take_mark(h, log);
  log.clear();
  for (size_t s = 0; s < strobes.size(); ++s) {
    const uint64_t first = strobes[s].first - 1 - static_cast<uint64_t>(margin);
    const uint64_t last = strobes[s].second - 1 + static_cast<uint64_t>(margin);
    std::vector<long> at_reset;
    for (uint64_t phase = first; phase <= last; ++phase) {
      Trial trial;
      trial.phase = phase;
      const Mark start = mark;
      if (!reset_with_access_at(h, grid.next(h.cycle + 2, phase))) return 1;
      trial.at_reset = static_cast<long>(h.read(kRegAcCounts) >> 16) - static_cast<long>(start.guard);
      trial.back = wait_guard_resets(h, grid, quiet, log, mark, trial.slots);
      const std::string label = "soft reset at phase " + std::to_string(phase);
      h.expect(trial.back, label + ": guard resets of both cancellers come back within " + std::to_string(kReturnSlots) +
                               " slots");
      if (!check_window(h, start, mark, log, label, trial)) lost.push_back(phase);
      if (verbose)
        std::printf("ac_guard_soft_reset: access phase %llu: counted %ld, logged %ld, dropped %ld, %ld counted by the "
                    "reset's end, back after %ld slots\n",
                    static_cast<unsigned long long>(phase), trial.counted, trial.logged, trial.dropped, trial.at_reset,
                    trial.slots);
      at_reset.push_back(trial.at_reset);
      trials.push_back(trial);
      log.clear();
      if (!trial.back) return 1;
    }
    // one reset too early for the strobe and one late enough for it to be counted
    char text[160];
    std::snprintf(text, sizeof text, "the sweep of phases %llu to %llu starts before strobe %zu and ends after it",
                  static_cast<unsigned long long>(first), static_cast<unsigned long long>(last), s);
    h.expect(at_reset.front() < at_reset.back(), text);
  }

  // the strobes keep their phases through the resets
  run_to(h, grid.next(h.cycle + 1, 0));
  const auto again = locate_strobes(h, kRegAcCounts, 16, 0xFFFF, h.cycle + kSlotCycles);
  bool same = again.size() == 2;
  for (size_t i = 0; same && i < again.size(); ++i)
    same = grid.phase(again[i].first) <= strobes[i].second && grid.phase(again[i].second) >= strobes[i].first;
  h.expect(same, "the guard-reset strobes keep their phases through the soft resets");

  long counted = 0;
  long logged = 0;
  long dropped = 0;
  for (auto& trial : trials) {
    counted += trial.counted;
    logged += trial.logged;
    dropped += trial.dropped;
  }
  std::string phases;
  for (uint64_t phase : lost) phases += " " + std::to_string(phase);
  std::printf("ac_guard_soft_reset: %zu soft resets: %ld guard resets counted, %ld logged, %ld dropped; phases with a "
              "guard reset neither logged nor dropped:%s\n",
              trials.size(), counted, logged, dropped, phases.empty() ? " none" : phases.c_str());
  return 0;
}

// The rear path is marked bad, so each AFC_RESTART fails the rear load at once. The guard is
// off, so loads come only from the restarts and from the start after each soft reset.
int path_case(Harness& h, int margin, bool verbose) {
  AcMap ac = issue_map();
  ac.afc_tap_bound = 0;
  if (!bring_up(h, ac)) return 1;
  SlotGrid grid;
  if (!slot_grid(h, grid)) return 1;

  // double-bit error in tap 5 of the rear path, marked by the scrubber
  const int word = kFitPathBase + kAfcTaps + 5;
  std::string reason;
  plant_outside(h);
  const bool injected = flip_ram_bit(kCoefRam, word, 0, reason) && flip_ram_bit(kCoefRam, word, 1, reason);
  h.expect(injected, "double-bit error planted in the rear fitted path" + (injected ? std::string() : ": " + reason));
  if (!injected) return 1;
  h.write(kRegScrubCtrl, kScrubEnable | (4u << 16));
  const bool marked = h.run_until([&] { return !(h.read(kRegAcStatus) & kAcStatusPathValid1); }, 60 * kMs);
  h.write(kRegScrubCtrl, 0);
  h.expect(marked, "the scrubber marks the rear fitted path bad");
  if (!marked) return 1;
  h.expect(h.read(kRegAcFault) == 0, "no AC_FAULT before a load needs the marked path");

  // the strobe's offset from a restart written at a fixed phase, one restart per frame and per
  // start offset of the reads
  const uint64_t write_phase = kSlotCycles - 500;
  uint64_t slot = grid.slot(h.cycle) + 2;
  std::vector<std::pair<uint64_t, uint64_t>> strobes;
  size_t changes = 0;
  long records = 0;
  for (uint64_t shift = 0; shift < 3; ++shift) {
    if (shift) slot += kFrameSlots;
    drain_log(h);
    h.write(kRegAcFault, kAcFaultPath);
    run_to(h, grid.at(slot, write_phase) - 1);
    const uint64_t restart = h.cycle + 1;
    h.apb(true, kRegAcCtrl, kAcCtrlAfcRestart, 0xF, 0);
    h.run(shift);
    for (auto& range : locate_strobes(h, kRegAcFault, 3, 1, restart + 2 * kSlotCycles)) {
      merge_ranges(strobes, range.first - restart, range.second - restart);
      ++changes;
    }
    const std::vector<LogEntry> log = drain_log(h);
    records += count_of(log, kEvFaultAcPath, 1);
    h.expect(count_of(log, kEvFaultAcPath, 0) == 0, "no FaultAcPath for the front canceller, whose path is valid");
  }
  h.expect(changes == 3 && strobes.size() == 1,
           "each AFC_RESTART with the rear path marked sets AC_FAULT.PATH once, at a fixed offset");
  h.expect(records == 3, "each failed rear load logs one FaultAcPath");
  if (strobes.size() != 1) return 1;
  const uint64_t early = strobes[0].first;
  const uint64_t late = strobes[0].second;
  std::printf("ac_guard_soft_reset: the rear load failure strobes %llu to %llu cycles after the AFC_RESTART access, "
              "slot phases %llu to %llu\n",
              static_cast<unsigned long long>(early), static_cast<unsigned long long>(late),
              static_cast<unsigned long long>((write_phase + early) % kSlotCycles),
              static_cast<unsigned long long>((write_phase + late) % kSlotCycles));

  // one restart and one soft reset per frame, each restart at the same frame position
  std::vector<uint64_t> lost;
  std::vector<bool> before;
  // the start after each soft reset loads the marked path again
  auto check_restart_load = [&](bool pending) {
    const uint32_t faults = h.read(kRegAcFault);
    const std::vector<LogEntry> log = drain_log(h);
    if (pending)
      h.expect((faults & kAcFaultPath) && count_of(log, kEvFaultAcPath, 1) == 1,
               "the start after a soft reset fails the rear load again, with AC_FAULT.PATH and one FaultAcPath");
    h.write(kRegAcFault, kAcFaultPath);
  };
  for (uint64_t offset = early - 1 - static_cast<uint64_t>(margin); offset <= late - 1 + static_cast<uint64_t>(margin);
       ++offset) {
    slot += kFrameSlots;
    run_to(h, grid.at(slot, write_phase) - 200);
    check_restart_load(!before.empty());
    const uint32_t dropped_before = h.read(kRegEventCount) >> 16;
    run_to(h, grid.at(slot, write_phase) - 1);
    const uint64_t access = h.cycle + 1;
    h.apb(true, kRegAcCtrl, kAcCtrlAfcRestart, 0xF, 0);
    if (!reset_with_access_at(h, access + offset)) return 1;

    // read before the start after the reset loads the path again
    h.run(kSettleCycles);
    const bool fault = h.read(kRegAcFault) & kAcFaultPath;
    const std::vector<LogEntry> log = drain_log(h);
    const long dropped = static_cast<long>(h.read(kRegEventCount) >> 16) - static_cast<long>(dropped_before);
    const long rear = count_of(log, kEvFaultAcPath, 1);
    const long front = count_of(log, kEvFaultAcPath, 0);
    const uint64_t phase = grid.phase(access + offset);
    if (verbose)
      std::printf("ac_guard_soft_reset: access %llu cycles after the restart (phase %llu): AC_FAULT.PATH %d, FaultAcPath "
                  "logged %ld, dropped %ld\n",
                  static_cast<unsigned long long>(offset), static_cast<unsigned long long>(phase), fault ? 1 : 0, rear,
                  dropped);
    char text[320];
    std::snprintf(text, sizeof text,
                  "soft reset at phase %llu, %llu cycles after AFC_RESTART: AC_FAULT.PATH %s, %ld FaultAcPath records, "
                  "DROPPED grew by %ld; a load failure that sets AC_FAULT.PATH is logged or counted in DROPPED",
                  static_cast<unsigned long long>(phase), static_cast<unsigned long long>(offset), fault ? "set" : "clear",
                  rear, dropped);
    const bool balanced = rear + dropped == (fault ? 1 : 0);
    h.expect(balanced, text);
    h.expect(front == 0, "no FaultAcPath for the front canceller, whose path is valid");
    if (!balanced) lost.push_back(phase);
    before.push_back(fault);
  }
  run_to(h, grid.at(slot + kFrameSlots, write_phase) - 200);
  check_restart_load(true);
  h.expect(!before.empty() && !before.front() && before.back(),
           "the sweep starts before the load failure and ends after it");

  std::string phases;
  for (uint64_t phase : lost) phases += " " + std::to_string(phase);
  std::printf("ac_guard_soft_reset: %zu soft resets around the rear load failure; phases with AC_FAULT.PATH set and no "
              "record or drop:%s\n",
              before.size(), phases.empty() ? " none" : phases.c_str());
  return 0;
}

}  // namespace guard_soft_reset

}  // namespace

int test_ac_guard_soft_reset(Harness& h) {
  const std::string strobe = h.arg("strobe", "guard");
  const int margin = std::stoi(h.arg("margin", strobe == "path" ? "4" : "3"));
  const bool verbose = h.options.verbose || h.arg("verbose", "0") != "0";
  if (strobe == "guard") return guard_soft_reset::guard_case(h, margin, verbose);
  if (strobe == "path") return guard_soft_reset::path_case(h, margin, verbose);
  h.abort_test("+strobe must be guard or path");
  return 1;
}

// A registered acoustic strobe in the first cycle of a soft reset

namespace {

enum class StrobeKind { kOverload, kFaultOverload, kMpo, kAlign };

constexpr int kSweepLow = -2;
constexpr int kSweepHigh = 2;
constexpr int kPdmPeriod = 20;
constexpr uint64_t kPathCycles = 179;
// cycles from the rise enable of an excess sample, and from beam.valid of a double error, to
// the registered strobe
constexpr uint64_t kMpoStrobeDelay = 5;
constexpr uint64_t kAlignStrobeDelay = 4;
constexpr int32_t kForcedFull = 8388607;
constexpr int32_t kForcedHigh = 7549747;
constexpr int kPredictSlots = 40;

// rcv_pdm_o and rcv_en_o against the acoustic model, compared after each step
struct ModelPins {
  uint64_t last_model_cycle = UINT64_MAX;
  long compared = 0;
  long differ = 0;

  void after_step(Harness& h) {
    const acoustic::AcModel& model = h.audio->acoustic();
    if (model.cycle() == last_model_cycle) return;
    last_model_cycle = model.cycle();
    int bit = 0;
    int enable = 0;
    read_rcv_ports(*h.top, bit, enable);
    ++compared;
    differ += bit != model.rcv_pdm() || enable != model.rcv_en();
  }
};

struct Registers {
  uint32_t counts = 0;
  uint32_t faults = 0;
  uint32_t dropped = 0;
  uint32_t fault_status = 0;
  std::array<uint32_t, 5> fault_time{};
};

Registers read_registers(Harness& h) {
  Registers value;
  value.counts = h.read(kRegAcCounts);
  value.faults = h.read(kRegAcFault);
  value.dropped = h.read(kRegEventCount) >> 16;
  value.fault_status = h.read(kRegFaultStatus);
  for (int f = 0; f < 5; ++f) value.fault_time[static_cast<size_t>(f)] = h.read(kRegFaultTime + 4u * static_cast<uint32_t>(f));
  return value;
}

struct Prediction {
  bool found = false;
  uint64_t strobe = 0;
  uint32_t arg = 0;
  // the model's own strobe, printed beside the prediction
  uint64_t model_strobe = 0;
};

// Runs a copy of the acoustic model's receiver ahead from this cycle, with every receiver
// sample forced. The copy is exact only while the model has followed the pins up to here.
Prediction predict_receiver(Harness& h, StrobeKind kind, const SlotGrid& grid, uint64_t valid, int32_t forced, int mpo,
                            int window) {
  acoustic::ReceiverModel model = h.audio->acoustic().receiver();
  Prediction result;
  const int64_t bound = int64_t{mpo} << 7;
  bool excess_in_slot = false;
  const uint64_t end = h.cycle + static_cast<uint64_t>(kPredictSlots) * kSlotCycles;
  for (uint64_t cycle = h.cycle; cycle < end; ++cycle) {
    acoustic::ReceiverInputs in;
    in.active = true;
    in.mpo = mpo;
    in.ovl_window = window;
    in.rcv_mute = false;
    in.slot_tick = grid.phase(cycle) == 0;
    in.rise = grid.phase(cycle) % kPdmPeriod == kPdmPeriod - 1;
    in.sample_valid = cycle >= valid && (cycle - valid) % kSample == 0;
    in.sample = forced;
    const size_t before = model.interpolated.size();
    std::vector<acoustic::AcEvent> events;
    unsigned strobes = 0;
    bool overload = false;
    model.clock(in, events, strobes, overload);
    if (in.slot_tick) excess_in_slot = false;

    if (kind == StrobeKind::kMpo) {
      if ((strobes & (1u << acoustic::kAcFaultBitMpo)) && result.model_strobe == 0) result.model_strobe = cycle;
      if (in.rise && model.interpolated.size() > before && !excess_in_slot && !result.found) {
        const int64_t u = model.interpolated.back();
        const int64_t magnitude = u < 0 ? -u : u;
        if (magnitude > bound) {
          excess_in_slot = true;
          result.found = true;
          result.strobe = cycle + kMpoStrobeDelay;
          result.arg = static_cast<uint32_t>(magnitude);
        }
      }
      if (result.found && result.model_strobe) break;
    } else if (overload) {
      const bool fault = strobes & (1u << acoustic::kAcFaultBitOverload);
      if (kind == StrobeKind::kOverload || fault) {
        result.found = true;
        result.strobe = cycle;
        result.model_strobe = cycle;
        break;
      }
    }
  }
  return result;
}

struct Outcome {
  int offset = 0;
  bool strobed = false;
};

}  // namespace

int test_ac_strobe_soft_reset(Harness& h) {
  const std::string name = h.arg("kind", "");
  StrobeKind kind = StrobeKind::kOverload;
  if (name == "overload") kind = StrobeKind::kOverload;
  else if (name == "fault_overload") kind = StrobeKind::kFaultOverload;
  else if (name == "mpo") kind = StrobeKind::kMpo;
  else if (name == "align") kind = StrobeKind::kAlign;
  else h.abort_test("+kind must be overload, fault_overload, mpo or align");
  const bool overloads = kind == StrobeKind::kOverload || kind == StrobeKind::kFaultOverload;
  const std::string what = "ac_strobe_soft_reset " + name;

  AcMap ac;
  if (overloads) ac.ovl_window = 24000;
  if (kind == StrobeKind::kMpo) ac.mpo = mpo_field(-6.0);
  // with a delay of one sample only the first read after the flips finds a planted word
  if (kind == StrobeKind::kAlign) ac.align_delay = 1;

  // receiver samples since the last datapath reset, which is the alignment RAM's write pointer
  uint64_t last_valid = 0;
  long samples_since_reset = 0;
  ProbeSubscription watch([&](const ProbeEvent& event) {
    if (event.point != kProbeRcvSample || Verilated::threadContextp() != h.context.get()) return;
    last_valid = h.cycle;
    ++samples_since_reset;
  });
  if (!bring_up_acoustic(h, ac, kQuickVolume)) return 1;
  if (!h.audio) h.abort_test("the harness has no audio model to predict the receiver");
  h.pdm.source.set_tone(0.05, 1000.0);
  h.run(2 * kMs);
  if (h.frames.empty() || last_valid == 0) h.abort_test("no link frame or receiver sample after the start");
  const SlotGrid grid{h.frames.front().start_cycle - static_cast<uint64_t>(kFrameStartPhase + 1)};
  std::printf("%s: receiver samples at slot phase %llu\n", what.c_str(), static_cast<unsigned long long>(grid.phase(last_valid)));

  plant_outside(h);
  int mpo = ac.mpo;
  if (overloads) {
    // raised MPO, as in ac_fault_overload
    std::string reason;
    MapImage image = build_image(electric_map());
    put_acoustic(image, ac);
    const uint32_t raised = (image[22] & 0xFFFFu) | (0xFFFFu << 16);
    const bool patched = patch_compute_bank(h, 22, raised, reason);
    h.expect(patched, "MPO raised in the compute bank: " + (patched ? std::string("done") : reason));
    if (!patched) return 1;
    mpo = 0xFFFF;
    h.run(12 * kSample);
  }
  const uint32_t hook = kind == StrobeKind::kMpo ? kHookRcvSampleForce : kHookRcvSampleHigh;
  const int32_t forced = kind == StrobeKind::kMpo ? kForcedFull : kForcedHigh;

  // assertions off in the cycle of each forced receiver sample, as in run_forced
  uint64_t forced_until = 0;
  auto forced_edge = [&](uint64_t cycle) {
    return cycle <= forced_until && cycle >= last_valid && (cycle - last_valid) % kSample == 0;
  };
  auto step = [&] {
    const bool edge = forced_edge(h.cycle);
    if (edge) h.context->assertOn(false);
    h.step();
    if (edge) h.context->assertOn(true);
  };

  std::vector<Outcome> outcomes;
  for (int offset = kSweepLow; offset <= kSweepHigh; ++offset) {
    const std::string round = what + " offset " + std::to_string(offset);

    // the model must follow the pins before its receiver is copied
    ModelPins pins;
    for (uint64_t i = 0; i < 3 * kSlotCycles; ++i) {
      h.step();
      pins.after_step(h);
    }
    if (kind != StrobeKind::kAlign)
      h.expect(pins.compared > 0 && pins.differ == 0,
               round + ": rcv_pdm_o and rcv_en_o follow the acoustic model before the force (" + std::to_string(pins.differ) +
                   " of " + std::to_string(pins.compared) + " cycles differ)");

    drain_log(h);
    const Registers before = read_registers(h);

    // place the cause mid-slot, well away from the next receiver sample
    uint64_t place = last_valid + 600;
    while (place <= h.cycle) place += kSample;
    h.run(place - h.cycle);
    const uint64_t next_valid = last_valid + ((h.cycle - last_valid) / kSample + 1) * kSample;
    Prediction prediction;
    uint32_t align_address = 0;
    if (kind == StrobeKind::kAlign) {
      std::string reason;
      bool injected = true;
      for (int word = 0; word < 256 && injected; ++word)
        injected = flip_ram_bit(kAlignRam, word, 0, reason) && flip_ram_bit(kAlignRam, word, 1, reason);
      h.expect(injected, round + ": double-bit errors planted in the alignment RAM" + (injected ? std::string() : ": " + reason));
      if (!injected) return 1;
      // the next beam sample is written at the pointer and reads the word before it
      align_address = static_cast<uint32_t>((samples_since_reset - 1) & 255);
      prediction.found = true;
      prediction.strobe = next_valid - kPathCycles + kAlignStrobeDelay;
      prediction.arg = align_address;
    } else {
      prediction = predict_receiver(h, kind, grid, next_valid, forced, mpo, ac.ovl_window);
      set_probe_hooks(probe_hooks() | hook);
      forced_until = UINT64_MAX;
    }
    h.expect(prediction.found, round + ": the model predicts the strobe within " + std::to_string(kPredictSlots) + " slots");
    if (!prediction.found) return 1;

    // SOFT_RESET written with its access cycle one cycle before the strobe plus the offset
    const uint64_t access = prediction.strobe - 1 + static_cast<uint64_t>(static_cast<int64_t>(offset));
    h.expect(h.cycle + 1 < access, round + ": the strobe is predicted ahead of the write");
    if (h.cycle + 1 >= access) return 1;
    h.allow_cut_frame(access - kSlotCycles, access + 3 * kSlotCycles);
    while (h.cycle + 1 < access) step();
    const bool edge = forced_edge(access - 1) || forced_edge(access);
    if (edge) h.context->assertOn(false);
    const ApbResult write = h.apb(true, kRegCtrl, kCtrlRun | kCtrlSoftReset, 0xF, 0);
    if (edge) h.context->assertOn(true);
    h.expect(!write.error && write.waits == 0 && write.done_cycle == access + 1,
             round + ": the SOFT_RESET write has its access cycle at the planned cycle");
    samples_since_reset = 0;
    set_probe_hooks(probe_hooks() & ~hook);
    if (kind != StrobeKind::kAlign) forced_until = h.cycle + 4;
    for (int i = 0; i < 4; ++i) step();

    // the receiver stays muted by the host until the model can follow it again
    h.write(kRegAcCtrl, kAcCtrlRcvMute);
    wait_soft_reset_end(h, round);
    h.run(4 * kSlotCycles);

    const std::vector<LogEntry> log = drain_log(h);
    const Registers after = read_registers(h);
    const std::vector<LogEntry> overload_records = entries_of(log, kEvAcOverload);
    const std::vector<LogEntry> fault_overloads = entries_of(log, kEvFaultAcOverload);
    const std::vector<LogEntry> mpo_records = entries_of(log, kEvFaultAcMpo);
    const std::vector<LogEntry> ram_records = entries_of(log, kEvFaultAcRam);
    const std::vector<LogEntry> path_records = entries_of(log, kEvFaultAcPath);
    const std::vector<LogEntry> guard_records = entries_of(log, kEvAcGuardReset);

    // every count and every new AC_FAULT bit has its record or a count in DROPPED
    const uint32_t overloads_before = before.counts & 0xFFFF;
    const uint32_t overloads_after = after.counts & 0xFFFF;
    const uint32_t guards_before = before.counts >> 16;
    const uint32_t guards_after = after.counts >> 16;
    const uint32_t new_faults = after.faults & ~before.faults;
    const long counted = static_cast<long>(overloads_after - overloads_before);
    long missing = counted - static_cast<long>(overload_records.size());
    missing += static_cast<long>(guards_after - guards_before) - static_cast<long>(guard_records.size());
    const std::pair<uint32_t, size_t> fault_records[] = {{kAcFaultMpo, mpo_records.size()},
                                                         {kAcFaultOverload, fault_overloads.size()},
                                                         {kAcFaultAlignRam, ram_records.size()},
                                                         {kAcFaultPath, path_records.size()}};
    for (auto& entry : fault_records) missing += (new_faults & entry.first) && entry.second == 0;
    const long dropped = static_cast<long>(after.dropped - before.dropped);

    const bool strobed = kind == StrobeKind::kOverload        ? counted > 0
                         : kind == StrobeKind::kFaultOverload ? (new_faults & kAcFaultOverload) != 0
                         : kind == StrobeKind::kMpo           ? (new_faults & kAcFaultMpo) != 0
                                                              : (new_faults & kAcFaultAlignRam) != 0;
    outcomes.push_back({offset, strobed});
    std::string args;
    for (auto& record : overload_records) args += " " + std::to_string(record.arg);
    args += " /";
    for (auto& record : fault_overloads) args += " " + std::to_string(record.arg);
    char model_note[64] = "";
    if (prediction.model_strobe)
      std::snprintf(model_note, sizeof model_note, " (the model's own strobe %+lld)",
                    static_cast<long long>(prediction.model_strobe) - static_cast<long long>(prediction.strobe));
    std::printf("%s: access at slot phase %llu, reset from %+lld cycles of the predicted strobe%s; AC_COUNTS.OVERLOADS %u "
                "to %u, AC_FAULT 0x%X to 0x%X, records AcOverload / FaultAcOverload%s, FaultAcMpo %zu, FaultAcRam %zu, "
                "DROPPED +%ld, without a record %ld\n",
                round.c_str(), static_cast<unsigned long long>(grid.phase(access)),
                static_cast<long long>(access + 1) - static_cast<long long>(prediction.strobe), model_note, overloads_before,
                overloads_after, before.faults, after.faults, args.c_str(), mpo_records.size(), ram_records.size(), dropped,
                missing);

    h.expect(missing == dropped, round + ": every overload and guard reset counted in AC_COUNTS and every AC_FAULT bit set has "
                                         "its record or a count in EVENT_COUNT.DROPPED (" +
                                     std::to_string(missing) + " without a record, DROPPED +" + std::to_string(dropped) + ")");
    h.expect(overload_records.size() <= static_cast<size_t>(std::max(counted, 0L)),
             round + ": no AcOverload record beyond the count");
    uint32_t previous = overloads_before;
    bool rising = true;
    for (auto& record : overload_records) {
      rising = rising && record.arg > previous && record.arg <= overloads_after;
      previous = record.arg;
    }
    h.expect(rising, round + ": AcOverload arguments rise within the counts before and after, one count per overload");
    for (auto& record : fault_overloads) {
      bool paired = false;
      for (auto& overload : overload_records) paired = paired || (overload.time == record.time && overload.arg == record.arg);
      h.expect(paired || (record.arg > overloads_before && record.arg <= overloads_after),
               round + ": FaultAcOverload argument " + std::to_string(record.arg) + " is the count after its overload");
    }
    for (auto& record : mpo_records)
      h.expect(record.arg == prediction.arg, round + ": FaultAcMpo argument " + std::to_string(record.arg) +
                                                 " is the magnitude of the interpolated sample, " +
                                                 std::to_string(prediction.arg));
    for (auto& record : ram_records)
      h.expect(record.arg == align_address,
               round + ": FaultAcRam argument " + std::to_string(record.arg) + " is the address read, " +
                   std::to_string(align_address));
    h.expect(mpo_records.size() <= 1 && ram_records.size() <= 1, round + ": at most one MPO and one RAM fault record per cause");
    const std::array<uint32_t, 5> no_time{};
    h.expect((after.fault_status & 0x1F) == 0 && after.fault_time == no_time && before.fault_time == no_time,
             round + ": no FAULT_STATUS bit and no FAULT_TIME of classes 0 to 4 from an acoustic fault");

    // the receiver plays again with nothing planted
    h.write(kRegAcFault, 0xF);
    h.expect(h.wait_for_stim(40 * kMs), round + ": stimulation comes back after the soft reset");
    h.write(kRegAcCtrl, 0);
    h.expect(h.run_until([&] { return receiver_enable(h) != 0; }, 4 * kSlotCycles), round + ": the receiver plays again");
  }

  // The outcome turns from no strobe to a strobe between two neighbouring offsets, so the later
  // one met the strobe in the first cycle of its reset.
  std::string line;
  int first_strobed = kSweepHigh + 1;
  bool monotone = true;
  for (size_t i = 0; i < outcomes.size(); ++i) {
    line += " " + std::to_string(outcomes[i].offset) + (outcomes[i].strobed ? ":strobe" : ":none");
    if (outcomes[i].strobed && first_strobed > kSweepHigh) first_strobed = outcomes[i].offset;
    if (i > 0 && outcomes[i - 1].strobed && !outcomes[i].strobed) monotone = false;
  }
  std::printf("%s: outcomes by offset%s; the strobe met the first reset cycle at offset %d\n", what.c_str(), line.c_str(),
              first_strobed);
  h.expect(monotone && first_strobed > kSweepLow && first_strobed <= kSweepHigh,
           what + ": the sweep brackets the strobe, so one soft reset met it in its first cycle");
  return 0;
}

const std::vector<TestEntry>& acoustic_test_table() {
  static const std::vector<TestEntry> table = {
      {"ac_selftest", test_ac_selftest, 200000},
      {"ac_off", test_ac_off, 6000000},
      {"ac_latency", test_ac_latency, 6000000},
      {"ac_band_gain", test_ac_band_gain, 40000000},
      {"ac_noise", test_ac_noise, 20000000},
      {"ac_mpo_overdrive", test_ac_mpo_overdrive, 8000000},
      {"ac_stable", test_ac_stable, 12000000},
      {"ac_fit_measure", test_ac_fit_measure, 40000000},
      {"ac_fault_mpo", test_ac_fault_mpo, 6000000},
      {"ac_fault_overload", test_ac_fault_overload, 6000000},
      {"ac_overload_soft_reset", test_ac_overload_soft_reset, 10000000},
      {"ac_fault_align_ram", test_ac_fault_align_ram, 8000000},
      {"ac_fitted_path", test_ac_fitted_path, 12000000},
      {"ac_electric_faults", test_ac_electric_faults, 8000000},
      {"ac_both_mute", test_ac_both_mute, 8000000},
      {"ac_mute_loop", test_ac_mute_loop, 8000000},
      {"ac_mpo_swap", test_ac_mpo_swap, 6000000},
      {"ac_resets", test_ac_resets, 10000000},
      {"ac_guard_soft_reset", test_ac_guard_soft_reset, 12000000},
      {"ac_strobe_soft_reset", test_ac_strobe_soft_reset, 4000000},
  };
  return table;
}

}  // namespace blw
