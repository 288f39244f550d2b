// Accuracy of envelopes and levels against the double-precision chain
#include "tests_accuracy.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "blw_audio_model.h"
#include "blw_frame_model.h"
#include "probe.h"
#include "tests_common.h"

namespace blw {

namespace {

constexpr int kTaps = 128;
constexpr int kTreeTaps = 47;
// the history RAM is swept for this many cycles after the block reset, and samples are dropped
constexpr uint64_t kSweepCycles = 3072;
constexpr double kLimitDb = 0.5;
constexpr double kLimitSteps = 1.0;
constexpr double kInputRangeDb = 70.0;
// the tone peak, and the noise RMS a little lower because the source clips it at 0.6
constexpr double kLoudestToneDbfs = -6.0;
constexpr double kLoudestNoiseDbfs = -12.0;
constexpr int kInputSteps = 8;
constexpr long kSlotsPerStep = 100;
// The first step runs longer because its early passes still read a partly filled history, and the
// quietest one so that its envelopes stay resolved for the smoother's whole memory.
constexpr long kSlotsEndStep = 200;
// a full-scale tone at a band centre gives an envelope of 23.0 with the committed filters
constexpr double kFullScaleEnvelope = 23.0;
// The double chain works on the envelope's scale, in which a full-scale sample is 2^17 and a
// filterbank result has no fraction bits.
const double kSampleToEnvelope = std::exp2(18 - kSampleBits);
const double kResultToEnvelope = std::exp2(-kResultFrac);
// Below this filter output the rounding of re and im alone can take a third of the envelope target.
constexpr double kResultFloor = 38.0;
// every input step must leave this many scored envelopes on each stream the input reaches
constexpr long kScoredPerStep = 4;
constexpr int kEnvelopeBins = 30;
constexpr double kBandLowHz = 250.0;
constexpr double kBandHighHz = 8000.0;

std::string repository_root() {
  std::string path = __FILE__;
  for (int up = 0; up < 3; ++up) {
    const size_t slash = path.find_last_of('/');
    if (slash == std::string::npos) return ".";
    path = path.substr(0, slash);
  }
  return path;
}

std::vector<std::string> read_lines(const std::string& file) {
  std::vector<std::string> lines;
  std::ifstream input(file);
  std::string line;
  while (std::getline(input, line))
    if (!line.empty() && line.rfind("//", 0) != 0) lines.push_back(line);
  return lines;
}

// One half-band table of the generated package, in declaration order
std::vector<int64_t> package_table(const std::string& text, const std::string& name) {
  std::vector<int64_t> values;
  const size_t start = text.find(name + "[" + name + "Taps] = '{");
  if (start == std::string::npos) return values;
  const size_t end = text.find("};", start);
  const std::string body = text.substr(start, end - start);
  const std::regex number("(-?)18'sd([0-9]+)");
  for (auto it = std::sregex_iterator(body.begin(), body.end(), number); it != std::sregex_iterator(); ++it) {
    const int64_t magnitude = std::stoll((*it)[2].str());
    values.push_back((*it)[1].str() == "-" ? -magnitude : magnitude);
  }
  return values;
}

// The committed coefficient set and the tree taps, as the chain uses them
struct ChainTables {
  std::vector<uint32_t> words;
  std::vector<int> streams;
  std::array<std::array<std::complex<double>, kTaps>, 24> taps{};
  std::vector<int64_t> tree;
  std::string problem;
};

ChainTables load_tables() {
  ChainTables tables;
  const std::string root = repository_root();
  for (const auto& line : read_lines(root + "/dv/tests/cases/fb_coefs.hex"))
    tables.words.push_back(static_cast<uint32_t>(std::stoul(line, nullptr, 16)));
  for (const auto& line : read_lines(root + "/dv/tests/cases/fb_streams.hex")) tables.streams.push_back(std::stoi(line));
  std::ifstream package(root + "/rtl/pkg/blw_coef_pkg.sv");
  std::stringstream text;
  text << package.rdbuf();
  tables.tree = package_table(text.str(), "TreeHb");

  // a full set holds 128 taps per channel, a linear-phase set the first 64 with the rest mirrored
  const size_t per_channel = tables.words.size() / 24;
  if (tables.streams.size() != 24) tables.problem = "stream selects not readable";
  else if (tables.words.size() != 24 * 128 && tables.words.size() != 24 * 64) tables.problem = "coefficient set not readable";
  else if (static_cast<int>(tables.tree.size()) != kTreeTaps) tables.problem = "TreeHb not found in the coefficient package";
  if (!tables.problem.empty()) return tables;

  for (int c = 0; c < 24; ++c) {
    for (size_t j = 0; j < per_channel; ++j) {
      const uint32_t word = tables.words[c * per_channel + j];
      const std::complex<double> tap(static_cast<int16_t>(word & 0xFFFF), static_cast<int16_t>(word >> 16));
      tables.taps[c][j] = tap;
      if (per_channel == 64) tables.taps[c][kTaps - 1 - j] = std::conj(tap);
    }
  }
  return tables;
}

double band_centre(int chan) {
  const double ratio = kBandHighHz / kBandLowHz;
  const double low = kBandLowHz * std::pow(ratio, chan / 24.0);
  const double high = kBandLowHz * std::pow(ratio, (chan + 1) / 24.0);
  return 0.5 * (low + high);
}

// The chain from the decimated front microphone to the envelope, in double precision. The beamformer
// runs omni and the AGC at slope 0, so both pass the sample unchanged.
class DoubleChain {
 public:
  DoubleChain(Harness& harness, const ChainTables& tables, const MapDesc& map, double floor, int step_count)
      : floor_log2(std::log2(floor)),
        by_step(step_count),
        harness_(harness),
        tables_(tables),
        map_(map),
        subscription_([this](const ProbeEvent& event) { on_probe(event); }) {
    previous_ = harness_.audio->on_sample;
    harness_.audio->on_sample = [this](const AudioSample& sample) {
      if (previous_) previous_(sample);
      // the model counts its cycles from the first one out of the block reset
      if (sample.index == 0) block_start_ = harness_.cycle - sample.cycle;
      if (sample.index >= static_cast<long>(exact_.size())) exact_.resize(sample.index + 1, 0.0);
      exact_[sample.index] = sample.front_exact;
      known_.resize(exact_.size(), false);
      known_[sample.index] = true;
    };
    smooth_.fill(0.0);
  }

