// Acoustic signal sources and the microphone and codec models
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <functional>
#include <random>
#include <vector>

namespace blw {

constexpr double kClockHz = 61.44e6;
constexpr double kPi = 3.14159265358979323846;

struct Source {
  enum Kind { kSilence, kTone, kNoise, kDc };
  Kind kind = kSilence;
  double amplitude = 0.0;
  double frequency = 1000.0;
  double onset_seconds = -1.0;
  uint32_t seed = 1;

  void set_tone(double amplitude_fs, double hz) {
    kind = kTone;
    amplitude = amplitude_fs;
    frequency = hz;
  }

  // speech-shaped noise: white noise through a one-pole low-pass near 500 Hz, made at 24 kHz
  void set_noise(double amplitude_rms, uint32_t noise_seed) {
    kind = kNoise;
    amplitude = amplitude_rms;
    seed = noise_seed;
    noise_.clear();
    std::mt19937 generator(seed);
    std::normal_distribution<double> normal(0.0, 1.0);
    const double pole = std::exp(-2.0 * kPi * 500.0 / 24000.0);
    double state = 0.0;
    const double scale = std::sqrt((1.0 + pole) / (1.0 - pole));
    for (int i = 0; i < 24000 * 4; ++i) {
      state = pole * state + (1.0 - pole) * normal(generator);
      noise_.push_back(std::clamp(state * scale * amplitude, -0.6, 0.6));
    }
  }

  double value(double seconds) const {
    if (onset_seconds >= 0.0 && seconds < onset_seconds) return 0.0;
    switch (kind) {
      case kTone:
        return amplitude * std::sin(2.0 * kPi * frequency * seconds);
      case kDc:
        return amplitude;
      case kNoise: {
        if (noise_.empty() || seconds < 0.0) return 0.0;
        const double position = seconds * 24000.0;
        const size_t index = static_cast<size_t>(position);
        const double fraction = position - static_cast<double>(index);
        const double a = noise_[index % noise_.size()];
        const double b = noise_[(index + 1) % noise_.size()];
        return a + (b - a) * fraction;
      }
      default:
        return 0.0;
    }
  }

 private:
  std::vector<double> noise_;
};

// Second-order sigma-delta modulator of one capsule
struct PdmMic {
  double delay_seconds = 0.0;
  double gain = 1.0;
  bool stuck = false;
  int stuck_level = 1;
  bool dead_capsule = false;
  // when set, the capsule hears this signal instead of the pair's source, for scenes with several sources
  std::function<double(double)> signal;
  // sound that reaches the capsule on top of the scene, such as the receiver's through a feedback path
  std::function<double(double)> added;
  double first = 0.0;
  double second = 0.0;
  int output = 0;

  int next(const Source& source, double seconds) {
    if (stuck) return stuck_level;
    const double scene = signal ? signal(seconds) : source.value(seconds - delay_seconds);
    const double heard = added ? scene + added(seconds) : scene;
    const double input = dead_capsule ? 0.0 : std::clamp(gain * heard, -0.7, 0.7);
    const double feedback = output ? 1.0 : -1.0;
    first += 0.5 * (input - feedback);
    second += 0.5 * (first - feedback);
    output = second >= 0.0 ? 1 : 0;
    return output;
  }
};

// Stereo PDM pair on one data line: the front capsule drives after the rising edge of the clock,
// the rear after the falling edge, each a few cycles late like a real capsule
struct PdmPair {
  PdmMic front;
  PdmMic rear;
  Source source;
  int drive_delay = 3;
  int line = 0;
  int last_clock = 0;
  long rise_count = 0;
  uint64_t pending_cycle = 0;
  int pending_value = 0;
  bool pending = false;

  void observe_clock(int clock, uint64_t cycle) {
    if (clock != last_clock) {
      const double seconds = static_cast<double>(cycle) / kClockHz;
      pending_value = clock ? front.next(source, seconds) : rear.next(source, seconds);
      pending_cycle = cycle + static_cast<uint64_t>(drive_delay);
      pending = true;
      if (clock) ++rise_count;
    }
    last_clock = clock;
  }

  int drive(uint64_t cycle) {
    if (pending && cycle >= pending_cycle) {
      line = pending_value;
      pending = false;
    }
    return line;
  }
};

// I2S codec as clock master, 24-bit samples left-justified in 32-bit slots, locked to our clock.
// The rate is set by sck_half (20 is the nominal 24 kHz frame) and edge_offset moves every edge
// later by that many cycles, so a test can place the words at any slot phase.
struct I2sCodec {
  Source source;
  bool enabled = true;
  int sck_half = 20;
  int edge_offset = 0;
  int sck = 0;
  int ws = 0;
  int sd = 0;
  long bit_index = 0;
  int32_t word = 0;
  // called with every left word as the codec starts to send it
  std::function<void(int32_t)> on_word;

  void step(uint64_t cycle) {
    if (!enabled) return;
    const uint64_t half = static_cast<uint64_t>(sck_half);
    const uint64_t offset = static_cast<uint64_t>(((edge_offset % sck_half) + sck_half) % sck_half);
    if ((cycle + half - offset) % half != 0) return;
    sck = !sck;
    if (sck) return;
    // data and word select change on the falling edge, the MSB one clock after word select
    const int position = static_cast<int>(bit_index % 64);
    ws = position >= 32 ? 1 : 0;
    const int slot_bit = (position + 63) % 32;
    if (position % 32 == 1) {
      const double seconds = static_cast<double>(cycle) / kClockHz;
      word = static_cast<int32_t>(std::lround(std::clamp(source.value(seconds), -1.0, 0.9999999) * 8388607.0));
      if (position == 1 && on_word) on_word(word);
    }
    sd = slot_bit < 24 ? (word >> (23 - slot_bit)) & 1 : 0;
    ++bit_index;
  }
};

}  // namespace blw
