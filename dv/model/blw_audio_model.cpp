// Bit-true model of the audio half, from the PDM and I2S pins to the filterbank input
#include "blw_audio_model.h"
#include "blw_model_tables.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <utility>

namespace blw {

namespace {

constexpr int kSlotLength = 2560;
constexpr int kDumpSpacing = 640;
constexpr int kPdmPeriod = 20;
constexpr int kFrontTakePhase = 11;
constexpr int kRearTakePhase = 1;
constexpr int kCicWidth = 22;
constexpr int kSampleWidth = 24;
// the first half-band keeps 6 bits below a CIC unit, 3 more than the sample
constexpr int kFirstFrac = 6;
constexpr int kFirstWidth = kCicWidth + kFirstFrac;
constexpr int kTapWidth = 24;
// bits the sample gained over 18; energy, gain and power scales absorb them
constexpr int kExtraBits = kSampleWidth - 18;
constexpr int kEnergyEpsShift = 16 + 2 * kExtraBits;
constexpr int kGainShift = 16 + kExtraBits;
constexpr int kUpdateBias = 15 + kExtraBits;
constexpr int kPowerInShift = 16 + kExtraBits;
constexpr int kPowerWidth = 25 + kExtraBits;
constexpr int kMagnitudeWidth = 26 + kExtraBits;
constexpr int kRunLimit = 0xFFFF;
constexpr int kSckIdleCycles = 256;

// Decimator half-bands as scripts/blw_coeffs.py writes them into blw_coef_pkg (Q1.17)
constexpr std::array<int64_t, 19> kDecHb1 = {12, 0, -411, 0, 2444, 0, -9149, 0, 39870, 65536,
                                             39870, 0, -9149, 0, 2444, 0, -411, 0, 12};
constexpr std::array<int64_t, 63> kDecHb2 = {
    -4,     0, 16,     0, -41,    0, 89,    0, -168,   0, 292,   0, -477,  0, 744,   0,
    -1118,  0, 1636,   0, -2356,  0, 3381,  0, -4932,  0, 7580,  0, -13436, 0, 41563, 65536,
    41563,  0, -13436, 0, 7580,   0, -4932, 0, 3381,   0, -2356, 0, 1636,  0, -1118, 0,
    744,    0, -477,   0, 292,    0, -168,  0, 89,     0, -41,   0, 16,    0, -4};

int64_t wrap(int64_t value, int width) {
  const int64_t span = int64_t{1} << width;
  int64_t result = value & (span - 1);
  if (result >= span / 2) result -= span;
  return result;
}

int64_t saturate(int64_t value, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  return std::clamp(value, -high - 1, high);
}

// round half up, then an arithmetic shift
int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

int leading_one(uint64_t value) {
  int index = -1;
  while (value) {
    value >>= 1;
    ++index;
  }
  return index;
}

struct MathTables {
  std::array<int64_t, 65> log2_points{};
  std::array<int64_t, 65> exp2_points{};
  std::array<int64_t, 16> recip{};
  MathTables() {
    for (int k = 0; k <= 64; ++k) {
      log2_points[k] = static_cast<int64_t>(std::floor(65536.0 * std::log2(1.0 + k / 64.0) + 0.5));
      exp2_points[k] = static_cast<int64_t>(std::floor(1048576.0 * std::pow(2.0, k / 64.0) + 0.5));
    }
    for (int i = 0; i < 16; ++i) recip[i] = static_cast<int64_t>(std::floor(32768.0 / (1.0 + (i + 0.5) / 16.0) + 0.5));
  }
};

const MathTables& math_tables() {
  static const MathTables instance;
  return instance;
}

}  // namespace

AudioTiming audio_timing_default() { return AudioTiming{}; }

AudioModel::AudioModel(const AudioTiming& timing) : timing_(timing) {
  acoustic_->on_event = [this](const acoustic::AcEvent& event) { raise(event.code, event.arg); };
}

// Library functions

int32_t AudioModel::log2_q12(uint64_t x) {
  if (x == 0) return 0;
  const auto& t = math_tables();
  const int e = leading_one(x);
  const int64_t scaled = e <= 18 ? static_cast<int64_t>(x << (18 - e)) : static_cast<int64_t>(x >> (e - 18));
  const int64_t m = scaled - (int64_t{1} << 18);
  const int i = static_cast<int>(m >> 12);
  const int64_t r = m & 0xFFF;
  const int64_t f = t.log2_points[i] + (((t.log2_points[i + 1] - t.log2_points[i]) * r) >> 12);
  return static_cast<int32_t>(e * 4096 + ((f + 8) >> 4));
}

void AudioModel::exp2_q12(int32_t x, int32_t& mantissa, int32_t& shift) {
  const auto& t = math_tables();
  shift = x >> 12;
  const int f = x & 0xFFF;
  const int i = f >> 6;
  const int64_t r = f & 0x3F;
  const int64_t v = t.exp2_points[i] + (((t.exp2_points[i + 1] - t.exp2_points[i]) * r) >> 6);
  mantissa = static_cast<int32_t>((v + 16) >> 5);
}

// Control

void AudioModel::reset() {
  AudioModel fresh(timing_);
  fresh.config_ = config_;
  fresh.cycle_ = cycle_;
  fresh.ready_ = std::move(ready_);
  fresh.events_ = std::move(events_);
  fresh.on_sample = std::move(on_sample);
  fresh.on_event = std::move(on_event);
  fresh.on_reset = std::move(on_reset);
  fresh.resamp_buffer_ = resamp_buffer_;
  fresh.acoustic_ = acoustic_;
  fresh.map_valid_ = map_valid_;
  fresh.map_ = map_;
  fresh.view_ = view_;
  fresh.receiver_run_ = receiver_run_;
  fresh.receiver_map_crc_ = receiver_map_crc_;
  fresh.receiver_watchdog_ = receiver_watchdog_;
  *this = std::move(fresh);
  acoustic_->on_event = [this](const acoustic::AcEvent& event) { raise(event.code, event.arg); };
  acoustic_->datapath_reset();
  if (on_reset) on_reset();
}

void AudioModel::soft_reset() {
  acoustic_->first_reset_cycle();
  reset();
}

void AudioModel::set_map(const MapDesc* map, int view) {
  config_ = Config{};
  map_valid_ = map != nullptr;
  if (map) map_ = *map;
  view_ = view;
  if (!map) return;
  config_.valid = true;
  config_.input_src = map->input_src & 3;
  config_.bf_mode = map->bf_mode & 3;
  config_.agc_threshold = static_cast<int32_t>(wrap(map->agc_threshold, 18));
  config_.agc_slope = map->agc_slope & 0xFF;
  config_.agc_fast_attack = map->agc_fast_attack & 31;
  config_.agc_fast_release = map->agc_fast_release & 31;
  config_.agc_slow_attack = map->agc_slow_attack & 31;
  config_.agc_slow_release = map->agc_slow_release & 31;
  config_.mix_aux_weight = map->mix_aux_weight & 0xFF;
  config_.mic_stuck_clocks = map->mic_stuck_clocks & 0xFFFF;
  config_.mic_sat_level = map->mic_sat_level & 0xFFFF;
  config_.mic_sat_count = map->mic_sat_count & 0xFFFF;
  config_.mic_mismatch = map->mic_mismatch & 0xFF;
  config_.mic_mismatch_hold = map->mic_mismatch_hold & 0xFFFF;
  config_.mic_recovery_hold = map->mic_recovery_hold & 0xFFFF;
  config_.bf_mu = map->bf_mu & 0xFF;
  config_.bf_tap_bound = map->bf_tap_bound & 0xFFFF;
  config_.bf_div_margin = map->bf_div_margin & 0xFFFF;
  config_.bf_div_hold = map->bf_div_hold & 0xFFFF;
  for (int k = 0; k < 8; ++k) config_.bf_fir[k] = static_cast<int32_t>(wrap(map->bf_fir[k], 16));
}

void AudioModel::raise(int code, uint32_t arg) {
  AudioEvent event;
  event.cycle = cycle_;
  event.slot = slot_;
  event.phase = phase_;
  event.code = code;
  event.arg = arg;
  events_.push_back(event);
  if (on_event) on_event(event);
}

bool AudioModel::pop(AudioSample& sample) {
  if (ready_.empty()) return false;
  sample = ready_.front();
  ready_.pop_front();
  return true;
}

bool AudioModel::pop(long& slot, int32_t& value) {
  AudioSample sample;
  if (!pop(sample)) return false;
  slot = sample.slot;
  value = sample.out;
  return true;
}

bool AudioModel::pop_receiver(acoustic::ReceiverSample& sample) {
  if (acoustic_->samples.empty()) return false;
  sample = acoustic_->samples.front();
  acoustic_->samples.pop_front();
  return true;
}

bool AudioModel::pop_event(AudioEvent& event) {
  if (events_.empty()) return false;
  event = events_.front();
  events_.pop_front();
  return true;
}

// One clock cycle

void AudioModel::clock(long slot, int phase, int pdm_data, int i2s_sck, int i2s_ws, int i2s_sd) {
  slot_ = slot;
  phase_ = phase;
  const bool first_cycle = since_reset_ == 0;

  // the acoustic path runs on the nominal PDM grid, rise enables at phase 19 + 20 i
  acoustic::AcCycle acoustic;
  acoustic.view = map_valid_ ? &map_ : nullptr;
  acoustic.bank = view_;
  acoustic.run = receiver_run_;
  acoustic.map_crc = receiver_map_crc_;
  acoustic.watchdog = receiver_watchdog_;
  acoustic.slot_tick = phase == 0;
  acoustic.rise = phase % kPdmPeriod == kPdmPeriod - 1;
  acoustic_->clock(acoustic);

  // CIC dumps read the integrators before this cycle's bit
  for (int k = 0; k < 4; ++k) {
    const int dump_at = ((timing_.dump_phase - kDumpSpacing * (3 - k)) % kSlotLength + kSlotLength) % kSlotLength;
    if (phase == dump_at) {
      dump(front_, k);
      dump(rear_, k);
    }
  }

  // PDM bits leave the two-stage synchronizer two cycles after the line level
  const int synced = pdm_sync_[1];
  pdm_sync_[1] = pdm_sync_[0];
  pdm_sync_[0] = pdm_data & 1;
  // a bit is taken two cycles after its strobe, so none in the first two cycles out of reset
  const bool strobed = since_reset_ >= 2;
  ++since_reset_;
  if (strobed && phase % kPdmPeriod == kFrontTakePhase) take_bit(front_, synced);
  if (strobed && phase % kPdmPeriod == kRearTakePhase) take_bit(rear_, synced);

  // I2S pins through the synchronizer and edge register
  i2s_pipe_.push_back({i2s_sck & 1, i2s_ws & 1, i2s_sd & 1});
  pushed_this_cycle_ = false;
  int32_t pushed_value = 0;
  if (static_cast<int>(i2s_pipe_.size()) > timing_.i2s_push_delay) {
    const auto pins = i2s_pipe_.front();
    i2s_pipe_.pop_front();
    const bool rising = pins[0] && !i2s_last_sck_;
    const bool falling = !pins[0] && i2s_last_sck_;

    // an idle SCK stands for WS high and drops a word that was cut off, and after it rising edges
    // count only from the first falling edge on, because the codec drives WS and SD on falling edges
    sck_idle_ = rising ? 0 : std::min(sck_idle_ + 1, kSckIdleCycles);
    if (sck_idle_ >= kSckIdleCycles) {
      ws_seen_high_ = true;
      word_bits_ = -1;
      wait_fall_ = true;
    }
    if (falling) wait_fall_ = false;

    if (rising && !wait_fall_) {
      i2s_edge(pins[1], pins[2]);
      if (word_bits_ == 24) {
        const int64_t w = wrap(word_, 24);
        pushed_value = static_cast<int32_t>(w);
        pushed_this_cycle_ = true;
        word_bits_ = -1;
      }
    }
    i2s_last_sck_ = pins[0];
  } else {
    // synchronizer flops still hold their reset value
    i2s_last_sck_ = 0;
    sck_idle_ = std::min(sck_idle_ + 1, kSckIdleCycles);
  }

  // a slip leaves the resampler three cycles after its read, unless a stop abandons it first
  if (resamp_idle_ == kResampStopCycles) resamp_slips_.clear();
  while (!resamp_slips_.empty() && resamp_slips_.front().cycle <= cycle_) {
    raise(kAudioI2sSlip, static_cast<uint32_t>(resamp_slips_.front().drop));
    resamp_slips_.pop_front();
  }

  // every sample phase delivers, except in the first cycle out of reset, and reads the
  // resampler with its counts as they stand before this cycle's push
  if (phase == timing_.sample_phase && !first_cycle) deliver(slot, phase);

  i2s_cycle(pushed_this_cycle_, pushed_value);

  while (!in_flight_.empty() && in_flight_.front().cycle <= cycle_) {
    ready_.push_back(in_flight_.front().sample);
    in_flight_.pop_front();
    if (on_sample) on_sample(ready_.back());
  }
  ++cycle_;
}

// Front end

void AudioModel::take_bit(Decimator& mic, int bit) {
  const int32_t x = bit ? 1 : -1;
  auto& i = mic.integrator;
  const std::array<int32_t, 4> old = i;
  i[0] = static_cast<int32_t>(wrap(int64_t{old[0]} + x, kCicWidth));
  i[1] = static_cast<int32_t>(wrap(int64_t{old[1]} + old[0], kCicWidth));
  i[2] = static_cast<int32_t>(wrap(int64_t{old[2]} + old[1], kCicWidth));
  i[3] = static_cast<int32_t>(wrap(int64_t{old[3]} + old[2], kCicWidth));
  if (mic.last_bit == bit) mic.equal_run = std::min(mic.equal_run + 1, kRunLimit);
  else mic.equal_run = 0;
  mic.last_bit = bit;
}

void AudioModel::dump(Decimator& mic, int dump_index) {
  int64_t value = mic.integrator[3];
  for (int s = 0; s < 4; ++s) {
    const int64_t difference = wrap(value - mic.comb[s], kCicWidth);
    mic.comb[s] = static_cast<int32_t>(value);
    value = difference;
  }
  std::copy_backward(mic.first.begin(), mic.first.end() - 1, mic.first.end());
  mic.first[0] = value;
  std::copy_backward(mic.first_exact.begin(), mic.first_exact.end() - 1, mic.first_exact.end());
  mic.first_exact[0] = static_cast<double>(value);
  if (dump_index != 1 && dump_index != 3) return;

  int64_t sum = 0;
  double exact = 0.0;
  for (size_t k = 0; k < kDecHb1.size(); ++k) {
    sum += kDecHb1[k] * mic.first[k];
    exact += static_cast<double>(kDecHb1[k]) * mic.first_exact[k];
  }
  const int64_t u = saturate(round_shift(sum, 17 - kFirstFrac), kFirstWidth);
  std::copy_backward(mic.second.begin(), mic.second.end() - 1, mic.second.end());
  mic.second[0] = u;
  std::copy_backward(mic.second_exact.begin(), mic.second_exact.end() - 1, mic.second_exact.end());
  mic.second_exact[0] = exact / static_cast<double>(int64_t{1} << (17 - kFirstFrac));
  if (dump_index != 3) return;

  sum = 0;
  exact = 0.0;
  for (size_t k = 0; k < kDecHb2.size(); ++k) {
    sum += kDecHb2[k] * mic.second[k];
    exact += static_cast<double>(kDecHb2[k]) * mic.second_exact[k];
  }
  mic.output = static_cast<int32_t>(saturate(round_shift(sum, 20), kSampleWidth));
  mic.output_exact = exact / 1048576.0;
}

void AudioModel::i2s_edge(int ws, int sd) {
  if (!ws && ws_seen_high_) {
    word_bits_ = 0;
    word_ = 0;
  } else if (word_bits_ >= 0 && word_bits_ < 24) {
    word_ = (word_ << 1) | sd;
    ++word_bits_;
  }
  ws_seen_high_ = ws != 0;
}

// I2S resampler

namespace {

constexpr int kResampSize = 64;
constexpr uint32_t kResampCountMask = 255;
constexpr int kResampStartWords = 48;
constexpr int kResampTarget = 32;
constexpr int kResampFillLow = 17;
constexpr int kResampFillHigh = 46;
constexpr int kResampTaps = 32;
constexpr int kResampPhases = 64;
constexpr int kResampKernelCentre = 1024;
constexpr int64_t kResampCycleFraction = 1677722;  // 2^32 / 2,560, rounded
constexpr int64_t kResampLimit = int64_t{1} << 22;

// arithmetic shift right, rounding toward minus infinity
int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (int64_t{1} << shift) - 1) >> shift);
}