  ~DoubleChain() { harness_.audio->on_sample = previous_; }

  struct Pass {
    uint64_t cycle = 0;
    long newest = -1;
    int step = 0;
    std::array<double, 24> envelope{};
    std::array<double, 24> design{};
    std::array<bool, 24> seen{};
  };

  struct Tally {
    long count = 0;
    double worst_db = 0.0;
    double low = 1e9;
    double high = -1e9;

    void add(double error_db, double envelope) {
      ++count;
      worst_db = std::max(worst_db, error_db);
      low = std::min(low, envelope);
      high = std::max(high, envelope);
    }
  };

  const double floor_log2;
  // the input step that plays, set by the test
  int step = 0;
  std::vector<std::array<Tally, 3>> by_step;

  std::vector<Pass> passes;
  long envelopes_scored = 0;
  std::array<long, 3> scored_by_stream{};
  double envelope_worst_db = 0.0;
  std::string envelope_worst_at = "none";
  double scored_low = 1e9;
  double scored_high = -1e9;
  long envelope_outside = 0;
  double result_worst_db = 0.0;
  std::string problem;
  bool trace = false;

  // every settled envelope, scored or not, by the lowest input in the smoother's memory
  std::array<Tally, kEnvelopeBins> by_lowest{};
  // scored envelopes whose memory lies within 70 dB of a full-scale tone at the band centre
  Tally full_scale_range;
  std::array<double, 3> result_error_power{};
  std::array<long, 3> result_count{};

 private:
  void on_probe(const ProbeEvent& event) {
    if (event.point == kProbeAgc) {
      agc_cycles_.push_back(harness_.cycle);
      return;
    }
    if (event.point == kProbeFilterbank) {
      if (event.chan == 0) start_pass();
      if (passes.empty() || event.chan < 0 || event.chan >= 24) return;
      const std::complex<double> exact = result(event.chan);
      const std::complex<double> design_result(static_cast<double>(event.a) * kResultToEnvelope,
                                               static_cast<double>(event.b) * kResultToEnvelope);
      const double design = std::abs(design_result);
      if (std::abs(exact) > std::exp2(floor_log2) && design > 0.0)
        result_worst_db = std::max(result_worst_db, std::fabs(20.0 * std::log10(design / std::abs(exact))));
      if (passes.size() > static_cast<size_t>(memory_passes())) {
        const int stream = stream_of(event.chan);
        result_error_power[stream] += std::norm(design_result - exact);
        ++result_count[stream];
      }
      last_result_[event.chan] = exact;
      if (trace && (event.chan == 0 || event.chan == 20))
        std::printf("pass %zu chan %d newest %ld: design %.1f %.1f, double %.1f %.1f\n", passes.size() - 1, event.chan,
                    passes.back().newest, static_cast<double>(event.a), static_cast<double>(event.b), exact.real(),
                    exact.imag());
      return;
    }
    if (event.point == kProbeEnvelope) {
      if (passes.empty() || event.chan < 0 || event.chan >= 24) return;
      Pass& pass = passes.back();
      const int c = event.chan;
      const double magnitude = std::abs(last_result_[c]);
      // the envelope stops at zero, a whole result of one, and the smoother starts there
      const double half = std::log2(std::max(magnitude, 1.0));
      smooth_[c] += (half - smooth_[c]) * map_.env_alpha / 65536.0;
      pass.envelope[c] = smooth_[c];
      pass.design[c] = static_cast<double>(event.a) / 4096.0;
      pass.seen[c] = true;

      // scored while every input that still weighs in the smoothed value is resolved
      std::deque<double>& recent = recent_[c];
      recent.push_back(half);
      if (static_cast<int>(recent.size()) > memory_passes()) recent.pop_front();
      if (static_cast<int>(recent.size()) < memory_passes()) return;
      const double lowest = *std::min_element(recent.begin(), recent.end());
      const double error_db = std::fabs(pass.design[c] - smooth_[c]) * kDbPerLog2;
      by_lowest[std::clamp(static_cast<int>(lowest), 0, kEnvelopeBins - 1)].add(error_db, smooth_[c]);
      if (lowest < floor_log2) return;
      const int stream = stream_of(c);
      by_step[pass.step][stream].add(error_db, smooth_[c]);
      if (lowest >= kFullScaleEnvelope - kInputRangeDb / kDbPerLog2) full_scale_range.add(error_db, smooth_[c]);
      scored_low = std::min(scored_low, smooth_[c]);
      scored_high = std::max(scored_high, smooth_[c]);
      if (error_db > envelope_worst_db) {
        char text[160];
        std::snprintf(text, sizeof text, "pass %zu channel %d, design %.4f, model %.4f", passes.size() - 1, c,
                      pass.design[c], smooth_[c]);
        envelope_worst_at = text;
      }
      envelope_worst_db = std::max(envelope_worst_db, error_db);
      ++envelopes_scored;
      ++scored_by_stream[stream];
      if (error_db > kLimitDb && ++envelope_outside <= 10) {
        char text[200];
        std::snprintf(text, sizeof text, "envelope of channel %d in pass %zu: design %.4f, double model %.4f (%.2f dB)", c,
                      passes.size() - 1, pass.design[c], smooth_[c], error_db);
        harness_.expect(false, text);
      }
    }
  }

