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

#include "blw_ac_model.h"
#include "blw_audio_model.h"
#include "harness.h"
#include "probe.h"

namespace blw {

namespace {

constexpr int kAudioPoints = 5;
constexpr int kReportLimit = 10;
const char* const kPointNames[kAudioPoints] = {"front", "rear", "aux", "beamformer", "AGC"};
// the first point behind the cancellers
constexpr int kAfterCancellers = 3;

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
      if (left > 2 && !(outside_ && p >= kAfterCancellers)) {
        harness_.expect(false, std::string("audio ") + kPointNames[p] + ": " + std::to_string(model_[p].size()) +
                                   " model and " + std::to_string(design_[p].size()) + " design samples unpaired");
      }
    }
    if (compared == 0) {
      std::printf("AUDIO no audio samples left the design\n");
      return;
    }
    std::printf("AUDIO compared %ld samples (front %ld, rear %ld, aux %ld, beamformer %ld, AGC %ld), "
                "%ld differ, cycle offset design - model %lld to %lld%s\n",
                compared, compared_[0], compared_[1], compared_[2], compared_[3], compared_[4], mismatches_,
                static_cast<long long>(offset_low_), static_cast<long long>(offset_high_),
                outside_ ? ", beamformer and AGC not compared after the test planted an acoustic cause" : "");
    if (compared_[4] > 0) harness_.expect(offset_low_ == 0 && offset_high_ == 0, "audio samples leave at the model's cycles");
  }

 private:
  // An acoustic cause that the model does not know reaches the beamformer through the
  // cancellers, so from its declaration the beamformer and AGC outputs are not compared.
  bool after_cancellers(int p) {
    if (p < kAfterCancellers || harness_.cycle < harness_.reference.acoustic_outside_from()) return false;
    if (!outside_) {
      outside_ = true;
      for (int q = kAfterCancellers; q < kAudioPoints; ++q) {
        model_[q].clear();
        design_[q].clear();
      }
    }
    return true;
  }

  void on_model(const AudioSample& sample) {
    const AudioTiming& timing = harness_.audio->timing();
    const uint64_t agc_cycle = harness_.cycle;
    const uint64_t beam_cycle = agc_cycle - static_cast<uint64_t>(timing.agc_latency);
    const uint64_t front_cycle = beam_cycle - static_cast<uint64_t>(timing.beam_latency);
    const std::array<int64_t, kAudioPoints> values = {sample.front, sample.rear, sample.aux, sample.beam, sample.out};
    const std::array<uint64_t, kAudioPoints> cycles = {front_cycle, front_cycle, front_cycle, beam_cycle, agc_cycle};
    for (int p = 0; p < kAudioPoints; ++p) {
      if (after_cancellers(p)) continue;
      model_[p].push_back({values[p], cycles[p], sample.slot, sample.index});
      match(p);
    }
  }

  void on_probe(const ProbeEvent& event) {
    const int p = static_cast<int>(event.point);
    if (p < 0 || p >= kAudioPoints || after_cancellers(p)) return;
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
  bool outside_ = false;
  int64_t offset_low_ = INT64_MAX;
  int64_t offset_high_ = INT64_MIN;
};

// The acoustic path against its bit-true model: the cancelled microphone samples, the 24 kHz
// receiver samples, and rcv_en_o and rcv_pdm_o in every cycle
class ReceiverCheck {
 public:
  explicit ReceiverCheck(Harness& harness)
      : harness_(harness), subscription_([this](const ProbeEvent& event) { on_probe(event); }) {
    if (!harness_.audio) return;
    auto previous_sample = harness_.audio->on_sample;
    harness_.audio->on_sample = [this, previous_sample](const AudioSample& sample) {
      if (previous_sample) previous_sample(sample);
      on_model(sample);
    };
    auto previous_reset = harness_.audio->on_reset;
    harness_.audio->on_reset = [this, previous_reset] {
      if (previous_reset) previous_reset();
      flush();
    };
    harness_.on_receiver_ports = [this](int bit, int enable) { on_cycle(bit, enable); };
    // a listener, so that a test may still pop the model's receiver samples for checks of its own
    harness_.audio->acoustic().on_receiver_sample = [this](const acoustic::ReceiverSample& sample) {
      on_receiver_sample(sample);
    };
  }

