// Bit-true model of the frame half
#include "blw_frame_model.h"

#include <algorithm>

#include "blw_model_tables.h"

namespace blw {

namespace {

constexpr int kTreeTaps = 47;
constexpr int kLogSegments = 64;

int64_t saturate(int64_t value, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  return std::clamp(value, low, high);
}

// arithmetic shift right, rounding toward minus infinity
int64_t shift_down(int64_t value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (int64_t{1} << bits) - 1) >> bits);
}

int stride_of(int stream) { return stream == 1 ? 2 : stream == 2 ? 4 : 1; }

uint64_t mix(uint64_t hash, uint64_t value) {
  hash ^= value + 0x9E3779B97F4A7C15ull + (hash << 6) + (hash >> 2);
  return hash;
}

}  // namespace

int log2_q12(uint64_t value) {
  if (value == 0) return 0;
  int e = 63;
  while (!((value >> e) & 1)) --e;
  const uint64_t mantissa =
      (e >= 18 ? (value >> (e - 18)) : (value << (18 - e))) - (uint64_t{1} << 18);
  const int segment = static_cast<int>(mantissa >> 12);
  const int position = static_cast<int>(mantissa & 0xFFF);
  const int base = tables::kLog2Points[segment];
  const int step = tables::kLog2Points[segment + 1] - base;
  const int fraction = base + ((step * position) >> 12);
  return e * 4096 + ((fraction + 8) >> 4);
}

int current_of_level(int level) { return tables::kCurrentCode[std::clamp(level, 0, 255)]; }

namespace {

// highest level whose charge fits the electrode's limit, 0 when none does
int charge_cap(const MapDesc& map, int electrode) {
  int best = 0;
  for (int level = 0; level < 256; ++level)
    if (static_cast<uint64_t>(current_of_level(level)) * static_cast<uint64_t>(map.phase_width) <=
        map.elec[electrode].charge_limit)
      best = level;
  return best;
}

}  // namespace

int loudness_level(const MapDesc& map, const MapDerived& derived, int chan, int env, int gain) {
  (void)derived;
  const ChanDesc& ch = map.chan[chan];
  if (ch.electrode >= kNumElectrodes) return 0;
  const ElecDesc& el = map.elec[ch.electrode];
  const int64_t x = static_cast<int64_t>(env) + gain + ch.gain_offset;
  const int64_t w = shift_down((x - map.win_base) * static_cast<int64_t>(map.win_recip), 12);
  const int64_t u = std::clamp<int64_t>(w, 0, 65536);
  const int index = static_cast<int>(u >> 11);
  const int64_t fraction = u & 2047;
  int64_t point = 0;
  if (index == 32) {
    point = map.loud_tab[32];
  } else {
    const int64_t low = map.loud_tab[index];
    const int64_t high = map.loud_tab[index + 1];
    point = low + shift_down((high - low) * fraction, 11);
  }
  const int64_t raw = el.t_level + shift_down((static_cast<int64_t>(el.c_level) - el.t_level) * point + 16384, 15);
  const int64_t cap = std::min<int64_t>(el.c_level, charge_cap(map, ch.electrode));
  return static_cast<int>(std::max<int64_t>(0, std::min(raw, cap)));
}

int CoefficientRam::re(int chan, int tap) const {
  const int stored = tap < stored_taps ? tap : kFirTaps - 1 - tap;
  return static_cast<int16_t>(words[chan * stored_taps + stored] & 0xFFFF);
}

int CoefficientRam::im(int chan, int tap) const {
  if (tap < stored_taps) return static_cast<int16_t>(words[chan * stored_taps + tap] >> 16);
  return -static_cast<int16_t>(words[chan * stored_taps + kFirTaps - 1 - tap] >> 16);
}

void FrameModel::reset() {
  for (auto& ring : history_) ring.fill(0);
  samples_ = 0;
  smooth_.fill(0);
  floor_.fill(0);
  gain_.fill(0);
}

int32_t FrameModel::stream_sample(int stream, long n) const {
  if (n < 0 || n >= samples_ || n < samples_ - kHistoryRing) return 0;
  return history_[stream][static_cast<size_t>(n % kHistoryRing)];
}

void FrameModel::push_sample(int32_t x24) {
  const long n = samples_;
  history_[0][n % kHistoryRing] = static_cast<int32_t>(saturate(x24, kSampleBits));
  ++samples_;

  int64_t sum = 0;
  for (int k = 0; k < kTreeTaps; ++k) sum += static_cast<int64_t>(tables::kTreeHb[k]) * stream_sample(0, n - k);
  history_[1][n % kHistoryRing] = static_cast<int32_t>(saturate(shift_down(sum + (1 << 16), 17), kSampleBits));

  sum = 0;
  for (int k = 0; k < kTreeTaps; ++k) sum += static_cast<int64_t>(tables::kTreeHb[k]) * stream_sample(1, n - 2 * k);
  history_[2][n % kHistoryRing] = static_cast<int32_t>(saturate(shift_down(sum + (1 << 16), 17), kSampleBits));
}

