// C++ side of the testbench probe: listener list, hook mask and the two DPI-C functions
#include "probe.h"

#include <cstdio>
#include <cstdlib>
#include <utility>
#include <vector>

namespace blw {
namespace {

struct Entry {
  int id;
  ProbeListener listener;
};

// BLW_PROBE_HOOKS sets the mask a run starts with, for a hook tried by hand
struct ProbeState {
  std::vector<Entry> listeners;
  int next_id = 1;
  uint32_t hooks = 0;
  ProbeState() {
    const char* value = std::getenv("BLW_PROBE_HOOKS");
    if (value) hooks = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
  }
};

ProbeState& state() {
  static ProbeState instance;
  return instance;
}

// BLW_PROBE_COUNT=1 prints how often each point fired when the program ends
struct ExitCounter {
  long counts[kProbePoints] = {};
  bool enabled = false;
  ExitCounter() {
    const char* value = std::getenv("BLW_PROBE_COUNT");
    enabled = value && value[0] == '1';
    if (enabled) add_probe_listener([this](const ProbeEvent& event) { ++counts[event.point]; });
  }
  ~ExitCounter() {
    if (!enabled) return;
    for (int point = 0; point < kProbePoints; ++point)
      std::printf("probe %-10s %ld\n", probe_point_name(static_cast<ProbePoint>(point)), counts[point]);
  }
};

}  // namespace

int add_probe_listener(ProbeListener listener) {
  ProbeState& probe = state();
  const int id = probe.next_id++;
  probe.listeners.push_back({id, std::move(listener)});
  return id;
}

void remove_probe_listener(int id) {
  auto& listeners = state().listeners;
  for (auto it = listeners.begin(); it != listeners.end(); ++it) {
    if (it->id == id) {
      listeners.erase(it);
      return;
    }
  }
}

void clear_probe_listeners() { state().listeners.clear(); }

void set_probe_hooks(uint32_t mask) { state().hooks = mask; }

uint32_t probe_hooks() { return state().hooks; }

const char* probe_point_name(ProbePoint point) {
  static const char* const names[kProbePoints] = {"front",   "rear",     "aux",      "beam",  "agc",      "filterbank",
                                                  "envelope", "noise_red", "loudness", "pulse", "list_done",
                                                  "rcv_sample", "afc_front", "afc_rear"};
  return (point >= 0 && point < kProbePoints) ? names[point] : "unknown";
}

namespace {
ExitCounter exit_counter;
}

}  // namespace blw

// A listener may remove itself or add another, so the call runs over a copy
extern "C" void blw_probe(int point, int chan, long long a, long long b) {
  auto& listeners = blw::state().listeners;
  if (listeners.empty()) return;
  const blw::ProbeEvent event{static_cast<blw::ProbePoint>(point), chan, static_cast<int64_t>(a),
                              static_cast<int64_t>(b)};
  const std::vector<blw::Entry> copy = listeners;
  for (const auto& entry : copy) entry.listener(event);
}

extern "C" int blw_hook() { return static_cast<int>(blw::state().hooks); }
