// Bit-true model of the acoustic path: cancellers, forward path, receiver output and registers
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "blw_map.h"

namespace blw::acoustic {

enum AcEventCode {
  kAcRamCorrected = 0x40,
  kAcOverload = 0x70,
  kAcPathError = 0x71,
  kAcGuardReset = 0x72,
  kAcRestart = 0x73,
  kAcFaultMpo = 0x85,
  kAcFaultOverload = 0x86,
  kAcFaultRam = 0x87,
  kAcFaultPath = 0x88
};

// AC_FAULT bits
enum AcFaultBit { kAcFaultBitMpo = 0, kAcFaultBitOverload = 1, kAcFaultBitAlignRam = 2, kAcFaultBitPath = 3 };

struct AcEvent {
  long index = 0;       // sample whose step raised it
  uint64_t cycle = 0;   // model cycle where the caller gives one, else 0
  int code = 0;
  uint32_t arg = 0;
};

constexpr int kAfcMics = 2;
constexpr int kAfcTaps = 64;
constexpr int kFitPathBase = 1536;
constexpr int kFitPathWords = kAfcMics * kAfcTaps;

// Fitted-path words 1,536 to 1,663 of the coefficient RAM with their bad marks, as the
// filterbank keeps them. Planted errors stand for flipped codeword bits.
class FitPathStore {
 public:
  void reset();
  void host_write(int index, uint32_t data);
  void plant_error(int index, int bits);
  // a read by the scrubber, a canceller load or the host; a double error marks the word bad and
  // gives AcPathError once per read that finds it
  bool read(int index, int32_t& tap, std::vector<AcEvent>& events);
  bool path_valid(int mic) const;
  bool written(int mic) const { return written_[static_cast<size_t>(mic)]; }
  void load_done(int mic) { written_[static_cast<size_t>(mic)] = false; }
  uint32_t word(int index) const { return words_[static_cast<size_t>(index)]; }
  bool bad(int index) const { return bad_[static_cast<size_t>(index)]; }

 private:
  std::array<uint32_t, kFitPathWords> words_{};
  std::array<int, kFitPathWords> flips_{};
  std::array<bool, kFitPathWords> bad_{};
  std::array<bool, kAfcMics> written_{};
};

// What a canceller sequence takes from the map view and ac_ctrl in the cycle it starts
struct AfcInputs {
  bool view_valid = false;
  int bank = 0;
  AcDesc ac;
  bool rcv_mute = true;
  bool freeze = false;
  bool restart = false;  // an afc_restart pulse since the last sequence start
};

class CancellerModel {
 public:
  void reset();
  // subtract stage in the cycle the microphone samples arrive
  void subtract(bool active, int32_t front, int32_t rear, int32_t& front_out, int32_t& rear_out);
  // sequence n, started by the reference r(n)
  void sequence(int32_t reference, const AfcInputs& in, FitPathStore& store, std::vector<AcEvent>& events);
  // The loader serves every requested load to its end before the next sequence starts.
  // Returns the microphones whose load failed (bit m), each of which pulses fault_path.
  unsigned run_loads(FitPathStore& store, std::vector<AcEvent>& events);

  int32_t tap(int index) const { return taps_[static_cast<size_t>(index >> 6)][static_cast<size_t>(index & 63)]; }
  int32_t fitted(int index) const { return fitted_[static_cast<size_t>(index >> 6)][static_cast<size_t>(index & 63)]; }
  unsigned adapting() const { return adapting_; }
  int32_t estimate(int mic) const { return estimate_[static_cast<size_t>(mic)]; }
  long guard_resets = 0;
  long sequences = 0;

 private:
  int32_t history(long j) const { return history_[static_cast<size_t>(j & 127)]; }

  std::array<std::array<int32_t, kAfcTaps>, kAfcMics> taps_{};
  std::array<std::array<int32_t, kAfcTaps>, kAfcMics> fitted_{};
  std::array<int32_t, 128> history_{};
  long n_ = 0;
  std::array<int32_t, kAfcMics> mic_{};
  std::array<int32_t, kAfcMics> estimate_{};
  std::array<int32_t, kAfcMics> error_{};
  std::array<uint32_t, kAfcMics> power_estimate_{};
  std::array<uint32_t, kAfcMics> power_mic_{};
  std::array<int, kAfcMics> hit_run_{};
  std::array<bool, kAfcMics> path_ok_{};
  std::array<bool, kAfcMics> requested_{};
  std::array<int, kAfcMics> ended_{};  // 0 none, 1 success, 2 failure, waiting to apply
  unsigned adapting_ = 0;
  bool was_active_ = false;
  bool had_view_ = false;
  int last_bank_ = -1;
};

// Forward path from the beam sample to the 24 kHz receiver sample
class ForwardPathModel {
 public:
  void reset();
  void plant_align_error(int address, int bits) { align_flips_[static_cast<size_t>(address & 255)] += bits; }
  // One beam sample. clearing: the alignment RAM is still being cleared when the sample
  // arrives. mute_volume and mute_out: rcv_mute at the volume step and as the sample leaves.
  int32_t step(int32_t beam, const AcDesc& ac, uint32_t volume, bool clearing, bool mute_volume, bool mute_out,
               std::vector<AcEvent>& events, unsigned& fault_strobes);
  // the alignment write and read of one beam sample, with its RAM report
  int32_t align(int32_t beam, const AcDesc& ac, bool clearing, std::vector<AcEvent>& events, unsigned& fault_strobes);
  bool ramping() const { return ramping_; }
  bool limiting() const { return reduction_ != 0; }
  uint32_t applied_volume() const { return volume_; }
  static int32_t clamp_level(int mpo);