int64_t clamp_loop(int64_t value) { return std::min(std::max(value, -kResampLimit), kResampLimit); }

int64_t kernel(int n) {
  const int folded = n <= kResampKernelCentre ? n : 2 * kResampKernelCentre - n;
  return tables::kResampKernel[folded];
}

}  // namespace

// One cycle of the write side, after any read of the cycle
void AudioModel::i2s_cycle(bool pushed, int32_t value) {
  const bool stopped = resamp_idle_ == kResampStopCycles;
  if (pushed) {
    resamp_buffer_[resamp_written_ % kResampSize] = value;
    resamp_written_ = (resamp_written_ + 1) & kResampCountMask;
  }
  resamp_idle_ = pushed ? 0 : std::min(resamp_idle_ + 1, kResampStopCycles);
  if (stopped) {
    resamp_running_ = false;
    resamp_output_ = 0;
    resamp_heard_ = pushed ? 1 : 0;
  } else if (pushed && !resamp_running_) {
    resamp_heard_ = std::min(resamp_heard_ + 1, kResampStartWords);
  }
}

int32_t AudioModel::i2s_read() {
  const int32_t sample = resamp_output_;
  if (resamp_idle_ == kResampStopCycles) return sample;
  if (!resamp_running_) {
    if (resamp_heard_ < kResampStartWords) return sample;
    resamp_whole_ = (resamp_written_ - kResampTarget) & kResampCountMask;
    resamp_fraction_ = 0;
    resamp_step_ = 0;
    resamp_integral_ = 0;
    resamp_running_ = true;
  } else {
    // (i, f) + 2^32 + S, modulo 2^40
    const int64_t position = (int64_t{resamp_whole_} << 32) + resamp_fraction_;
    const int64_t moved = (position + (int64_t{1} << 32) + resamp_step_) & ((int64_t{1} << 40) - 1);
    resamp_whole_ = static_cast<uint32_t>(moved >> 32);
    resamp_fraction_ = static_cast<uint32_t>(moved & 0xFFFFFFFF);
  }
  i2s_loop();
  i2s_pass();
  return sample;
}

