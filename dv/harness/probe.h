// Testbench probe points and fault hooks of blw_tb_probe
#pragma once

#include <cstdint>
#include <functional>

namespace blw {

// a and b per point: samples carry the value in a; the filterbank re and im;
// the envelope its log2 value; noise reduction the envelope and the gain;
// loudness the electrode and the level; a pulse slot * 65536 + electrode and
// the level; the end of a list the pulse count
enum ProbePoint : int {
  kProbeFront = 0,
  kProbeRear = 1,
  kProbeAux = 2,
  kProbeBeam = 3,
  kProbeAgc = 4,
  kProbeFilterbank = 5,
  kProbeEnvelope = 6,
  kProbeNoiseRed = 7,
  kProbeLoudness = 8,
  kProbePulse = 9,
  kProbeListDone = 10,
  // acoustic path: the receiver sample and the cancelled microphone samples into the beamformer
  kProbeRcvSample = 11,
  kProbeAfcFront = 12,
  kProbeAfcRear = 13,
  kProbePoints = 14,
};

enum ProbeHook : uint32_t {
  kHookLoudnessCorrupt = 1u << 0,
  kHookFilterbankHold = 1u << 1,
  // the event log takes nothing, so the sources hold their events and count the
  // ones that find their place taken (faults are not taken either, so no mute)
  kHookEventStall = 1u << 2,
  // the receiver sample between the acoustic path's clamp and the interpolator reads full
  // scale, which only a broken clamp could give
  kHookRcvSampleForce = 1u << 3,
  // the same sample at 0.9 of full scale, past the modulator's stable range
  kHookRcvSampleHigh = 1u << 4,
};

struct ProbeEvent {
  ProbePoint point;
  int chan;
  int64_t a;
  int64_t b;
};

using ProbeListener = std::function<void(const ProbeEvent&)>;

// Listeners are called in the order they were added, inside the clock edge
int add_probe_listener(ProbeListener listener);
void remove_probe_listener(int id);
void clear_probe_listeners();

// Takes effect from the next rising edge
void set_probe_hooks(uint32_t mask);
uint32_t probe_hooks();

const char* probe_point_name(ProbePoint point);

// Removes its listener when it goes out of scope
class ProbeSubscription {
 public:
  explicit ProbeSubscription(ProbeListener listener) : id_(add_probe_listener(std::move(listener))) {}
  ~ProbeSubscription() { remove_probe_listener(id_); }
  ProbeSubscription(const ProbeSubscription&) = delete;
  ProbeSubscription& operator=(const ProbeSubscription&) = delete;

 private:
  int id_;
};

}  // namespace blw
