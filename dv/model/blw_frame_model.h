// Bit-true model of the frame half: half-band tree, filterbank MAC, envelope, noise reduction,
// loudness and channel selection
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "blw_map.h"

namespace blw {

constexpr int kFirTaps = 128;
constexpr int kHistoryRing = 1024;
constexpr int kSampleBits = 24;
// results keep kResultFrac bits below the envelope's unit, where a full-scale band-centre tone reads 2^23
constexpr int kResultFrac = 2;
constexpr int kResultBits = 29 + kResultFrac;
constexpr int kMacShift = kSampleBits - 8 - kResultFrac;

// log2 of an unsigned integer in Q6.12, as the library's blw_log2
int log2_q12(uint64_t value);
// current code of a clinical level, from the generated table
int current_of_level(int level);
// the level function both loudness paths compute
int loudness_level(const MapDesc& map, const MapDerived& derived, int chan, int env, int gain);

// coefficient RAM contents as the host wrote them, word {im, re}; with 64 stored taps a
// channel's tap 127 - j is the conjugate of its stored tap j
struct CoefficientRam {
  // room for a full 128-tap set, of which a linear-phase set uses half
  static constexpr int kCapacity = kNumChannels * kFirTaps;
  std::array<uint32_t, kCapacity> words{};
  int stored_taps = kFirTaps / 2;
  int words_in_use() const { return kNumChannels * stored_taps; }
  int re(int chan, int tap) const;
  int im(int chan, int tap) const;
};

// what each stage produced for one channel in one pass
struct ChannelTrace {
  int64_t re = 0;
  int64_t im = 0;
  int env = 0;
  int floor = 0;
  int gain = 0;
  int electrode = 0;
  int level = 0;
  bool candidate = false;
  bool chosen = false;
};

struct ListEntry {
  bool valid = false;
  int chan = 0;
  int electrode = 0;
  int level = 0;
};

struct PassResult {
  uint32_t frame_count = 0;
  long newest_sample = -1;
  uint64_t tick_cycle = 0;
  std::array<ChannelTrace, kNumChannels> chan{};
  std::array<ListEntry, kNumChannels> list{};
  int count = 0;
};

class FrameModel {
 public:
  FrameModel() { reset(); }

  // datapath reset: history and every per-channel state back to zero
  void reset();
  // one 24 kHz sample into the tree, which writes all three streams
  void push_sample(int32_t x24);
  long samples() const { return samples_; }

  // one pass on the newest sample, then the stages after the MAC with the compute-side map
  PassResult pass(const MapDesc& map, const MapDerived& derived, const CoefficientRam& coefs,
                  const std::array<int, kNumChannels>& stream_sel, uint32_t frame_count, uint32_t disable_mask);
  // selection alone, for a disable mask that changed before the candidates were marked
  static void select(const MapDesc& map, const MapDerived& derived, uint32_t disable_mask, PassResult& result);

  int32_t stream_sample(int stream, long n) const;
  uint64_t signature() const;

 private:
  void mac(const CoefficientRam& coefs, int chan, int stream, int64_t& re, int64_t& im) const;

  std::array<std::array<int32_t, kHistoryRing>, 3> history_{};
  long samples_ = 0;
  std::array<int64_t, kNumChannels> smooth_{};
  std::array<int, kNumChannels> floor_{};
  std::array<int, kNumChannels> gain_{};
};

}  // namespace blw