// Fill check, then either the loop update or a slip
void AudioModel::i2s_loop() {
  const int fill = static_cast<int>((resamp_written_ - resamp_whole_) & kResampCountMask);
  if (fill < kResampFillLow || fill > kResampFillHigh) {
    const bool drop = fill > kResampFillHigh;
    resamp_whole_ = (resamp_written_ - (drop ? kResampFillHigh : kResampFillLow)) & kResampCountMask;
    resamp_slips_.push_back({cycle_ + 3, drop ? 1 : 0});
    return;
  }
  const int64_t error = (int64_t{fill - kResampTarget} << 32) + int64_t{resamp_idle_} * kResampCycleFraction -
                        int64_t{resamp_fraction_};
  const int64_t integral = resamp_integral_;
  resamp_step_ = static_cast<int32_t>(clamp_loop(integral + floor_shift(error, 10)));
  resamp_integral_ = static_cast<int32_t>(clamp_loop(integral + floor_shift(error, 22)));
}

// Output for the next read, at the position as it now stands
void AudioModel::i2s_pass() {
  const int phase = static_cast<int>(resamp_fraction_ >> 26);
  const int64_t blend = (resamp_fraction_ >> 10) & 0xFFFF;
  std::array<int64_t, 2> sum{};
  for (int side = 0; side < 2; ++side) {
    for (int k = 0; k < kResampTaps; ++k) {
      const uint32_t word = (resamp_whole_ + 16 - static_cast<uint32_t>(k)) & kResampCountMask;
      sum[side] += kernel(kResampPhases * k + phase + side) * int64_t{resamp_buffer_[word % kResampSize]};
    }
  }
  const int64_t low = floor_shift(sum[0], 10);
  const int64_t high = floor_shift(sum[1], 10);
  const int64_t value = low + floor_shift((high - low) * blend, 16);
  resamp_output_ = static_cast<int32_t>(saturate(round_shift(value, 6), kSampleWidth));
}

