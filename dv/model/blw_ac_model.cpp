// Bit-true model of the acoustic path: cancellers, forward path, receiver output and registers
#include "blw_ac_model.h"

#include <algorithm>
#include <cstdlib>

#include "blw_audio_model.h"
#include "blw_model_tables.h"

namespace blw::acoustic {

namespace {

constexpr int kSampleWidth = 24;
constexpr int kCrossoverWidth = 30;
constexpr int kWideWidth = 32;
constexpr int kCrossoverGuard = 4;
constexpr int kLogOne = 4096;
constexpr int kSilenceLog2 = 27;
constexpr int kDetectorFrac = 20;
constexpr uint32_t kVolumeOne = 32768;
constexpr uint32_t kVolumeStep = 128;
constexpr int64_t kClampScale = 43690;
constexpr uint32_t kPhaseMask = 0xFFFFFF;
constexpr uint32_t kQuarterTurn = 1u << 22;
constexpr uint64_t kPowerMask = (uint64_t{1} << 31) - 1;
constexpr int kRunLimit = 0xFFFF;

int64_t saturate(int64_t value, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  return std::clamp(value, -high - 1, high);
}

// round half up, then an arithmetic shift; a shift beyond the word leaves nothing
int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value * (int64_t{1} << -shift);
  if (shift > 62) return 0;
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

// RecipTable of the beamformer, round(2^15 / (1 + (i + 0.5) / 16))
int64_t recip(int i) {
  static const std::array<int64_t, 16> table = [] {
    std::array<int64_t, 16> values{};
    for (int k = 0; k < 16; ++k)
      values[static_cast<size_t>(k)] = static_cast<int64_t>(32768.0 / (1.0 + (k + 0.5) / 16.0) + 0.5);
    return values;
  }();
  return table[static_cast<size_t>(i)];
}

// (Q, 12) log2 of the library
int64_t log2_q12(uint64_t value) { return AudioModel::log2_q12(value); }

void exp2_q12(int64_t x, int64_t& mantissa, int& shift) {
  int32_t m = 0;
  int32_t e = 0;
  AudioModel::exp2_q12(static_cast<int32_t>(x), m, e);
  mantissa = m;
  shift = e;
}

}  // namespace

// Fitted paths

void FitPathStore::reset() { *this = FitPathStore{}; }

void FitPathStore::host_write(int index, uint32_t data) {
  const size_t i = static_cast<size_t>(index);
  words_[i] = data;
  flips_[i] = 0;
  bad_[i] = false;
  written_[static_cast<size_t>(index >> 6)] = true;
}

void FitPathStore::plant_error(int index, int bits) { flips_[static_cast<size_t>(index)] += bits; }

bool FitPathStore::read(int index, int32_t& tap, std::vector<AcEvent>& events) {
  const size_t i = static_cast<size_t>(index);
  tap = static_cast<int32_t>(words_[i] << 8) >> 8;
  if (flips_[i] < 2) return false;
  // the uncorrected data bits are not known to the model; a failed load never uses them
  bad_[i] = true;
  AcEvent event;
  event.code = kAcPathError;
  event.arg = static_cast<uint32_t>(index);
  events.push_back(event);
  return true;
}

bool FitPathStore::path_valid(int mic) const {
  for (int k = 0; k < kAfcTaps; ++k)
    if (bad_[static_cast<size_t>(mic * kAfcTaps + k)]) return false;
  return true;
}

// Canceller

void CancellerModel::reset() { *this = CancellerModel{}; }

void CancellerModel::subtract(bool active, int32_t front, int32_t rear, int32_t& front_out, int32_t& rear_out) {
  mic_ = {front, rear};
  for (int m = 0; m < kAfcMics; ++m) {
    const size_t i = static_cast<size_t>(m);
    error_[i] = active ? static_cast<int32_t>(saturate(int64_t{mic_[i]} - estimate_[i], kSampleWidth)) : mic_[i];
  }
  front_out = error_[0];
  rear_out = error_[1];
}

void CancellerModel::sequence(int32_t reference, const AfcInputs& in, FitPathStore& store,
                              std::vector<AcEvent>& events) {
  const AcDesc& ac = in.ac;
  const bool active = in.view_valid && ac.enable;
  const int bulk = std::max(ac.afc_bulk & 63, 1);
  auto raise = [&](int code, uint32_t arg) {
    AcEvent event;
    event.index = n_;
    event.code = code;
    event.arg = arg;
    events.push_back(event);
  };
  auto guard_reset = [&](int m, int rule) {
    requested_[static_cast<size_t>(m)] = true;
    hit_run_[static_cast<size_t>(m)] = 0;
    ++guard_resets;
    raise(kAcGuardReset, static_cast<uint32_t>(m | (rule << 1)));
  };

  // 1. loads that ended apply, new requests
  for (int m = 0; m < kAfcMics; ++m) {
    const size_t i = static_cast<size_t>(m);
    if (ended_[i] == 1) {
      taps_[i] = fitted_[i];
      path_ok_[i] = true;
      raise(kAcRestart, static_cast<uint32_t>(m));
    } else if (ended_[i] == 2) {
      taps_[i].fill(0);
      fitted_[i].fill(0);
      path_ok_[i] = false;
    }
    ended_[i] = 0;
  }
  const bool start = active && !was_active_;
  const bool swap = in.view_valid && (!had_view_ || in.bank != last_bank_);
  for (int m = 0; m < kAfcMics; ++m) {
    const size_t i = static_cast<size_t>(m);
    if (start || in.restart) requested_[i] = true;
    if (swap && store.written(m)) requested_[i] = true;
  }
  was_active_ = active;
  had_view_ = in.view_valid;
  last_bank_ = in.bank;

  std::array<bool, kAfcMics> base{};
  for (int m = 0; m < kAfcMics; ++m) {
    const size_t i = static_cast<size_t>(m);
    base[i] = active && ac.afc_adapt && !in.freeze && !in.rcv_mute && path_ok_[i] && !requested_[i];
  }

  // 2. power guard
  int64_t margin_mantissa = 0;
  int margin_shift = 0;
  exp2_q12(ac.afc_guard_margin & 0xFFF, margin_mantissa, margin_shift);
  const int margin_exponent = (ac.afc_guard_margin >> 12) & 15;
  std::array<bool, kAfcMics> power_reset{};
  for (int m = 0; m < kAfcMics; ++m) {
    const size_t i = static_cast<size_t>(m);
    const int64_t y = estimate_[i];
    const int64_t x = mic_[i];
    power_estimate_[i] = static_cast<uint32_t>(
        (uint64_t{power_estimate_[i]} - (power_estimate_[i] >> 6) + static_cast<uint64_t>((y * y) >> 22)) & kPowerMask);
    power_mic_[i] = static_cast<uint32_t>(
        (uint64_t{power_mic_[i]} - (power_mic_[i] >> 6) + static_cast<uint64_t>((x * x) >> 22)) & kPowerMask);
    const uint64_t lhs = static_cast<uint64_t>(power_estimate_[i] >> 8) << 15;
    const uint64_t rhs = (static_cast<uint64_t>(power_mic_[i] >> 8) * static_cast<uint64_t>(margin_mantissa))
                         << margin_exponent;
    const bool hit = lhs > rhs;
    if (base[i] && hit) {
      hit_run_[i] = std::min(hit_run_[i] + 1, kRunLimit);
      if (ac.afc_guard_hold != 0 && hit_run_[i] >= ac.afc_guard_hold) power_reset[i] = true;
    } else {
      hit_run_[i] = 0;
    }
    if (power_reset[i]) guard_reset(m, 1);
    if (power_reset[i] || !base[i]) power_estimate_[i] = power_mic_[i];
  }

  // 3. reference power and step
  uint64_t energy = uint64_t{1} << 30;
  for (int k = 0; k < kAfcTaps; ++k) {
    const int64_t x = history(n_ - bulk - k);
    energy += static_cast<uint64_t>(x * x);
  }
  const int p = leading_one(energy);
  const int64_t step = static_cast<int64_t>(ac.afc_mu & 0xFF) * recip(static_cast<int>((energy >> (p - 4)) & 15));
  const int shift_gain = p >> 1;
  const int shift_update = p - shift_gain;

  // 4. update, mic 0 first
  unsigned adapting = 0;
  std::array<bool, kAfcMics> update{};
  for (int m = 0; m < kAfcMics; ++m) {
    const size_t i = static_cast<size_t>(m);
    update[i] = base[i] && !power_reset[i];
    if (!update[i]) continue;
    adapting |= 1u << m;
    const int64_t gain = saturate(round_shift(step * error_[i], shift_gain), kSampleWidth);
    for (int k = 0; k < kAfcTaps; ++k) {
      int32_t& w = taps_[i][static_cast<size_t>(k)];
      w = static_cast<int32_t>(saturate(w + round_shift(gain * history(n_ - bulk - k), shift_update), kSampleWidth));
    }
  }
  adapting_ = adapting;

  // 5. tap-distance guard
  if (ac.afc_tap_bound != 0) {
    const int64_t bound = int64_t{ac.afc_tap_bound & 0xFFFF} << 8;
    for (int m = 0; m < kAfcMics; ++m) {
      const size_t i = static_cast<size_t>(m);
      if (!update[i]) continue;
      bool out = false;
      for (int k = 0; k < kAfcTaps; ++k)
        if (std::llabs(int64_t{taps_[i][static_cast<size_t>(k)]} - fitted_[i][static_cast<size_t>(k)]) > bound) out = true;
      if (out) guard_reset(m, 0);
    }
  }

  // 6. history
  history_[static_cast<size_t>(n_ & 127)] = reference;

  // 7. estimate of the next sample
  for (int m = 0; m < kAfcMics; ++m) {
    const size_t i = static_cast<size_t>(m);
    int64_t sum = 0;
    for (int k = 0; k < kAfcTaps; ++k) sum += int64_t{taps_[i][static_cast<size_t>(k)]} * history(n_ + 1 - bulk - k);
    estimate_[i] = static_cast<int32_t>(saturate(round_shift(sum, 23), kSampleWidth));
  }
  ++n_;
  ++sequences;
}

unsigned CancellerModel::run_loads(FitPathStore& store, std::vector<AcEvent>& events) {
  unsigned failed = 0;
  for (int m = 0; m < kAfcMics; ++m) {
    const size_t i = static_cast<size_t>(m);
    if (!requested_[i]) continue;
    requested_[i] = false;
    bool ok = store.path_valid(m);
    const size_t first_new = events.size();
    if (ok) {
      for (int k = 0; k < kAfcTaps; ++k) {
        int32_t tap = 0;
        if (store.read(m * kAfcTaps + k, tap, events)) ok = false;
        fitted_[i][static_cast<size_t>(k)] = tap;
      }
    }
    for (size_t e = first_new; e < events.size(); ++e) events[e].index = n_;
    store.load_done(m);
    ended_[i] = ok ? 1 : 2;
    if (!ok) {
      failed |= 1u << m;
      AcEvent event;
      event.index = n_;
      event.code = kAcFaultPath;
      event.arg = static_cast<uint32_t>(m);
      events.push_back(event);
    }
  }
  return failed;
}

// Oscillator

int32_t ac_hilbert_tap(int j) { return tables::kAcHilbert[j]; }

int64_t ac_sine(uint32_t phase) {
  phase &= kPhaseMask;
  const uint32_t quadrant = phase >> 22;
  const uint32_t position = phase & (kQuarterTurn - 1);
  const uint32_t mirrored = (quadrant & 1) ? kQuarterTurn - position : position;
  const uint32_t i = mirrored >> 14;
  const int64_t r = i == 256 ? 0 : static_cast<int64_t>(mirrored & 0x3FFF);
  const int64_t low = tables::kAcSine[i];
  const int64_t high = i == 256 ? low : tables::kAcSine[i + 1];
  const int64_t s = low + round_shift((high - low) * r, 14);
  return quadrant < 2 ? s : -s;
}

int64_t ac_cosine(uint32_t phase) { return ac_sine((phase + kQuarterTurn) & kPhaseMask); }

// Forward path

void ForwardPathModel::reset() {
  *this = ForwardPathModel{};
  detector_.fill(-(int64_t{kSilenceLog2} << kDetectorFrac));
}

int32_t ForwardPathModel::clamp_level(int mpo) {
  return static_cast<int32_t>((static_cast<int64_t>(mpo & 0xFFFF) * kClampScale) >> 9);
}

int64_t ForwardPathModel::section(Section& state, int code, int kind, int64_t x) {
  const int32_t* c = tables::kAcXover[code & 15][kind];
  const int64_t acc = c[0] * x + c[1] * state.x[0] + c[2] * state.x[1] + c[3] * state.y[0] + c[4] * state.y[1];
  const int64_t y = saturate(round_shift(acc, 22), kCrossoverWidth);
  state.x[1] = state.x[0];
  state.x[0] = x;
  state.y[1] = state.y[0];
  state.y[0] = y;
  return y;
}

int64_t ForwardPathModel::compress(int band, int64_t x, const AcBandDesc& desc) {
  int64_t& detector = detector_[static_cast<size_t>(band)];
  const int64_t level = log2_q12(static_cast<uint64_t>(x < 0 ? -x : x)) - int64_t{kSilenceLog2} * kLogOne;
  const int64_t diff = level * 256 - detector;
  detector += diff > 0 ? diff >> (desc.attack_shift & 31) : diff >> (desc.release_shift & 31);
  const int64_t over = (detector >> 8) - desc.threshold;
  const int64_t reduction = round_shift(std::max<int64_t>(over, 0) * (desc.slope & 0xFF), 8);
  const int64_t gain = desc.gain - reduction;
  int64_t mantissa = 0;
  int shift = 0;
  exp2_q12(gain, mantissa, shift);
  return saturate(round_shift(x * mantissa, 15 - shift), kWideWidth);
}

int32_t ForwardPathModel::align(int32_t beam, const AcDesc& ac, bool clearing, std::vector<AcEvent>& events,
                                unsigned& fault_strobes) {
  auto raise = [&](int code, uint32_t arg) {
    AcEvent event;
    event.index = index;
    event.code = code;
    event.arg = arg;
    events.push_back(event);
  };

  const uint32_t write_at = write_pointer_;
  write_pointer_ = (write_pointer_ + 1) & 255;
  if (clearing) return 0;
  align_[write_at] = beam;
  align_flips_[write_at] = 0;
  const uint32_t read_at = (write_at - static_cast<uint32_t>(ac.align_delay & 255)) & 255;
  const int flips = align_flips_[read_at];
  if (flips == 1) {
    raise(kAcRamCorrected, (2u << 22) | read_at);
  } else if (flips >= 2) {
    raise(kAcFaultRam, read_at);
    fault_strobes |= 1u << kAcFaultBitAlignRam;
    return 0;
  }
  return align_[read_at];
}

int32_t ForwardPathModel::step(int32_t beam, const AcDesc& ac, uint32_t volume, bool clearing, bool mute_volume,
                               bool mute_out, std::vector<AcEvent>& events, unsigned& fault_strobes) {
  // alignment delay
  aligned = align(beam, ac, clearing, events, fault_strobes);

  // crossovers as a tree, middle first
  const int f0 = ac.xover[0] & 15;
  const int f1 = ac.xover[1] & 15;
  const int f2 = ac.xover[2] & 15;
  const int64_t x = int64_t{aligned} << kCrossoverGuard;
  const int64_t low = section(sections_[1], f1, 0, section(sections_[0], f1, 0, x));
  const int64_t high = section(sections_[3], f1, 1, section(sections_[2], f1, 1, x));
  const int64_t low_ap = section(sections_[4], f2, 2, low);
  const int64_t high_ap = section(sections_[5], f0, 2, high);
  bands[0] = section(sections_[7], f0, 0, section(sections_[6], f0, 0, low_ap));
  bands[1] = section(sections_[9], f0, 1, section(sections_[8], f0, 1, low_ap));
  bands[2] = section(sections_[11], f2, 0, section(sections_[10], f2, 0, high_ap));
  bands[3] = section(sections_[13], f2, 1, section(sections_[12], f2, 1, high_ap));

  // band compressors and sum
  int64_t total = 0;
  for (int b = 0; b < kMapAcBands; ++b) {
    gained[static_cast<size_t>(b)] = compress(b, bands[static_cast<size_t>(b)], ac.band[static_cast<size_t>(b)]);
    total += gained[static_cast<size_t>(b)];
  }
  sum = saturate(total, kWideWidth);

  // frequency shift
  std::copy_backward(shift_history_.begin(), shift_history_.end() - 1, shift_history_.end());
  shift_history_[0] = sum;
  const int64_t inphase = shift_history_[23];
  if ((ac.shift_hz & 31) == 0) {
    shifted = inphase;
    phase_ = 0;
  } else {
    int64_t acc = 0;
    for (int j = 0; j < 12; ++j) {
      const int k = 2 * j + 1;
      acc += tables::kAcHilbert[j] * (shift_history_[static_cast<size_t>(23 + k)] - shift_history_[static_cast<size_t>(23 - k)]);
    }
    const int64_t quadrature = saturate(round_shift(acc, 22), kWideWidth);
    shifted = saturate(round_shift(inphase * ac_cosine(phase_) - quadrature * ac_sine(phase_), 22), kWideWidth);
    phase_ = (phase_ + static_cast<uint32_t>(tables::kAcPhaseStep[ac.shift_hz & 31])) & kPhaseMask;
  }

  // volume
  const uint32_t target = std::min(volume & 0xFFFF, kVolumeOne);
  if (mute_volume) volume_ = 0;
  else if (volume_ < target) volume_ = std::min(volume_ + kVolumeStep, target);
  else if (volume_ > target) volume_ = std::max(volume_ - kVolumeStep, target);
  ramping_ = volume_ < target;
  scaled = saturate(round_shift(shifted * volume_, 15), kWideWidth);

  // limiter
  const int64_t clamp = clamp_level(ac.mpo);
  const int64_t limit = clamp << kCrossoverGuard;
  const int64_t need = std::max<int64_t>(
      log2_q12(static_cast<uint64_t>(scaled < 0 ? -scaled : scaled)) - log2_q12(static_cast<uint64_t>(limit)), 0);
  if (need * 256 > reduction_) reduction_ = need * 256;
  else reduction_ -= (reduction_ - need * 256) >> (ac.lim_release & 31);
  int64_t mantissa = 0;
  int shift = 0;
  exp2_q12(-(reduction_ >> 8), mantissa, shift);
  limited = saturate(round_shift(scaled * mantissa, 15 - shift), kWideWidth);

  // clamp and mute
  int64_t out = std::clamp(round_shift(limited, kCrossoverGuard), -clamp, clamp);
  if (mute_out) out = 0;
  ++index;
  return static_cast<int32_t>(out);
}

// Receiver output

namespace {

constexpr int kCicWidth = 40;
constexpr int64_t kHalfBand[3] = {78738, -16405, 3203};
constexpr int kSlotRises = 128;
constexpr int kCicRate = 32;
constexpr int kCicTakeIndex = 4;
constexpr int kMpoHoldTicks = 10;
constexpr int kPdmOutDelay = 6;
constexpr int kCompareDelay = 3;
constexpr int kClampReportDelay = 5;
constexpr int kLengthLimit = 63;
constexpr std::array<int64_t, 4> kSdmLimit = {4294967295LL, 134217727LL, 134217727LL, 16777215LL};
constexpr std::array<int, 3> kSdmShift = {8, 3, 3};
// feedback of stages 2 to 4 for bits of 19, 20 and 21 cycles; stage 1 is 2^23 L
constexpr int64_t kSdmFeedback[3][3] = {
    {9400696, 9895470, 10390243}, {8322858, 8760903, 9198948}, {4137239, 4354988, 4572738}};

int64_t wrap_bits(int64_t value, int width) {
  const uint64_t mask = (uint64_t{1} << width) - 1;
  uint64_t bits = static_cast<uint64_t>(value) & mask;
  if (bits >> (width - 1)) bits |= ~mask;
  return static_cast<int64_t>(bits);
}

}  // namespace

void ReceiverModel::reset() { *this = ReceiverModel{}; }

void ReceiverModel::soft_reset() {
  const int overloads = overload_count_;
  reset();
  overload_count_ = overloads;
}

// every register of the unit to its reset value, the cycle count kept
// every register of the unit to its reset value, except the count of enables since the slot
// tick and the overload count
void ReceiverModel::clear() {
  if (cleared_) return;
  const uint64_t cycle = cycle_;
  const long bits = this->bits;
  const int rise_index = rise_index_;
  const int overloads = overload_count_;
  *this = ReceiverModel{};
  cycle_ = cycle;
  this->bits = bits;
  rise_index_ = rise_index;
  overload_count_ = overloads;
  cleared_ = true;
}

void ReceiverModel::take_sample(int32_t sample) {
  std::copy_backward(x_.begin(), x_.end() - 1, x_.end());
  x_[0] = sample;

  // half-band to 48 kHz, then the linear stage to 96 kHz
  const int64_t acc = kHalfBand[0] * (x_[2] + x_[3]) + kHalfBand[1] * (x_[1] + x_[4]) + kHalfBand[2] * (x_[0] + x_[5]);
  const int64_t v0 = saturate((acc + (int64_t{1} << 16)) >> 17, kSampleWidth);
  const int64_t v1 = x_[2];
  const std::array<int64_t, 4> w = {(v0 + last_v_ + 1) >> 1, v0, (v1 + v0 + 1) >> 1, v1};
  last_v_ = v1;

  // four combs of delay one, each on the one before
  for (int j = 0; j < 4; ++j) {
    int64_t c = w[static_cast<size_t>(j)];
    for (int k = 0; k < 4; ++k) {
      const int64_t before = comb_[static_cast<size_t>(k)];
      comb_[static_cast<size_t>(k)] = c;
      c = wrap_bits(c - before, kCicWidth);
    }
    z_[static_cast<size_t>(j)] = c;
  }
}

// strobes and events decided in the cycle before
void ReceiverModel::strobes(uint64_t now, std::vector<AcEvent>& events, unsigned& fault_strobes,
                            bool& overload_strobe) const {
  auto raise = [&](int code, uint32_t arg) {
    AcEvent event;
    event.cycle = now;
    event.code = code;
    event.arg = arg;
    events.push_back(event);
  };
  if (mpo_strobe_ == now) {
    fault_strobes |= 1u << kAcFaultBitMpo;
    raise(kAcFaultMpo, mpo_magnitude_ & 0xFFFFFF);
  }
  if (overload_strobe_ == now) {
    overload_strobe = true;
    if (overload_fault_) {
      fault_strobes |= 1u << kAcFaultBitOverload;
      raise(kAcFaultOverload, static_cast<uint32_t>(overload_count_));
    }
    raise(kAcOverload, static_cast<uint32_t>(overload_count_));
  }
}

void ReceiverModel::first_reset_cycle(std::vector<AcEvent>& events, unsigned& fault_strobes, bool& overload_strobe) {
  strobes(cycle_, events, fault_strobes, overload_strobe);
}

void ReceiverModel::clock(const ReceiverInputs& in, std::vector<AcEvent>& events, unsigned& fault_strobes,
                          bool& overload_strobe) {
  const uint64_t now = cycle_++;
  if (!in.active) {
    clear();
    // the enable count runs on while the unit is cleared
    if (in.slot_tick) rise_index_ = 0;
    if (in.rise) rise_index_ = std::min(rise_index_ + 1, kSlotRises);
    return;
  }
  cleared_ = false;

  strobes(now, events, fault_strobes, overload_strobe);

  // comparator bound, the held MPO running for ten slot ticks after a change
  if ((in.mpo & 0xFFFF) != mpo_taken_) {
    mpo_held_ = hold_ticks_ > 0 ? std::max(mpo_held_, mpo_taken_) : mpo_taken_;
    hold_ticks_ = kMpoHoldTicks;
    mpo_taken_ = in.mpo & 0xFFFF;
  }
  const int64_t bound = int64_t{hold_ticks_ > 0 ? std::max(mpo_taken_, mpo_held_) : mpo_taken_} << 7;

  // clamp reports, five cycles after their update, count in the slot that ends at a tick
  while (!overload_reports_.empty() && overload_reports_.front() <= now) {
    overloaded_in_slot_ = true;
    overload_reports_.pop_front();
  }

  if (in.slot_tick) {
    // overload of the slot that ends here, strobed in the next cycle
    if (overloaded_in_slot_) {
      overload_count_ = std::min(overload_count_ + 1, 0xFFFF);
      const long window = std::max(in.ovl_window & 0xFFFF, 1);
      overload_fault_ = overload_before_ && ticks_since_overload_ + 1 <= window;
      overload_strobe_ = now + 1;
      overload_before_ = true;
      ticks_since_overload_ = 0;
    } else if (overload_before_) {
      ++ticks_since_overload_;
    }
    overloaded_in_slot_ = false;
    excess_seen_ = false;
    if (hold_ticks_ > 0) --hold_ticks_;

    const bool muted = muted_;
    const int32_t sample = held_valid_ ? held_ : 0;
    held_valid_ = false;
    if (!muted) take_sample(sample);
    rise_index_ = 0;
    interpolated.clear();
  }

  // comparator: the magnitude taken in cycle 2 after the enable, compared in cycle 3
  while (!compares_.empty() && compares_.front().first <= now) {
    const int64_t magnitude = compares_.front().second;
    compares_.pop_front();
    if (magnitude > bound && !excess_seen_) {
      excess_seen_ = true;
      mpo_strobe_ = now + 1;
      mpo_magnitude_ = static_cast<uint32_t>(magnitude);
    }
  }

  // rise enable: the modulator takes the bit that ends, the CIC forms the next sample
  if (in.rise) {
    const int length = length_;
    length_ = 1;
    const int weight = std::clamp(length, 19, 21);
    const int64_t input = muted_ ? 0 : u_;
    const int64_t sign = y_ ? 1 : -1;
    const std::array<int64_t, 4> old = sdm_;
    std::array<int64_t, 4> next{};
    next[0] = old[0] + weight * input - sign * (int64_t{weight} << 23);
    for (int j = 1; j < 4; ++j)
      next[static_cast<size_t>(j)] = old[static_cast<size_t>(j)] +
                                     (old[static_cast<size_t>(j - 1)] >> kSdmShift[static_cast<size_t>(j - 1)]) -
                                     sign * kSdmFeedback[j - 1][weight - 19];
    // an update that would pass any limit is an overload and clears all four integrators
    bool overload = false;
    for (int j = 0; j < 4; ++j) {
      const int64_t limit = kSdmLimit[static_cast<size_t>(j)];
      if (next[static_cast<size_t>(j)] > limit || next[static_cast<size_t>(j)] < -limit) overload = true;
    }
    sdm_ = overload ? std::array<int64_t, 4>{} : next;
    if (overload) overload_reports_.push_back(now + kClampReportDelay);
    y_ = sdm_[3] >= 0 ? 1 : 0;
    pdm_changes_.push_back({now + kPdmOutDelay, y_});
    ++bits;

    const int index = rise_index_;
    rise_index_ = std::min(rise_index_ + 1, kSlotRises);
    if (!muted_) {
      const int64_t e = index < kSlotRises && index % kCicRate == kCicTakeIndex ? z_[static_cast<size_t>(index / kCicRate)] : 0;
      const std::array<int64_t, 4> s = cic_;
      cic_[0] = wrap_bits(s[0] + e, kCicWidth);
      cic_[1] = wrap_bits(s[1] + s[0], kCicWidth);
      cic_[2] = wrap_bits(s[2] + s[1], kCicWidth);
      cic_[3] = wrap_bits(s[3] + s[2], kCicWidth);
      // the CIC's branches sum to 2^15 with positive taps, so u fits 24 bits unsaturated
      u_ = (cic_[3] + (int64_t{1} << 14)) >> 15;
      compares_.push_back({now + kCompareDelay, u_ < 0 ? -u_ : u_});
    }
    interpolated.push_back(static_cast<int32_t>(u_));
  } else {
    length_ = std::min(length_ + 1, kLengthLimit);
  }

  // intake after the tick's take, so a sample in the tick cycle waits for the next one
  if (in.sample_valid) {
    held_ = in.sample;
    held_valid_ = true;
  }

  // a mute holds the interpolator at its reset values from the next cycle
  if (in.slot_tick) enable_ = in.rcv_mute ? 0 : 1;
  muted_ = in.rcv_mute;
  if (muted_) {
    x_.fill(0);
    last_v_ = 0;
    comb_.fill(0);
    z_.fill(0);
    cic_.fill(0);
    u_ = 0;
    compares_.clear();
  }
  while (!pdm_changes_.empty() && pdm_changes_.front().first <= now + 1) {
    pdm_ = pdm_changes_.front().second;
    pdm_changes_.pop_front();
  }
}

// The acoustic path with its registers

namespace {
constexpr uint32_t kRegAcCtrl = 0x0D0;
constexpr uint32_t kRegAcVolume = 0x0D4;
constexpr uint32_t kRegAcStatus = 0x0D8;
constexpr uint32_t kRegAcFault = 0x0DC;
constexpr uint32_t kRegAfcTapAddr = 0x0E0;
constexpr uint32_t kRegAfcTapData = 0x0E4;
constexpr uint32_t kRegAcCounts = 0x0E8;
constexpr uint32_t kCountLimit = 0xFFFF;
}  // namespace

AcModel::AcModel(const AcTiming& timing) : timing_(timing) { block_reset(); }

void AcModel::block_reset() {
  ctrl_ = 0;
  volume_ = 0;
  faults_ = 0;
  tap_address_ = 0;
  overloads_ = 0;
  guard_resets_ = 0;
  ran_ = false;
  store_.reset();
  receiver_.reset();
  datapath_reset();
}

void AcModel::datapath_reset() {
  afc_.reset();
  path_.reset();
  receiver_.soft_reset();
  beams_.clear();
  references_.clear();
  reset_cycle_ = cycle_;
  restart_pending_ = false;
  mute_ = true;
}

// A registered strobe whose cause came in the cycle before the reset shows in its first
// cycle, so its event is raised and it is counted. Causes in later cycles raise nothing.
void AcModel::first_reset_cycle() {
  std::vector<AcEvent> raised;
  unsigned strobes = 0;

  // alignment read of the beam sample in flight
  for (const PendingBeam& beam : beams_) {
    if (beam.cycle + static_cast<uint64_t>(timing_.align_strobe) > cycle_) continue;
    const long index = path_.index;
    path_.align(beam.beam, beam.ac, beam.clearing, raised, strobes);
    take(raised, index);
  }

  // receiver strobes
  bool overload = false;
  receiver_.first_reset_cycle(raised, strobes, overload);
  if (overload) overloads_ = std::min(overloads_ + 1, kCountLimit);
  take(raised, path_.index - 1);

  faults_ |= strobes;
}

bool AcModel::owns(uint32_t address) { return address >= kRegAcCtrl && address <= kRegAcCounts && !(address & 3); }

void AcModel::raise(const AcEvent& event) {
  events.push_back(event);
  if (on_event) on_event(event);
}

void AcModel::take(std::vector<AcEvent>& list, long index) {
  for (AcEvent& event : list) {
    event.cycle = cycle_;
    if (index >= 0) event.index = index;
    raise(event);
  }
  list.clear();
}

void AcModel::clock(const AcCycle& in) {
  in_ = in;
  view_valid_ = in.view != nullptr;
  view_ac_ = view_valid_ ? in.view->ac : AcDesc{};
  const bool enabled = view_valid_ && view_ac_.enable;
  if (enabled) ran_ = true;
  const bool clearing = cycle_ < reset_cycle_ + static_cast<uint64_t>(timing_.align_clear_cycles);
  std::vector<AcEvent> raised;
  unsigned strobes = 0;

  // forward path: the map copy at beam.valid, the volume step, then the sample leaving
  bool sample_valid = false;
  int32_t sample = 0;
  for (PendingBeam& beam : beams_) {
    if (beam.cycle == cycle_) {
      beam.ac = view_ac_;
      beam.clearing = clearing;
    }
    if (beam.cycle + static_cast<uint64_t>(timing_.volume_offset) == cycle_) {
      beam.mute_volume = mute_;
      beam.volume = volume_;
    }
    if (beam.cycle + static_cast<uint64_t>(timing_.path_latency) == cycle_ + 1) beam.mute_out = mute_;
  }
  while (!beams_.empty() && beams_.front().cycle + static_cast<uint64_t>(timing_.path_latency) <= cycle_) {
    const PendingBeam beam = beams_.front();
    beams_.pop_front();
    const long index = path_.index;
    sample = path_.step(beam.beam, beam.ac, beam.volume, beam.clearing, beam.mute_volume, beam.mute_out, raised, strobes);
    sample_valid = true;
    take(raised, index);
    samples.push_back({index, cycle_, sample, beam.mute_out});
    if (on_receiver_sample) on_receiver_sample(samples.back());
    references_.push_back({cycle_ + static_cast<uint64_t>(timing_.sequence_delay), sample});
  }

  // canceller sequence on the reference, and the loads it asks for
  while (!references_.empty() && references_.front().first <= cycle_) {
    const int32_t reference = references_.front().second;
    references_.pop_front();
    AfcInputs inputs;
    inputs.view_valid = view_valid_;
    inputs.bank = in.bank;
    inputs.ac = view_ac_;
    inputs.rcv_mute = mute_;
    inputs.freeze = (ctrl_ >> 1) & 1;
    inputs.restart = restart_pending_;
    restart_pending_ = false;
    const long before = afc_.guard_resets;
    const long index = afc_.sequences;
    afc_.sequence(reference, inputs, store_, raised);
    guard_resets_ = std::min<uint32_t>(guard_resets_ + static_cast<uint32_t>(afc_.guard_resets - before), kCountLimit);
    if (afc_.run_loads(store_, raised)) strobes |= 1u << kAcFaultBitPath;
    take(raised, index);
  }

  // receiver output
  ReceiverInputs rx;
  rx.active = enabled;
  rx.mpo = view_ac_.mpo;
  rx.ovl_window = view_ac_.ovl_window;
  rx.rcv_mute = mute_;
  rx.slot_tick = in.slot_tick;
  rx.rise = in.rise;
  rx.sample_valid = sample_valid;
  rx.sample = sample;
  bool overload = false;
  receiver_.clock(rx, raised, strobes, overload);
  if (overload) overloads_ = std::min(overloads_ + 1, kCountLimit);
  take(raised, path_.index - 1);

  // the mute flop follows the terms of this cycle, which see AC_FAULT as it stood before
  // this cycle's strobes
  const bool plays = enabled && in.run && !(ctrl_ & 1) && faults_ == 0 && !in.map_crc && !in.watchdog && !clearing;
  faults_ |= strobes;
  mute_ = !plays;
  ++cycle_;
}

void AcModel::mic_samples(int32_t front, int32_t rear, int32_t& front_out, int32_t& rear_out) {
  afc_.subtract(view_valid_ && view_ac_.enable, front, rear, front_out, rear_out);
}

void AcModel::beam_sample(int32_t beam, uint64_t valid_cycle) {
  PendingBeam pending;
  pending.cycle = valid_cycle;
  pending.beam = beam;
  beams_.push_back(pending);
}

void AcModel::host_write(uint32_t address, uint32_t data) {
  switch (address) {
    case kRegAcCtrl:
      ctrl_ = data & 3u;
      if (data & 4u) restart_pending_ = true;
      break;
    case kRegAcVolume:
      volume_ = data & 0xFFFFu;
      break;
    case kRegAcFault:
      // a strobe of the same cycle keeps its bit, which clock() applies after the clear
      faults_ &= ~(data & 0xFu);
      break;
    case kRegAfcTapAddr:
      tap_address_ = data & 0x8000007Fu;
      break;
    default:
      break;
  }
}

uint32_t AcModel::peek(uint32_t address) const {
  switch (address) {
    case kRegAcCtrl:
      return ctrl_;
    case kRegAcVolume:
      return volume_;
    case kRegAcStatus: {
      uint32_t value = 0;
      value |= static_cast<uint32_t>(receiver_.enable());
      if (view_valid_ && view_ac_.enable && mute_) value |= 1u << 1;
      if (path_.ramping()) value |= 1u << 2;
      if (path_.limiting()) value |= 1u << 3;
      for (int m = 0; m < kAfcMics; ++m)
        if (store_.path_valid(m)) value |= 1u << (4 + m);
      value |= (afc_.adapting() & 3u) << 6;
      if (cycle_ < reset_cycle_ + static_cast<uint64_t>(timing_.align_clear_cycles)) value |= 1u << 8;
      return value;
    }
    case kRegAcFault:
      return faults_;
    case kRegAfcTapAddr:
      return tap_address_;
    case kRegAfcTapData:
      return static_cast<uint32_t>(afc_.tap(static_cast<int>(tap_address_ & 127)));
    case kRegAcCounts:
      return (guard_resets_ << 16) | overloads_;
    default:
      return 0;
  }
}

uint32_t AcModel::host_read(uint32_t address) {
  const uint32_t value = peek(address);
  if (address == kRegAfcTapData && (tap_address_ >> 31))
    tap_address_ = (tap_address_ & 0x80000000u) | ((tap_address_ + 1) & 127u);
  return value;
}

}  // namespace blw::acoustic
