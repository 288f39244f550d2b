// Top-level tests of the beamformer, microphone faults, RAM errors, the scrubber and the event fixes
#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "blw_audio_model.h"
#include "blw_chain.h"
#include "fault_inject.h"
#include "tests.h"
#include "tests_common.h"

#if __has_include("probe.h")
#include "probe.h"
#define BLW_HAVE_PROBE 1
#else
#define BLW_HAVE_PROBE 0
#endif

namespace blw {

namespace {

using Complex = std::complex<double>;

constexpr double kSampleHz = 24000.0;
constexpr double kSampleFullScale = 8388608.0;
constexpr double kFilterFullScale = 4194304.0;
// A filter sum over 24-bit samples reads on the envelope's scale after the MAC's shift
// of 10 and the 6 bits between the sample and the envelope's 18-bit scale
constexpr double kSumToEnvelope = 1.0 / 65536.0;

// Coefficient RAM as the host addresses it, and the taps of one channel that it stores
constexpr int kCoefRamWords = 1536;
constexpr int kStoredTaps = kCoefRamWords / 24;
constexpr int kHistoryWords = 1024;
// the scrubber also reads the 128 fitted-path words after the filter words
constexpr int kFittedPathWords = 128;

// The rear capsule is sampled half a PDM period after the front one
constexpr double kRearSampleOffset = 10.0 / kClockHz;

constexpr int kEvBfReset = 0x13;
constexpr int kEvListPoisoned = 0x22;
constexpr int kEvBtCrcError = 0x34;
constexpr int kEvRamCorrected = 0x40;
constexpr int kEvScrubCorrected = 0x41;

constexpr uint32_t kStatusActiveBank = 1u << 7;
constexpr uint32_t kStatusPlayoutBank = 1u << 8;
constexpr uint32_t kMapStatusSwapPending = 1u << 18;

constexpr int kFlagFrontStuck = 1 << 0;
constexpr int kFlagFrontSaturated = 1 << 1;
constexpr int kFlagRearStuck = 1 << 2;
constexpr int kFlagRearSaturated = 1 << 3;
constexpr int kFlagFrontOut = 1 << 6;
constexpr int kFlagRearOut = 1 << 7;

// ---------------------------------------------------------------------------------------------
// Small helpers

std::vector<LogEntry> entries_of(const std::vector<LogEntry>& log, int code) {
  std::vector<LogEntry> found;
  for (auto& entry : log)
    if (entry.code == code) found.push_back(entry);
  return found;
}

void print_log(const char* test, const std::vector<LogEntry>& log) {
  for (auto& entry : log) std::printf("%s: event 0x%02X arg 0x%06X at slot %u\n", test, entry.code, entry.arg, entry.time);
}

// Runs until the next frame with first_slot and returns its start cycle (0 on time-out)
uint64_t next_boundary(Harness& h, uint64_t timeout) {
  const size_t seen = h.frames.size();
  uint64_t found = 0;
  h.run_until(
      [&] {
        for (size_t i = seen; i < h.frames.size(); ++i)
          if (h.frames[i].first_slot()) found = h.frames[i].start_cycle;
        return found != 0;
      },
      timeout);
  return found;
}

bool start_stimulation(Harness& h, const FilterBank& bank, const MapDesc& map) {
  h.boot();
  h.load_coefficients(bank.words(), std::vector<int>(bank.stream.begin(), bank.stream.end()));
  if (!h.commit(map)) return false;
  h.start_run();
  const bool stim = h.wait_for_stim(40 * kMs);
  h.expect(stim, "stimulation starts within 40 ms of RUN");
  return stim;
}

bool wait_swap_done(Harness& h, uint64_t timeout) {
  return h.run_until([&] { return !(h.read(kRegMapStatus) & kMapStatusSwapPending); }, timeout);
}

bool flip_coef_bit(int word, int bit, std::string& reason) {
  return flip_ram_bit(kCoefRam, word, bit, reason);
}

int64_t sign_extend(int64_t value, int bits) {
  const int64_t mask = (int64_t{1} << bits) - 1;
  value &= mask;
  return (value & (int64_t{1} << (bits - 1))) ? value - (mask + 1) : value;
}

// ---------------------------------------------------------------------------------------------
// Acoustic scene: a target from the front and an interferer from an angle behind the array,
// each a tone, on two capsules one sample period apart along the axis

struct Tone {
  double amplitude = 0.0;
  double hz = 1000.0;
  double phase = 0.0;
  double at(double seconds) const { return amplitude * std::sin(2.0 * kPi * hz * seconds + phase); }
};

struct Scene {
  Tone target;
  Tone interferer;
  double spacing_seconds = 1.0 / kSampleHz;
  double interferer_degrees = 135.0;
  double front_offset = 0.0;
  double rear_offset = 0.0;

  // plane wave: the front capsule sits half a spacing ahead of the centre
  double front_delay(double degrees) const { return -0.5 * spacing_seconds * std::cos(degrees * kPi / 180.0); }
  double rear_delay(double degrees) const { return 0.5 * spacing_seconds * std::cos(degrees * kPi / 180.0); }

  double front(double t) const {
    return target.at(t - front_delay(0.0)) + interferer.at(t - front_delay(interferer_degrees)) + front_offset;
  }
  double rear(double t) const {
    return target.at(t - rear_delay(0.0)) + interferer.at(t - rear_delay(interferer_degrees)) + rear_offset;
  }

  // complex amplitude of one tone on the decimated front and rear streams
  Complex front_phasor(double hz, double degrees) const { return std::polar(1.0, -2.0 * kPi * hz * front_delay(degrees)); }
  Complex rear_phasor(double hz, double degrees) const {
    return std::polar(1.0, -2.0 * kPi * hz * (rear_delay(degrees) - kRearSampleOffset));
  }
};

void attach_scene(Harness& h, const std::shared_ptr<Scene>& scene) {
  h.pdm.front.signal = [scene](double t) { return scene->front(t); };
  h.pdm.rear.signal = [scene](double t) { return scene->rear(t); };
}

enum BeamMode { kOmniFront = 0, kOmniRear, kBeamZero, kBeamFixed, kBeamAdaptive, kBeamModes };
const char* const kBeamModeNames[kBeamModes] = {"omni front", "omni rear", "zero", "fixed", "adaptive"};

BeamMode map_mode(const MapDesc& map) {
  if (map.bf_mode == 1) return kBeamFixed;
  if (map.bf_mode == 2) return kBeamAdaptive;
  return kOmniFront;
}

// Double-precision response of the beamformer to one tone, with the taps W given in tap units
Complex beam_gain(BeamMode mode, Complex front, Complex rear, const MapDesc& map, const std::array<double, 8>& taps,
                  double hz) {
  const double omega = 2.0 * kPi * hz / kSampleHz;
  Complex fir = 0.0;
  Complex adaptive = 0.0;
  for (int k = 0; k < 8; ++k) {
    fir += map.bf_fir[k] / 32768.0 * std::polar(1.0, -omega * k);
    adaptive += taps[k] * std::polar(1.0, -omega * k);
  }
  const Complex forward = front - fir * rear;
  const Complex backward = rear - fir * front;
  switch (mode) {
    case kOmniFront:
      return front;
    case kOmniRear:
      return rear;
    case kBeamZero:
      return 0.0;
    case kBeamFixed:
      return forward;
    default:
      return forward - adaptive * backward;
  }
}

struct ToneAtBeam {
  double amplitude = 0.0;
  double hz = 0.0;
};

// Amplitudes of the target and the interferer at the beamformer output
std::array<ToneAtBeam, 2> beam_tones(const Scene& scene, BeamMode mode, const MapDesc& map, const std::array<double, 8>& taps) {
  std::array<ToneAtBeam, 2> tones;
  const Tone* sources[2] = {&scene.target, &scene.interferer};
  const double angles[2] = {0.0, scene.interferer_degrees};
  for (int i = 0; i < 2; ++i) {
    const double hz = sources[i]->hz;
    const Complex gain = beam_gain(mode, scene.front_phasor(hz, angles[i]), scene.rear_phasor(hz, angles[i]), map, taps, hz);
    tones[i].amplitude = sources[i]->amplitude * std::abs(gain);
    tones[i].hz = hz;
  }
  return tones;
}

// Envelope range of every channel for the sum of the tones, the way tone_prediction does it for one
EnvelopePrediction tones_prediction(const FilterBank& bank, const std::array<ToneAtBeam, 2>& tones, double tolerance_db) {
  EnvelopePrediction prediction;
  prediction.active = true;
  const double margin = std::pow(10.0, tolerance_db / 20.0);
  for (int c = 0; c < 24; ++c) {
    double high = 0.0;
    std::array<double, 2> low_part{};
    std::array<double, 2> high_part{};
    for (int i = 0; i < 2; ++i) {
      const double positive = std::abs(filter_response(bank, c, tones[i].hz));
      const double negative = std::abs(filter_response(bank, c, -tones[i].hz));
      high_part[i] = kFilterFullScale * tones[i].amplitude / 2.0 * (positive + negative);
      low_part[i] = kFilterFullScale * tones[i].amplitude / 2.0 * std::fabs(positive - negative);
      high += high_part[i];
    }
    const double low = std::max({0.0, low_part[0] - high_part[1], low_part[1] - high_part[0]});
    prediction.valid[c] = true;
    prediction.low[c] = low / margin >= 1.0 ? std::log2(low / margin) : 0.0;
    prediction.high[c] = high * margin >= 1.0 ? std::log2(high * margin) : 0.0;
  }
  return prediction;
}

// NLMS of the beamformer in double precision, on the ideal 24 kHz streams of a scene
struct NlmsRun {
  std::array<double, 8> taps{};
  std::vector<long> resets;
  std::vector<int> reset_reasons;
  long samples = 0;
  double power_y = 0.0;
  double power_f = 0.0;
  int run = 0;
  std::array<double, 8> front{};
  std::array<double, 8> rear{};
  std::array<double, 8> backward{};
  std::vector<double> outputs;

