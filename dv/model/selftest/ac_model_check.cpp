// Self-checks of the acoustic bit-true model against the double-precision chain, without the design
#include <cmath>
#include <complex>
#include <functional>
#include <cstdio>
#include <random>
#include <cstdlib>
#include <array>
#include <string>
#include <vector>

#include "blw_ac_chain.h"
#include "blw_ac_model.h"

using namespace blw;
using namespace blw::acoustic;

namespace {

constexpr double kPiValue = 3.14159265358979323846;
constexpr double kFullScale = 8388608.0;
int failures = 0;

void expect(bool condition, const std::string& text) {
  std::printf("%s %s\n", condition ? "PASS" : "FAIL", text.c_str());
  if (!condition) ++failures;
}

AcDesc base_map() {
  AcDesc ac;
  ac.enable = true;
  ac.xover = {4, 8, 12};
  ac.afc_bulk = 1;
  ac.mpo = 46341;
  for (auto& band : ac.band) {
    band.gain = 0;
    band.threshold = 0;
    band.slope = 0;
    band.attack_shift = 8;
    band.release_shift = 8;
  }
  return ac;
}

// amplitude of the tone at hz by least squares over the block
double tone_amplitude(const std::vector<double>& x, size_t from, double hz, double rate = 24000.0, size_t to = 0) {
  double cc = 0, ss = 0, cs = 0, xc = 0, xs = 0;
  const size_t end = to ? std::min(to, x.size()) : x.size();
  for (size_t n = from; n < end; ++n) {
    const double c = std::cos(2 * kPiValue * hz * n / rate);
    const double s = std::sin(2 * kPiValue * hz * n / rate);
    cc += c * c;
    ss += s * s;
    cs += c * s;
    xc += x[n] * c;
    xs += x[n] * s;
  }
  const double det = cc * ss - cs * cs;
  const double a = (xc * ss - xs * cs) / det;
  const double b = (xs * cc - xc * cs) / det;
  return std::hypot(a, b);
}

std::vector<double> run_path(const AcDesc& ac, uint32_t volume, double amplitude, double hz, size_t count,
                             ForwardPathModel* keep = nullptr, double* peak = nullptr) {
  ForwardPathModel path;
  path.reset();
  std::vector<AcEvent> events;
  std::vector<double> out(count);
  double largest = 0;
  for (size_t n = 0; n < count; ++n) {
    const int32_t beam = static_cast<int32_t>(std::lround(amplitude * std::sin(2 * kPiValue * hz * n / 24000.0 + 0.3)));
    unsigned strobes = 0;
    const int32_t y = path.step(beam, ac, volume, false, false, false, events, strobes);
    out[n] = y;
    largest = std::max(largest, std::fabs(static_cast<double>(y)));
  }
  if (keep) *keep = path;
  if (peak) *peak = largest;
  return out;
}

// Band gain and compression against the double-precision static curve. Equal attack and release
// make the detector a linear smoother of log2 |X|, so it settles on the mean log level of the tone.
// The budget: log2 and exp2 tables (below 0.001 log2 units each), the Q12 level and gain, the
// 2^-22 crossover coefficients and the detector's ripple at shift 8, together well under 0.05 dB.
void check_static_curve() {
  const std::vector<double> freqs = {253.0, 731.0, 1013.0, 1907.0, 4111.0, 7013.0};
  const std::vector<double> levels_db = {-70.0, -50.0, -30.0, -20.0, -10.0, -3.0};
  AcDesc ac = base_map();
  ac.band[0] = {8192, -8192, 128, 8, 8};
  ac.band[1] = {4096, -12288, 192, 8, 8};
  ac.band[2] = {-4096, -16384, 64, 8, 8};
  ac.band[3] = {12288, -20480, 255, 8, 8};
  ac.mpo = 46341;
  const AcChainDouble chain(ac);
  double worst = 0;
  int scored = 0;
  for (double hz : freqs) {
    for (double level : levels_db) {
      const double amplitude = kFullScale * std::pow(10.0, level / 20.0);
      const double expected = chain.tone_gain_db(amplitude, hz, 1.0);
      // stay below the limiter, which the static curve leaves out
      if (20 * std::log10(amplitude) + expected > 20 * std::log10(ForwardPathModel::clamp_level(ac.mpo)) - 1.0) continue;
      const std::vector<double> out = run_path(ac, 32768, amplitude, hz, 12000);
      const double got = 20 * std::log10(tone_amplitude(out, 6000, hz) / amplitude);
      worst = std::max(worst, std::fabs(got - expected));
      ++scored;
      if (std::fabs(got - expected) > 0.05)
        std::printf("  %.0f Hz %.0f dBFS: model %.3f dB, double %.3f dB\n", hz, level, got, expected);
    }
  }
  char text[160];
  std::snprintf(text, sizeof text, "band gains and compression agree with the double-precision curve (%d tones, worst %.4f dB)",
                scored, worst);
  expect(scored >= 20 && worst < 0.05, text);
}

// Fast attack and slow release hold the detector near the peak, where only the double-precision
// run of the same detector gives the reference; each band alone and the whole chain
void check_dynamic_curve() {
  AcDesc ac = base_map();
  ac.band[0] = {8192, -12288, 128, 1, 10};
  ac.band[1] = {4096, -16384, 192, 2, 9};
  ac.band[2] = {0, -16384, 255, 3, 12};
  ac.band[3] = {12288, -24576, 160, 0, 8};
  const AcChainDouble chain(ac);
  double worst = 0;
  int scored = 0;
  for (double hz : {311.0, 997.0, 2503.0, 5003.0}) {
    for (double level : {-60.0, -35.0, -15.0, -6.0}) {
      const double amplitude = kFullScale * std::pow(10.0, level / 20.0);
      const double expected = chain.simulated_tone_gain_db(amplitude, hz, 1.0, 24000);
      if (20 * std::log10(amplitude) + expected > 20 * std::log10(ForwardPathModel::clamp_level(ac.mpo)) - 1.0) continue;
      const std::vector<double> out = run_path(ac, 32768, amplitude, hz, 24000);
      const double got = 20 * std::log10(tone_amplitude(out, 12000, hz) / amplitude);
      worst = std::max(worst, std::fabs(got - expected));
      ++scored;
      if (std::fabs(got - expected) > 0.05)
        std::printf("  %.0f Hz %.0f dBFS: model %.3f dB, double %.3f dB\n", hz, level, got, expected);
    }
  }
  char text[160];
  std::snprintf(text, sizeof text, "peak-holding detectors agree with the double-precision run (%d tones, worst %.4f dB)", scored, worst);
  expect(scored >= 12 && worst < 0.05, text);
  // with equal shifts the run and the static curve agree as well
  AcDesc equal = base_map();
  equal.band[1] = {4096, -16384, 128, 8, 8};
  const AcChainDouble flat(equal);
  const double amplitude = kFullScale * 0.1;
  const double run = flat.simulated_tone_gain_db(amplitude, 997.0, 1.0, 48000);
  const double curve = flat.tone_gain_db(amplitude, 997.0, 1.0);
  std::snprintf(text, sizeof text, "double-precision run and static curve agree for equal shifts (%.4f and %.4f dB)", run, curve);
  expect(std::fabs(run - curve) < 0.02, text);
}

// The four bands at equal gain and no compression give the all-pass, delayed by 23 samples, for an impulse
void check_allpass_impulse() {
  AcDesc ac = base_map();
  ac.align_delay = 5;
  ForwardPathModel path;
  path.reset();
  std::vector<AcEvent> events;
  std::vector<double> out;
  const int count = 600;
  // the applied volume ramps up from zero after the reset first
  for (int n = 0; n < 300; ++n) {
    unsigned strobes = 0;
    path.step(0, ac, 32768, false, false, false, events, strobes);
  }
  for (int n = 0; n < count; ++n) {
    unsigned strobes = 0;
    out.push_back(path.step(n == 0 ? 2000000 : 0, ac, 32768, false, false, false, events, strobes));
  }
  // double-precision cascade of the three all-passes
  std::vector<double> ideal(count, 0.0);
  std::vector<double> x(count, 0.0);
  x[0] = 2000000;
  for (int c = 0; c < 3; ++c) {
    const double hz = kAcXoverHz[static_cast<size_t>(ac.xover[c])];
    const AcBiquad low = ac_butterworth2(hz, false);
    const double a1 = low.a[1], a2 = low.a[2];
    double x1 = 0, x2 = 0, y1 = 0, y2 = 0;
    for (int n = 0; n < count; ++n) {
      const double y = a2 * x[n] + a1 * x1 + x2 - a1 * y1 - a2 * y2;
      x2 = x1;
      x1 = x[n];
      y2 = y1;
      y1 = y;
      ideal[n] = y;
    }
    x = ideal;
  }
  double worst = 0;
  for (int n = 0; n < count; ++n) {
    const int source = n - 23 - ac.align_delay;
    const double want = source >= 0 ? ideal[static_cast<size_t>(source)] : 0.0;
    worst = std::max(worst, std::fabs(out[static_cast<size_t>(n)] - want));
  }
  char text[160];
  std::snprintf(text, sizeof text, "equal bands give the all-pass of the three crossovers after d + 23 samples (worst %.1f LSB)", worst);
  // coefficient rounding at 2^-22 on a 4e6 impulse moves samples by a few hundred LSB at most
  expect(worst < 400.0, text);
}

double tables_hilbert(int j) { return ac_hilbert_tap(j); }

void check_shift() {
  AcDesc ac = base_map();
  ac.shift_hz = 12;
  const double amplitude = kFullScale * 0.1;
  const std::vector<double> out = run_path(ac, 32768, amplitude, 1013.0, 24000);
  const double main = tone_amplitude(out, 2000, 1025.0);
  const double image = tone_amplitude(out, 2000, 1001.0);
  const double original = tone_amplitude(out, 2000, 1013.0);
  // The Hilbert FIR has a gain g of its own at the tone, so the shifted tone is (1 + g) / 2 and
  // the image below it (1 - g) / 2, in double precision from the FIR's taps
  double g = 0;
  for (int j = 0; j < 12; ++j) g += 2.0 * tables_hilbert(j) / 4194304.0 * std::sin(2 * kPiValue * 1013.0 * (2 * j + 1) / 24000.0);
  const double main_db = 20 * std::log10(main / amplitude);
  const double image_db = 20 * std::log10(image / amplitude);
  const double main_want = 20 * std::log10((1 + g) / 2);
  const double image_want = 20 * std::log10(std::fabs(1 - g) / 2);
  char text[240];
  std::snprintf(text, sizeof text,
                "a 12 Hz shift of a 1,013 Hz tone: shifted %+.3f dB (FIR gain gives %+.3f), image %.2f dB (%.2f), rest %.1f dB",
                main_db, main_want, image_db, image_want, 20 * std::log10(original / amplitude));
  expect(std::fabs(main_db - main_want) < 0.02 && std::fabs(image_db - image_want) < 0.5 && original / amplitude < 1e-3, text);
}

void check_limiter_and_clamp() {
  AcDesc ac = base_map();
  for (auto& band : ac.band) band.gain = 27213;
  ac.mpo = 20000;
  ac.lim_release = 6;
  double peak = 0;
  ForwardPathModel path;
  const int32_t clamp = ForwardPathModel::clamp_level(ac.mpo);
  run_path(ac, 32768, kFullScale * 0.9, 1013.0, 6000, &path, &peak);
  char text[160];
  std::snprintf(text, sizeof text, "40 dB of gain into full scale stays at or below the clamp level %d (peak %.0f)", clamp, peak);
  expect(peak <= clamp && peak > 0.9 * clamp, text);
  expect(path.limiting(), "the limiter reports limiting while it holds the signal down");
  double quiet_peak = 0;
  run_path(ac, 32768, kFullScale * 1e-4, 1013.0, 6000, &path, &quiet_peak);
  expect(!path.limiting(), "the limiter rests at unity on a quiet tone");
}

void check_volume_ramp() {
  AcDesc ac = base_map();
  ForwardPathModel path;
  path.reset();
  std::vector<AcEvent> events;
  int samples_to_full = -1;
  bool muted_zero = true;
  for (int n = 0; n < 400; ++n) {
    unsigned strobes = 0;
    const bool mute = n < 10;
    const int32_t y = path.step(1000000, ac, 40000, false, mute, mute, events, strobes);
    if (mute && y != 0) muted_zero = false;
    if (!mute && samples_to_full < 0 && path.applied_volume() == 32768) samples_to_full = n - 9;
  }
  expect(muted_zero, "a muted sample leaves as zero");
  expect(samples_to_full == 256, "the unmute ramp reaches unity after 256 samples (" + std::to_string(samples_to_full) + ")");
  expect(!path.ramping(), "RAMPING falls once the volume reaches its target");
}

void check_alignment_errors() {
  AcDesc ac = base_map();
  ac.align_delay = 10;
  ForwardPathModel path;
  path.reset();
  std::vector<AcEvent> events;
  unsigned strobes = 0;
  for (int n = 0; n < 40; ++n) {
    if (n == 20) {
      path.plant_align_error((n - 10 + 256) & 255, 2);
      path.plant_align_error((n - 9 + 256) & 255, 1);
    }
    path.step(100000 + n, ac, 32768, false, false, false, events, strobes);
  }
  bool fault = false, corrected = false;
  for (auto& event : events) {
    if (event.code == kAcFaultRam && event.arg == 10) fault = true;
    if (event.code == kAcRamCorrected && event.arg == ((2u << 22) | 11)) corrected = true;
  }
  expect(fault && (strobes & (1u << kAcFaultBitAlignRam)), "a double error in the alignment RAM gives FaultAcRam and its strobe");
  expect(corrected, "a single error gives RamCorrected with the alignment RAM's identifier");
}

// The canceller identifies a feedback path from a noise reference, beside a double-precision NLMS
// with the exact normalization 1 / E. The table reciprocal is within 3 % of 1 / E, so the two
// learning curves may differ by a few tenths of a dB, and the tap words add a floor far below it.
void check_canceller() {
  std::mt19937 random(7);
  std::normal_distribution<double> noise(0.0, 1.0);
  std::vector<double> path(64, 0.0);
  for (int k = 0; k < 40; ++k) path[static_cast<size_t>(k)] = 0.3 * std::exp(-k / 8.0) * std::cos(0.7 * k);
  CancellerModel afc;
  afc.reset();
  FitPathStore store;
  store.reset();
  std::vector<AcEvent> events;
  AfcInputs in;
  in.view_valid = true;
  in.ac = base_map();
  in.ac.afc_adapt = true;
  in.ac.afc_bulk = 3;
  in.ac.afc_mu = 64;
  in.rcv_mute = false;
  std::vector<double> reference;
  std::vector<double> weights(64, 0.0);
  double double_estimate = 0;
  const int count = 20000;
  std::vector<double> misalignment_db(2, 0.0);
  std::vector<double> residual(2, 0.0);
  auto misalignment = [&](auto tap_of) {
    double err = 0, norm = 0;
    for (int k = 0; k < 64; ++k) {
      const double w = tap_of(k);
      err += (w - path[static_cast<size_t>(k)]) * (w - path[static_cast<size_t>(k)]);
      norm += path[static_cast<size_t>(k)] * path[static_cast<size_t>(k)];
    }
    return 10 * std::log10(err / norm);
  };
  for (int n = 0; n < count; ++n) {
    const double r = std::round(200000.0 * noise(random));
    double feedback = 0;
    for (int k = 0; k < 64; ++k) {
      const int j = n - in.ac.afc_bulk - k;
      if (j >= 0) feedback += path[static_cast<size_t>(k)] * reference[static_cast<size_t>(j)];
    }
    const double mic = std::round(feedback + 1000.0 * noise(random));
    int32_t e0 = 0, e1 = 0;
    afc.subtract(true, static_cast<int32_t>(mic), static_cast<int32_t>(mic), e0, e1);
    // the double-precision canceller starts adapting where the bit-true one has loaded its
    // (zero) fitted path, two samples in
    const double e = mic - double_estimate;
    double energy = 1073741824.0;
    for (int k = 0; k < 64; ++k) {
      const int j = n - in.ac.afc_bulk - k;
      const double x = j >= 0 ? reference[static_cast<size_t>(j)] : 0.0;
      energy += x * x;
    }
    if (n >= 2) {
      for (int k = 0; k < 64; ++k) {
        const int j = n - in.ac.afc_bulk - k;
        const double x = j >= 0 ? reference[static_cast<size_t>(j)] : 0.0;
        weights[static_cast<size_t>(k)] += in.ac.afc_mu / 256.0 * e * x / energy;
      }
    }
    afc.sequence(static_cast<int32_t>(r), in, store, events);
    afc.run_loads(store, events);
    reference.push_back(r);
    double_estimate = 0;
    for (int k = 0; k < 64; ++k) {
      const int j = n + 1 - in.ac.afc_bulk - k;
      if (j >= 0) double_estimate += weights[static_cast<size_t>(k)] * reference[static_cast<size_t>(j)];
    }
    if (n == 200) {
      misalignment_db[0] = misalignment([&](int k) { return afc.tap(k) / 8388608.0; });
      misalignment_db[1] = misalignment([&](int k) { return weights[static_cast<size_t>(k)]; });
    }
    if (n >= count - 2000) {
      residual[0] += static_cast<double>(e0) * e0;
      residual[1] += e * e;
    }
  }
  const double final_bit = misalignment([&](int k) { return afc.tap(k) / 8388608.0; });
  const double final_double = misalignment([&](int k) { return weights[static_cast<size_t>(k)]; });
  char text[240];
  std::snprintf(text, sizeof text,
                "canceller learning curve beside double-precision NLMS: after 200 samples %.2f and %.2f dB, "
                "after 20,000 %.2f and %.2f dB",
                misalignment_db[0], misalignment_db[1], final_bit, final_double);
  expect(std::fabs(misalignment_db[0] - misalignment_db[1]) < 1.0 && final_bit < -25.0 && std::fabs(final_bit - final_double) < 3.0,
         text);
  std::snprintf(text, sizeof text, "cancelled microphone power beside double precision: %.2f dB apart",
                10 * std::log10(residual[0] / residual[1]));
  expect(std::fabs(10 * std::log10(residual[0] / residual[1])) < 0.5, text);
  bool restart = false;
  for (auto& event : events)
    if (event.code == kAcRestart) restart = true;
  expect(restart, "the first active sequence loads the fitted paths and logs AcRestart");
}

void check_canceller_off_and_loads() {
  CancellerModel afc;
  afc.reset();
  FitPathStore store;
  store.reset();
  for (int k = 0; k < 64; ++k) store.host_write(k, static_cast<uint32_t>(1000 * (k + 1)));
  for (int k = 0; k < 64; ++k) store.host_write(64 + k, static_cast<uint32_t>(-500 * (k + 1)) & 0xFFFFFFu);
  std::vector<AcEvent> events;
  AfcInputs in;
  in.view_valid = true;
  in.ac = base_map();
  in.ac.enable = false;
  bool pass_through = true;
  for (int n = 0; n < 50; ++n) {
    int32_t e0 = 0, e1 = 0;
    afc.subtract(false, 1234 + n, -77 - n, e0, e1);
    if (e0 != 1234 + n || e1 != -77 - n) pass_through = false;
    afc.sequence(5000 * n, in, store, events);
    afc.run_loads(store, events);
  }
  expect(pass_through, "with the path off the canceller passes both microphones unchanged");
  in.ac.enable = true;
  afc.sequence(0, in, store, events);
  afc.run_loads(store, events);
  afc.sequence(0, in, store, events);
  expect(afc.tap(5) == 6000 && afc.tap(64 + 5) == -3000, "a start loads both fitted paths into the taps");
  store.plant_error(64 + 9, 2);
  in.restart = true;
  afc.sequence(0, in, store, events);
  in.restart = false;
  const unsigned failed = afc.run_loads(store, events);
  afc.sequence(0, in, store, events);
  bool path_error = false, fault = false;
  for (auto& event : events) {
    if (event.code == kAcPathError && event.arg == 73) path_error = true;
    if (event.code == kAcFaultPath && event.arg == 1) fault = true;
  }
  expect(failed == 2u && path_error && fault, "a double error in a fitted word fails the load with AcPathError and FaultAcPath");
  expect(afc.tap(64 + 5) == 0 && afc.tap(5) == 6000, "the failed path leaves zero taps and the other path loaded");
  expect(!store.path_valid(1), "the bad mark clears PATH_VALID of its microphone");
  store.host_write(64 + 9, 4242);
  expect(store.path_valid(1), "a host write clears the bad mark");
}

void check_oscillator() {
  double worst = 0;
  for (uint32_t p = 0; p < (1u << 24); p += 4099) {
    const double angle = 2 * kPiValue * p / 16777216.0;
    worst = std::max(worst, std::fabs(ac_sine(p) / 4194304.0 - std::sin(angle)));
    worst = std::max(worst, std::fabs(ac_cosine(p) / 4194304.0 - std::cos(angle)));
  }
  char text[120];
  std::snprintf(text, sizeof text, "oscillator sine and cosine within 2e-5 of the ideal (worst %.2e)", worst);
  expect(worst < 2e-5, text);
  expect(ac_sine(1u << 22) == 4194304 && ac_cosine(0) == 4194304, "a quarter turn gives exactly 2^22");
}

// Runs the receiver output on the nominal grid (rise enables at phase 19 + 20 i) for a list of
// 24 kHz samples, each valid at phase 700 of its slot. period_of gives each PDM period's length.
struct ReceiverRun {
  std::vector<int32_t> u;          // interpolated samples
  std::vector<int> bits;           // rcv_pdm_o per bit
  std::vector<int> lengths;        // length of each bit in cycles
  std::vector<AcEvent> events;
  unsigned faults = 0;
  long overloads = 0;
};

ReceiverRun run_receiver(const std::vector<int32_t>& samples, int mpo, int mute_until_slot,
                         const std::vector<int>* periods = nullptr, const std::vector<int>* mpo_by_slot = nullptr) {
  ReceiverRun run;
  ReceiverModel rcv;
  rcv.reset();
  // every slot holds 128 PDM periods, so a follower's short or long period changes the slot length
  auto period_of = [&](size_t k) { return periods && k < periods->size() ? (*periods)[k] : 20; };
  for (size_t slot = 0; slot < samples.size() + 8; ++slot) {
    std::vector<int> rises;
    int length = 0;
    for (int i = 0; i < 128; ++i) {
      length += period_of(slot * 128 + static_cast<size_t>(i));
      rises.push_back(length - 1);
    }
    size_t next = 0;
    for (int phase = 0; phase < length; ++phase) {
      ReceiverInputs in;
      in.active = true;
      in.mpo = mpo_by_slot && slot < mpo_by_slot->size() ? (*mpo_by_slot)[slot] : mpo;
      in.ovl_window = 4;
      in.rcv_mute = static_cast<int>(slot) < mute_until_slot;
      in.slot_tick = phase == 0;
      in.rise = next < rises.size() && phase == rises[next];
      if (in.rise) ++next;
      in.sample_valid = phase == 700 && slot < samples.size();
      in.sample = in.sample_valid ? samples[slot] : 0;
      unsigned strobes = 0;
      bool overload = false;
      rcv.clock(in, run.events, strobes, overload);
      run.faults |= strobes;
      if (overload) ++run.overloads;
      run.bits.push_back(rcv.pdm());
    }
    run.u.insert(run.u.end(), rcv.interpolated.begin(), rcv.interpolated.end());
  }
  return run;
}

// in-place radix-2 FFT
void fft(std::vector<std::complex<double>>& a) {
  const size_t n = a.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(a[i], a[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    const std::complex<double> step = std::polar(1.0, -2 * kPiValue / static_cast<double>(len));
    for (size_t i = 0; i < n; i += len) {
      std::complex<double> w = 1.0;
      for (size_t k = 0; k < len / 2; ++k) {
        const std::complex<double> even = a[i + k];
        const std::complex<double> odd = a[i + k + len / 2] * w;
        a[i + k] = even + odd;
        a[i + k + len / 2] = even - odd;
        w *= step;
      }
    }
  }
}

// In-band noise and distortion of the stream as a receiver that integrates over time hears it:
// the line level (+1 or -1) in every cycle through a fourth-order integrate-and-dump of 32 cycles
// (1.92 MHz, with nulls at every multiple of its rate, so little folds into the audio band), a
// Blackman-Harris window, and the power to 10 kHz outside the tone's own bins, against a
// full-scale sine
double inband_noise_dbfs(const std::vector<int>& line, size_t from, double& tone_dbfs) {
  const size_t count = 1 << 18;
  const size_t rate = 32;
  std::vector<std::complex<double>> x(count);
  // the sums wrap, which a CIC allows, so they stay exact over millions of cycles
  std::array<uint64_t, 4> integrator{};
  std::array<uint64_t, 4> comb{};
  const double gain = std::pow(static_cast<double>(rate), 4);
  size_t n = 0;
  size_t warm = 0;
  for (size_t c = from; n < count && c < line.size(); ++c) {
    integrator[0] += line[c] ? 1u : ~uint64_t{0};
    for (int j = 1; j < 4; ++j) integrator[static_cast<size_t>(j)] += integrator[static_cast<size_t>(j - 1)];
    if ((c - from + 1) % rate) continue;
    uint64_t sum = integrator[3];
    for (int j = 0; j < 4; ++j) {
      const uint64_t before = comb[static_cast<size_t>(j)];
      comb[static_cast<size_t>(j)] = sum;
      sum -= before;
    }
    const double value = static_cast<double>(static_cast<int64_t>(sum));
    if (++warm <= 8) continue;
    const double t = 2 * kPiValue * static_cast<double>(n) / static_cast<double>(count);
    const double window = 0.35875 - 0.48829 * std::cos(t) + 0.14128 * std::cos(2 * t) - 0.01168 * std::cos(3 * t);
    x[n++] = window * value / gain;
  }
  if (n < count) return 0.0;
  fft(x);
  const double bin_hz = 61440000.0 / static_cast<double>(rate) / static_cast<double>(count);
  size_t peak = 1;
  for (size_t k = 1; k * bin_hz <= 10000.0; ++k)
    if (std::abs(x[k]) > std::abs(x[peak])) peak = k;
  double tone = 0, noise = 0;
  for (size_t k = 4; k * bin_hz <= 10000.0; ++k) {
    const double power = std::norm(x[k]);
    if (k + 8 >= peak && k <= peak + 8) tone += power;
    else noise += power;
  }
  // a full-scale sine puts count x (sum of window^2) / 4 into its positive-frequency bins
  double window_power = 0;
  for (size_t k = 0; k < count; ++k) {
    const double t = 2 * kPiValue * static_cast<double>(k) / static_cast<double>(count);
    const double w = 0.35875 - 0.48829 * std::cos(t) + 0.14128 * std::cos(2 * t) - 0.01168 * std::cos(3 * t);
    window_power += w * w;
  }
  const double full_scale = 0.25 * window_power * static_cast<double>(count);
  tone_dbfs = 10 * std::log10(tone / full_scale);
  return 10 * std::log10(noise / full_scale);
}

// The noise target of the receiver stream, on the nominal grid and on a follower 200 ppm off,
// which adjusts 0.512 cycles a slot on average: a 19-cycle period at phase 120 (fast) or a
// 21-cycle one at the end of the slot (slow) in 51 % of the slots. The weighting by bit length
// is what keeps those periods out of the band, so the same runs without it show what it buys.
void check_modulator_noise() {
  // a tone on bin 136 of the analysis, so that the window leaves no leakage in the band
  const double hz = 136.0 * 1920000.0 / 262144.0;
  const int slots = 3400;
  std::vector<int32_t> samples;
  for (int n = 0; n < slots; ++n)
    samples.push_back(static_cast<int32_t>(std::lround(0.5 * kFullScale * std::sin(2 * kPiValue * hz * n / 24000.0))));
  for (int kind = 0; kind < 3; ++kind) {
    std::vector<int> periods(static_cast<size_t>(slots + 8) * 128, 20);
    double owed = 0;
    for (size_t slot = 0; kind && slot < static_cast<size_t>(slots + 8); ++slot) {
      owed += 0.512;
      if (owed < 1.0) continue;
      owed -= 1.0;
      if (kind == 1) periods[slot * 128 + 6] = 19;
      else periods[slot * 128 + 127] = 21;
    }
    const ReceiverRun run = run_receiver(samples, 46341, 0, &periods);
    double tone_dbfs = 0;
    const double noise = inband_noise_dbfs(run.bits, 2560 * 100, tone_dbfs);
    char text[200];
    std::snprintf(text, sizeof text, "receiver stream, %s: tone %.2f dBFS, in-band noise and distortion %.1f dBFS (target -90)",
                  kind == 0 ? "nominal grid" : kind == 1 ? "follower 200 ppm fast" : "follower 200 ppm slow", tone_dbfs, noise);
    expect(noise <= -90.0 && std::fabs(tone_dbfs + 6.04) < 0.1, text);
  }
}

// Level of a 1 kHz tone through the interpolator against the response the receiver description gives,
// and the composite filter in double precision against the fixed-point one
void check_interpolator() {
  const double amplitude = 0.5 * kFullScale;
  std::vector<int32_t> samples;
  for (int n = 0; n < 400; ++n)
    samples.push_back(static_cast<int32_t>(std::lround(amplitude * std::sin(2 * kPiValue * 1000.0 * n / 24000.0))));
  const ReceiverRun run = run_receiver(samples, 46341, 0);
  std::vector<double> u(run.u.begin(), run.u.end());
  // interpolated samples are at 3.072 MHz, 12 periods of the tone scored
  const double level_db = 20 * std::log10(tone_amplitude(u, 128 * 100, 1000.0, 3072000.0, 128 * 388) / amplitude);
  char text[160];
  std::snprintf(text, sizeof text, "interpolated 1 kHz tone at %.3f dB, the description gives -0.02 dB", level_db);
  expect(std::fabs(level_db + 0.02) < 0.01, text);
  expect(run.faults == 0 && run.overloads == 0, "a -6 dBFS tone raises no MPO fault and no overload");
}

// Worst-case input for the interpolator: every sample at the clamp level with the signs of the
// composite filter's largest branch, which the description bounds by 1.4173
void check_overshoot() {
  const int mpo = 46341;
  const int32_t clamp = ForwardPathModel::clamp_level(mpo);
  // impulse response of the fixed-point interpolator, one sample of 2^20 at slot 8
  std::vector<int32_t> impulse(40, 0);
  impulse[8] = 1 << 20;
  const ReceiverRun response = run_receiver(impulse, mpo, 0);
  double worst_sum = 0;
  int worst_phase = 0;
  for (int phase = 0; phase < 128; ++phase) {
    double total = 0;
    for (size_t n = static_cast<size_t>(phase); n < response.u.size(); n += 128) total += std::fabs(response.u[n]) / (1 << 20);
    if (total > worst_sum) {
      worst_sum = total;
      worst_phase = phase;
    }
  }
  char text[160];
  std::snprintf(text, sizeof text, "largest branch sum of the interpolator %.4f (the description gives 1.4173)", worst_sum);
  expect(std::fabs(worst_sum - 1.4173) < 0.002, text);
  // drive the signs of that branch, time-reversed, at the clamp level
  std::vector<int> signs;
  for (size_t n = static_cast<size_t>(worst_phase); n < response.u.size(); n += 128) signs.push_back(response.u[n] >= 0 ? 1 : -1);
  std::vector<int32_t> samples(200, 0);
  for (size_t k = 0; k < signs.size(); ++k) samples[100 - k + 8] = signs[k] * clamp;
  const ReceiverRun run = run_receiver(samples, mpo, 0);
  int64_t peak = 0;
  for (int32_t v : run.u) peak = std::max<int64_t>(peak, std::llabs(v));
  std::snprintf(text, sizeof text, "worst-case input at the clamp level peaks at %lld, below the MPO %d", static_cast<long long>(peak),
                mpo << 7);
  expect(peak <= (int64_t{mpo} << 7) && peak > clamp && run.faults == 0, text);
}

// A swap to a lower MPO while the interpolator holds loud samples is no fault, an excess after it is
void check_mpo_swap() {
  const int high = 40000;
  const int low = 20000;
  const int32_t level = ForwardPathModel::clamp_level(high);
  std::vector<int32_t> samples;
  for (int n = 0; n < 80; ++n)
    samples.push_back(n < 40 ? static_cast<int32_t>(std::lround(level * std::sin(2 * kPiValue * 1000.0 * n / 24000.0))) : 0);
  std::vector<int> mpo_by_slot(100, high);
  for (size_t s = 40; s < mpo_by_slot.size(); ++s) mpo_by_slot[s] = low;
  ReceiverRun run = run_receiver(samples, high, 0, nullptr, &mpo_by_slot);
  expect(run.faults == 0, "a swap to a lower MPO in loud sound is not an MPO fault");
  for (int n = 50; n < 60; ++n) samples[static_cast<size_t>(n)] = level;
  run = run_receiver(samples, high, 0, nullptr, &mpo_by_slot);
  bool reported = false;
  for (auto& event : run.events)
    if (event.code == kAcFaultMpo && event.arg > static_cast<uint32_t>(low << 7)) reported = true;
  expect((run.faults & (1u << kAcFaultBitMpo)) && reported, "loud samples after the held MPO expires raise FaultAcMpo");
}

// Samples beyond the modulator's stable range overload it slot after slot: the first overload is
// no fault, the next ones within the window are, and the counts run on in the arguments
void check_overload() {
  std::vector<int32_t> samples(40, 0);
  for (int n = 10; n < 40; ++n) samples[static_cast<size_t>(n)] = 8300000;
  const ReceiverRun run = run_receiver(samples, 65535, 0);
  std::vector<uint32_t> counts;
  int faults = 0;
  bool fault_arg_matches = true;
  uint32_t last_count = 0;
  for (auto& event : run.events) {
    if (event.code == kAcOverload) {
      counts.push_back(event.arg);
      last_count = event.arg;
    }
    if (event.code == kAcFaultOverload) {
      ++faults;
      // the fault comes ahead of its overload's own event, with the same count
      fault_arg_matches = fault_arg_matches && event.arg == last_count + 1;
    }
  }
  bool counting = !counts.empty();
  for (size_t k = 0; k < counts.size(); ++k) counting = counting && counts[k] == k + 1;
  char text[200];
  std::snprintf(text, sizeof text, "a full-scale input overloads the modulator: %zu overloads counted 1 up, %d of them faults", counts.size(),
                faults);
  expect(counting && counts.size() >= 2 && faults == static_cast<int>(counts.size()) - 1 && fault_arg_matches &&
             (run.faults & (1u << kAcFaultBitOverload)),
         text);
}

void check_receiver_mute() {
  std::vector<int32_t> samples(60, 3000000);
  const ReceiverRun run = run_receiver(samples, 46341, 30);
  bool zero_while_muted = true;
  for (size_t n = 0; n < 128 * 29 && n < run.u.size(); ++n)
    if (run.u[n] != 0) zero_while_muted = false;
  expect(zero_while_muted, "a muted receiver interpolates zeros");
}

// The acoustic path with its registers, run cycle by cycle on the nominal grid: microphone samples
// at phase 424, the beam (here the front canceller output) 68 cycles later
struct AcBench {
  AcModel ac;
  MapDesc map;
  bool run = true;
  uint64_t cycle = 0;
  std::vector<ReceiverSample> samples;
  std::vector<AcEvent> events;
  std::vector<int> enable_at_tick;
  std::function<int32_t(long)> mic = [](long) { return 0; };
  long slot = 0;

  AcBench() {
    map.ac = base_map();
    map.ac.mpo = 30000;
    ac.on_event = [this](const AcEvent& event) { events.push_back(event); };
  }
  void run_slots(int count) {
    for (int s = 0; s < count; ++s, ++slot) {
      for (int phase = 0; phase < 2560; ++phase, ++cycle) {
        AcCycle in;
        in.view = &map;
        in.run = run;
        in.slot_tick = phase == 0;
        in.rise = phase % 20 == 19;
        ac.clock(in);
        if (phase == 0) enable_at_tick.push_back(ac.rcv_en());
        if (phase == 424) {
          int32_t front = 0, rear = 0;
          ac.mic_samples(mic(slot), mic(slot), front, rear);
          ac.beam_sample(front, ac.cycle() - 1 + 68);
        }
        while (!ac.samples.empty()) {
          samples.push_back(ac.samples.front());
          ac.samples.pop_front();
        }
      }
    }
  }
};

void check_acoustic_control() {
  AcBench bench;
  bench.mic = [](long n) { return static_cast<int32_t>(std::lround(300000.0 * std::sin(2 * kPiValue * 997.0 * n / 24000.0))); };
  bench.ac.host_write(0x0D4, 32768);
  bench.run_slots(400);
  bool one_per_slot = bench.samples.size() == 400;
  expect(one_per_slot, "one receiver sample leaves for every beam sample");
  expect(bench.enable_at_tick.back() == 1 && (bench.ac.peek(0x0D8) & 1), "an unmuted path enables the driver and shows RCV_ENABLED");
  expect(!(bench.ac.peek(0x0D8) & 4), "RAMPING is 0 once the volume has reached AC_VOLUME");
  double peak = 0;
  for (size_t n = 300; n < bench.samples.size(); ++n) peak = std::max(peak, std::fabs(static_cast<double>(bench.samples[n].value)));
  expect(peak > 100000.0, "the receiver plays the microphone tone");

  // host mute: the next sample is zero and the driver enable falls at the next slot tick
  bench.ac.host_write(0x0D0, 1);
  const size_t before = bench.samples.size();
  bench.run_slots(3);
  expect(bench.samples[before].value == 0 && bench.samples[before + 1].value == 0, "RCV_MUTE zeroes the next receiver sample");
  expect(bench.enable_at_tick[bench.enable_at_tick.size() - 2] == 0, "RCV_MUTE lowers rcv_en_o at the next slot tick");
  expect((bench.ac.peek(0x0D8) & 2) != 0, "AC_STATUS.RCV_MUTED shows the host mute");

  // unmute ramps from zero: 256 samples to full volume
  bench.ac.host_write(0x0D0, 0);
  bench.run_slots(2);
  expect((bench.ac.peek(0x0D8) & 4) != 0, "an unmute ramps the volume (RAMPING)");
  bench.run_slots(260);
  expect(!(bench.ac.peek(0x0D8) & 4), "the unmute ramp ends within 256 samples");

  // a double error in the alignment RAM: fault bit, record, mute
  bench.map.ac.align_delay = 4;
  bench.run_slots(2);
  const long next = bench.samples.back().index + 1;
  bench.ac.plant_align_error(static_cast<int>((next - 4) & 255), 2);
  const size_t mark = bench.samples.size();
  bench.run_slots(3);
  bool record = false;
  for (auto& event : bench.events)
    if (event.code == kAcFaultRam) record = true;
  expect(record && (bench.ac.peek(0x0DC) & 4), "an alignment RAM double error logs FaultAcRam and sets AC_FAULT.ALIGN_RAM");
  expect(bench.samples[mark + 1].value == 0 && bench.samples[mark + 2].value == 0, "the fault mutes the receiver from the next sample");
  bench.ac.host_write(0x0DC, 4);
  expect(bench.ac.peek(0x0DC) == 0, "writing 1 clears AC_FAULT.ALIGN_RAM");
  bench.run_slots(300);
  expect(bench.samples.back().value != 0, "the receiver plays again after the clear");

  // tap read-back with auto-increment wraps from 127 to 0
  bench.ac.host_write(0x0E0, 0x8000007Fu);
  bench.ac.host_read(0x0E4);
  expect(bench.ac.peek(0x0E0) == 0x80000000u, "AFC_TAP_ADDR steps from 127 to 0 after a read with AUTO_INCREMENT");
  expect(bench.ac.peek(0x0D0) == 0, "AC_CTRL.AFC_RESTART reads 0");
}

void check_acoustic_off() {
  AcBench bench;
  bench.map.ac.enable = false;
  bench.ac.host_write(0x0D4, 32768);
  bench.mic = [](long n) { return static_cast<int32_t>(1000 * n); };
  bool pass = true;
  int pdm_high = 0;
  for (int s = 0; s < 20; ++s) {
    bench.run_slots(1);
    int32_t front = 0, rear = 0;
    bench.ac.mic_samples(777, -777, front, rear);
    if (front != 777 || rear != -777) pass = false;
    pdm_high += bench.ac.rcv_pdm() + bench.ac.rcv_en();
  }
  expect(pass && pdm_high == 0 && bench.events.empty(), "with ac.enable at 0 the microphones pass, both receiver ports stay 0 and nothing is logged");
}

// A recording for the double-precision chain's scorer: tone steps over 70 dB through the bit-true
// forward path, with the beam samples it took and the receiver samples it gave
void write_recording(const std::string& prefix) {
  MapDesc map;
  map.ac = base_map();
  map.ac.shift_hz = 7;
  map.ac.mpo = 40000;
  map.ac.band[0] = {8192, -12288, 128, 1, 10};
  map.ac.band[1] = {4096, -16384, 192, 4, 4};
  map.ac.band[2] = {0, -8192, 64, 2, 9};
  map.ac.band[3] = {12288, -24576, 160, 0, 8};
  const MapImage image = build_image(map);
  std::FILE* words = std::fopen((prefix + "_map.txt").c_str(), "w");
  std::FILE* beam_file = std::fopen((prefix + "_beam.txt").c_str(), "w");
  std::FILE* rcv_file = std::fopen((prefix + "_rcv.txt").c_str(), "w");
  std::FILE* steps = std::fopen((prefix + "_steps.csv").c_str(), "w");
  if (!words || !beam_file || !rcv_file || !steps) {
    expect(false, "recording files could not be written under " + prefix);
    return;
  }
  for (uint32_t word : image) std::fprintf(words, "%u\n", word);
  std::fprintf(steps, "first,last,hz\n");
  ForwardPathModel path;
  path.reset();
  std::vector<AcEvent> events;
  const std::vector<std::pair<double, double>> plan = {{997.0, -75.0}, {311.0, -50.0}, {2503.0, -30.0},
                                                       {997.0, -20.0}, {5003.0, -12.0}, {311.0, -5.0}};
  long n = 0;
  for (const auto& [hz, level] : plan) {
    const double amplitude = kFullScale * std::pow(10.0, level / 20.0);
    for (int k = 0; k < 4800; ++k, ++n) {
      const int32_t beam = static_cast<int32_t>(std::lround(amplitude * std::sin(2 * kPiValue * hz * n / 24000.0)));
      unsigned strobes = 0;
      const int32_t y = path.step(beam, map.ac, 32768, false, false, false, events, strobes);
      std::fprintf(beam_file, "%d\n", beam);
      std::fprintf(rcv_file, "%d\n", y);
    }
    std::fprintf(steps, "%ld,%ld,%.1f\n", n - 2400, n - 1, hz);
  }
  std::fclose(words);
  std::fclose(beam_file);
  std::fclose(rcv_file);
  std::fclose(steps);
}

// Checker rules 20 to 23 on a valid electric map, with the examples of the interface description
void check_map_rules() {
  MapSpec spec;
  spec.channels = 8;
  MapDesc map = make_map(spec);
  map.ac = base_map();
  map.ac.mpo = 30000;
  auto verdict = [&](const MapDesc& m) { return map_verdict(build_image(m)); };
  MapVerdict v = verdict(map);
  expect(v.reason == 0 && check_map(map).empty(), "a valid acoustic map passes the checker");
  MapDesc bad = map;
  bad.ac.band[2].gain = 27214;
  bad.ac.band[3].gain = 30000;
  v = verdict(bad);
  expect(v.reason == 22 && v.index == 2, "band 2 at 27,214 and band 3 at 30,000 give reason 22 with index 2");
  bad.ac.mpo = 0;
  v = verdict(bad);
  expect(v.reason == 21, "an MPO of 0 comes before a band gain");
  bad = map;
  bad.ac.mpo = 46342;
  expect(verdict(bad).reason == 21, "an MPO above 46,341 gives reason 21");
  bad = map;
  bad.ac.afc_bulk = 0;
  expect(verdict(bad).reason == 23, "a bulk delay of 0 gives reason 23");
  bad = map;
  bad.ac.align_delay = 241;
  expect(verdict(bad).reason == 23, "an alignment delay of 241 gives reason 23");
  bad.ac.align_delay = 240;
  expect(verdict(bad).reason == 0, "an alignment delay of 240 passes");
  bad = map;
  bad.ac.xover = {4, 4, 12};
  expect(verdict(bad).reason == 24, "equal crossover codes give reason 24");
  bad.ac.enable = false;
  bad.ac.mpo = 0;
  bad.ac.band[0].gain = 32767;
  expect(verdict(bad).reason == 0, "with ac.enable at 0 the acoustic rules do not apply");
  bad = map;
  bad.cmd_timeout = 10;
  bad.ac.mpo = 0;
  expect(verdict(bad).reason == 19, "an electric rule of higher priority comes first");
  MapDesc example;
  example.ac.enable = true;
  example.ac.afc_adapt = true;
  example.ac.xover = {4, 8, 12};
  example.ac.afc_bulk = 1;
  expect(build_image(example)[21] == 0x001C8403u, "word 21 of the description's example is 0x001C_8403");
}

// Feedback path of both microphones at 24 kHz, Q1.23, from a committed path file
bool read_path(const std::string& file, std::array<std::vector<double>, 2>& taps) {
  std::FILE* in = std::fopen(file.c_str(), "r");
  if (!in) return false;
  std::vector<double> words;
  char line[256];
  while (std::fgets(line, sizeof line, in)) {
    if (line[0] == '/' || line[0] == '\n') continue;
    const long long value = std::strtoll(line, nullptr, 16);
    words.push_back(static_cast<double>(static_cast<int32_t>(static_cast<uint32_t>(value))) / 8388608.0);
  }
  std::fclose(in);
  if (words.size() != 128) return false;
  taps[0].assign(words.begin(), words.begin() + 64);
  taps[1].assign(words.begin() + 64, words.end());
  return true;
}

// One closed loop at the sample level: the receiver sample r(n) reaches both microphones through
// the path after the loop delay, the beam is the front canceller's output, and the forward path
// runs every band at gain_db. Returns true when the output is held at the limiter for more than
// 50 ms (1,200 samples) in a row.
bool loop_howls(const std::array<std::vector<double>, 2>& path, double gain_db, bool cancel, int shift_hz,
                int seconds_x10 = 20) {
  constexpr int kLoopDelay = 22;
  MapDesc map;
  map.ac = base_map();
  map.ac.shift_hz = shift_hz;
  map.ac.afc_bulk = kLoopDelay;
  map.ac.afc_adapt = cancel;
  map.ac.afc_mu = 16;
  map.ac.lim_release = 8;
  for (auto& band : map.ac.band) band.gain = static_cast<int>(std::lround(gain_db / 6.0206 * 4096.0));
  CancellerModel afc;
  afc.reset();
  FitPathStore store;
  store.reset();
  if (cancel)
    for (int m = 0; m < 2; ++m)
      for (int k = 0; k < 64; ++k)
        store.host_write(64 * m + k, static_cast<uint32_t>(std::lround(path[static_cast<size_t>(m)][static_cast<size_t>(k)] * 8388608.0)) & 0xFFFFFFu);
  ForwardPathModel forward;
  forward.reset();
  std::vector<AcEvent> events;
  std::mt19937 random(11);
  std::normal_distribution<double> noise(0.0, 1.0);
  std::vector<double> r_history(kLoopDelay + 64 + 1, 0.0);
  AfcInputs in;
  in.view_valid = true;
  in.ac = map.ac;
  in.rcv_mute = false;
  int held = 0;
  const int count = 2400 * seconds_x10;
  for (int n = 0; n < count; ++n) {
    std::array<double, 2> mic{};
    for (int m = 0; m < 2; ++m) {
      double feedback = 0;
      for (int k = 0; k < 64; ++k)
        feedback += path[static_cast<size_t>(m)][static_cast<size_t>(k)] * r_history[static_cast<size_t>(kLoopDelay + k)];
      mic[static_cast<size_t>(m)] = std::clamp(std::round(0.0003 * kFullScale * noise(random) + feedback), -8388608.0, 8388607.0);
    }
    int32_t e0 = 0, e1 = 0;
    afc.subtract(true, static_cast<int32_t>(mic[0]), static_cast<int32_t>(mic[1]), e0, e1);
    unsigned strobes = 0;
    const int32_t r = forward.step(e0, map.ac, 32768, false, false, false, events, strobes);
    afc.sequence(r, in, store, events);
    afc.run_loads(store, events);
    std::copy_backward(r_history.begin(), r_history.end() - 1, r_history.end());
    r_history[0] = r;
    held = forward.limiting() ? held + 1 : 0;
    if (held > 1200 && n > 2400) return true;
  }
  return false;
}

// The stable-gain figures of the specified design at the sample level, on the committed paths.
// The target belongs to the canceller's unit testbench; this shows what the model of the
// specification gives, the forward gain being the band gain from the beam to the receiver sample.
void probe_stable_gain(const std::string& cases) {
  for (const char* fit : {"closed", "open", "phone"}) {
    std::array<std::vector<double>, 2> path;
    if (!read_path(cases + "/feedback_" + fit + "_24k.hex", path)) {
      expect(false, std::string("feedback path ") + fit + " not readable under " + cases);
      continue;
    }
    for (int shift : {0, 12}) {
      double off = -30.0;
      while (off < 40.0 && !loop_howls(path, off + 1.0, false, shift)) off += 1.0;
      double on = off;
      while (on < 40.0 && !loop_howls(path, on + 1.0, true, shift)) on += 1.0;
      char text[200];
      std::snprintf(text, sizeof text,
                    "%s path, shift %d Hz: stable to %+.0f dB with the canceller off, %+.0f dB on, %.0f dB added%s (target 15)",
                    fit, shift, off, on, on - off, on >= 40.0 ? " (the 40 dB gain limit)" : "");
      expect(on - off >= 15.0, text);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  check_map_rules();
  probe_stable_gain(argc > 2 ? argv[2] : "../../tests/cases");
  if (argc > 1) write_recording(argv[1]);
  check_acoustic_control();
  check_acoustic_off();
  check_modulator_noise();
  check_interpolator();
  check_overshoot();
  check_mpo_swap();
  check_receiver_mute();
  check_overload();
  check_static_curve();
  check_dynamic_curve();
  check_allpass_impulse();
  check_shift();
  check_limiter_and_clamp();
  check_volume_ramp();
  check_alignment_errors();
  check_oscillator();
  check_canceller();
  check_canceller_off_and_loads();
  std::printf("%s ac_model_check: %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