  // stage values of the last sample, for probes and self-checks
  int32_t aligned = 0;
  std::array<int64_t, 4> bands{};
  std::array<int64_t, 4> gained{};
  int64_t sum = 0;
  int64_t shifted = 0;
  int64_t scaled = 0;
  int64_t limited = 0;
  long index = 0;

 private:
  struct Section {
    std::array<int64_t, 2> x{};
    std::array<int64_t, 2> y{};
  };
  int64_t section(Section& state, int code, int kind, int64_t x);
  int64_t compress(int band, int64_t x, const AcBandDesc& desc);

  std::array<int32_t, 256> align_{};
  std::array<int, 256> align_flips_{};
  uint32_t write_pointer_ = 0;
  std::array<Section, 14> sections_{};
  std::array<int64_t, 4> detector_{};
  std::array<int64_t, 47> shift_history_{};
  uint32_t phase_ = 0;
  uint32_t volume_ = 0;
  bool ramping_ = false;
  int64_t reduction_ = 0;
};

// What the receiver output sees in one cycle
struct ReceiverInputs {
  bool active = false;  // map view valid with ac.enable
  int mpo = 0;
  int ovl_window = 0;
  bool rcv_mute = true;
  bool slot_tick = false;
  bool rise = false;  // PDM rise enable
  bool sample_valid = false;
  int32_t sample = 0;
};

// Receiver output, cycle by cycle: interpolator, MPO comparator, modulator and driver enable
class ReceiverModel {
 public:
  void reset();
  // the datapath reset, which keeps the overload count for the event arguments
  void soft_reset();
  // One clock cycle. pdm() and enable() then give the flop values of the next cycle. Strobes
  // raised in this cycle are returned as AC_FAULT bits and the overload flag.
  void clock(const ReceiverInputs& in, std::vector<AcEvent>& events, unsigned& fault_strobes, bool& overload_strobe);
  // the strobes that the next cycle would show, when it is the first cycle of a datapath reset
  void first_reset_cycle(std::vector<AcEvent>& events, unsigned& fault_strobes, bool& overload_strobe);
  int pdm() const { return pdm_; }
  int enable() const { return enable_; }
  uint64_t cycles() const { return cycle_; }

  // interpolated samples of the last slot and the modulator state, for self-checks
  std::vector<int32_t> interpolated;
  std::array<int64_t, 4> integrator() const { return sdm_; }
  int overload_count() const { return overload_count_; }
  long bits = 0;

 private:
  void clear();
  void take_sample(int32_t x);
  void strobes(uint64_t now, std::vector<AcEvent>& events, unsigned& fault_strobes, bool& overload_strobe) const;

  uint64_t cycle_ = 0;
  bool cleared_ = false;
  int pdm_ = 0;
  int enable_ = 0;
  std::deque<std::pair<uint64_t, int>> pdm_changes_;
  bool muted_ = false;

  // intake and interpolator
  bool held_valid_ = false;
  int32_t held_ = 0;
  std::array<int64_t, 6> x_{};
  int64_t last_v_ = 0;
  std::array<int64_t, 4> comb_{};
  std::array<int64_t, 4> z_{};
  std::array<int64_t, 4> cic_{};
  int rise_index_ = 0;
  int64_t u_ = 0;

  // comparator, with the magnitudes waiting for their compare cycle
  int mpo_taken_ = 0;
  int mpo_held_ = 0;
  int hold_ticks_ = 0;
  bool excess_seen_ = false;
  std::deque<std::pair<uint64_t, int64_t>> compares_;
  uint64_t mpo_strobe_ = UINT64_MAX;
  uint32_t mpo_magnitude_ = 0;