  // the pass reads the newest sample that the tree has written, the last one accepted before its first result
  void start_pass() {
    Pass pass;
    pass.cycle = harness_.cycle;
    extend_streams();
    pass.newest = static_cast<long>(accepted_.size()) - 1;
    pass.step = step;
    passes.push_back(pass);
  }

  void extend_streams() {
    while (next_agc_ < agc_cycles_.size()) {
      if (agc_cycles_[next_agc_] >= block_start_ + kSweepCycles) accepted_.push_back(static_cast<long>(next_agc_));
      ++next_agc_;
    }
    while (x24_.size() < accepted_.size()) {
      const long index = accepted_[x24_.size()];
      if (index >= static_cast<long>(known_.size()) || !known_[index]) {
        if (problem.empty()) problem = "model sample " + std::to_string(index) + " missing at a pass";
        x24_.push_back(0.0);
      } else {
        x24_.push_back(exact_[index] * kSampleToEnvelope);
      }
      const long n = static_cast<long>(x24_.size()) - 1;
      double sum = 0.0;
      for (int k = 0; k < kTreeTaps; ++k) sum += static_cast<double>(tables_.tree[k]) * at(x24_, n - k);
      x12_.push_back(sum / 131072.0);
      sum = 0.0;
      for (int k = 0; k < kTreeTaps; ++k) sum += static_cast<double>(tables_.tree[k]) * at(x12_, n - 2 * k);
      x6_.push_back(sum / 131072.0);
    }
  }

  static double at(const std::vector<double>& stream, long n) { return n >= 0 ? stream[n] : 0.0; }

  // stream code 3 reads the 24k stream
  int stream_of(int c) const {
    const int code = tables_.streams[c] & 3;
    return code == 3 ? 0 : code;
  }

  // passes after which an input weighs less than 2^-12 in the smoothed envelope
  int memory_passes() const {
    const double keep = 1.0 - map_.env_alpha / 65536.0;
    if (keep <= 0.0) return 1;
    return std::max(1, static_cast<int>(std::ceil(-12.0 / std::log2(keep))));
  }

 public:
  // the first passes after RUN start the smoother from zero on a partly filled history
  bool settled(const Pass& pass) const { return &pass - passes.data() >= memory_passes(); }
  int memory() const { return memory_passes(); }
  const std::vector<double>& input() const { return x24_; }

  // the list that plays from a boundary was computed well before it, and passes are at least 6 slots apart
  long pass_before(uint64_t boundary) const {
    long found = -1;
    for (size_t index = 0; index < passes.size(); ++index)
      if (passes[index].cycle + 1000 <= boundary) found = static_cast<long>(index);
    return found;
  }

 private:

  std::complex<double> result(int c) const {
    const long p = passes.back().newest;
    const int code = tables_.streams[c] & 3;
    const int stream = code == 3 ? 0 : code;
    const int stride = 1 << stream;
    const std::vector<double>& x = stream == 0 ? x24_ : stream == 1 ? x12_ : x6_;
    std::complex<double> sum = 0.0;
    for (int j = 0; j < kTaps; ++j) sum += tables_.taps[c][j] * at(x, p - stride * j);
    return sum / 1024.0;
  }