  void finish() {
    if (!harness_.audio) return;
    for (int s = 0; s < kStreams; ++s) {
      const size_t left = std::max(model_[s].size(), design_[s].size());
      if (left > 2 && !outside_)
        harness_.expect(false, std::string(kStreamNames[s]) + ": " + std::to_string(model_[s].size()) + " model and " +
                                   std::to_string(design_[s].size()) + " design samples unpaired");
    }
    std::printf("RECEIVER compared %ld receiver samples (%ld differ, cycle offset design - model %s), %ld cancelled "
                "microphone samples (%ld differ, offset %s), rcv_en_o and rcv_pdm_o in %ld cycles (%ld and %ld "
                "differ)%s\n",
                compared_[kReceiver], mismatches_[kReceiver], offsets(kReceiver).c_str(),
                compared_[kFront] + compared_[kRear], mismatches_[kFront] + mismatches_[kRear], offsets(kFront).c_str(),
                port_cycles_, enable_mismatches_, bit_mismatches_,
                outside_ ? ", not compared after the test planted an acoustic cause, a map CRC fault or a watchdog expiry"
                         : "");
    if (harness_.acoustic_on && compared_[kReceiver] == 0 && !outside_)
      harness_.expect(false, "no receiver sample compared with the acoustic model while the path was on");
    if (harness_.acoustic_on && port_cycles_ == 0 && !outside_)
      harness_.expect(false, "rcv_en_o and rcv_pdm_o never compared with the acoustic model while the path was on");
    for (int s = 0; s < kStreams; ++s)
      if (compared_[s] > 0)
        harness_.expect(offset_low_[s] == 0 && offset_high_[s] == 0,
                        std::string(kStreamNames[s]) + " samples leave at the model's cycles");
  }

 private:
  enum Stream { kFront = 0, kRear = 1, kReceiver = 2, kStreams = 3 };
  static constexpr const char* kStreamNames[kStreams] = {"cancelled front", "cancelled rear", "receiver"};

  void on_model(const AudioSample& sample) {
    if (outside_) return;
    const AudioTiming& timing = harness_.audio->timing();
    const uint64_t beam_cycle = harness_.cycle - static_cast<uint64_t>(timing.agc_latency);
    // the cancelled samples leave one cycle after the microphone samples
    const uint64_t cancelled_cycle = beam_cycle - static_cast<uint64_t>(timing.beam_latency) + 1;
    model_[kFront].push_back({sample.front_out, cancelled_cycle, sample.slot, sample.index});
    model_[kRear].push_back({sample.rear_out, cancelled_cycle, sample.slot, sample.index});
    match(kFront);
    match(kRear);
  }

  void on_probe(const ProbeEvent& event) {
    int stream = -1;
    if (event.point == kProbeAfcFront) stream = kFront;
    else if (event.point == kProbeAfcRear) stream = kRear;
    else if (event.point == kProbeRcvSample) stream = kReceiver;
    if (stream < 0 || outside_) return;
    design_[stream].push_back({event.a, harness_.cycle, 0, 0});
    match(stream);
  }