  void advance(const Scene& scene, const MapDesc& map, long count, bool adaptive) {
    const double margin = std::pow(2.0, map.bf_div_margin / 4096.0);
    for (long n = 0; n < count; ++n, ++samples) {
      const double t = static_cast<double>(samples) / kSampleHz;
      for (int k = 7; k > 0; --k) {
        front[k] = front[k - 1];
        rear[k] = rear[k - 1];
        backward[k] = backward[k - 1];
      }
      front[0] = scene.front(t) * kSampleFullScale;
      rear[0] = scene.rear(t + kRearSampleOffset) * kSampleFullScale;
      double forward = front[0];
      double back = rear[0];
      for (int k = 0; k < 8; ++k) {
        forward -= map.bf_fir[k] / 32768.0 * rear[k];
        back -= map.bf_fir[k] / 32768.0 * front[k];
      }
      backward[0] = back;
      double y = forward;
      double energy = 268435456.0;
      for (int k = 0; k < 8; ++k) {
        y -= taps[k] * backward[k];
        energy += backward[k] * backward[k];
      }
      outputs.push_back(adaptive ? y : forward);
      if (adaptive)
        for (int k = 0; k < 8; ++k) taps[k] += map.bf_mu / 256.0 * y * backward[k] / energy;
      power_y += y * y / 4194304.0 - power_y / 64.0;
      power_f += forward * forward / 4194304.0 - power_f / 64.0;
      // the output estimate restarts from the forward one wherever the taps clear
      if (!adaptive) {
        taps.fill(0.0);
        power_y = power_f;
        run = 0;
        continue;
      }
      int reason = 0;
      for (int k = 0; k < 8; ++k)
        if (map.bf_tap_bound != 0 && std::fabs(taps[k]) > map.bf_tap_bound / 32768.0) reason |= 1;
      run = power_y > power_f * margin ? run + 1 : 0;
      if (map.bf_div_hold != 0 && run >= map.bf_div_hold) reason |= 2;
      if (reason) {
        taps.fill(0.0);
        power_y = power_f;
        run = 0;
        resets.push_back(samples);
        reset_reasons.push_back(reason);
      }
    }
  }
};

// Tap j of a channel; a bank that stores half the taps is linear phase, tap 127 - j the conjugate of tap j
Complex bank_tap(const FilterBank& bank, int chan, int j) {
  const int stored = static_cast<int>(bank.re.size()) / 24;
  if (stored == 128) return Complex(bank.re[chan * 128 + j], bank.im[chan * 128 + j]);
  if (j < stored) return Complex(bank.re[chan * stored + j], bank.im[chan * stored + j]);
  return Complex(bank.re[chan * stored + 127 - j], -bank.im[chan * stored + 127 - j]);
}

// Envelope range of every channel for a stretch of a beamformer output stream in double precision. With
// NLMS the taps keep moving with the target in the output, so the envelope is taken over every position.
EnvelopePrediction stream_prediction(const FilterBank& bank, const std::vector<double>& stream, size_t from,
                                     double tolerance_db) {
  EnvelopePrediction prediction;
  prediction.active = true;
  const double margin = tolerance_db / kDbPerLog2;
  for (int c = 0; c < 24; ++c) {
    double low = 1e9;
    double high = -1e9;
    for (size_t p = std::max<size_t>(from, 127); p < stream.size(); ++p) {
      Complex sum = 0.0;
      for (int j = 0; j < 128; ++j)
        sum += bank_tap(bank, c, j) * stream[p - static_cast<size_t>(j)];
      const double magnitude = std::abs(sum) * kSumToEnvelope;
      const double envelope = magnitude >= 1.0 ? std::log2(magnitude) : 0.0;
      low = std::min(low, envelope);
      high = std::max(high, envelope);
    }
    prediction.valid[c] = low <= high;
    prediction.low[c] = std::max(0.0, low - margin);
    prediction.high[c] = high + margin;
  }
  return prediction;
}

// Mean level of a channel over a stretch of the stream, with the frames and the smoother of the frame half
// (env_alpha per frame on the log2 envelope), averaged over every phase of the frame grid
double stream_mean_level(const FilterBank& bank, const std::vector<double>& stream, size_t from, int chan,
                         const MapDesc& map) {
  const MapDerived derived = derive(map);
  const double alpha = map.env_alpha / 65536.0;
  double sum = 0.0;
  long count = 0;
  for (int phase = 0; phase < map.frame_slots; ++phase) {
    double smooth = -1.0;
    for (size_t p = std::max<size_t>(from, 127) + phase; p < stream.size(); p += map.frame_slots) {
      Complex acc = 0.0;
      for (int j = 0; j < 128; ++j)
        acc += bank_tap(bank, chan, j) * stream[p - static_cast<size_t>(j)];
      const double magnitude = std::abs(acc) * kSumToEnvelope;
      const double envelope = magnitude >= 1.0 ? std::log2(magnitude) : 0.0;
      smooth = smooth < 0.0 ? envelope : smooth + alpha * (envelope - smooth);
      sum += level_double(map, derived, chan, smooth);
      ++count;
    }
  }
  return count ? sum / count : 0.0;
}

// ---------------------------------------------------------------------------------------------
// The beamformer's samples from the probe, each beside the reference model's sample

// mode as the model's beamformer ran it, the microphone monitor's fallbacks first
BeamMode mode_of(const AudioSample& sample) {
  const bool front_out = sample.beam_excluded & 1;
  const bool rear_out = sample.beam_excluded & 2;
  if (front_out && rear_out) return kBeamZero;
  if (front_out) return kOmniRear;
  if (rear_out) return kOmniFront;
  if (sample.bf_mode == 1) return kBeamFixed;
  if (sample.bf_mode == 2) return kBeamAdaptive;
  return kOmniFront;
}

struct BeamSample {
  uint64_t cycle = 0;
  BeamMode mode = kOmniFront;
  int64_t out = 0;
  int64_t model = 0;
  int reset_reason = 0;
};

// Pairs every beamformer sample of the design with the audio model's, in order, and keeps the model's
// mode and guard reset next to both. The model's observers are chained and restored afterwards.
class BeamTrace {
 public:
  explicit BeamTrace(Harness& harness)
      : h_(harness), subscription_([this](const ProbeEvent& event) {
          if (event.point == kProbeBeam) on_design(sign_extend(event.a, 24));
        }) {
    h_.expect(h_.audio != nullptr, "the audio half model is present for the beamformer trace");
    if (!h_.audio) return;
    previous_sample_ = h_.audio->on_sample;
    previous_event_ = h_.audio->on_event;
    previous_reset_ = h_.audio->on_reset;
    h_.audio->on_sample = [this](const AudioSample& sample) {
      if (previous_sample_) previous_sample_(sample);
      on_model(sample);
    };
    h_.audio->on_event = [this](const AudioEvent& event) {
      if (previous_event_) previous_event_(event);
      if (event.code == kAudioBfReset) resets_.push_back({event.slot, static_cast<int>(event.arg)});
    };
    h_.audio->on_reset = [this] {
      if (previous_reset_) previous_reset_();
      design_.clear();
      model_.clear();
      resets_.clear();
    };
  }

  ~BeamTrace() {
    if (!h_.audio) return;
    h_.audio->on_sample = previous_sample_;
    h_.audio->on_event = previous_event_;
    h_.audio->on_reset = previous_reset_;
  }

  BeamTrace(const BeamTrace&) = delete;
  BeamTrace& operator=(const BeamTrace&) = delete;

  // first sample at or after the cycle in the given mode, 0 when none
  uint64_t first_in_mode(BeamMode mode, uint64_t from) const {
    for (auto& sample : trace)
      if (sample.cycle >= from && sample.mode == mode) return sample.cycle;
    return 0;
  }
  long count_mode(BeamMode mode, uint64_t from, uint64_t to) const {
    long count = 0;
    for (auto& sample : trace) count += sample.cycle >= from && sample.cycle < to && sample.mode == mode;
    return count;
  }
  long count(uint64_t from, uint64_t to) const {
    long total = 0;
    for (auto& sample : trace) total += sample.cycle >= from && sample.cycle < to;
    return total;
  }

  std::vector<BeamSample> trace;
  long mismatches = 0;

 private:
  struct Reset {
    long slot = 0;
    int reason = 0;
  };

  void on_design(int64_t value) {
    design_.push_back({h_.cycle, value});
    match();
  }

  // the guard raises its reset while the model delivers the sample, so the two share a slot
  void on_model(const AudioSample& sample) {
    BeamSample expected;
    expected.mode = mode_of(sample);
    expected.model = sample.beam;
    while (!resets_.empty() && resets_.front().slot < sample.slot) resets_.pop_front();
    if (!resets_.empty() && resets_.front().slot == sample.slot) {
      expected.reset_reason = resets_.front().reason;
      resets_.pop_front();
    }
    model_.push_back(expected);
    match();
  }

  void match() {
    while (!design_.empty() && !model_.empty()) {
      BeamSample sample = model_.front();
      sample.cycle = design_.front().first;
      sample.out = design_.front().second;
      design_.pop_front();
      model_.pop_front();
      if (sample.out != sample.model && ++mismatches <= 8)
        std::printf("BEAM MISMATCH at cycle %llu: design %lld, model %lld in %s mode\n",
                    static_cast<unsigned long long>(sample.cycle), static_cast<long long>(sample.out),
                    static_cast<long long>(sample.model), kBeamModeNames[sample.mode]);
      trace.push_back(sample);
    }
  }

  Harness& h_;
  ProbeSubscription subscription_;
  std::function<void(const AudioSample&)> previous_sample_;
  std::function<void(const AudioEvent&)> previous_event_;
  std::function<void()> previous_reset_;
  std::deque<std::pair<uint64_t, int64_t>> design_;
  std::deque<BeamSample> model_;
  std::deque<Reset> resets_;
};

bool probe_available(Harness& h, const std::string& what) {
  h.expect(BLW_HAVE_PROBE, what + " needs the testbench probe, which this build does not have");
  return BLW_HAVE_PROBE;
}

// Amplitudes of two known tones in a sampled stretch (time in seconds, value in full scale), by least squares
std::array<double, 2> fit_two_tones(const std::vector<std::pair<double, double>>& samples, double hz0, double hz1) {
  double normal[5][6] = {};
  for (auto& sample : samples) {
    const double t = sample.first;
    const double basis[5] = {std::cos(2 * kPi * hz0 * t), std::sin(2 * kPi * hz0 * t), std::cos(2 * kPi * hz1 * t),
                             std::sin(2 * kPi * hz1 * t), 1.0};
    for (int i = 0; i < 5; ++i) {
      for (int j = 0; j < 5; ++j) normal[i][j] += basis[i] * basis[j];
      normal[i][5] += basis[i] * sample.second;
    }
  }
  if (samples.size() < 10) return {0.0, 0.0};
  for (int i = 0; i < 5; ++i) {
    int pivot = i;
    for (int r = i + 1; r < 5; ++r)
      if (std::fabs(normal[r][i]) > std::fabs(normal[pivot][i])) pivot = r;
    for (int c = 0; c < 6; ++c) std::swap(normal[i][c], normal[pivot][c]);
    for (int r = 0; r < 5; ++r) {
      if (r == i || normal[i][i] == 0.0) continue;
      const double factor = normal[r][i] / normal[i][i];
      for (int c = 0; c < 6; ++c) normal[r][c] -= factor * normal[i][c];
    }
  }
  double x[5];
  for (int i = 0; i < 5; ++i) x[i] = normal[i][i] != 0.0 ? normal[i][5] / normal[i][i] : 0.0;
  return {std::hypot(x[0], x[1]), std::hypot(x[2], x[3])};
}

std::array<double, 2> fit_tones(const std::vector<BeamSample>& trace, uint64_t from, uint64_t to, double hz0, double hz1) {
  std::vector<std::pair<double, double>> samples;
  for (auto& sample : trace)
    if (sample.cycle >= from && sample.cycle < to)
      samples.push_back({static_cast<double>(sample.cycle) / kClockHz, static_cast<double>(sample.out) / kSampleFullScale});
  return fit_two_tones(samples, hz0, hz1);
}

double db(double ratio) { return 20.0 * std::log10(std::max(ratio, 1e-12)); }

// Envelope in dB that a level stands for, on a map with a linear loudness table
double level_to_db(const MapDesc& map, int electrode, double level) {
  const ElecDesc& el = map.elec[electrode];
  const double base = static_cast<double>(map.win_base) / (1 << kLogFrac);
  const double width = static_cast<double>(map.win_width) / (1 << kLogFrac);
  return (base + width * (level - el.t_level) / (el.c_level - el.t_level)) * kDbPerLog2;
}

// Map of the beamformer tests: 12 CIS channels on a filterbank from 500 Hz up, quick smoother,
// microphone monitor checks off unless a test sets them, guard off
constexpr int kTargetChan = 10;
constexpr int kInterfererChan = 3;

MapDesc beam_map(int mode) {
  MapSpec spec = cis_spec(12, 12);
  spec.win_base_dbfs = -70.0;
  spec.win_width_db = 70.0;
  spec.env_alpha = 49152;
  MapDesc map = make_map(spec);
  map.bf_mode = mode;
  map.bf_fir = {0, 32767, 0, 0, 0, 0, 0, 0};
  map.bf_mu = 32;
  map.bf_tap_bound = 0;
  map.bf_div_margin = 0xFFFF;
  map.bf_div_hold = 0;
  map.mic_stuck_clocks = 0;
  map.mic_sat_level = 0;
  map.mic_sat_count = 0;
  map.mic_mismatch = 0;
  map.mic_mismatch_hold = 0;
  map.mic_recovery_hold = 16;
  return map;
}

FilterBank beam_bank() { return design_filterbank(500.0, 11000.0, 2.0); }

std::shared_ptr<Scene> beam_scene(const FilterBank& bank) {
  auto scene = std::make_shared<Scene>();
  scene->target.amplitude = 0.1;
  scene->target.hz = bank.center_hz[kTargetChan];
  scene->interferer.amplitude = 0.1;
  scene->interferer.hz = bank.center_hz[kInterfererChan];
  scene->interferer.phase = 0.7;
  scene->interferer_degrees = 135.0;
  return scene;
}

// Bench of the beamformer tests: the beam filterbank, its two-tone scene on the capsules and the
// trace of beamformer samples
struct BeamBench {
  explicit BeamBench(Harness& harness) : h(harness), bank(beam_bank()), scene(beam_scene(bank)), beams(harness) {
    attach_scene(h, scene);
  }
  bool start(const MapDesc& map) { return start_stimulation(h, bank, map); }