void AudioModel::deliver(long slot, int phase) {
  AudioSample sample;
  sample.slot = slot;
  sample.index = sample_index_++;
  sample.front = front_.output;
  sample.rear = rear_.output;
  sample.front_exact = front_.output_exact;
  sample.rear_exact = rear_.output_exact;
  sample.aux = i2s_read();
  (void)phase;

  // the beamformer latches its mode with the exclusions of the previous evaluation
  const uint8_t excluded_before = excluded_;
  sample.beam_excluded = excluded_before;
  health(sample.front, sample.rear);
  sample.excluded = excluded_;

  // the health monitor looks at the raw microphones, the beamformer at the cancelled ones
  acoustic_->mic_samples(sample.front, sample.rear, sample.front_out, sample.rear_out);
  const uint8_t saved = excluded_;
  excluded_ = excluded_before;
  sample.beam = beamform(sample.front_out, sample.rear_out, sample.bf_mode);
  excluded_ = saved;
  acoustic_->beam_sample(sample.beam, acoustic_->cycle() - 1 + static_cast<uint64_t>(timing_.beam_latency));

  sample.out = agc(sample.beam, sample.aux);
  sample.atten = agc_atten_;
  sample.cycle = cycle_ + static_cast<uint64_t>(timing_.beam_latency + timing_.agc_latency);
  in_flight_.push_back({sample.cycle, sample});
}

