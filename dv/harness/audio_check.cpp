// Sample-by-sample comparison of the audio half against its bit-true model
#include "audio_check.h"

#include <algorithm>
#include <array>
#include <climits>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>

#include "blw_audio_model.h"
#include "harness.h"
#include "probe.h"

namespace blw {

namespace {

constexpr int kAudioPoints = 5;
constexpr int kReportLimit = 10;
const char* const kPointNames[kAudioPoints] = {"front", "rear", "aux", "beamformer", "AGC"};

struct Observation {
  int64_t value = 0;
  uint64_t cycle = 0;
  long slot = 0;
  long index = 0;
};

class AudioCheck {
 public:
  explicit AudioCheck(Harness& harness)
      : harness_(harness), subscription_([this](const ProbeEvent& event) { on_probe(event); }) {
    if (!harness_.audio) return;
    harness_.audio->on_sample = [this](const AudioSample& sample) { on_model(sample); };
    harness_.audio->on_reset = [this] { flush(); };
    trace_ = harness_.arg("audio_trace", "0") != "0";
  }

  void finish() {
    if (!harness_.audio) {
      harness_.expect(false, "audio half model missing, no audio comparison ran");
      return;
    }
    long compared = 0;
    for (int p = 0; p < kAudioPoints; ++p) {
      compared += compared_[p];
      // the last sample or two can still be in flight in either
      const size_t left = std::max(model_[p].size(), design_[p].size());
      if (left > 2) {
        harness_.expect(false, std::string("audio ") + kPointNames[p] + ": " + std::to_string(model_[p].size()) +
                                   " model and " + std::to_string(design_[p].size()) + " design samples unpaired");
      }
    }
    if (compared == 0) {
      std::printf("AUDIO no audio samples left the design\n");
      return;
    }
    std::printf("AUDIO compared %ld samples (front %ld, rear %ld, aux %ld, beamformer %ld, AGC %ld), "
                "%ld differ, cycle offset design - model %lld to %lld\n",
                compared, compared_[0], compared_[1], compared_[2], compared_[3], compared_[4], mismatches_,
                static_cast<long long>(offset_low_), static_cast<long long>(offset_high_));
    if (compared_[4] > 0) harness_.expect(offset_low_ == 0 && offset_high_ == 0, "audio samples leave at the model's cycles");
  }

 private:
  void on_model(const AudioSample& sample) {
    const AudioTiming& timing = harness_.audio->timing();
    const uint64_t agc_cycle = harness_.cycle;
    const uint64_t beam_cycle = agc_cycle - static_cast<uint64_t>(timing.agc_latency);
    const uint64_t front_cycle = beam_cycle - static_cast<uint64_t>(timing.beam_latency);
    const std::array<int64_t, kAudioPoints> values = {sample.front, sample.rear, sample.aux, sample.beam, sample.out};
    const std::array<uint64_t, kAudioPoints> cycles = {front_cycle, front_cycle, front_cycle, beam_cycle, agc_cycle};
    for (int p = 0; p < kAudioPoints; ++p) {
      model_[p].push_back({values[p], cycles[p], sample.slot, sample.index});
      match(p);
    }
  }

  void on_probe(const ProbeEvent& event) {
    const int p = static_cast<int>(event.point);
    if (p < 0 || p >= kAudioPoints) return;
    design_[p].push_back({event.a, harness_.cycle, 0, 0});
    match(p);
  }

  void match(int p) {
    while (!model_[p].empty() && !design_[p].empty()) {
      const Observation expected = model_[p].front();
      const Observation got = design_[p].front();
      model_[p].pop_front();
      design_[p].pop_front();
      ++compared_[p];
      if (trace_ && p == 0)
        std::printf("audio front %ld slot %ld: model %lld at %llu, design %lld at %llu\n", expected.index, expected.slot,
                    static_cast<long long>(expected.value), static_cast<unsigned long long>(expected.cycle),
                    static_cast<long long>(got.value), static_cast<unsigned long long>(got.cycle));
      const int64_t offset = static_cast<int64_t>(got.cycle) - static_cast<int64_t>(expected.cycle);
      offset_low_ = std::min(offset_low_, offset);
      offset_high_ = std::max(offset_high_, offset);
      if (got.value == expected.value) continue;
      ++mismatches_;
      char text[200];
      std::snprintf(text, sizeof text, "audio %s sample %ld (slot %ld): design %lld, model %lld",
                    kPointNames[p], expected.index, expected.slot, static_cast<long long>(got.value),
                    static_cast<long long>(expected.value));
      if (mismatches_ <= kReportLimit) harness_.expect(false, text);
      else harness_.expect(false, "audio samples differ from the model");
    }
  }

  void flush() {
    if (trace_) std::printf("audio reset at cycle %llu\n", static_cast<unsigned long long>(harness_.cycle));
    for (int p = 0; p < kAudioPoints; ++p) {
      model_[p].clear();
      design_[p].clear();
    }
  }

  Harness& harness_;
  ProbeSubscription subscription_;
  std::array<std::deque<Observation>, kAudioPoints> model_;
  std::array<std::deque<Observation>, kAudioPoints> design_;
  std::array<long, kAudioPoints> compared_{};
  long mismatches_ = 0;
  bool trace_ = false;
  int64_t offset_low_ = INT64_MAX;
  int64_t offset_high_ = INT64_MIN;
};

std::map<Harness*, std::unique_ptr<AudioCheck>>& checks() {
  static std::map<Harness*, std::unique_ptr<AudioCheck>> instance;
  return instance;
}

}  // namespace

void audio_check_attach(Harness& harness) { checks()[&harness] = std::make_unique<AudioCheck>(harness); }

void audio_check_finish(Harness& harness) {
  auto found = checks().find(&harness);
  if (found == checks().end()) return;
  found->second->finish();
  checks().erase(found);
}

}  // namespace blw