  Harness& harness_;
  const ChainTables& tables_;
  MapDesc map_;
  uint64_t block_start_ = UINT64_MAX / 2;
  std::vector<uint64_t> agc_cycles_;
  size_t next_agc_ = 0;
  ProbeSubscription subscription_;
  std::function<void(const AudioSample&)> previous_;
  std::vector<double> exact_;
  std::vector<bool> known_;
  std::vector<long> accepted_;
  std::vector<double> x24_;
  std::vector<double> x12_;
  std::vector<double> x6_;
  std::array<std::complex<double>, 24> last_result_{};
  std::array<double, 24> smooth_{};
  std::array<std::deque<double>, 24> recent_{};
};

struct LevelScore {
  long scored = 0;
  long startup = 0;
  std::array<long, 3> by_stream{};
  long outside = 0;
  double worst = 0.0;
};

// Every stimulation frame on the link against the level of the double-precision envelope of its pass
LevelScore score_levels(Harness& h, const DoubleChain& chain, const MapDesc& map, const ChainTables& tables,
                        uint64_t from_cycle) {
  LevelScore score;
  const MapDerived derived = derive(map);
  std::array<int, 32> chan_of{};
  chan_of.fill(-1);
  for (int c = 0; c < 24; ++c)
    if (map.chan[c].enable) chan_of[map.chan[c].electrode] = c;

  uint64_t boundary = 0;
  for (const auto& frame : h.frames) {
    if (frame.first_slot()) boundary = frame.start_cycle - kFrameStartPhase;
    if (frame.start_cycle < from_cycle || frame.kind() != kFrameStim || frame.mute_at_start || boundary == 0) continue;
    const long index = chain.pass_before(boundary);
    const DoubleChain::Pass* pass = index >= 0 ? &chain.passes[index] : nullptr;
    const int electrode = frame.electrode();
    if (!pass || electrode >= 24 || chan_of[electrode] < 0) {
      h.expect(false, "stimulation frame at cycle " + std::to_string(frame.start_cycle) + " matches no pass or channel");
      continue;
    }
    const int c = chan_of[electrode];
    if (!pass->seen[c]) continue;
    if (!chain.settled(*pass)) {
      ++score.startup;
      continue;
    }
    const double expected = level_double(map, derived, c, pass->envelope[c]);
    const double error = std::fabs(frame.level() - expected);
    score.worst = std::max(score.worst, error);
    ++score.scored;
    const int code = tables.streams[c] & 3;
    ++score.by_stream[code == 3 ? 0 : code];
    if (error > kLimitSteps && ++score.outside <= 10) {
      char text[200];
      std::snprintf(text, sizeof text, "level of electrode %d at cycle %llu: link %d, double model %.2f", electrode,
                    static_cast<unsigned long long>(frame.start_cycle), frame.level(), expected);
      h.expect(false, text);
    }
  }
  return score;
}

enum class Input { kTone, kNoise };

// What chain_model.py needs to score the run on its own: the double-precision 24 kHz input, the
// passes with the envelopes of the design, and every frame with the pass that its list came from
void write_recording(Harness& h, const std::string& name, const ChainTables& tables, const MapDesc& map,
                     const DoubleChain& chain, const std::vector<std::vector<int>>& required, uint64_t from_cycle) {
  const std::string prefix = h.options.out_dir + "/" + name;
  std::ofstream coefs(prefix + "_coefs.txt");
  for (int c = 0; c < 24; ++c)
    for (int j = 0; j < kTaps / 2; ++j)
      coefs << static_cast<int>(tables.taps[c][j].real()) << " " << static_cast<int>(tables.taps[c][j].imag()) << "\n";
  std::ofstream streams(prefix + "_streams.txt");
  for (int code : tables.streams) streams << code << "\n";
  std::ofstream tree(prefix + "_tree.txt");
  for (int64_t tap : tables.tree) tree << tap << "\n";
  std::ofstream image(prefix + "_map.txt");
  for (uint32_t word : build_image(map)) image << word << "\n";

  std::ofstream samples(prefix + "_samples.txt");
  char text[64];
  for (double value : chain.input()) {
    std::snprintf(text, sizeof text, "%.17g\n", value);
    samples << text;
  }
  std::ofstream passes(prefix + "_passes.csv");
  passes << "pass,cycle,newest,step";
  for (int c = 0; c < 24; ++c) passes << ",env" << c;
  passes << "\n";
  for (size_t index = 0; index < chain.passes.size(); ++index) {
    const DoubleChain::Pass& pass = chain.passes[index];
    passes << index << "," << pass.cycle << "," << pass.newest << "," << pass.step;
    for (int c = 0; c < 24; ++c) passes << "," << (pass.seen[c] ? std::lround(pass.design[c] * 4096.0) : -1);
    passes << "\n";
  }

  std::ofstream frames(prefix + "_frames.csv");
  frames << "start_cycle,slot,kind,first_slot,electrode,level,phase_width,phase_gap,muted,pass\n";
  uint64_t boundary = 0;
  for (const auto& frame : h.frames) {
    if (frame.first_slot()) boundary = frame.start_cycle - kFrameStartPhase;
    if (frame.start_cycle < from_cycle) continue;
    frames << frame.start_cycle << "," << frame.slot << "," << frame.kind() << "," << frame.first_slot() << ","
           << frame.electrode() << "," << frame.level() << "," << frame.phase_width() << "," << frame.phase_gap()
           << "," << frame.mute_at_start << "," << (boundary == 0 ? -1 : chain.pass_before(boundary)) << "\n";
  }
  std::ofstream scoring(prefix + "_scoring.txt");
  std::snprintf(text, sizeof text, "floor %.17g\n", chain.floor_log2);
  scoring << text;
  for (size_t step = 0; step < required.size(); ++step) {
    scoring << "step " << step;
    for (int stream : required[step]) scoring << " " << stream;
    scoring << "\n";
  }
}

// CIS on the odd channels (7 on the 6 kHz stream, 3 on 12 kHz, 2 on 24 kHz) at F = 12, so that a pass
// comes every 12 slots. The filterbank computes the envelope of every channel, enabled or not.
MapDesc accuracy_map(int c_level = 200, double win_base_dbfs = -76.0, double win_width_db = 70.0) {
  MapSpec spec;
  spec.strategy = kCis;
  spec.channels = 24;
  spec.frame_slots = 24;
  spec.t_level = 20;
  spec.c_level = c_level;
  spec.win_base_dbfs = win_base_dbfs;
  spec.win_width_db = win_width_db;
  MapDesc map = make_map(spec);
  int order = 0;
  for (int c = 0; c < 24; ++c) {
    ChanDesc& chan = map.chan[c];
    chan.enable = c % 2 == 1;
    if (chan.enable) chan.order = order++;
    map.elec[chan.electrode].enable = chan.enable;
    map.elec[chan.electrode].rate_limit = 2000;
  }
  map.frame_slots = 12;
  map.agg_rate_limit = 24000;
  map.min_interval = 1;
  map.bf_mode = 0;
  map.input_src = 0;
  map.agc_slope = 0;
  return map;
}

struct InputStep {
  Input input;
  int tone_chan;
  double dbfs;
  long slots;
};

// Eight input levels 10 dB apart from the loudest down over the 70 dB range
std::vector<InputStep> range_steps(Input input, int tone_chan) {
  const double loudest = input == Input::kTone ? kLoudestToneDbfs : kLoudestNoiseDbfs;
  std::vector<InputStep> steps;
  for (int step = 0; step < kInputSteps; ++step)
    steps.push_back({input, tone_chan, loudest - step * kInputRangeDb / (kInputSteps - 1),
                     step == 0 || step == kInputSteps - 1 ? kSlotsEndStep : kSlotsPerStep});
  return steps;
}

// Envelopes are scored down to the floor, and every step must score some on each stream its input reaches
int run_accuracy(Harness& h, const char* name, const MapDesc& map, const std::vector<InputStep>& steps,
                 double floor) {
  const ChainTables tables = load_tables();
  if (!tables.problem.empty()) {
    h.expect(false, std::string(name) + ": " + tables.problem);
    return 1;
  }
  if (!h.audio) {
    h.expect(false, std::string(name) + ": no audio half model in the harness");
    return 1;
  }

  if (steps.empty()) {
    h.expect(false, std::string(name) + ": no input steps");
    return 1;
  }
  const std::string verdict = check_map(map);
  if (!verdict.empty()) {
    h.expect(false, std::string(name) + ": test map fails the checker rule " + verdict);
    return 1;
  }

  auto set_level = [&](const InputStep& step) {
    const double amplitude = std::pow(10.0, step.dbfs / 20.0);
    if (step.input == Input::kTone) h.pdm.source.set_tone(amplitude, band_centre(step.tone_chan));
    else h.pdm.source.set_noise(amplitude, h.options.seed);
  };
  set_level(steps.front());

  const int step_count = static_cast<int>(steps.size());
  DoubleChain chain(h, tables, map, floor, step_count);
  chain.trace = h.arg("accuracy_trace", "0") != "0";
  h.boot();

  h.load_coefficients(tables.words, tables.streams);
  if (!h.commit(map)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");
  const uint64_t scored_from = h.cycle;
  for (int step = 0; step < step_count; ++step) {
    chain.step = step;
    set_level(steps[step]);
    h.run_slots(steps[step].slots);
  }

  const LevelScore levels = score_levels(h, chain, map, tables, scored_from);
  h.expect(chain.problem.empty(), chain.problem.empty() ? "double chain complete" : chain.problem);
  std::printf("%s: %d input steps, %.2f steps per dB, %zu passes, envelopes scored above %.0f\n", name, step_count,
              steps_per_db(map), chain.passes.size(), floor);
  std::printf("ACCURACY %s envelopes: %ld scored (24k %ld, 12k %ld, 6k %ld) with %d passes above %.2f, worst %.3f dB (limit %.1f), "
              "%ld beyond; filterbank results worst %.3f dB\n",
              name, chain.envelopes_scored, chain.scored_by_stream[0], chain.scored_by_stream[1],
              chain.scored_by_stream[2], chain.memory(), chain.floor_log2, chain.envelope_worst_db, kLimitDb, chain.envelope_outside,
              chain.result_worst_db);
  std::printf("%s: worst envelope at %s; scored envelopes span %.2f to %.2f (%.1f dB)\n", name,
              chain.envelope_worst_at.c_str(), chain.scored_low, chain.scored_high,
              (chain.scored_high - chain.scored_low) * kDbPerLog2);
  std::printf("ACCURACY %s levels: %ld scored (24k %ld, 12k %ld, 6k %ld), worst %.2f steps (limit %.0f), %ld beyond; "
              "%ld from the first passes not scored\n",
              name, levels.scored, levels.by_stream[0], levels.by_stream[1], levels.by_stream[2], levels.worst,
              kLimitSteps, levels.outside, levels.startup);

  // scored envelopes by input step and stream, then every settled envelope by the lowest input it remembers
  const char* stream_names[3] = {"24k", "12k", "6k"};
  for (int step = 0; step < step_count; ++step) {
    if (steps[step].input == Input::kTone)
      std::printf("ACCURACY %s step %d, %.0f Hz at %.0f dBFS:", name, step, band_centre(steps[step].tone_chan),
                  steps[step].dbfs);
    else
      std::printf("ACCURACY %s step %d, noise at %.0f dBFS RMS:", name, step, steps[step].dbfs);
    for (int stream = 0; stream < 3; ++stream) {
      const DoubleChain::Tally& tally = chain.by_step[step][stream];
      if (tally.count == 0) std::printf(" %s none,", stream_names[stream]);
      else std::printf(" %s %ld worst %.3f dB (%.2f to %.2f),", stream_names[stream], tally.count, tally.worst_db,
                       tally.low, tally.high);
    }
    std::printf("\n");
  }
  for (int bin = 0; bin < kEnvelopeBins; ++bin) {
    const DoubleChain::Tally& tally = chain.by_lowest[bin];
    if (tally.count > 0)
      std::printf("%s: lowest filter output in memory 2^%d to 2^%d, %ld envelopes, worst %.3f dB\n", name, bin,
                  bin + 1, tally.count, tally.worst_db);
  }
  std::printf("%s: %ld scored envelopes within 70 dB of a full-scale tone (outputs above 2^%.2f), worst %.3f dB\n", name,
              chain.full_scale_range.count, kFullScaleEnvelope - kInputRangeDb / kDbPerLog2,
              chain.full_scale_range.worst_db);
  std::printf("%s: filterbank results against the double chain, error RMS 24k %.2f, 12k %.2f, 6k %.2f LSB\n", name,
              std::sqrt(chain.result_error_power[0] / std::max(1L, chain.result_count[0])),
              std::sqrt(chain.result_error_power[1] / std::max(1L, chain.result_count[1])),
              std::sqrt(chain.result_error_power[2] / std::max(1L, chain.result_count[2])));

  h.expect(chain.envelope_outside == 0, "every envelope within 0.5 dB of the double-precision chain");
  h.expect(levels.outside == 0, "every level on the link within one step of the double-precision chain");
  for (int stream = 0; stream < 3; ++stream)
    h.expect(levels.by_stream[stream] >= 50, std::string("levels scored on channels of the ") + stream_names[stream] +
                                                 " stream");

  // a tone reaches its own stream's channels, the noise all three
  std::vector<std::vector<int>> required(step_count);
  for (int step = 0; step < step_count; ++step) {
    const int code = tables.streams[steps[step].tone_chan] & 3;
    for (int stream = 0; stream < 3; ++stream) {
      if (steps[step].input == Input::kTone && stream != (code == 3 ? 0 : code)) continue;
      required[step].push_back(stream);
      char text[160];
      std::snprintf(text, sizeof text, "envelopes scored on the %s stream in step %d", stream_names[stream], step);
      h.expect(chain.by_step[step][stream].count >= kScoredPerStep, text);
    }
  }
  write_recording(h, name, tables, map, chain, required, scored_from);
  return 0;
}

// Every mode of the beamformer, AGC and input select and every health flag, one map per segment. The
// audio check compares the samples, and here the audio events in the log are held against the model's.
struct AudioSegment {
  const char* name;
  std::function<void(MapDesc&)> configure;
  std::function<void(Harness&)> stimulus;
  std::function<void(Harness&)> midway;
  int parts = 6;
  // applies midway as soon as this holds instead of halfway through
  std::function<bool(Harness&)> switch_when;
};

int test_audio_modes(Harness& h) {
  const ChainTables tables = load_tables();
  if (!tables.problem.empty() || !h.audio) {
    h.expect(false, "audio_modes: " + (tables.problem.empty() ? std::string("no audio half model") : tables.problem));
    return 1;
  }
  MapSpec spec = cis_spec(8, 8);
  const MapDesc base = make_map(spec);

  std::vector<AudioEvent> model_events;
  std::map<int, long> event_kinds;
  std::array<long, 3> mode_samples{};
  uint32_t flags_seen = 0;
  const bool trace = h.arg("audio_trace", "0") != "0";
  h.audio->on_event = [&](const AudioEvent& event) {
    if (trace) std::printf("model event 0x%02X arg 0x%X slot %ld\n", event.code, event.arg, event.slot);
    model_events.push_back(event);
    if (event.code == kAudioMicFlags) flags_seen |= event.arg;
    ++event_kinds[(event.code << 8) | (event.code == kAudioBfReset || event.code == kAudioI2sSlip ? event.arg : 0)];
  };
  auto previous_sample = h.audio->on_sample;
  h.audio->on_sample = [&](const AudioSample& sample) {
    if (previous_sample) previous_sample(sample);
    ++mode_samples[std::clamp(sample.bf_mode, 0, 2)];
  };

  h.pdm.source.set_tone(0.25, 900.0);
  h.pdm.rear.delay_seconds = 30e-6;
  h.i2s.source.set_tone(0.2, 1700.0);

  // the coarse levels move by 1/256 per slot and still rise after the boot, so the mismatch comes
  // first, and the rear gain comes back as soon as the flag sets
  const std::vector<AudioSegment> segments = {
      {"rear microphone quieter, then level again",
       [](MapDesc& m) {
         m.mic_mismatch = 4;
         m.mic_mismatch_hold = 0;
         m.mic_recovery_hold = 3;
       },
       [](Harness& harness) { harness.pdm.rear.gain = 0.01; },
       [](Harness& harness) { harness.pdm.rear.gain = 1.0; },
       12,
       [](Harness& harness) { return (harness.audio->mic_flags() >> kMicMismatch) & 1; }},
      {"AGC on the microphones",
       [](MapDesc& m) {
         m.agc_threshold = 13 * 4096;
         m.agc_slope = 160;
         m.agc_fast_attack = 1;
         m.agc_fast_release = 4;
         m.agc_slow_attack = 5;
         m.agc_slow_release = 9;
       },
       [](Harness& harness) { harness.pdm.source.amplitude = 0.02; }},
      {"AGC on aux",
       [](MapDesc& m) {
         m.input_src = 1;
         m.agc_threshold = 12 * 4096 + 1000;
         m.agc_slope = 255;
         m.agc_fast_attack = 0;
         m.agc_fast_release = 3;
         m.agc_slow_attack = 7;
         m.agc_slow_release = 12;
       },
       [](Harness& harness) { harness.pdm.source.amplitude = 0.3; }},
      {"mix",
       [](MapDesc& m) {
         m.input_src = 2;
         m.mix_aux_weight = 96;
         m.agc_threshold = -4096;
         m.agc_slope = 64;
         m.agc_fast_attack = 2;
         m.agc_fast_release = 2;
         m.agc_slow_attack = 2;
         m.agc_slow_release = 2;
       },
       nullptr},
      {"fixed beamformer",
       [](MapDesc& m) {
         m.bf_mode = 1;
         m.bf_fir = {20000, -6000, 3000, 0, -1000, 500, 0, 100};
       },
       nullptr},
      {"adaptive beamformer",
       [](MapDesc& m) {
         m.bf_mode = 2;
         m.bf_mu = 200;
         m.bf_fir = {26000, 4000, -2000, 0, 0, 0, 0, 0};
         m.bf_tap_bound = 0;
         m.bf_div_margin = 0x0200;
         m.bf_div_hold = 3;
       },
       [](Harness& harness) { harness.pdm.source.set_noise(0.1, 5); },
       nullptr},
      {"adaptive, front capsule dies",
       [](MapDesc& m) {
         m.bf_mode = 2;
         m.bf_mu = 32;
         m.bf_fir = {0, 0, 0, 0, 0, 0, 0, 0};
         m.bf_tap_bound = 0;
         m.bf_div_margin = 0x0100;
         m.bf_div_hold = 2;
       },
       [](Harness& harness) { harness.pdm.source.set_tone(0.25, 900.0); },
       [](Harness& harness) { harness.pdm.front.dead_capsule = true; }},
      {"adaptive with a tap bound",
       [](MapDesc& m) {
         m.bf_mode = 2;
         m.bf_mu = 255;
         m.bf_fir = {16000, 0, 0, 0, 0, 0, 0, -3000};
         m.bf_tap_bound = 0x0300;
         m.bf_div_hold = 0;
       },
       nullptr},
      {"front microphone stuck",
       [](MapDesc& m) {
         m.bf_mode = 2;
         m.bf_mu = 64;
         m.mic_stuck_clocks = 300;
         m.mic_recovery_hold = 3;
       },
       [](Harness& harness) {
         harness.pdm.source.set_tone(0.25, 900.0);
         harness.pdm.front.dead_capsule = false;
         harness.pdm.front.stuck = true;
       }},
      {"both microphones stuck",
       [](MapDesc& m) {
         m.mic_stuck_clocks = 300;
         m.mic_recovery_hold = 2;
       },
       [](Harness& harness) { harness.pdm.rear.stuck = true; }},
      // A codec that stops raises no slip. At twice the rate it refills the 48 words in 24 slots and
      // then lifts the fill from 32 above 46 within about 15 more, so it drops. At half the rate the
      // fill then falls from 46 below 17 in about 60 slots, so it repeats.
      {"codec stops, then runs at twice the rate",
       [](MapDesc& m) {
         m.input_src = 2;
         m.mix_aux_weight = 200;
         m.mic_recovery_hold = 2;
       },
       [](Harness& harness) {
         harness.pdm.front.stuck = false;
         harness.pdm.rear.stuck = false;
         harness.i2s.enabled = false;
       },
       [](Harness& harness) {
         harness.i2s.enabled = true;
         harness.i2s.sck_half = 10;
       },
       10},
      {"codec at half the rate",
       [](MapDesc& m) {
         m.input_src = 2;
         m.mix_aux_weight = 200;
         m.mic_recovery_hold = 2;
       },
       [](Harness& harness) { harness.i2s.sck_half = 40; },
       nullptr,
       8},
      {"rear microphone saturated",
       [](MapDesc& m) {
         m.bf_mode = 1;
         m.bf_fir = {8000, 0, 0, 0, 0, 0, 0, 0};
         m.mic_sat_level = 3000;
         m.mic_sat_count = 2;
         m.mic_recovery_hold = 4;
       },
       [](Harness& harness) {
         harness.i2s.sck_half = 20;
         harness.pdm.front.gain = 0.05;
       }},
  };

  h.boot();
  h.load_coefficients(tables.words, tables.streams);
  if (!h.commit(base)) return 1;
  h.start_run();
  h.expect(h.wait_for_stim(40 * kMs), "stimulation starts");

  long log_entries = 0;
  size_t model_next = 0;
  auto compare_log = [&]() {
    const int count = static_cast<int>(h.read(kRegEventCount) & 0x3F);
    for (int i = 0; i < count; ++i) {
      const uint32_t time = h.read(kRegEventTime);
      const uint32_t data = h.read(kRegEventData);
      const int code = static_cast<int>(data >> 24);
      if (code < kAudioMicFlags || code > kAudioBfReset) continue;
      ++log_entries;
      char text[200];
      if (model_next >= model_events.size()) {
        std::snprintf(text, sizeof text, "log entry 0x%02X arg 0x%X at slot %u not raised by the model", code,
                      data & 0xFFFFFF, time);
        h.expect(false, text);
        continue;
      }
      const AudioEvent& event = model_events[model_next++];
      std::snprintf(text, sizeof text, "log entry 0x%02X arg 0x%X at slot %u, model 0x%02X arg 0x%X at slot %ld", code,
                    data & 0xFFFFFF, time, event.code, event.arg, event.slot);
      // the control unit takes an event after the slot tick, when TIMESTAMP already counts that tick
      h.expect(code == event.code && (data & 0xFFFFFF) == event.arg && static_cast<long>(time) == event.slot + 1, text);
    }
  };

  for (const auto& segment : segments) {
    MapDesc map = base;
    segment.configure(map);
    if (segment.stimulus) segment.stimulus(h);
    if (!h.commit(map)) return 1;
    bool switched = !segment.midway;
    for (int slot = 0; slot < 12 * segment.parts; ++slot) {
      const bool due = segment.switch_when ? segment.switch_when(h) : slot == 6 * segment.parts;
      if (!switched && due) {
        if (trace) std::printf("%s: switch after %d slots\n", segment.name, slot);
        segment.midway(h);
        switched = true;
      }
      h.run_slots(1);
      if (slot % 12 == 11) compare_log();
    }
    std::printf("audio_modes: %s, %zu model events so far\n", segment.name, model_events.size());
  }
  h.pdm.front.gain = 1.0;
  h.run_slots(4);
  compare_log();
  h.expect(model_next == model_events.size(), "every audio event of the model reached the log");

  std::printf("audio_modes: %ld audio log entries compared; samples omni %ld, fixed %ld, adaptive %ld; events:",
              log_entries, mode_samples[0], mode_samples[1], mode_samples[2]);
  for (const auto& kind : event_kinds) std::printf(" 0x%02X/%d %ld", kind.first >> 8, kind.first & 0xFF, kind.second);
  std::printf("\n");
  h.expect(mode_samples[1] > 50 && mode_samples[2] > 50, "fixed and adaptive samples compared");
  h.expect((flags_seen & 0xFF) == 0xFF, "every microphone flag and both exclusions raised");
  h.expect(event_kinds[(kAudioI2sSlip << 8) | 0] > 0 && event_kinds[(kAudioI2sSlip << 8) | 1] > 0,
           "both kinds of I2sSlip raised");
  h.expect(event_kinds[kAudioMicFlags << 8] > 0 && event_kinds[kAudioMicsBothOut << 8] > 0 &&
               event_kinds[(kAudioBfReset << 8) | 1] > 0 && event_kinds[(kAudioBfReset << 8) | 2] > 0,
           "MicFlags, MicsBothOut and both kinds of BfReset raised");
  h.audio->on_event = nullptr;
  h.audio->on_sample = previous_sample;
  return 0;
}

int test_accuracy_tone_6k(Harness& h) {
  return run_accuracy(h, "accuracy_tone_6k", accuracy_map(), range_steps(Input::kTone, 7), kResultFloor);
}

int test_accuracy_tone_12k(Harness& h) {
  return run_accuracy(h, "accuracy_tone_12k", accuracy_map(), range_steps(Input::kTone, 17), kResultFloor);
}

int test_accuracy_tone_24k(Harness& h) {
  return run_accuracy(h, "accuracy_tone_24k", accuracy_map(), range_steps(Input::kTone, 22), kResultFloor);
}

int test_accuracy_noise(Harness& h) {
  return run_accuracy(h, "accuracy_noise", accuracy_map(), range_steps(Input::kNoise, 0), kResultFloor);
}

// The range that the design resolves, filter outputs within 70 dB of a full-scale tone at the band
// centre. The noise comes first, then a tone on each stream at three levels. A channel's first step
// runs 200 slots so that the smoother's memory fills with the new input.
int test_accuracy_resolved(Harness& h) {
  std::vector<InputStep> steps = {{Input::kNoise, 0, kLoudestNoiseDbfs, kSlotsEndStep},
                                  {Input::kNoise, 0, kLoudestNoiseDbfs - 20.0, kSlotsPerStep}};
  for (int chan : {7, 17, 22})
    for (double dbfs : {-6.0, -36.0, -66.0})
      steps.push_back({Input::kTone, chan, dbfs, (dbfs == -6.0 || (chan == 22 && dbfs == -66.0)) ? kSlotsEndStep : kSlotsPerStep});
  const double floor = std::exp2(kFullScaleEnvelope - kInputRangeDb / kDbPerLog2);
  return run_accuracy(h, "accuracy_resolved", accuracy_map(), steps, floor);
}

// A window at the loudness slope bound (C - T = 200 over 12.55 dB, 15.9 steps per dB) at the bottom of
// the 70 dB range, with a tone 70 dB below full scale in its middle. The error budget claims a third of
// a step there, and the samples' rounding is largest against the envelope here.
int test_accuracy_bound_low(Harness& h) {
  const MapDesc map = accuracy_map(220, -76.0, 12.55);
  if (steps_per_db(map) < 15.5) {
    h.expect(false, "accuracy_bound_low: map is not at the slope bound");
    return 1;
  }
  return run_accuracy(h, "accuracy_bound_low", map, {{Input::kTone, 7, -70.0, 600}}, kResultFloor);
}

}  // namespace

const std::vector<TestEntry>& accuracy_test_table() {
  static const std::vector<TestEntry> table = {
      {"accuracy_tone_6k", test_accuracy_tone_6k, 16000000},
      {"accuracy_tone_12k", test_accuracy_tone_12k, 16000000},
      {"accuracy_tone_24k", test_accuracy_tone_24k, 16000000},
      {"accuracy_noise", test_accuracy_noise, 16000000},
      {"accuracy_bound_low", test_accuracy_bound_low, 16000000},
      {"accuracy_resolved", test_accuracy_resolved, 16000000},
      {"audio_modes", test_audio_modes, 8000000},
  };
  return table;
}

}  // namespace blw