// Microphone health

void AudioModel::health(int32_t front, int32_t rear) {
  const Config& c = config_;
  const std::array<int32_t, 2> x = {front, rear};
  const std::array<const Decimator*, 2> mic = {&front_, &rear_};
  std::array<int, 2> level{};
  std::array<bool, 2> stuck{};
  std::array<bool, 2> saturated{};

  for (int m = 0; m < 2; ++m) {
    const uint32_t magnitude = static_cast<uint32_t>(std::abs(x[m]));
    const bool sat_on = c.valid && c.mic_sat_level != 0 && c.mic_sat_count != 0;
    if (sat_on && magnitude >= static_cast<uint32_t>(c.mic_sat_level) << (1 + kExtraBits)) sat_run_[m] = std::min(sat_run_[m] + 1, kRunLimit);
    else sat_run_[m] = 0;
    saturated[m] = sat_on && sat_run_[m] >= c.mic_sat_count;
    stuck[m] = c.valid && c.mic_stuck_clocks != 0 && mic[m]->equal_run >= c.mic_stuck_clocks;

    const uint32_t a = magnitude_[m];
    magnitude_[m] =
        static_cast<uint32_t>((uint64_t{a} - (a >> 8) + magnitude) & ((uint64_t{1} << kMagnitudeWidth) - 1));
    const uint32_t smoothed = magnitude_[m];
    if (smoothed) {
      const int p = leading_one(smoothed);
      const uint32_t below = p >= 4 ? (smoothed >> (p - 4)) & 15u : (smoothed << (4 - p)) & 15u;
      level[m] = 16 * p + static_cast<int>(below);
    }
  }

  const uint8_t before = flags_;
  const bool any_flag_before = (before & 0x0F) != 0;
  const bool mismatch_raw = c.valid && c.mic_mismatch != 0 && !any_flag_before &&
                            std::abs(level[0] - level[1]) > c.mic_mismatch;
  if (mismatch_raw) mismatch_run_ = std::min(mismatch_run_ + 1, kRunLimit);
  else mismatch_run_ = 0;
  const int recovery = std::max(c.mic_recovery_hold, 1);

  for (int m = 0; m < 2; ++m) {
    const int stuck_bit = m == 0 ? kMicFrontStuck : kMicRearStuck;
    const int sat_bit = m == 0 ? kMicFrontSaturated : kMicRearSaturated;
    if (stuck[m] || saturated[m]) {
      if (stuck[m]) flags_ |= 1u << stuck_bit;
      if (saturated[m]) flags_ |= 1u << sat_bit;
      clean_run_[m] = 0;
    } else if (flags_ & ((1u << stuck_bit) | (1u << sat_bit))) {
      if (++clean_run_[m] >= recovery) {
        flags_ &= ~((1u << stuck_bit) | (1u << sat_bit));
        clean_run_[m] = 0;
      }
    } else {
      clean_run_[m] = 0;
    }
  }

  if (!(flags_ & (1u << kMicMismatch))) {
    mismatch_clean_run_ = 0;
    if (mismatch_raw && mismatch_run_ >= std::max(c.mic_mismatch_hold, 1)) {
      flags_ |= 1u << kMicMismatch;
      if (level[1] < level[0]) flags_ |= 1u << kMicRearQuieter;
      else flags_ &= ~(1u << kMicRearQuieter);
    }
  } else if (mismatch_raw) {
    mismatch_clean_run_ = 0;
  } else if (++mismatch_clean_run_ >= recovery) {
    flags_ &= ~((1u << kMicMismatch) | (1u << kMicRearQuieter));
    mismatch_clean_run_ = 0;
  }

  const bool mismatch = flags_ & (1u << kMicMismatch);
  const bool rear_quieter = flags_ & (1u << kMicRearQuieter);
  uint8_t excluded = 0;
  if ((flags_ & 0x03) || (mismatch && !rear_quieter)) excluded |= 1;
  if ((flags_ & 0x0C) || (mismatch && rear_quieter)) excluded |= 2;
  const uint8_t excluded_before = excluded_;
  excluded_ = excluded;
  if (flags_ != before || excluded_ != excluded_before) {
    raise(kAudioMicFlags, (static_cast<uint32_t>(excluded_) << 6) | flags_);
  }
}