  // modulator
  std::array<int64_t, 4> sdm_{};
  int y_ = 0;
  int length_ = 20;
  bool overloaded_in_slot_ = false;
  std::deque<uint64_t> overload_reports_;
  uint64_t overload_strobe_ = UINT64_MAX;
  bool overload_fault_ = false;
  int overload_count_ = 0;
  bool overload_before_ = false;
  long ticks_since_overload_ = 0;
};

// Cycle counts of the unit descriptions
struct AcTiming {
  // beam.valid to rcv_sample.valid; rcv_mute is looked at again in the cycle before
  int path_latency = 179;
  // beam.valid to the volume step, where rcv_mute and the volume are first looked at
  int volume_offset = 159;
  // rcv_sample.valid to the first cycle of the canceller's sequence
  int sequence_delay = 1;
  // cycles after reset in which the alignment RAM is cleared
  int align_clear_cycles = 256;
  // beam.valid to the RAM fault strobe of its alignment read: copy, write, read, decode, then
  // the strobe register
  int align_strobe = 4;
};

// The rest of the block as the acoustic path sees it in one cycle
struct AcCycle {
  const MapDesc* view = nullptr;  // compute-side map view, nullptr while it is not valid
  int bank = 0;
  bool run = false;
  bool map_crc = false;
  bool watchdog = false;
  bool slot_tick = false;
  bool rise = false;
};

struct ReceiverSample {
  long index = 0;
  uint64_t cycle = 0;  // rcv_sample.valid
  int32_t value = 0;
  bool muted = false;  // rcv_mute as the sample left
};

// The three units with the control unit's acoustic registers and receiver mute
class AcModel {
 public:
  explicit AcModel(const AcTiming& timing = AcTiming{});
  // block reset: registers, fitted words and marks cleared, then the datapath reset
  void block_reset();
  // datapath reset (block or soft): the units start again, the registers are kept
  void datapath_reset();
  // the strobes of a soft reset's first cycle, called in place of clock() and followed by
  // datapath_reset()
  void first_reset_cycle();

  // One cycle. Call it before the sample hand-overs of the same cycle.
  void clock(const AcCycle& in);
  // front and rear samples valid in this cycle, and the canceller outputs of the next
  void mic_samples(int32_t front, int32_t rear, int32_t& front_out, int32_t& rear_out);
  // beamformer output that will be valid in cycle valid_cycle
  void beam_sample(int32_t beam, uint64_t valid_cycle);

  // host port, in the access cycle
  static bool owns(uint32_t address);
  void host_write(uint32_t address, uint32_t data);
  // the value a read returns, with its side effect (AFC_TAP_DATA auto-increment)
  uint32_t host_read(uint32_t address);
  uint32_t peek(uint32_t address) const;
  FitPathStore& fitted_paths() { return store_; }
  // a test flips bits of an alignment RAM word, as the macro model's flip_bit does
  void plant_align_error(int address, int bits) { path_.plant_align_error(address, bits); }

  // the receiver mute flop, and rcv_pdm_o and rcv_en_o as they will stand in the next cycle
  bool rcv_mute() const { return mute_; }
  int rcv_pdm() const { return receiver_.pdm(); }
  int rcv_en() const { return receiver_.enable(); }
  bool ran() const { return ran_; }
  uint64_t cycle() const { return cycle_; }
  const CancellerModel& canceller() const { return afc_; }
  const ForwardPathModel& path() const { return path_; }
  const ReceiverModel& receiver() const { return receiver_; }

  std::deque<AcEvent> events;
  std::deque<ReceiverSample> samples;
  std::function<void(const AcEvent&)> on_event;
  // called for every receiver sample as it is added to samples, which it leaves in place
  std::function<void(const ReceiverSample&)> on_receiver_sample;

 private:
  struct PendingBeam {
    uint64_t cycle = 0;
    int32_t beam = 0;
    AcDesc ac;
    bool clearing = false;
    bool mute_volume = false;
    uint32_t volume = 0;
    bool mute_out = false;
  };
  void raise(const AcEvent& event);
  void take(std::vector<AcEvent>& list, long index);

  AcTiming timing_;
  uint64_t cycle_ = 0;
  uint64_t reset_cycle_ = 0;
  AcCycle in_;
  AcDesc view_ac_;
  bool view_valid_ = false;
  bool ran_ = false;

  CancellerModel afc_;
  ForwardPathModel path_;
  ReceiverModel receiver_;
  FitPathStore store_;
  std::deque<PendingBeam> beams_;
  std::deque<std::pair<uint64_t, int32_t>> references_;

  // registers
  uint32_t ctrl_ = 0;
  uint32_t volume_ = 0;
  uint32_t faults_ = 0;
  uint32_t tap_address_ = 0;
  uint32_t overloads_ = 0;
  uint32_t guard_resets_ = 0;
  bool restart_pending_ = false;
  bool mute_ = true;
};

// tap h(2j + 1) of the Hilbert FIR, Q2.22
int32_t ac_hilbert_tap(int j);

// sin and cos of the oscillator, Q2.22
int64_t ac_sine(uint32_t phase);
int64_t ac_cosine(uint32_t phase);

}  // namespace blw::acoustic
