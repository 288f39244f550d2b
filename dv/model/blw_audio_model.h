// Bit-true model of the audio half, from the PDM and I2S pins to the filterbank input
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>

#include "blw_ac_model.h"
#include "blw_map.h"

namespace blw {

// Slot phases and pipeline delays of the audio half. The arithmetic does not depend on them.
struct AudioTiming {
  // phase of the CIC dump that completes a decimated sample (dumps every 640 cycles before it)
  int dump_phase = 322;
  // phase at which front, rear and aux leave the front end, in every slot
  int sample_phase = 424;
  // front and rear samples to the beamformer output: the canceller's subtract stage and the
  // beamformer's own 67 cycles
  int beam_latency = 68;
  int agc_latency = 17;
  // cycles from the first high SCK level at the pin to the push of a completed word (two
  // synchronizer stages, the edge found without a further register)
  int i2s_push_delay = 2;
};

// Timing of the current interface specification
AudioTiming audio_timing_default();

// One sample of every audio stream, all delivered in the same slot
struct AudioSample {
  long slot = 0;          // slot whose sample phase delivered front, rear and aux
  long index = 0;         // decimated sample number since the last datapath reset
  uint64_t cycle = 0;     // model cycle of the AGC output (cycle 0 is the first clock() call)
  int32_t front = 0;      // decimator outputs, 24-bit
  int32_t rear = 0;
  int32_t front_out = 0;  // canceller outputs, the beamformer's inputs
  int32_t rear_out = 0;
  int32_t aux = 0;        // I2S resampler output
  int32_t beam = 0;       // beamformer output
  int32_t out = 0;        // AGC output, the filterbank input
  uint32_t atten = 0;     // the AGC's own attenuation A = -g of this sample, Q6.12
  int bf_mode = 0;        // 0 omni, 1 fixed, 2 adaptive, as the beamformer ran it
  uint8_t excluded = 0;   // mic_excluded after this evaluation, bit 0 front, bit 1 rear
  uint8_t beam_excluded = 0;  // mic_excluded that the beamformer ran this sample with
  // the decimator outputs in double precision (no rounding or saturation), same bits and scale
  double front_exact = 0.0;
  double rear_exact = 0.0;
};

enum AudioEventCode { kAudioMicFlags = 0x10, kAudioMicsBothOut = 0x11, kAudioI2sSlip = 0x12, kAudioBfReset = 0x13 };

struct AudioEvent {
  long slot = 0;
  int phase = 0;
  uint64_t cycle = 0;
  int code = 0;
  uint32_t arg = 0;
};

// Flags of the microphone health monitor, in the bit order of the MicFlags argument
enum MicFlagBit {
  kMicFrontStuck = 0,
  kMicFrontSaturated = 1,
  kMicRearStuck = 2,
  kMicRearSaturated = 3,
  kMicMismatch = 4,
  kMicRearQuieter = 5
};

class AudioModel {
 public:
  explicit AudioModel(const AudioTiming& timing = audio_timing_default());

  // Datapath reset (block or soft): clears every state of the audio half, including the
  // synchronizers. The next clock() call is the first cycle out of reset.
  void reset();
  // Soft reset, called in its first cycle in place of clock(). The acoustic units' registered
  // strobes that the first cycle would show raise their events, then the datapath reset
  // follows. A slip due in that cycle is decoded in reset and raises nothing.
  void soft_reset();

  // Compute-side map view from the next clock() call on, nullptr while the view is not valid.
  // The view number changes at every swap, which the cancellers need.
  void set_map(const MapDesc* map, int view = 0);
  // Terms of the receiver mute that come from outside the audio half
  void set_receiver_terms(bool run, bool map_crc, bool watchdog) {
    receiver_run_ = run;
    receiver_map_crc_ = map_crc;
    receiver_watchdog_ = watchdog;
  }
  // the acoustic path, which keeps its registers through a datapath reset
  acoustic::AcModel& acoustic() { return *acoustic_; }
  const acoustic::AcModel& acoustic() const { return *acoustic_; }
  bool pop_receiver(acoustic::ReceiverSample& sample);

  // Once per clk_i cycle out of reset, with the pin levels that the rising edge ending this
  // cycle samples, and the timebase's slot count and slot phase in this cycle
  void clock(long slot, int phase, int pdm_data, int i2s_sck, int i2s_ws, int i2s_sd);

  // Samples in order, each available once its AGC output cycle has been clocked
  bool pop(AudioSample& sample);
  bool pop(long& slot, int32_t& value);
  size_t pending() const { return ready_.size(); }

  // Events in the order they were raised (every raise, before the event register's coalescing)
  bool pop_event(AudioEvent& event);

  // Linked AGC. The map bit comes with the map, and the pairing decision of the next sample
  // comes from the link at the slot tick that starts its slot.
  void set_agc_link(bool on) { config_.agc_link = on; }
  bool agc_link() const { return config_.agc_link; }
  void link_next(bool paired, uint32_t linked_atten) {
    link_paired_ = paired;
    link_value_ = linked_atten;
  }
  bool holding() const { return holding_; }

  // Observers called as a sample becomes ready or an event is raised, besides the queues
  std::function<void(const AudioSample&)> on_sample;
  std::function<void(const AudioEvent&)> on_event;
  std::function<void()> on_reset;