// Beamformer

int32_t AudioModel::beamform(int32_t front, int32_t rear, int& mode) {
  const Config& c = config_;
  const auto& t = math_tables();
  std::copy_backward(front_history_.begin(), front_history_.end() - 1, front_history_.end());
  std::copy_backward(rear_history_.begin(), rear_history_.end() - 1, rear_history_.end());
  front_history_[0] = front;
  rear_history_[0] = rear;

  int64_t sum = int64_t{front} << 15;
  for (int k = 0; k < 8; ++k) sum -= int64_t{c.bf_fir[k]} * rear_history_[k];
  const int64_t forward = saturate(round_shift(sum, 15), kSampleWidth);
  sum = int64_t{rear} << 15;
  for (int k = 0; k < 8; ++k) sum -= int64_t{c.bf_fir[k]} * front_history_[k];
  const int64_t backward = saturate(round_shift(sum, 15), kSampleWidth);
  std::copy_backward(back_history_.begin(), back_history_.end() - 1, back_history_.end());
  back_history_[0] = static_cast<int32_t>(backward);

  sum = forward << 22;
  for (int k = 0; k < 8; ++k) sum -= int64_t{taps_[k]} * back_history_[k];
  const int64_t y = saturate(round_shift(sum, 22), kSampleWidth);

  // mode for this sample
  int32_t output = front;
  const bool front_out = excluded_ & 1;
  const bool rear_out = excluded_ & 2;
  const bool both = front_out && rear_out;
  mode = 0;
  if (both) output = 0;
  else if (front_out) output = rear;
  else if (rear_out) output = front;
  else if (c.bf_mode == 1) {
    mode = 1;
    output = static_cast<int32_t>(forward);
  } else if (c.bf_mode == 2) {
    mode = 2;
    output = static_cast<int32_t>(y);
  }
  if (both && !both_out_) raise(kAudioMicsBothOut, 0);
  both_out_ = both;

  // NLMS step
  if (mode == 2) {
    int64_t energy = int64_t{1} << kEnergyEpsShift;
    for (int k = 0; k < 8; ++k) energy += int64_t{back_history_[k]} * back_history_[k];
    const int p = leading_one(static_cast<uint64_t>(energy));
    const int index = static_cast<int>((energy >> (p - 4)) & 15);
    const int64_t gain = round_shift(t.recip[index] * c.bf_mu * y, kGainShift);
    for (int k = 0; k < 8; ++k)
      taps_[k] = static_cast<int32_t>(saturate(taps_[k] + round_shift(gain * back_history_[k], p - kUpdateBias), kTapWidth));
  } else {
    taps_.fill(0);
  }

  // divergence guard
  const uint64_t power_mask = (uint64_t{1} << kPowerWidth) - 1;
  power_out_ = static_cast<uint32_t>(
      (uint64_t{power_out_} - (power_out_ >> 6) + static_cast<uint64_t>(y * y >> kPowerInShift)) & power_mask);
  power_fwd_ = static_cast<uint32_t>(
      (uint64_t{power_fwd_} - (power_fwd_ >> 6) + static_cast<uint64_t>(forward * forward >> kPowerInShift)) &
      power_mask);
  int32_t margin_mantissa = 0;
  int32_t margin_shift = 0;
  exp2_q12(c.bf_div_margin & 0xFFF, margin_mantissa, margin_shift);
  const uint64_t lhs = static_cast<uint64_t>(power_out_ >> 6) << 15;
  const uint64_t rhs = (static_cast<uint64_t>(power_fwd_ >> 6) * static_cast<uint64_t>(margin_mantissa))
                       << ((c.bf_div_margin >> 12) & 0xF);
  const bool hit = lhs > rhs;

  if (mode == 2) {
    hit_run_ = hit ? std::min(hit_run_ + 1, kRunLimit) : 0;
    uint32_t reason = 0;
    if (c.bf_tap_bound != 0) {
      const int64_t bound = int64_t{c.bf_tap_bound} << 7;
      for (int k = 0; k < 8; ++k)
        if (std::llabs(taps_[k]) > bound) reason |= 1;
    }
    if (c.bf_div_hold != 0 && hit_run_ >= c.bf_div_hold) reason |= 2;
    if (reason) {
      taps_.fill(0);
      power_out_ = power_fwd_;
      hit_run_ = 0;
      raise(kAudioBfReset, reason);
    }
  } else {
    // the output estimate restarts from the forward one wherever the taps clear
    power_out_ = power_fwd_;
    hit_run_ = 0;
  }
  return output;
}