  Harness& h;
  const FilterBank bank;
  std::shared_ptr<Scene> scene;
  BeamTrace beams;
};

// Scores every level of a stretch against the beam model and returns the measured target-to-interferer
// ratio in dB from the mean levels of the two electrodes
struct ModeScore {
  double target_db = 0.0;
  double interferer_db = 0.0;
  bool interferer_at_floor = false;
  long levels = 0;
  long outside = 0;
  uint64_t from = 0;
  uint64_t to = 0;
};

ModeScore score_stretch(Harness& h, const MapDesc& map, EnvelopePrediction prediction, long slots, const std::string& what) {
  ModeScore score;
  prediction.from_cycle = h.cycle;
  prediction.until_cycle = h.cycle + static_cast<uint64_t>(slots) * kSlotCycles;
  h.scoreboard.set_prediction(prediction);
  const long scored = h.scoreboard.levels_scored;
  const long outside = h.scoreboard.level_outside;
  score.from = h.cycle;
  h.run_slots(slots + 2L * map.frame_slots);
  score.to = prediction.until_cycle;
  h.scoreboard.set_prediction(EnvelopePrediction());
  score.levels = h.scoreboard.levels_scored - scored;
  score.outside = h.scoreboard.level_outside - outside;
  const int target_electrode = map.chan[kTargetChan].electrode;
  const int interferer_electrode = map.chan[kInterfererChan].electrode;
  const double target_level = mean_level(h, target_electrode, score.from, score.to);
  const double interferer_level = mean_level(h, interferer_electrode, score.from, score.to);
  score.target_db = level_to_db(map, target_electrode, target_level);
  score.interferer_db = level_to_db(map, interferer_electrode, interferer_level);
  score.interferer_at_floor = interferer_level <= map.elec[interferer_electrode].t_level + 0.5;
  std::printf("%s: %ld levels scored, %ld outside one step, target electrode %d level %.1f, interferer electrode %d "
              "level %.1f\n",
              what.c_str(), score.levels, score.outside, target_electrode, target_level, interferer_electrode,
              interferer_level);
  h.expect(score.levels >= 10L * slots / map.frame_slots, what + ": levels scored against the beam model");
  h.expect(score.outside == 0, what + ": every level within one step of the beam model");
  return score;
}

ModeScore score_stretch(Harness& h, const FilterBank& bank, const MapDesc& map, const std::array<ToneAtBeam, 2>& tones,
                        long slots, const std::string& what) {
  return score_stretch(h, map, tones_prediction(bank, tones, 0.25), slots, what);
}

// Every level of a stretch against the double-precision chain run on the bit-true beamformer output: for
// each frame the filter of its channel at the pass's newest sample, the smoother over the frames before it,
// and the loudness function. Returns the mean predicted level of the two electrodes of the scene.
struct FrameScore {
  long levels = 0;
  long outside = 0;
  double worst = 0.0;
  std::array<double, 2> predicted_mean{};
};

FrameScore score_frames(const Harness& h, const FilterBank& bank, const MapDesc& map, const std::vector<BeamSample>& trace,
                        uint64_t from, uint64_t to) {
  FrameScore score;
  const MapDerived derived = derive(map);
  const double alpha = map.env_alpha / 65536.0;
  const double margin = 0.25 / kDbPerLog2;
  const int electrodes[2] = {map.chan[kTargetChan].electrode, map.chan[kInterfererChan].electrode};
  std::array<double, 2> sum{};
  std::array<long, 2> count{};
  for (auto& frame : h.frames) {
    if (frame.start_cycle < from || frame.start_cycle >= to || frame.kind() != kFrameStim) continue;
    const int electrode = frame.electrode();
    const int chan = electrode < 24 ? derived.elec_chan[electrode] : -1;
    if (chan < 0) continue;
    const uint64_t tick = list_tick_before(h, frame.start_cycle);
    long newest = -1;
    for (size_t i = 0; i < trace.size() && trace[i].cycle < tick; ++i) newest = static_cast<long>(i);
    const int history = 6;
    if (newest < 127 + history * map.frame_slots) continue;
    double smooth = 0.0;
    for (int back = history; back >= 0; --back) {
      const long p = newest - static_cast<long>(back) * map.frame_slots;
      Complex acc = 0.0;
      for (int j = 0; j < 128; ++j) acc += bank_tap(bank, chan, j) * static_cast<double>(trace[p - j].model);
      const double magnitude = std::abs(acc) * kSumToEnvelope;
      const double envelope = magnitude >= 1.0 ? std::log2(magnitude) : 0.0;
      smooth = back == history ? envelope : smooth + alpha * (envelope - smooth);
    }
    const double low = level_double(map, derived, chan, smooth - margin);
    const double high = level_double(map, derived, chan, smooth + margin);
    const double error = frame.level() < low ? low - frame.level() : frame.level() > high ? frame.level() - high : 0.0;
    ++score.levels;
    score.worst = std::max(score.worst, error);
    if (error > 1.0) {
      ++score.outside;
      if (score.outside <= 8)
        std::printf("LEVEL: cycle %llu electrode %d level %d, chain on the beamformer output %.2f .. %.2f\n",
                    static_cast<unsigned long long>(frame.start_cycle), electrode, frame.level(), low, high);
    }
    for (int i = 0; i < 2; ++i)
      if (electrode == electrodes[i]) {
        sum[i] += level_double(map, derived, chan, smooth);
        ++count[i];
      }
  }
  for (int i = 0; i < 2; ++i) score.predicted_mean[i] = count[i] ? sum[i] / count[i] : -1.0;
  return score;
}

// Adaptive mode: with the probe, every level is scored against the chain run on the beamformer output that the
// bit-true model predicts (the NLMS path depends on the exact samples, so the double-precision NLMS only gives a
// range); without it, against the double-precision NLMS run from the start of adaptation
ModeScore score_adaptive(Harness& h, const FilterBank& bank, const Scene& scene, const MapDesc& map, uint64_t adapt_from,
                         long slots, const std::string& what, NlmsRun& nlms, const BeamTrace& beams) {
  if (BLW_HAVE_PROBE) {
    ModeScore score;
    score.from = h.cycle;
    score.to = h.cycle + static_cast<uint64_t>(slots) * kSlotCycles;
    h.run_slots(slots + 2L * map.frame_slots);
    const FrameScore frames = score_frames(h, bank, map, beams.trace, score.from, score.to);
    score.levels = frames.levels;
    score.outside = frames.outside;
    const int target_electrode = map.chan[kTargetChan].electrode;
    const int interferer_electrode = map.chan[kInterfererChan].electrode;
    const double target_level = mean_level(h, target_electrode, score.from, score.to);
    const double interferer_level = mean_level(h, interferer_electrode, score.from, score.to);
    score.target_db = level_to_db(map, target_electrode, target_level);
    score.interferer_db = level_to_db(map, interferer_electrode, interferer_level);
    score.interferer_at_floor = interferer_level <= map.elec[interferer_electrode].t_level + 0.5;
    std::printf("%s: %ld levels scored on the beamformer output, %ld outside one step (worst %.2f), target electrode %d "
                "level %.1f (chain %.1f), interferer electrode %d level %.1f (chain %.1f)\n",
                what.c_str(), frames.levels, frames.outside, frames.worst, target_electrode, target_level,
                frames.predicted_mean[0], interferer_electrode, interferer_level, frames.predicted_mean[1]);
    h.expect(frames.levels >= 10L * slots / map.frame_slots, what + ": levels scored against the chain");
    h.expect(frames.outside == 0, what + ": every level within one step of the chain on the beamformer output");
    h.expect(std::fabs(target_level - frames.predicted_mean[0]) <= 1.0 &&
                 std::fabs(interferer_level - frames.predicted_mean[1]) <= 1.0,
             what + ": mean levels within one step of the chain");
    nlms.advance(scene, map, static_cast<long>((score.from - adapt_from) / kSlotCycles) + slots, true);
    return score;
  }
  const long before = static_cast<long>((h.cycle - adapt_from) / kSlotCycles);
  nlms.advance(scene, map, before, true);
  const size_t from = nlms.outputs.size();
  nlms.advance(scene, map, slots, true);
  return score_stretch(h, map, stream_prediction(bank, nlms.outputs, from, 0.25), slots, what);
}

}  // namespace

// ---------------------------------------------------------------------------------------------
// Omni, fixed and adaptive modes with a target from the front and an interferer at 135 degrees

int test_bf_modes(Harness& h) {
  BeamBench bench(h);
  std::array<MapDesc, 3> maps = {beam_map(0), beam_map(1), beam_map(2)};
  if (!bench.start(maps[0])) return 1;

  std::array<ModeScore, 3> scores;
  std::array<double, 3> model_ratio{};
  std::array<std::array<double, 2>, 3> fitted{};
  NlmsRun nlms;
  for (int mode = 0; mode < 3; ++mode) {
    const std::string name = std::string("bf_modes ") + kBeamModeNames[map_mode(maps[mode])];
    if (mode > 0) {
      h.expect(h.commit(maps[mode]), name + " map accepted");
      h.expect(wait_swap_done(h, 40L * kSlotCycles), "swap completes");
    }
    // the filterbank holds 128 samples, so a mode is scored once they all come from it
    const uint64_t switched = h.cycle;
    h.run_slots(140);
    if (mode == 2) {
      scores[mode] = score_adaptive(h, bench.bank, *bench.scene, maps[mode], switched, 72, name, nlms, bench.beams);
      std::vector<std::pair<double, double>> stream;
      for (size_t n = nlms.outputs.size() - 72; n < nlms.outputs.size(); ++n)
        stream.push_back({static_cast<double>(n) / kSampleHz, nlms.outputs[n] / kSampleFullScale});
      const std::array<double, 2> model = fit_two_tones(stream, bench.scene->target.hz, bench.scene->interferer.hz);
      model_ratio[mode] = db(model[0] / model[1]);
      // without the probe the envelope wanders with the taps, so the means are compared with the chain's own
      if (!BLW_HAVE_PROBE) {
        const size_t from = nlms.outputs.size() - 72;
        for (int chan : {kTargetChan, kInterfererChan}) {
          const int electrode = maps[mode].chan[chan].electrode;
          const double predicted = stream_mean_level(bench.bank, nlms.outputs, from, chan, maps[mode]);
          const double measured = mean_level(h, electrode, scores[mode].from, scores[mode].to);
          std::printf("bf_modes adaptive: electrode %d mean level %.1f, chain model %.1f\n", electrode, measured, predicted);
          h.expect(std::fabs(measured - predicted) <= 2.0, name + ": mean level within two steps of the chain model");
        }
      }
    } else {
      const auto tones = beam_tones(*bench.scene, map_mode(maps[mode]), maps[mode], {});
      scores[mode] = score_stretch(h, bench.bank, maps[mode], tones, 72, name);
      model_ratio[mode] = db(tones[0].amplitude / tones[1].amplitude);
    }
    if (BLW_HAVE_PROBE)
      fitted[mode] = fit_tones(bench.beams.trace, scores[mode].from, scores[mode].to, bench.scene->target.hz, bench.scene->interferer.hz);
  }

  // rejection of the interferer relative to the target, against omni
  const double omni_ports = scores[0].target_db - scores[0].interferer_db;
  const double step_db = 70.0 / 120.0;
  for (int mode = 1; mode < 3; ++mode) {
    const double model = model_ratio[mode] - model_ratio[0];
    const double ports = scores[mode].target_db - scores[mode].interferer_db - omni_ports;
    const std::string name = kBeamModeNames[map_mode(maps[mode])];
    std::printf("bf_modes: %s rejection %s%.1f dB at the ports (levels), model %.1f dB\n", name.c_str(),
                scores[mode].interferer_at_floor ? ">= " : "", ports, model);
    // the adaptive figure is a mean over a wandering envelope and is judged by its mean levels above
    const double tolerance = 2.0 * step_db + 0.5;
    if (mode == 1 && !scores[mode].interferer_at_floor)
      h.expect(std::fabs(ports - model) <= tolerance, name + ": rejection at the ports agrees with the model");
    else if (mode == 1)
      h.expect(model >= ports - tolerance, name + ": interferer below the window only where the model puts it there");
    if (BLW_HAVE_PROBE) {
      const double measured = db(fitted[mode][0] / fitted[mode][1]) - db(fitted[0][0] / fitted[0][1]);
      std::printf("bf_modes: %s rejection %.1f dB at the beamformer output, model %.1f dB\n", name.c_str(), measured, model);
      h.expect(std::fabs(measured - model) <= (mode == 2 ? 3.0 : 1.0), name + ": rejection at the beamformer output agrees with the model");
    }
  }
  h.expect(scores[1].interferer_db < scores[0].interferer_db - 10.0, "fixed mode lowers the interferer's channel by 10 dB");
  h.expect(scores[2].interferer_db <= scores[1].interferer_db, "adaptive mode lowers the interferer's channel below fixed");

  if (probe_available(h, "the bit-true beamformer check")) {
    std::printf("bf_modes: %zu beamformer samples checked bit for bit, %ld mismatches\n", bench.beams.trace.size(),
                bench.beams.mismatches);
    h.expect(bench.beams.trace.size() > 600, "beamformer samples seen by the probe");
    h.expect(bench.beams.mismatches == 0, "every beamformer sample equals the bit-true model");
    for (int mode = 0; mode < 3; ++mode)
      h.expect(bench.beams.count_mode(map_mode(maps[mode]), scores[mode].from, scores[mode].to) ==
                   bench.beams.count(scores[mode].from, scores[mode].to),
               std::string("every sample of the stretch in ") + kBeamModeNames[map_mode(maps[mode])] + " mode");
  }
  return 0;
}

// ---------------------------------------------------------------------------------------------
// A microphone sticks in the middle of NLMS adaptation: stuck high on the front, later stuck low on the rear

namespace {

struct StuckPhase {
  uint64_t stuck_at = 0;
  uint32_t stuck_slot = 0;
  uint64_t released_at = 0;
  uint32_t released_slot = 0;
};

}  // namespace

int test_mic_stuck_adaptive(Harness& h) {
  BeamBench bench(h);
  MapDesc map = beam_map(2);
  map.mic_stuck_clocks = 1024;
  map.mic_recovery_hold = 16;
  if (!bench.start(map)) return 1;

  std::vector<LogEntry> log;
  collect_log(h, log);
  log.clear();
  NlmsRun nlms;
  const uint64_t adapt_from = h.cycle;
  h.run_slots(140);
  score_adaptive(h, bench.bank, *bench.scene, map, adapt_from, 48, "mic_stuck adaptive before the fault", nlms, bench.beams);

  const double stuck_ms = map.mic_stuck_clocks * 20.0 / kMs;
  const long hold_slots = map.mic_recovery_hold;
  struct Case {
    const char* name;
    PdmMic* mic;
    int level;
    int stuck_flag;
    int out_flag;
    BeamMode fallback;
  };
  const Case cases[2] = {{"front stuck high", &h.pdm.front, 1, kFlagFrontStuck, kFlagFrontOut, kOmniRear},
                         {"rear stuck low", &h.pdm.rear, 0, kFlagRearStuck, kFlagRearOut, kOmniFront}};
  for (const Case& item : cases) {
    // the taps are still adapting to the scene when the capsule sticks
    collect_log(h, log);
    log.clear();
    StuckPhase phase;
    phase.stuck_slot = h.read(kRegTimestamp);
    phase.stuck_at = h.cycle;
    item.mic->stuck_level = item.level;
    item.mic->stuck = true;
    h.run_slots(static_cast<long>(std::ceil(map.mic_stuck_clocks * 20.0 / kSlotCycles)) + 6);
    collect_log(h, log);
    const std::vector<LogEntry> flags = entries_of(log, kEvMicFlags);
    const LogEntry* detected = nullptr;
    for (auto& entry : flags)
      if ((entry.arg & item.stuck_flag) && (entry.arg & item.out_flag)) {
        detected = &entry;
        break;
      }
    h.expect(detected != nullptr, std::string(item.name) + ": MicFlags names the stuck microphone excluded");
    if (detected) {
      const long slots = static_cast<long>(detected->time) - static_cast<long>(phase.stuck_slot);
      const double spec_slots = map.mic_stuck_clocks * 20.0 / kSlotCycles;
      std::printf("mic_stuck_adaptive: %s flagged after %ld slots (%.2f ms), MicFlags 0x%02X, limit %.2f ms plus one "
                  "evaluation\n",
                  item.name, slots, slots * kSlotCycles / static_cast<double>(kMs), detected->arg, stuck_ms);
      h.expect(slots >= static_cast<long>(spec_slots) - 1 && slots <= static_cast<long>(std::ceil(spec_slots)) + 2,
               std::string(item.name) + ": flagged within mic_stuck_clocks periods and one evaluation");
      const int other = item.stuck_flag == kFlagFrontStuck ? (kFlagRearStuck | kFlagRearOut) : (kFlagFrontStuck | kFlagFrontOut);
      h.expect(!(detected->arg & other), std::string(item.name) + ": the good microphone is not flagged");
    }
    h.expect(entries_of(log, kEvMicsBothOut).empty(), std::string(item.name) + ": MicsBothOut not logged");

    // omni on the good microphone, scored against the model, while the stuck one stays stuck
    h.run_slots(150);
    score_stretch(h, bench.bank, map, beam_tones(*bench.scene, item.fallback, map, {}), 48, std::string("mic_stuck ") + item.name + " fallback");

    // recovery: the flags clear after mic_recovery_hold evaluations and adaptation restarts from zero taps
    collect_log(h, log);
    log.clear();
    phase.released_slot = h.read(kRegTimestamp);
    phase.released_at = h.cycle;
    item.mic->stuck = false;
    h.run_slots(hold_slots + 6);
    collect_log(h, log);
    const std::vector<LogEntry> recoveries = entries_of(log, kEvMicFlags);
    const LogEntry* cleared = nullptr;
    for (auto& entry : recoveries)
      if (!(entry.arg & (item.stuck_flag | item.out_flag))) {
        cleared = &entry;
        break;
      }
    h.expect(cleared != nullptr, std::string(item.name) + ": MicFlags logs the recovery");
    if (cleared) {
      const long slots = static_cast<long>(cleared->time) - static_cast<long>(phase.released_slot);
      std::printf("mic_stuck_adaptive: %s recovered after %ld slots, mic_recovery_hold %ld\n", item.name, slots, hold_slots);
      h.expect(slots >= hold_slots - 1 && slots <= hold_slots + 3, std::string(item.name) + ": recovery after mic_recovery_hold evaluations");
    }
    NlmsRun again;
    const uint64_t back_from = h.cycle;
    h.run_slots(200);
    score_adaptive(h, bench.bank, *bench.scene, map, back_from, 48, std::string("mic_stuck ") + item.name + " adaptive again", again,
                   bench.beams);

    if (BLW_HAVE_PROBE) {
      const uint64_t fallback = bench.beams.first_in_mode(item.fallback, phase.stuck_at);
      const uint64_t back = bench.beams.first_in_mode(kBeamAdaptive, phase.released_at);
      h.expect(fallback != 0 && fallback < phase.released_at, std::string(item.name) + ": beamformer falls back to omni on the good microphone");
      h.expect(back != 0, std::string(item.name) + ": beamformer returns to adaptive mode");
      if (fallback && back) {
        std::printf("mic_stuck_adaptive: %s, beamformer on the good microphone %.3f ms after the stuck started, adaptive "
                    "again %.3f ms after the release\n",
                    item.name, (fallback - phase.stuck_at) / static_cast<double>(kMs),
                    (back - phase.released_at) / static_cast<double>(kMs));
        // the flag is set at a slot tick and the beamformer takes it with the next sample
        h.expect(fallback - phase.stuck_at <= static_cast<uint64_t>(map.mic_stuck_clocks) * 20 + 3 * kSlotCycles,
                 std::string(item.name) + ": fallback at the sample after the flag");
        h.expect(bench.beams.count_mode(item.fallback, fallback, phase.released_at) ==
                     bench.beams.count(fallback, phase.released_at),
                 std::string(item.name) + ": every sample on the good microphone until the release");
        h.expect(bench.beams.count_mode(kBeamAdaptive, back, h.cycle) == bench.beams.count(back, h.cycle),
                 std::string(item.name) + ": every sample adaptive after the recovery");
      }
    }
  }
  if (probe_available(h, "the bit-true beamformer check")) {
    std::printf("mic_stuck_adaptive: %zu beamformer samples checked bit for bit, %ld mismatches\n",
                bench.beams.trace.size(), bench.beams.mismatches);
    h.expect(bench.beams.mismatches == 0, "every beamformer sample equals the bit-true model (taps cleared on the fallback)");
  }
  return 0;
}

// ---------------------------------------------------------------------------------------------
// A saturated rear microphone, then both microphones excluded

int test_mic_saturated(Harness& h) {
  BeamBench bench(h);
  MapDesc map = beam_map(1);
  map.mic_stuck_clocks = 1024;
  map.mic_sat_level = 20000;
  map.mic_sat_count = 8;
  map.mic_recovery_hold = 16;
  if (!bench.start(map)) return 1;
  h.run_slots(100);
  score_stretch(h, bench.bank, map, beam_tones(*bench.scene, kBeamFixed, map, {}), 48, "mic_saturated fixed");

  // an overload holds the rear capsule near full scale: every sample at least 2 * mic_sat_level
  std::vector<LogEntry> log;
  collect_log(h, log);
  log.clear();
  const uint32_t onset_slot = h.read(kRegTimestamp);
  const uint64_t onset = h.cycle;
  bench.scene->rear_offset = 0.55;
  h.run_slots(40);
  collect_log(h, log);
  const std::vector<LogEntry> rear_flags = entries_of(log, kEvMicFlags);
  const LogEntry* saturated = nullptr;
  for (auto& entry : rear_flags)
    if ((entry.arg & kFlagRearSaturated) && (entry.arg & kFlagRearOut)) {
      saturated = &entry;
      break;
    }
  h.expect(saturated != nullptr, "MicFlags names the rear microphone saturated and excluded");
  if (saturated) {
    std::printf("mic_saturated: rear flagged %ld slots after the overload began (decimator delay and mic_sat_count = %d), "
                "MicFlags 0x%02X\n",
                static_cast<long>(saturated->time) - static_cast<long>(onset_slot), map.mic_sat_count, saturated->arg);
    h.expect(!(saturated->arg & (kFlagFrontStuck | kFlagFrontSaturated | kFlagFrontOut)), "front microphone not flagged");
    h.expect(static_cast<long>(saturated->time - onset_slot) >= map.mic_sat_count,
             "saturation flagged no earlier than mic_sat_count samples");
  }
  h.expect(entries_of(log, kEvMicsBothOut).empty(), "MicsBothOut not logged while the front is good");
  if (BLW_HAVE_PROBE)
    h.expect(bench.beams.first_in_mode(kOmniFront, onset) != 0, "the beamformer falls back to the front microphone");
  h.run_slots(140);
  score_stretch(h, bench.bank, map, beam_tones(*bench.scene, kOmniFront, map, {}), 48, "mic_saturated omni front");

  // the front sticks as well: both excluded, the beamformer sends zero and every level falls to T
  log.clear();
  const uint64_t both_from = h.cycle;
  h.pdm.front.stuck_level = 0;
  h.pdm.front.stuck = true;
  h.run_slots(static_cast<long>(std::ceil(map.mic_stuck_clocks * 20.0 / kSlotCycles)) + 4);
  collect_log(h, log);
  bool both_flags = false;
  for (auto& entry : entries_of(log, kEvMicFlags)) both_flags |= (entry.arg & kFlagFrontOut) && (entry.arg & kFlagRearOut);
  h.expect(both_flags, "MicFlags shows both microphones excluded");
  const auto both_out = entries_of(log, kEvMicsBothOut);
  h.expect(both_out.size() == 1, "MicsBothOut logged once when both are excluded (logged " + std::to_string(both_out.size()) + ")");
  h.run_slots(140);
  const uint64_t zero_from = h.cycle;
  std::array<ToneAtBeam, 2> silence{};
  score_stretch(h, bench.bank, map, silence, 48, "mic_saturated both out");
  long above_t = 0;
  long zero_levels = 0;
  for (auto& frame : h.frames) {
    if (frame.start_cycle < zero_from || frame.kind() != kFrameStim) continue;
    ++zero_levels;
    above_t += frame.level() != map.elec[frame.electrode()].t_level;
  }
  std::printf("mic_saturated: both out, %ld levels, %ld not at T\n", zero_levels, above_t);
  h.expect(zero_levels > 30 && above_t == 0, "zero input: every level at T");
  if (BLW_HAVE_PROBE) {
    const uint64_t first_zero = bench.beams.first_in_mode(kBeamZero, both_from);
    h.expect(first_zero != 0, "the beamformer sends zero with both microphones excluded");
    h.expect(bench.beams.count_mode(kBeamZero, zero_from, h.cycle) == bench.beams.count(zero_from, h.cycle),
             "every sample zero while both are excluded");
  }

  // both recover and the fixed beam comes back
  log.clear();
  h.pdm.front.stuck = false;
  bench.scene->rear_offset = 0.0;
  h.run_slots(map.mic_recovery_hold + 200);
  collect_log(h, log);
  bool recovered = false;
  for (auto& entry : entries_of(log, kEvMicFlags)) recovered |= (entry.arg & 0xFF) == 0;
  h.expect(recovered, "MicFlags logs both microphones good again");
  score_stretch(h, bench.bank, map, beam_tones(*bench.scene, kBeamFixed, map, {}), 48, "mic_saturated fixed again");
  if (probe_available(h, "the bit-true beamformer check")) {
    std::printf("mic_saturated: %zu beamformer samples checked bit for bit, %ld mismatches\n", bench.beams.trace.size(),
                bench.beams.mismatches);
    h.expect(bench.beams.mismatches == 0, "every beamformer sample equals the bit-true model");
  }
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Divergence guard: taps trained on an interferer near the front, which the backward cardioid barely
// hears, then the interferer jumps behind the array. The output then far exceeds the forward cardioid.

int test_bf_divergence(Harness& h) {
  BeamBench bench(h);
  bench.scene->target.amplitude = 0.02;
  bench.scene->interferer_degrees = 45.0;
  MapDesc map = beam_map(2);
  map.bf_mu = 8;
  map.bf_div_margin = 4096;
  map.bf_div_hold = 24;
  if (!bench.start(map)) return 1;

  // the double-precision model, run from the first sample of adaptation, must see exactly the jump fire
  std::vector<LogEntry> log;
  h.run_slots(200);
  collect_log(h, log);
  const auto early = entries_of(log, kEvBfReset);
  h.expect(early.empty(), "no BfReset while the taps converge on the first interferer (logged " + std::to_string(early.size()) + ")");
  log.clear();

  NlmsRun model;
  model.advance(*bench.scene, map, 400, true);
  const size_t resets_before = model.resets.size();
  Scene moved = *bench.scene;
  moved.interferer_degrees = 180.0;
  model.advance(moved, map, 400, true);
  std::printf("bf_divergence: double-precision model resets %zu times before the jump and %zu after, first %ld samples "
              "after it\n",
              resets_before, model.resets.size() - resets_before,
              model.resets.size() > resets_before ? model.resets[resets_before] - 400 : -1L);
  h.expect(resets_before == 0 && model.resets.size() - resets_before == 1,
           "the model predicts exactly one power divergence after the jump");

  const uint32_t jump_slot = h.read(kRegTimestamp);
  const uint64_t jump = h.cycle;
  bench.scene->interferer_degrees = 180.0;
  h.run_slots(200);
  collect_log(h, log);
  const auto resets = entries_of(log, kEvBfReset);
  h.expect(resets.size() == 1, "exactly one BfReset logged after the forced divergence (logged " +
                                   std::to_string(resets.size()) + ")");
  bool power_only = true;
  for (auto& entry : resets) power_only = power_only && entry.arg == 2;
  if (!resets.empty()) {
    std::printf("bf_divergence: first BfReset arg 0x%X %ld slots after the jump, %zu in 200 slots\n", resets[0].arg,
                static_cast<long>(resets[0].time) - static_cast<long>(jump_slot), resets.size());
    h.expect(power_only, "every reset names the power divergence (bit 1) alone");
  }

  if (probe_available(h, "the bit-true beamformer check")) {
    // each logged reset at the slot of a reset of the bit-true model
    std::vector<long> model_slots;
    for (auto& sample : bench.beams.trace)
      if (sample.reset_reason && sample.cycle > jump)
        model_slots.push_back(static_cast<long>(jump_slot) + static_cast<long>((sample.cycle - jump) / kSlotCycles));
    long matched = 0;
    for (auto& entry : resets)
      for (long slot : model_slots) matched += std::labs(static_cast<long>(entry.time) - slot) <= 1 ? 1 : 0;
    std::printf("bf_divergence: %zu beamformer samples checked bit for bit, %ld mismatches, %zu resets in the bit-true "
                "model, first %ld slots after the jump, %ld logged resets at a model reset\n",
                bench.beams.trace.size(), bench.beams.mismatches, model_slots.size(),
                model_slots.empty() ? -1L : model_slots[0] - static_cast<long>(jump_slot), matched);
    h.expect(bench.beams.mismatches == 0, "every beamformer sample equals the bit-true model, the guard's resets included");
    h.expect(model_slots.size() == 1 && resets.size() == 1 && matched == 1,
             "exactly one reset in the bit-true model, logged as BfReset in its slot");
  }
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Loudness comparator mismatch forced through the testbench hook

int test_loudness_mismatch(Harness& h) {
  if (!probe_available(h, "the loudness mismatch")) return 1;
#if BLW_HAVE_PROBE
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  h.pdm.source.set_tone(0.1, bank.center_hz[4]);
  const MapDesc map = make_map(cis_spec(8, 8));
  if (!start_stimulation(h, bank, map)) return 1;
  h.run_slots(60);
  std::vector<LogEntry> log;
  collect_log(h, log);
  log.clear();

  uint64_t corrupted = 0;
  int corrupted_chan = -1;
  ProbeSubscription watch([&](const ProbeEvent& event) {
    if (event.point == kProbeLoudness && !corrupted && (probe_hooks() & kHookLoudnessCorrupt)) {
      corrupted = h.cycle;
      corrupted_chan = event.chan;
      set_probe_hooks(0);
    }
  });
  const uint64_t hooked = h.cycle;
  h.declare_outside_causes(kCauseLoudness);
  set_probe_hooks(kHookLoudnessCorrupt);
  h.run_until([&] { return corrupted != 0; }, 2L * map.frame_slots * kSlotCycles);
  set_probe_hooks(0);
  h.expect(corrupted != 0, "a loudness record passed while the hook was set");
  h.run_slots(2);
  const uint64_t muted = mute_rise_after(h, hooked);
  h.expect(muted != 0, "loudness mismatch mutes");
  if (corrupted && muted) {
    std::printf("loudness_mismatch: mute_o %lld cycles after the corrupted record of channel %d (limit 2560)\n",
                static_cast<long long>(muted) - static_cast<long long>(corrupted), corrupted_chan);
    h.expect(muted >= corrupted && muted - corrupted <= kSlotCycles, "mute within one slot of the mismatch");
  }
  const uint32_t faults = h.read(kRegFaultStatus);
  h.expect(faults & (1u << kFaultLoudness), "FAULT_STATUS shows the loudness fault");
  const uint32_t fault_time = h.read(kRegFaultTime + 4 * kFaultLoudness);
  collect_log(h, log);
  const auto records = entries_of(log, kEvFaultLoudness);
  h.expect(records.size() == 1, "one FaultLoudness record");
  if (!records.empty()) {
    std::printf("loudness_mismatch: FaultLoudness arg %u at slot %u, FAULT_TIME %u\n", records[0].arg, records[0].time, fault_time);
    h.expect(static_cast<int>(records[0].arg) == corrupted_chan, "the record names the corrupted channel");
    h.expect(records[0].time >= fault_time && records[0].time <= fault_time + 1, "the record carries the fault's timestamp");
  }
  h.run_slots(3L * map.frame_slots);
  h.expect(stim_to(h, -1, muted, h.cycle) == 0, "no STIM frame while the loudness fault is set");
  const uint64_t cleared = h.cycle;
  h.write(kRegFaultClear, 1u << kFaultLoudness);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes after the clear");
  const FwdFrame* resumed = first_stim_frame(h, cleared);
  h.expect(resumed && list_tick_before(h, resumed->start_cycle) > cleared, "the first list after the clear was computed after it");
  h.run_slots(2L * map.frame_slots);
  h.expect(!(h.read(kRegFaultStatus) & 0x1F), "no fault once the hook is released");
#endif
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Double-bit RAM errors while a map swap is pending and while it is half done

int test_ded_swap(Harness& h) {
  std::string reason;
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  h.pdm.source.set_tone(0.1, 1000.0);
  // long frames, so a pending swap waits long enough for a scrub sweep
  const MapDesc first = make_map(cis_spec(8, 24));
  MapDesc second = first;
  second.phase_gap = first.phase_gap + 2;
  if (!start_stimulation(h, bank, first)) return 1;
  h.run_slots(60);

  struct Case {
    const char* name;
    bool coefficient;
    bool half;
  };
  const Case cases[4] = {{"coefficient RAM, swap pending", true, false},
                         {"coefficient RAM, swap half done", true, true},
                         {"history RAM, swap pending", false, false},
                         {"history RAM, swap half done", false, true}};
  const MapDesc* targets[2] = {&second, &first};
  int next = 0;
  for (const Case& item : cases) {
    const std::string name = item.name;
    const MapDesc& target = *targets[next];
    next ^= 1;
    if (item.coefficient && !item.half) h.write(kRegScrubCtrl, 1);
    std::vector<LogEntry> log;
    collect_log(h, log);
    log.clear();
    if (!next_boundary(h, 30L * kSlotCycles)) h.abort_test(name + ": no frame boundary");
    h.commit(target);
    uint32_t status = h.read(kRegStatus);
    const int old_bank = (status & kStatusActiveBank) ? 1 : 0;
    h.expect((status & kStatusSwapPending) && ((status & kStatusPlayoutBank) != 0) == (old_bank != 0),
             name + ": swap pending and not yet switched after the commit");
    if (item.half) {
      const bool switched = h.run_until(
          [&] {
            status = h.read(kRegStatus);
            return ((status & kStatusActiveBank) != 0) != (old_bank != 0);
          },
          static_cast<uint64_t>(target.frame_slots + 4) * kSlotCycles);
      h.expect(switched && ((status & kStatusPlayoutBank) != 0) == (old_bank != 0) && (status & kStatusSwapPending),
               name + ": compute side switched and playout side not yet");
    }

    // the injected words, found by the pass, the tree or the scrubber
    // a word of channel 23 is read late in the running pass
    std::vector<int> words;
    if (item.coefficient) {
      words.push_back(item.half ? 23 * kStoredTaps + kStoredTaps / 2 : 1500);
    } else {
      const uint32_t newest = h.read(kRegTimestamp) - 1;
      for (int back = 6; back <= 9; ++back) words.push_back(static_cast<int>((newest - back) & 255));
    }
    auto flip_word = [&](int word, int bit) {
      return item.coefficient ? flip_coef_bit(word, bit, reason) : flip_ram_bit(kHistRam, word, bit, reason);
    };
    const uint64_t injected = h.cycle;
    h.declare_outside_causes(kCauseRamDed);
    bool done = true;
    for (int word : words) done = done && flip_word(word, 3) && flip_word(word, 17);
    h.expect(done, name + ": injection " + (done ? std::string("done") : reason));
    if (!done) return 1;
    h.run_until([&] { return h.mute_at(h.cycle); }, 40000);
    const uint64_t muted = mute_rise_after(h, injected);
    const uint32_t at_mute = h.read(kRegStatus);
    for (int word : words) {
      flip_word(word, 3);
      flip_word(word, 17);
    }
    if (item.coefficient && !item.half) h.write(kRegScrubCtrl, 0);
    h.expect(muted != 0, name + ": double-bit error mutes");
    // the bound is one slot after the read that finds the word: the next sample's tree reads for the history,
    // the late part of the running pass for a word of channel 23, one scrub sweep for the scrubber
    const uint64_t read_within = item.coefficient ? (item.half ? 3200 : 40000) : kSlotCycles;
    std::printf("ded_swap: %s, mute_o %llu cycles after the injection\n", item.name,
                static_cast<unsigned long long>(muted ? muted - injected : 0));
    h.expect(muted && muted - injected <= read_within + kSlotCycles, name + ": mute within one slot of the read that finds the error");
    const bool still = ((at_mute & kStatusActiveBank) != 0) == (old_bank != 0);
    h.expect(item.half ? (at_mute & kStatusSwapPending) != 0 : still,
             name + ": the error was found in the intended swap state (STATUS 0x" + std::to_string(at_mute) + ")");
    h.expect(h.read(kRegFaultStatus) & (1u << kFaultRamDed), name + ": FAULT_STATUS shows the double-bit error");

    // the swap goes on to the end, as the map swap section states
    const bool completed = wait_swap_done(h, static_cast<uint64_t>(target.frame_slots + 6) * kSlotCycles);
    h.expect(completed, name + ": the swap completes");
    status = h.read(kRegStatus);
    const int new_bank = old_bank ^ 1;
    h.expect(((status & kStatusActiveBank) != 0) == (new_bank != 0) && ((status & kStatusPlayoutBank) != 0) == (new_bank != 0),
             name + ": both sides on the new bank");
    h.expect(h.read(kRegMapActive) == build_image(target)[0], name + ": MAP_ACTIVE holds the new map");
    h.run_slots(3);
    collect_log(h, log);
    bool named = false;
    for (auto& entry : entries_of(log, kEvFaultRamDed)) {
      const int ram = static_cast<int>((entry.arg >> 22) & 3);
      const int address = static_cast<int>(entry.arg & 0xFFF);
      for (int word : words) named |= ram == (item.coefficient ? 0 : 1) && address == word;
    }
    h.expect(named, name + ": FaultRamDed logged with the RAM and the word");
    const auto computes = entries_of(log, kEvSwapCompute);
    const auto playouts = entries_of(log, kEvSwapPlayout);
    h.expect(computes.size() == 1 && (computes[0].arg & 1) == static_cast<uint32_t>(new_bank), name + ": SwapCompute logged once with the new bank");
    h.expect(playouts.size() == 1 && (playouts[0].arg & 1) == static_cast<uint32_t>(new_bank), name + ": SwapPlayout logged once with the new bank");
    if (item.half) {
      const auto poisoned = entries_of(log, kEvListPoisoned);
      h.expect(!poisoned.empty() && !computes.empty() &&
                   poisoned[0].time == computes[0].time + static_cast<uint32_t>(kPlayoutDelaySlots),
               name + ": the list of the faulty pass is poisoned at its boundary");
    }
    if (h.options.verbose) print_log("ded_swap", log);

    // nothing plays until the host clears the fault, and the first list after it comes from a later pass
    h.run_slots(4);
    const uint64_t cleared = h.cycle;
    h.expect(stim_to(h, -1, muted, cleared) == 0, name + ": no STIM frame between the mute and the clear");
    h.write(kRegFaultClear, 1u << kFaultRamDed);
    h.expect(h.wait_for_stim(20 * kMs), name + ": stimulation resumes after the clear");
    const FwdFrame* resumed = first_stim_frame(h, cleared);
    if (resumed) {
      h.expect(resumed->phase_gap() == target.phase_gap, name + ": the new map plays after the clear");
      h.expect(list_tick_before(h, resumed->start_cycle) > cleared, name + ": the first list after the clear was computed after it");
      std::printf("ded_swap: %s, stimulation back %.2f ms after the clear\n", item.name,
                  (resumed->start_cycle - cleared) / static_cast<double>(kMs));
    }
    h.run_slots(2L * target.frame_slots);
    h.expect(!(h.read(kRegFaultStatus) & 0x1F), name + ": no fault after the words were restored");
  }
  return 0;
}

// ---------------------------------------------------------------------------------------------
// Scrubber registers: enable, interval, progress, a corrected word written back, a double error alone

namespace {

// cycles between two SWEEPS increments, measured over whole sweeps
double sweep_cycles(Harness& h, int sweeps) {
  uint32_t last = h.read(kRegScrubStatus) >> 16;
  auto wait_change = [&] {
    const bool changed = h.run_until(
        [&] {
          const uint32_t now = h.read(kRegScrubStatus) >> 16;
          if (now == last) return false;
          last = now;
          return true;
        },
        400000);
    return changed;
  };
  if (!wait_change()) return 0.0;
  const uint64_t start = h.cycle;
  for (int i = 0; i < sweeps; ++i)
    if (!wait_change()) return 0.0;
  return static_cast<double>(h.cycle - start) / sweeps;
}

}  // namespace

int test_scrubber(Harness& h) {
  std::string reason;
  h.boot();
  h.expect(h.read(kRegScrubCtrl) == 0 && h.read(kRegScrubStatus) == 0, "SCRUB_CTRL and SCRUB_STATUS reset to 0");

  // disabled: no progress
  h.run_slots(20);
  h.expect(h.read(kRegScrubStatus) == 0, "no sweep while the scrubber is disabled");

  // the interval adds exactly INTERVAL cycles before each of the 2,688 reads of a sweep
  const uint32_t short_gap = 4;
  const uint32_t long_gap = 20;
  h.write(kRegScrubCtrl, (short_gap << 16) | 1);
  h.expect(h.read(kRegScrubCtrl) == ((short_gap << 16) | 1), "SCRUB_CTRL reads back");
  const double short_sweep = sweep_cycles(h, 2);
  h.write(kRegScrubCtrl, (long_gap << 16) | 1);
  const double long_sweep = sweep_cycles(h, 2);
  const double reads = kCoefRamWords + kFittedPathWords + kHistoryWords;
  const double per_read = (long_sweep - short_sweep) / reads;
  std::printf("scrubber: sweep %.0f cycles at INTERVAL %u and %.0f at %u, %.3f cycles per read per interval step of %u, "
              "%.2f cycles per read besides the interval\n",
              short_sweep, short_gap, long_sweep, long_gap, per_read, long_gap - short_gap, short_sweep / reads - short_gap);
  h.expect(short_sweep > 0 && long_sweep > 0, "SWEEPS advances while enabled");
  h.expect(std::fabs(per_read - (long_gap - short_gap)) <= 0.5, "INTERVAL adds its cycles before every read");
  h.expect(short_sweep / reads - short_gap >= 1.0 && short_sweep / reads - short_gap <= 8.0, "a few cycles per read besides the interval");

  h.write(kRegScrubCtrl, 0);
  const uint32_t frozen = h.read(kRegScrubStatus);
  h.run_slots(30);
  h.expect(h.read(kRegScrubStatus) == frozen, "clearing ENABLE stops the sweeps");

  // a double error that only the scrubber can find: long frames, injected right after a pass
  std::vector<LogEntry> log;
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const MapDesc map = make_map(cis_spec(8, 48));
  h.load_coefficients(bank.words(), {});
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.write(kRegScrubCtrl, (short_gap << 16) | 1);
  const uint64_t boundary = next_boundary(h, 60L * kSlotCycles);
  h.run_slots(2);
  log.clear();
  collect_log(h, log);
  log.clear();
  const uint64_t next_tick = list_tick_of(boundary) + static_cast<uint64_t>(map.frame_slots) * kSlotCycles;
  const uint64_t injected = h.cycle;
  h.declare_outside_causes(kCauseRamDed);
  bool done = flip_coef_bit(1400, 1, reason) && flip_coef_bit(1400, 30, reason);
  h.expect(done, "double-bit injection " + (done ? std::string("done") : reason));
  h.run_until([&] { return h.mute_at(h.cycle); }, next_tick - h.cycle + 4000);
  const uint64_t muted = mute_rise_after(h, injected);
  flip_coef_bit(1400, 1, reason);
  flip_coef_bit(1400, 30, reason);
  h.write(kRegScrubCtrl, 0);
  std::printf("scrubber: double-bit error found by the scrubber, mute_o %llu cycles after the injection, %lld cycles "
              "before the next compute tick\n",
              static_cast<unsigned long long>(muted ? muted - injected : 0),
              static_cast<long long>(next_tick) - static_cast<long long>(muted));
  h.expect(muted != 0, "the scrubber's double-bit error mutes");
  h.expect(muted && muted < next_tick, "muted before any pass read the word");
  h.expect(h.read(kRegFaultStatus) & (1u << kFaultRamDed), "FAULT_STATUS shows the double-bit error");
  collect_log(h, log);
  // one double-bit error found by one read is one fault record
  const auto records = entries_of(log, kEvFaultRamDed);
  long named = 0;
  for (auto& entry : records) named += ((entry.arg >> 22) & 3) == 0 && (entry.arg & 0xFFF) == 1400;
  std::printf("scrubber: %zu FaultRamDed records, %ld of them naming coefficient word 1400\n", records.size(), named);
  h.expect(records.size() == 1 && named == 1, "exactly one FaultRamDed, naming coefficient word 1400");
  h.write(kRegFaultClear, 1u << kFaultRamDed);
  h.expect(h.wait_for_stim(20 * kMs), "stimulation resumes after the clear");

  // stopped again, so that the host can read the coefficient back
  h.write(kRegCtrl, 0);
  h.run_slots(4);
  // single-bit errors in both RAMs: each word counted once and written back corrected
  collect_log(h, log);
  log.clear();
  h.write(kRegCoefAddr, 1234);
  const uint32_t original = h.read(kRegCoefData);
  const uint32_t newest = h.read(kRegTimestamp) - 1;
  const int history_word = 512 + static_cast<int>((newest + 256) & 511);
  done = flip_coef_bit(1234, 5, reason) && flip_ram_bit(kHistRam, history_word, 3, reason);
  h.expect(done, "single-bit injection " + (done ? std::string("done") : reason));
  const uint32_t before = h.read(kRegScrubStatus);
  h.write(kRegScrubCtrl, (short_gap << 16) | 1);
  h.run_until([&] { return (h.read(kRegScrubStatus) >> 16) >= (before >> 16) + 2; }, 200000);
  const uint32_t after = h.read(kRegScrubStatus);
  collect_log(h, log);
  bool coef_logged = false;
  bool hist_logged = false;
  for (auto& entry : entries_of(log, kEvScrubCorrected)) {
    coef_logged |= ((entry.arg >> 22) & 3) == 0 && (entry.arg & 0xFFF) == 1234;
    hist_logged |= ((entry.arg >> 22) & 3) == 1 && static_cast<int>(entry.arg & 0xFFF) == history_word;
  }
  std::printf("scrubber: CORRECTED %u -> %u over two sweeps after two single-bit errors\n", before & 0xFFFF, after & 0xFFFF);
  h.expect((after & 0xFFFF) - (before & 0xFFFF) == 2, "CORRECTED counts each corrupted word once over two sweeps");
  h.expect(coef_logged, "ScrubCorrected names coefficient word 1234");
  h.expect(hist_logged, "ScrubCorrected names the history word");
  h.expect(!(h.read(kRegFaultStatus) & 0x1F), "no fault from single-bit errors");

  // a second bit in the same word is a single error again only if the first was written back
  log.clear();
  done = flip_coef_bit(1234, 9, reason);
  h.run_until([&] { return (h.read(kRegScrubStatus) >> 16) >= (after >> 16) + 2; }, 200000);
  const uint32_t again = h.read(kRegScrubStatus);
  h.expect(done && (again & 0xFFFF) - (after & 0xFFFF) == 1, "the corrected word was written back (a second flip is one error)");
  h.expect(!(h.read(kRegFaultStatus) & 0x1F), "no double-bit fault after the second flip");
  h.write(kRegScrubCtrl, 0);
  h.write(kRegCoefAddr, 1234);
  h.expect(h.read(kRegCoefData) == original, "the host reads the original coefficient");
  collect_log(h, log);

  return 0;
}

// ---------------------------------------------------------------------------------------------
// Event burst from one source: errors in consecutive coefficient words, which the MAC reads in consecutive
// cycles. Every event the filterbank raises must be logged or counted in EVENT_COUNT.DROPPED.

int test_event_burst(Harness& h) {
  std::string reason;
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const MapDesc map = make_map(cis_spec(8, 8));
  if (!start_stimulation(h, bank, map)) return 1;
  h.run_slots(20);
  std::vector<LogEntry> log;

  struct Burst {
    const char* name;
    int first_word;
    bool mixed;
    bool history;
    int words;
  };
  // the history words lie beyond the 47 taps of the half-band tree, so only the pass reads them
  const int tap = 55;
  const Burst bursts[3] = {{"single-bit errors", 600, false, false, 12},
                           {"double-bit and single-bit errors in turn", 900, true, false, 12},
                           {"coefficient and history corrections in the same cycles", 4 * kStoredTaps + tap, false, true, 8}};
  for (const Burst& item : bursts) {
    const int burst = item.words;
    collect_log(h, log);
    log.clear();
    // right after a boundary the pass of this list is over and the next one is F slots away
    if (!next_boundary(h, 20L * kSlotCycles)) h.abort_test("no frame boundary");
    const uint32_t dropped_before = h.read(kRegEventCount) >> 16;
    // the next pass takes the sample of the slot before its compute tick as the newest, and channel 4 reads
    // history word p - j with its coefficient word; every channel reads these history words once
    const uint32_t boundary_slot = h.read(kRegTimestamp) - 1;
    const int newest = static_cast<int>(boundary_slot) + map.frame_slots - kPlayoutDelaySlots - 1;
    auto flip_all = [&] {
      bool done = true;
      for (int i = 0; i < burst; ++i) {
        done = done && flip_coef_bit(item.first_word + i, i % 30, reason);
        if (item.mixed && i % 2 == 0) done = done && flip_coef_bit(item.first_word + i, 33, reason);
        if (item.history) done = done && flip_ram_bit(kHistRam, (newest - tap - i) & 255, i % 18, reason);
      }
      return done;
    };
    if (item.mixed) h.declare_outside_causes(kCauseRamDed);
    const bool done = flip_all();
    h.expect(done, std::string(item.name) + ": injection " + (done ? std::string("done") : reason));
    // exactly one pass reads the words before they are restored and the log is read
    if (!next_boundary(h, 20L * kSlotCycles)) h.abort_test("no frame boundary");
    h.run_slots(1);
    flip_all();
    const uint32_t count = h.read(kRegEventCount);
    collect_log(h, log);
    long corrected = 0;
    long faults = 0;
    for (auto& entry : log) {
      const int address = static_cast<int>(entry.arg & 0xFFF);
      const bool ours = (((entry.arg >> 22) & 3) == 0 && address >= item.first_word && address < item.first_word + burst) ||
                        (item.history && ((entry.arg >> 22) & 3) == 1);
      corrected += ours && entry.code == kEvRamCorrected;
      faults += ours && entry.code == kEvFaultRamDed;
    }
    const long dropped = static_cast<long>(count >> 16) - static_cast<long>(dropped_before);
    // every channel's filter reads each corrupted history word once in a pass
    const long raised = item.history ? burst + 24L * burst : burst;
    std::printf("event_burst: %s, %ld events raised, %ld corrections and %ld faults logged, %ld counted as dropped, "
                "log level %u\n",
                item.name, item.history ? burst + 24L * burst : static_cast<long>(burst), corrected, faults, dropped,
                count & 0x3F);
    h.expect(corrected + faults >= 1, std::string(item.name) + ": the burst is logged");
    h.expect(corrected + faults + dropped == raised, std::string(item.name) + ": every one of the " + std::to_string(raised) +
                                                         " events is logged or counted in EVENT_COUNT.DROPPED");
    if (item.mixed) {
      h.expect(faults >= 1 && (h.read(kRegFaultStatus) & (1u << kFaultRamDed)), "the double-bit errors raise the RAM fault");
      h.write(kRegFaultClear, 1u << kFaultRamDed);
    } else {
      h.expect(!(h.read(kRegFaultStatus) & 0x1F), "no fault from the single-bit errors");
    }
  }
  return 0;
}

// Front-end events in bursts. The codec runs at twice and at half its rate, so the resampler drops
// or repeats a word at every read or every other one, while a stuck front capsule sets and clears
// its flag. In the fast bursts the testbench hook stalls the log while the capsule is stuck. Every
// MicFlags and I2sSlip that the model raises must be logged or counted as dropped.

int test_event_frontend_burst(Harness& h) {
  if (!h.audio) {
    h.expect(false, "event_frontend_burst: no audio half model");
    return 1;
  }
  std::vector<AudioEvent> raised;
  h.audio->on_event = [&](const AudioEvent& event) {
    if (event.code == kAudioMicFlags || event.code == kAudioI2sSlip) raised.push_back(event);
  };

  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  h.pdm.source.set_tone(0.1, 1000.0);
  h.i2s.source.set_tone(0.2, 700.0);
  MapDesc map = make_map(cis_spec(8, 8));
  map.mic_stuck_clocks = 256;
  map.mic_recovery_hold = 4;
  map.mic_sat_level = 0;
  map.mic_mismatch = 0;
  if (!start_stimulation(h, bank, map)) return 1;
  h.run_slots(60);
  std::vector<LogEntry> log;
  collect_log(h, log);
  log.clear();
  const size_t raised_before = raised.size();
  const uint32_t dropped_before = h.read(kRegEventCount) >> 16;

  // Each burst runs until the model raises its first slip, and the capsule then sticks while the
  // slips go on. After a fast burst the fill stays near 46 and after a slow one near 17, so the
  // bursts alternate and the codec returns to its own rate between them without a slip.
  struct Burst {
    const char* name;
    int sck_half;
    uint32_t arg;
  };
  const Burst bursts[2] = {{"fast", 10, 1}, {"slow", 40, 0}};
  const int episodes = 6;
  long met = 0;
  long flags = 0;
  long slips = 0;
  std::vector<bool> taken;
  for (int episode = 0; episode < episodes; ++episode) {
    const Burst& burst = bursts[episode % 2];
    const size_t episode_from = raised.size();
    h.i2s.sck_half = burst.sck_half;
    auto slipped = [&] {
      for (size_t i = episode_from; i < raised.size(); ++i)
        if (raised[i].code == kAudioI2sSlip) return true;
      return false;
    };
    const bool started = h.run_until(slipped, 120L * kSlotCycles);
    h.expect(started, std::string(burst.name) + " codec: the resampler slips within 120 slots");
    h.run_slots(episode % 3);
    const bool stall = BLW_HAVE_PROBE && burst.sck_half < 20;
    const uint32_t stall_from = h.read(kRegTimestamp);
    const uint32_t dropped_from = h.read(kRegEventCount) >> 16;
    h.pdm.front.stuck_level = 1;
    h.pdm.front.stuck = true;
#if BLW_HAVE_PROBE
    if (stall) set_probe_hooks(kHookEventStall);
#endif
    h.run_slots(6);
#if BLW_HAVE_PROBE
    set_probe_hooks(0);
#endif
    const uint32_t stall_to = h.read(kRegTimestamp);
    h.pdm.front.stuck = false;
    h.run_slots(map.mic_recovery_hold + 4);
    h.i2s.sck_half = 20;
    h.run_slots(4);

    std::vector<LogEntry> entries;
    collect_log(h, entries);
    taken.resize(raised.size(), false);
    long episode_slips = 0;
    bool right_kind = true;
    std::set<uint32_t> flag_times;
    std::set<uint32_t> slip_times;
    for (const LogEntry& entry : entries) {
      if (entry.code != kEvMicFlags && entry.code != kAudioI2sSlip) continue;
      log.push_back(entry);
      if (entry.code == kEvMicFlags) {
        ++flags;
        flag_times.insert(entry.time);
      } else {
        ++episode_slips;
        slip_times.insert(entry.time);
        right_kind = right_kind && entry.arg == burst.arg;
      }

      // The log can hold a slot's slip ahead of that slot's flag change, so an entry is looked up
      // among the raises of its own slot rather than in raise order. An event held through the
      // stall is logged after it ends and is matched to the earliest raise it can stand for.
      const bool held = stall && entry.time >= stall_from && entry.time <= stall_to + 1;
      size_t found = raised.size();
      for (size_t i = raised_before; i < raised.size() && found == raised.size(); ++i) {
        const long time = static_cast<long>(entry.time);
        const bool in_time = held ? raised[i].slot + 1 <= time : raised[i].slot + 1 == time;
        if (!taken[i] && raised[i].code == entry.code && raised[i].arg == entry.arg && in_time) found = i;
      }
      char text[160];
      std::snprintf(text, sizeof text, "log entry 0x%02X arg 0x%X at slot %u is raised by the model", entry.code,
                    entry.arg, entry.time);
      h.expect(found < raised.size(), text);
      if (found < raised.size()) taken[found] = true;
    }
    for (uint32_t time : flag_times) met += slip_times.count(time);
    slips += episode_slips;
    const long episode_dropped = static_cast<long>(h.read(kRegEventCount) >> 16) - static_cast<long>(dropped_from);
    std::printf("event_frontend_burst: episode %d, %s codec%s, %ld I2sSlip logged, %zu front-end events raised, "
                "%ld counted as dropped\n",
                episode, burst.name, stall ? " and stalled log" : "", episode_slips, raised.size() - episode_from,
                episode_dropped);
    h.expect(episode_slips > 0, std::string(burst.name) + " codec: I2sSlip logged");
    // six slots of slips against one I2sSlip place and the port
    if (stall) h.expect(episode_dropped >= 3, "the stalled log leaves slips to be counted as dropped");
    h.expect(right_kind, std::string(burst.name) + " codec: every I2sSlip has argument " + std::to_string(burst.arg));
  }
  h.audio->on_event = nullptr;

  const long dropped = static_cast<long>(h.read(kRegEventCount) >> 16) - static_cast<long>(dropped_before);
  const long predicted = static_cast<long>(raised.size() - raised_before);
  std::printf("event_frontend_burst: %d episodes, the model raises %ld events, %ld MicFlags and %ld I2sSlip logged, "
              "%ld counted as dropped, %ld slot ticks with both\n",
              episodes, predicted, flags, slips, dropped, met);
  if (h.options.verbose) print_log("event_frontend_burst", log);
  h.expect(flags >= 2L * episodes, "the stuck capsule sets and clears MicFlags in every episode");
  h.expect(met >= 1, "a MicFlags change and an I2sSlip met at one slot tick at least once");
  h.expect(flags + slips + dropped == predicted,
           "every front-end event that the model raises is logged or counted in EVENT_COUNT.DROPPED");
  return 0;
}

// A burst from one source while the log takes nothing (testbench stall hook): three back frames with CRC
// errors leave the first BtCrcError in the log and add the other two to EVENT_COUNT.DROPPED

int test_event_stall(Harness& h) {
  if (!probe_available(h, "the event stall")) return 1;
#if BLW_HAVE_PROBE
  h.boot();
  if (!h.commit(make_map(cis_spec(8, 8)))) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(12);
  std::vector<LogEntry> log;
  collect_log(h, log);
  log.clear();
  const uint32_t dropped_before = h.read(kRegEventCount) >> 16;

  // three corrupted back frames, 18 slots in all, inside the 36-slot link timeout
  set_probe_hooks(kHookEventStall);
  const long errors_before = h.implant.back_errors_injected;
  h.implant.options.back_error_rate = 1.0;
  h.run_until([&] { return h.implant.back_errors_injected >= errors_before + 3; }, 40L * kSlotCycles);
  h.implant.options.back_error_rate = 0.0;
  const long injected = h.implant.back_errors_injected - errors_before;
  // the third one is sent in full before the stall ends
  h.run_slots(7);
  set_probe_hooks(0);
  h.run_slots(2);
  const uint32_t count = h.read(kRegEventCount);
  collect_log(h, log);
  const long crc_errors = static_cast<long>(entries_of(log, kEvBtCrcError).size());
  const long dropped = static_cast<long>(count >> 16) - static_cast<long>(dropped_before);
  std::printf("event_stall: %ld corrupted back frames while the log was stalled, %ld BtCrcError logged, %ld counted as "
              "dropped\n",
              injected, crc_errors, dropped);
  if (h.options.verbose) print_log("event_stall", log);
  h.expect(injected == 3, "three corrupted back frames");
  h.expect(crc_errors == 1, "the first BtCrcError of the burst is logged");
  h.expect(dropped == 2, "the other two are counted in EVENT_COUNT.DROPPED");
  h.expect((h.read(kRegLinkStatus) & 3) == 2, "the link stays locked");
#endif
  return 0;
}

// ---------------------------------------------------------------------------------------------
// The auxiliary sample after the codec starts and after it restarts

int test_i2s_first_word(Harness& h) {
  if (!probe_available(h, "the first I2S word")) return 1;
#if BLW_HAVE_PROBE
  h.i2s.enabled = false;
  std::vector<std::pair<uint64_t, int64_t>> aux;
  ProbeSubscription watch([&](const ProbeEvent& event) {
    if (event.point == kProbeAux) aux.push_back({h.cycle, sign_extend(event.a, 24)});
  });

  // Boot holds rst_ni low for 16 cycles, and slot 0 starts two cycles after it rises.
  const uint64_t reset_start = h.cycle;
  h.boot();
  const uint64_t slot_zero = reset_start + 18;
  auto read_cycle = [&](long slot) { return slot_zero + static_cast<uint64_t>(slot) * kSlotCycles + 424; };
  auto sample_in = [&](long slot, int64_t& value) {
    const uint64_t from = slot_zero + static_cast<uint64_t>(slot) * kSlotCycles;
    int found = 0;
    for (auto& sample : aux)
      if (sample.first >= from && sample.first < from + kSlotCycles) {
        value = sample.second;
        ++found;
      }
    return found == 1;
  };
  h.run_slots(20);

  // The start puts every push at phase 423, so each read sees T = 0 and the read position stays on
  // whole words. The restart puts the pushes at phase 1,700, half a period before the read.
  struct Start {
    const char* name;
    double amplitude;
    double hz;
    long push_phase;
    long running_slots;
  };
  const Start starts[2] = {{"start", 0.25, 1000.0, 423, 40}, {"restart", 0.375, 1300.0, 1700, 120}};
  // band-limited interpolation between two words of these tones stays this close to their span
  constexpr int64_t kSpanMargin = 25000;
  for (const Start& start : starts) {
    // The first rising SCK edge comes at t0 and is not counted after the idle SCK. The next one sees
    // WS low and starts the word, its 24th data edge is t0 + 1,000, and the push follows two cycles later.
    const int64_t earliest = static_cast<int64_t>(h.cycle) + 1;
    const int64_t wanted = static_cast<int64_t>(slot_zero) + start.push_phase - 1002;
    const int64_t t0 = earliest + ((wanted - earliest) % kSlotCycles + kSlotCycles) % kSlotCycles;
    std::vector<std::pair<uint64_t, int32_t>> sent;
    h.i2s.on_word = [&](int32_t value) {
      sent.push_back({static_cast<uint64_t>(t0) + 1002 + sent.size() * kSlotCycles, value});
    };
    h.i2s.source.set_tone(start.amplitude, start.hz);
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
    h.run_until([&] { return h.cycle > read_cycle(start_slot + start.running_slots); },
                (start.running_slots + 2) * kSlotCycles);

    // stop after the data bits of a left word, so the next start sees word select low throughout
    h.run_until([&] { return h.i2s.bit_index % 64 == 28; }, 4000);
    h.i2s.enabled = false;
    h.i2s.on_word = nullptr;
    const uint64_t last_push = sent.back().first;
    h.run_slots(8);
    long words_at_start = 0;
    while (words_at_start < static_cast<long>(sent.size()) && sent[words_at_start].first < read_cycle(start_slot))
      ++words_at_start;
    const long last_slot = static_cast<long>((h.cycle - slot_zero) / kSlotCycles) - 1;

    long zeros_wrong = 0;
    long missing = 0;
    long compared = 0;
    long wrong = 0;
    long stop_wrong = 0;
    int64_t first_sample = 0;
    int64_t worst = 0;
    for (long slot = first_slot + 1; slot <= last_slot; ++slot) {
      int64_t value = 0;
      if (!sample_in(slot, value)) {
        ++missing;
        continue;
      }
      const uint64_t read = read_cycle(slot);
      if (slot <= start_slot) {
        zeros_wrong += value != 0;
        continue;
      }
      if (read > last_push + 7681) {
        stop_wrong += value != 0;
        continue;
      }
      const long word = words_at_start - 33 + (slot - start_slot);
      const int64_t here = sent[static_cast<size_t>(word)].second;
      if (slot == start_slot + 1) {
        first_sample = value;
        continue;
      }
      if (start.push_phase == 423) {
        ++compared;
        wrong += value != here;
        worst = std::max<int64_t>(worst, std::llabs(value - here));
      } else if (read < last_push) {
        ++compared;
        const int64_t next = sent[static_cast<size_t>(word + 1)].second;
        const int64_t outside =
            std::max<int64_t>({0, std::min(here, next) - value, value - std::max(here, next)});
        wrong += outside > kSpanMargin;
        worst = std::max(worst, outside);
      }
    }
    const int64_t first_word = words_at_start >= 32 ? sent[static_cast<size_t>(words_at_start - 32)].second : 0;
    std::printf("i2s_first_word: %s, pushes at phase %ld, resampler started at slot %ld after %ld words, first sample "
                "%lld against word %ld (%lld), %ld later samples, %s %lld\n",
                start.name, start.push_phase, start_slot, words_at_start, static_cast<long long>(first_sample),
                words_at_start - 32, static_cast<long long>(first_word), compared,
                start.push_phase == 423 ? "largest difference from the word" : "furthest outside the span",
                static_cast<long long>(worst));
    h.expect(missing == 0, std::string(start.name) + ": one aux sample in every slot");
    h.expect(zeros_wrong == 0, std::string(start.name) + ": aux stays 0 up to the start read");
    h.expect(first_sample == first_word && first_word != 0,
             std::string(start.name) + ": the first resampled sample is word W - 32, unchanged");
    h.expect(compared >= start.running_slots - 2, std::string(start.name) + ": the later samples are compared");
    if (start.push_phase == 423)
      h.expect(wrong == 0, std::string(start.name) + ": with T = 0 at every read, every word comes out 32 slots after its push");
    else
      h.expect(wrong == 0, std::string(start.name) + ": every later sample lies between its two words");
    h.expect(stop_wrong == 0, std::string(start.name) + ": aux is 0 from the first read after 7,680 cycles without a word");
    h.run_slots(4);
  }

  std::vector<LogEntry> log;
  collect_log(h, log);
  long slip_entries = 0;
  for (const LogEntry& entry : log) slip_entries += entry.code == kAudioI2sSlip;
  h.expect(slip_entries == 0, "a codec that starts and stops raises no I2sSlip");
#endif
  return 0;
}

// ---------------------------------------------------------------------------------------------
// A one-sample glitch in every chip of the back-telemetry frames

int test_bt_glitch(Harness& h) {
  h.boot();
  if (!h.commit(make_map(cis_spec(8, 8)))) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  h.run_slots(24);
  std::vector<LogEntry> log;
  collect_log(h, log);
  log.clear();

  const uint32_t valid_before = (h.read(kRegLinkStatus) >> 8) & 0xFF;
  const long frames_before = h.implant.back_frames;
  const size_t mutes_before = h.mute_edges.size();
  h.implant.options.glitch_cycles = 10;
  long lowest = 255;
  uint32_t last_valid = valid_before;
  long drops = 0;
  for (int round = 0; round < 40; ++round) {
    h.run_slots(6);
    const uint32_t link = h.read(kRegLinkStatus);
    const uint32_t valid = (link >> 8) & 0xFF;
    drops += valid < last_valid;
    last_valid = valid;
    lowest = std::min<long>(lowest, link & 3);
  }
  h.implant.options.glitch_cycles = 0;
  const long frames = h.implant.back_frames - frames_before;
  collect_log(h, log);
  const auto errors = entries_of(log, kEvBtCrcError);
  std::printf("bt_glitch: %ld back frames with %ld one-sample glitches, VALID_FRAMES %u -> %u, %ld resets of the count, "
              "%zu BtCrcError\n",
              frames, h.implant.glitches_injected, valid_before, last_valid, drops, errors.size());
  h.expect(h.implant.glitches_injected >= 90L * (frames - 1), "a glitch in every chip");
  h.expect(errors.empty(), "no back frame lost to a glitch (no BtCrcError)");
  h.expect(drops == 0, "VALID_FRAMES never restarts");
  h.expect(static_cast<long>(last_valid) >= std::min<long>(255, valid_before + frames - 2), "VALID_FRAMES counts every glitched frame");
  h.expect(lowest == 2, "the link stays locked");
  h.expect(h.mute_edges.size() == mutes_before, "no mute while the glitches last");
  return 0;
}

// ---------------------------------------------------------------------------------------------
// The same stimulus in a second model of the process must give the same pins. The first model
// of a process starts from other power-up values than a later one with the same seed.

int test_reproducible(Harness& h) {
  const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  const MapDesc map = make_map(cis_spec(8, 8));
  auto scenario = [&](Harness& run) {
    run.record_pin_digest = true;
    run.pdm.source.set_tone(0.1, 1000.0);
    if (!start_stimulation(run, bank, map)) return;
    run.run_slots(150);
  };

  std::vector<FwdFrame> other_frames;
  std::vector<std::pair<uint64_t, int>> other_mute;
  std::vector<uint64_t> other_pins;
  {
    HarnessOptions options = h.options;
    options.test = h.options.test + "_other";
    options.model_name = "OTHER";
    Harness other(options);
    scenario(other);
    other_frames = other.frames;
    other_mute = other.mute_edges;
    other_pins = other.pin_digest;
    h.expect(other.errors() == 0, "the run from other power-up values is clean");
  }
  // DPI scope lookups go through the thread's context, which the other model took over
  Verilated::threadContextp(h.context.get());
  scenario(h);

  long differ = 0;
  const size_t common = std::min(other_frames.size(), h.frames.size());
  for (size_t i = 0; i < common; ++i) {
    const FwdFrame& a = other_frames[i];
    const FwdFrame& b = h.frames[i];
    const bool same = a.start_cycle == b.start_cycle && a.nibble == b.nibble && a.body == b.body && a.crc == b.crc;
    if (!same && differ++ == 0)
      std::printf("reproducible: first difference at cycle %llu: %s frame against %s\n",
                  static_cast<unsigned long long>(b.start_cycle), a.kind() == kFrameStim ? "STIM" : "other",
                  b.kind() == kFrameStim ? "STIM" : "other");
  }
  std::printf("reproducible: %zu and %zu frames, %ld differ, %zu and %zu mute edges\n", other_frames.size(),
              h.frames.size(), differ, other_mute.size(), h.mute_edges.size());
  long slots_differ = 0;
  long first_slot = -1;
  for (size_t i = 0; i < std::min(other_pins.size(), h.pin_digest.size()); ++i)
    if (other_pins[i] != h.pin_digest[i] && slots_differ++ == 0) first_slot = static_cast<long>(i);
  std::printf("reproducible: %zu slots of pins compared, %ld differ, the first in slot %ld\n", h.pin_digest.size(),
              slots_differ, first_slot);
  h.expect(!h.pin_digest.empty() && other_pins.size() == h.pin_digest.size() && slots_differ == 0,
           "every input and output pin is the same in every slot from the reset on");
  h.expect(common > 200 && other_frames.size() == h.frames.size(), "both runs decode the same number of frames");
  h.expect(differ == 0, "every frame is equal whatever the power-up values");
  // mute_o is a register at its power-up value until the reset takes hold in cycle 1
  auto after_reset = [](const std::vector<std::pair<uint64_t, int>>& edges) {
    std::vector<std::pair<uint64_t, int>> kept;
    for (auto& edge : edges)
      if (edge.first > 1) kept.push_back(edge);
    return kept;
  };
  h.expect(after_reset(other_mute) == after_reset(h.mute_edges) && !after_reset(h.mute_edges).empty(),
           "mute_o moves in the same cycles in both runs from the reset on");
  return 0;
}

const std::vector<TestEntry>& feature_test_table() {
  static const std::vector<TestEntry> table = {
      {"bf_modes", test_bf_modes, 6000000},
      {"mic_stuck_adaptive", test_mic_stuck_adaptive, 6000000},
      {"mic_saturated", test_mic_saturated, 6000000},
      {"bf_divergence", test_bf_divergence, 4000000},
      {"loudness_mismatch", test_loudness_mismatch, 3000000},
      {"ded_swap", test_ded_swap, 8000000},
      {"scrubber", test_scrubber, 6000000},
      {"event_burst", test_event_burst, 3000000},
      {"event_frontend_burst", test_event_frontend_burst, 4000000},
      {"event_stall", test_event_stall, 2000000},
      {"i2s_first_word", test_i2s_first_word, 2000000},
      {"bt_glitch", test_bt_glitch, 3000000},
      {"reproducible", test_reproducible, 3000000},
  };
  return table;
}

}  // namespace blw