  // runs after the reference model has clocked this cycle
  void on_cycle(int bit, int enable) {
    const uint64_t now = harness_.cycle;
    // A planted map CRC fault or watchdog expiry mutes the receiver at a cycle that the model
    // does not know, and the model cannot see the clear either.
    const bool receiver_mute_outside = harness_.reference.outside_causes() & (kCauseMapCrc | kCauseWatchdog);
    if (!outside_ && (now >= harness_.reference.acoustic_outside_from() || receiver_mute_outside)) {
      outside_ = true;
      flush();
    }
    const acoustic::AcModel& model = harness_.audio->acoustic();
    const bool clocked = model.cycle() != last_model_cycle_;
    last_model_cycle_ = model.cycle();
    if (clocked && predicted_ && !outside_) {
      ++port_cycles_;
      if (enable != predicted_enable_ && ++enable_mismatches_ <= kReportLimit)
        harness_.expect(false, "rcv_en_o " + std::to_string(enable) + " in cycle " + std::to_string(now) +
                                   ", the acoustic model gives " + std::to_string(predicted_enable_));
      if (bit != predicted_bit_ && ++bit_mismatches_ <= kReportLimit)
        harness_.expect(false, "rcv_pdm_o " + std::to_string(bit) + " in cycle " + std::to_string(now) +
                                   ", the acoustic model gives " + std::to_string(predicted_bit_));
    }
    predicted_ = clocked;
    predicted_enable_ = model.rcv_en();
    predicted_bit_ = model.rcv_pdm();
  }

  // the model gives the sample while the reference model clocks this cycle
  void on_receiver_sample(const acoustic::ReceiverSample& sample) {
    if (outside_) return;
    model_[kReceiver].push_back({sample.value, harness_.cycle, 0, sample.index});
    match(kReceiver);
  }

  void match(int s) {
    while (!model_[s].empty() && !design_[s].empty()) {
      const Observation expected = model_[s].front();
      const Observation got = design_[s].front();
      model_[s].pop_front();
      design_[s].pop_front();
      ++compared_[s];
      const int64_t offset = static_cast<int64_t>(got.cycle) - static_cast<int64_t>(expected.cycle);
      offset_low_[s] = std::min(offset_low_[s], offset);
      offset_high_[s] = std::max(offset_high_[s], offset);
      if (got.value == expected.value) continue;
      if (++mismatches_[s] <= kReportLimit)
        harness_.expect(false, std::string(kStreamNames[s]) + " sample " + std::to_string(expected.index) + ": design " +
                                   std::to_string(got.value) + ", model " + std::to_string(expected.value));
      else
        harness_.expect(false, std::string(kStreamNames[s]) + " samples differ from the model");
    }
  }

  void flush() {
    for (int s = 0; s < kStreams; ++s) {
      model_[s].clear();
      design_[s].clear();
    }
    predicted_ = false;
  }

  std::string offsets(int s) const {
    if (compared_[s] == 0) return "none";
    if (offset_low_[s] == offset_high_[s]) return std::to_string(offset_low_[s]);
    return std::to_string(offset_low_[s]) + " to " + std::to_string(offset_high_[s]);
  }

  Harness& harness_;
  ProbeSubscription subscription_;
  std::array<std::deque<Observation>, kStreams> model_;
  std::array<std::deque<Observation>, kStreams> design_;
  std::array<long, kStreams> compared_{};
  std::array<long, kStreams> mismatches_{};
  std::array<int64_t, kStreams> offset_low_{INT64_MAX, INT64_MAX, INT64_MAX};
  std::array<int64_t, kStreams> offset_high_{INT64_MIN, INT64_MIN, INT64_MIN};
  bool outside_ = false;
  uint64_t last_model_cycle_ = UINT64_MAX;
  bool predicted_ = false;
  int predicted_enable_ = 0;
  int predicted_bit_ = 0;
  long port_cycles_ = 0;
  long enable_mismatches_ = 0;
  long bit_mismatches_ = 0;
};

struct Checks {
  std::unique_ptr<AudioCheck> audio;
  std::unique_ptr<ReceiverCheck> receiver;
};

std::map<Harness*, Checks>& checks() {
  static std::map<Harness*, Checks> instance;
  return instance;
}

}  // namespace

void audio_check_attach(Harness& harness) {
  Checks& entry = checks()[&harness];
  entry.audio = std::make_unique<AudioCheck>(harness);
  entry.receiver = std::make_unique<ReceiverCheck>(harness);
}

void audio_check_finish(Harness& harness) {
  auto found = checks().find(&harness);
  if (found == checks().end()) return;
  found->second.audio->finish();
  found->second.receiver->finish();
  checks().erase(found);
}

}  // namespace blw