  uint8_t mic_flags() const { return flags_; }
  uint8_t mic_excluded() const { return excluded_; }
  uint64_t cycles() const { return cycle_; }
  const AudioTiming& timing() const { return timing_; }

  // Bit-true helpers of the common library, shared with the frame half
  static int32_t log2_q12(uint64_t x);
  static void exp2_q12(int32_t x, int32_t& mantissa, int32_t& shift);

 private:
  struct Config {
    bool valid = false;
    int input_src = 0;
    int bf_mode = 0;
    int32_t agc_threshold = 0;
    int agc_slope = 0;
    int agc_fast_attack = 0;
    int agc_fast_release = 0;
    int agc_slow_attack = 0;
    int agc_slow_release = 0;
    bool agc_link = false;
    int mix_aux_weight = 0;
    int mic_stuck_clocks = 0;
    int mic_sat_level = 0;
    int mic_sat_count = 0;
    int mic_mismatch = 0;
    int mic_mismatch_hold = 0;
    int mic_recovery_hold = 0;
    int bf_mu = 0;
    int bf_tap_bound = 0;
    int bf_div_margin = 0;
    int bf_div_hold = 0;
    std::array<int32_t, 8> bf_fir{};
  };

  struct Decimator {
    std::array<int32_t, 4> integrator{};
    std::array<int32_t, 4> comb{};
    std::array<int64_t, 19> first{};
    std::array<int64_t, 63> second{};
    int32_t output = 0;
    std::array<double, 19> first_exact{};
    std::array<double, 63> second_exact{};
    double output_exact = 0.0;
    int last_bit = -1;
    int equal_run = 0;
  };

  struct Pending {
    uint64_t cycle = 0;
    AudioSample sample;
  };

  void take_bit(Decimator& mic, int bit);
  void dump(Decimator& mic, int dump_index);
  void deliver(long slot, int phase);
  void health(int32_t front, int32_t rear);
  int32_t beamform(int32_t front, int32_t rear, int& mode);
  int32_t agc(int32_t mic, int32_t aux);
  void i2s_edge(int ws, int sd);
  int32_t i2s_read();
  void i2s_loop();
  void i2s_pass();
  void i2s_cycle(bool pushed, int32_t value);
  void raise(int code, uint32_t arg);

  AudioTiming timing_;
  Config config_;
  std::shared_ptr<acoustic::AcModel> acoustic_ = std::make_shared<acoustic::AcModel>();
  bool map_valid_ = false;
  MapDesc map_;
  int view_ = 0;
  bool receiver_run_ = false;
  bool receiver_map_crc_ = false;
  bool receiver_watchdog_ = false;
  uint64_t cycle_ = 0;
  long slot_ = 0;
  int phase_ = 0;

  // front end
  std::array<int, 2> pdm_sync_{};
  uint64_t since_reset_ = 0;
  std::deque<std::array<int, 3>> i2s_pipe_;
  int i2s_last_sck_ = 0;
  Decimator front_;
  Decimator rear_;
  long sample_index_ = 0;

  // I2S receiver
  bool ws_seen_high_ = false;
  int sck_idle_ = 0;
  bool wait_fall_ = false;
  int word_bits_ = -1;
  int32_t word_ = 0;
  bool pushed_this_cycle_ = false;

  // I2S resampler, named as in its unit description. The buffer is not cleared by a reset.
  static constexpr int kResampStopCycles = 7680;
  struct SlipDue {
    uint64_t cycle = 0;
    int drop = 0;
  };
  std::array<int32_t, 64> resamp_buffer_{};
  uint32_t resamp_written_ = 0;  // W, modulo 256
  int resamp_idle_ = kResampStopCycles;  // T
  int resamp_heard_ = 0;         // H
  bool resamp_running_ = false;  // R
  uint32_t resamp_whole_ = 0;    // i, modulo 256
  uint32_t resamp_fraction_ = 0; // f
  int32_t resamp_step_ = 0;      // S
  int32_t resamp_integral_ = 0;  // I
  int32_t resamp_output_ = 0;    // y
  std::deque<SlipDue> resamp_slips_;

  // microphone health
  uint8_t flags_ = 0;
  uint8_t excluded_ = 0;
  std::array<int, 2> sat_run_{};
  std::array<int, 2> clean_run_{};
  std::array<uint32_t, 2> magnitude_{};
  int mismatch_run_ = 0;
  int mismatch_clean_run_ = 0;

  // beamformer
  std::array<int32_t, 8> front_history_{};
  std::array<int32_t, 8> rear_history_{};
  std::array<int32_t, 8> back_history_{};
  std::array<int32_t, 8> taps_{};
  uint32_t power_out_ = 0;
  uint32_t power_fwd_ = 0;
  int hit_run_ = 0;
  bool both_out_ = false;

  // AGC
  uint32_t agc_atten_ = 0;
  bool link_paired_ = false;
  uint32_t link_value_ = 0;
  bool holding_ = false;
  uint32_t hold_ = 0;
  int64_t fast_detector_ = 0;
  int64_t slow_detector_ = 0;

  std::deque<Pending> in_flight_;
  std::deque<AudioSample> ready_;
  std::deque<AudioEvent> events_;
};

}  // namespace blw