void FrameModel::mac(const CoefficientRam& coefs, int chan, int stream, int64_t& re, int64_t& im) const {
  const long newest = samples_ - 1;
  const int stride = stride_of(stream);
  int64_t acc_re = 0;
  int64_t acc_im = 0;
  for (int j = 0; j < kFirTaps; ++j) {
    const int64_t x = stream_sample(stream == 3 ? 0 : stream, newest - static_cast<long>(stride) * j);
    acc_re += coefs.re(chan, j) * x;
    acc_im += coefs.im(chan, j) * x;
  }
  re = saturate(shift_down(acc_re + (int64_t{1} << (kMacShift - 1)), kMacShift), kResultBits);
  im = saturate(shift_down(acc_im + (int64_t{1} << (kMacShift - 1)), kMacShift), kResultBits);
}

PassResult FrameModel::pass(const MapDesc& map, const MapDerived& derived, const CoefficientRam& coefs,
                            const std::array<int, kNumChannels>& stream_sel, uint32_t frame_count,
                            uint32_t disable_mask) {
  PassResult result;
  result.frame_count = frame_count;
  result.newest_sample = samples_ - 1;
  for (int c = 0; c < kNumChannels; ++c) {
    ChannelTrace& trace = result.chan[c];
    mac(coefs, c, stream_sel[c], trace.re, trace.im);

    // envelope
    const uint64_t energy = static_cast<uint64_t>(trace.re * trace.re) + static_cast<uint64_t>(trace.im * trace.im);
    // the results' fraction bits come off the halved log2, which stops at zero
    const int64_t half = std::max<int64_t>(0, (log2_q12(energy) >> 1) - (kResultFrac << 12));
    const int64_t diff = (half << 8) - smooth_[c];
    smooth_[c] += shift_down(diff * map.env_alpha, 16);
    trace.env = static_cast<int>(smooth_[c] >> 8);

    // noise reduction
    floor_[c] = std::min(trace.env, floor_[c] + map.nr_rise);
    const int snr = trace.env - floor_[c];
    int target = 0;
    if (snr < map.nr_knee) {
      const int64_t cut = (static_cast<int64_t>(map.nr_knee - snr) * map.nr_slope + 128) >> 8;
      target = -static_cast<int>(std::min<int64_t>(cut, map.nr_floor));
    }
    const int gap = target - gain_[c];
    if (gap > map.nr_slew_up) gain_[c] += map.nr_slew_up;
    else if (gap < -map.nr_slew_down) gain_[c] -= map.nr_slew_down;
    else gain_[c] = target;
    trace.floor = floor_[c];
    trace.gain = gain_[c];

    // loudness
    trace.electrode = map.chan[c].electrode;
    trace.level = loudness_level(map, derived, c, trace.env, trace.gain);
  }
  select(map, derived, disable_mask, result);
  return result;
}

void FrameModel::select(const MapDesc& map, const MapDerived& derived, uint32_t disable_mask, PassResult& result) {
  const int divider_mask = 7;
  for (int c = 0; c < kNumChannels; ++c) {
    ChannelTrace& trace = result.chan[c];
    const ChanDesc& ch = map.chan[c];
    const int divider = 1 << ch.div_code;
    const bool electrode_ok = trace.electrode < kNumElectrodes && map.elec[trace.electrode].enable &&
                              !((disable_mask >> trace.electrode) & 1);
    const bool phase_ok = static_cast<int>(result.frame_count & divider_mask) % divider == ch.div_phase;
    trace.candidate = ch.enable && electrode_ok && phase_ok;
    trace.chosen = false;
  }
  result.list = {};
  result.count = 0;

  if (map.strategy == kCis) {
    for (int position = 0; position < derived.chan_count && position < kNumChannels; ++position) {
      const int c = derived.order_chan[position];
      if (!result.chan[c].candidate) continue;
      result.chan[c].chosen = true;
      result.list[position] = {true, c, result.chan[c].electrode, result.chan[c].level};
      ++result.count;
    }
    return;
  }

  // n-of-m: rank on {env, ~electrode, ~channel}
  for (int c = 0; c < kNumChannels; ++c) {
    if (!result.chan[c].candidate) continue;
    int beaten_by = 0;
    for (int d = 0; d < kNumChannels; ++d) {
      if (d == c || !result.chan[d].candidate) continue;
      const ChannelTrace& a = result.chan[d];
      const ChannelTrace& b = result.chan[c];
      const bool wins = a.env != b.env ? a.env > b.env : a.electrode != b.electrode ? a.electrode < b.electrode : d < c;
      beaten_by += wins;
    }
    result.chan[c].chosen = beaten_by < map.n_select;
  }
  int slot = 0;
  for (int position = 0; position < derived.chan_count && position < kNumChannels; ++position) {
    const int c = derived.order_chan[position];
    if (!result.chan[c].chosen) continue;
    result.list[slot++] = {true, c, result.chan[c].electrode, result.chan[c].level};
  }
  result.count = slot;
}

uint64_t FrameModel::signature() const {
  uint64_t hash = static_cast<uint64_t>(samples_);
  for (int c = 0; c < kNumChannels; ++c) {
    hash = mix(hash, static_cast<uint64_t>(smooth_[c]));
    hash = mix(hash, static_cast<uint64_t>(floor_[c]));
    hash = mix(hash, static_cast<uint64_t>(gain_[c]));
  }
  return hash;
}

}  // namespace blw