// AGC

int32_t AudioModel::agc(int32_t mic, int32_t aux) {
  const Config& c = config_;
  int64_t x = mic;
  if (c.input_src == 1) x = aux;
  else if (c.input_src == 2) x = (int64_t{mic} * (256 - c.mix_aux_weight) + int64_t{aux} * c.mix_aux_weight + 128) >> 8;

  // the level is taken at the 18-bit sample scale and stays at zero below one LSB of it
  const int64_t level = int64_t{log2_q12(static_cast<uint64_t>(x < 0 ? -x : x))} - int64_t{kExtraBits} * 4096;
  const int64_t target = std::max<int64_t>(level, 0) << 16;
  auto track = [&](int64_t& detector, int attack, int release) {
    const int shift = target > detector ? attack : release;
    detector += (target - detector) >> shift;
  };
  track(fast_detector_, c.agc_fast_attack, c.agc_fast_release);
  track(slow_detector_, c.agc_slow_attack, c.agc_slow_release);

  auto detector_gain = [&](int64_t detector) {
    const int64_t excess = std::max<int64_t>(0, (detector >> 16) - c.agc_threshold) * c.agc_slope;
    return -std::min<int64_t>(round_shift(excess, 8), int64_t{1} << 17);
  };
  const int64_t own = -std::min(detector_gain(fast_detector_), detector_gain(slow_detector_));
  agc_atten_ = static_cast<uint32_t>(own);

  // a paired sample takes the linked value, and the hold after a pairing decays towards our own
  uint32_t applied = agc_atten_;
  if (link_paired_) {
    applied = link_value_;
    hold_ = link_value_;
    holding_ = true;
  } else if (holding_ && c.agc_link && hold_ > agc_atten_) {
    applied = hold_;
    hold_ -= std::max<uint32_t>(hold_ >> c.agc_slow_release, 1u);
  } else {
    holding_ = false;
  }
  link_paired_ = false;
  const int64_t g = -static_cast<int64_t>(applied);
  int32_t mantissa = 0;
  int32_t shift = 0;
  exp2_q12(static_cast<int32_t>(g), mantissa, shift);
  const int down = std::min(15 - shift, kSampleWidth + 18);
  return static_cast<int32_t>(saturate(round_shift(x * mantissa, down), kSampleWidth));
}

}  // namespace blw
