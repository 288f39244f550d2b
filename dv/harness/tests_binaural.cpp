// Top-level tests of the binaural link, two blocks in one run
#include "tests_binaural.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>

#include "acoustic.h"
#include "binaural.h"
#include "blw_audio_model.h"
#include "blw_bin_model.h"
#include "blw_chain.h"
#include "probe.h"
#include "tests_common.h"

namespace blw {

namespace {

constexpr uint64_t kMsCycles = 61440;
// a frame starts at phase 8, and its first chip is on the line one cycle later
constexpr uint64_t kTickToFrame = 9;
constexpr int kEvSwapComputeCode = 0x03;
constexpr int kLogI2sSlipCode = 0x12;
// Cycles from the first chip of a far frame on bin_rx_i to its good or bad strobe, which
// comes 17 cycles after the last chip starts 2,540 cycles in
constexpr int kBinRxStrobeLatency = 2540 + 17;
// The strobe of a far frame as the link gives it, 17 cycles after its last chip started
uint64_t link_strobe(const BinSeen& frame) { return frame.block_strobe_cycle; }
// The testbench's receiver dates a frame from its sync, so the held phases of a follower's
// slot (all inside the sync chips) make a frame start read up to three cycles late
constexpr uint64_t kHeldInSync = 3;
// The AGC's output follows its input sample by this many cycles
constexpr uint64_t kAgcLatency = 17;
// Soft datapath reset length in cycles
constexpr int kSoftResetCycles = 16;
// The block reset is released this many cycles after rst_ni rises
constexpr int kResetReleaseCycles = 2;

struct BinRun {
  double ppm = 0.0;
  int modem_delay = 0;
  int offset = 0;
  int initial_error = 40;
  int down_slots = 3;
  bool leader_stim = true;
  bool follower_stim = true;
  bool agc_link = false;
  // the AGC's release shift of the slow detector and of the hold, with the AGC map
  int agc_release = 8;
  bool two_sides = true;
  double leader_tone = 0.3;
  double follower_tone = 0.03;
};

BinRun run_from_args(Harness& h) {
  BinRun run;
  run.ppm = std::stod(h.arg("ppm", "200"));
  run.modem_delay = std::stoi(h.arg("delay", "0"));
  run.offset = std::stoi(h.arg("offset", "0"));
  run.initial_error = std::stoi(h.arg("error", "40"));
  return run;
}

BinPairOptions pair_options(Harness& h, const BinRun& run) {
  BinPairOptions options;
  options.ppm = run.ppm;
  options.modem_delay = run.modem_delay;
  options.two_sides = run.two_sides;
  options.seed = h.options.seed;
  return options;
}

bool require_ports(Harness& h) {
  h.expect(kTopHasBinPorts, "the top has the ports bin_tx_o and bin_rx_i");
  return kTopHasBinPorts;
}

MapSpec bin_spec() {
  MapSpec spec = cis_spec(8, 8);
  for (int c = 0; c < 8; ++c) spec.electrodes.push_back(20 - 2 * c);
  spec.win_base_dbfs = -66.0;
  spec.win_width_db = 66.0;
  return spec;
}

// Resets both blocks so that the follower's grid starts initial_error cycles behind the
// leader's grid plus OFFSET, and boots them
void place_and_boot(BinPair& pair, const BinRun& run) {
  BinSide& leader = pair.leader();
  leader.pdm.source.set_tone(run.leader_tone, 1000.0);
  pair.follower().pdm.source.set_tone(run.follower_tone, 1000.0);
  leader.hold_reset(16);
  leader.release_reset();
  const uint64_t leader_slot_zero = leader.cycle + 2;
  if (pair.active[1]) {
    BinSide& follower = pair.follower();
    follower.hold_reset(16);
    const long lead = ((run.offset + run.initial_error) % kBinSlotCycles + kBinSlotCycles) % kBinSlotCycles;
    int64_t target = pair.time_of(0, leader_slot_zero) + lead * pair.period[0];
    while (target < pair.time_of(1, follower.cycle + 8)) target += kBinSlotCycles * pair.period[0];
    while (pair.time_of(1, follower.cycle + 2) < target) follower.advance();
    follower.release_reset();
  }
  leader.boot(false);
  if (pair.active[1]) pair.follower().boot(false);
}

// The map with a working AGC: a 2:1 slope above a level of 12.0, so that a loud tone is
// attenuated by a few log2 units and a quiet one not at all
MapDesc agc_map(int slow_release) {
  MapDesc map = make_map(bin_spec());
  map.agc_threshold = 12 * 4096;
  map.agc_slope = 128;
  map.agc_fast_attack = 2;
  map.agc_fast_release = 6;
  map.agc_slow_attack = 4;
  map.agc_slow_release = slow_release;
  return map;
}

// Loads the filterbank and a map, and runs the block, muted by HOST_MUTE when it must not stimulate
void start_side(BinSide& side, bool stimulate, bool agc_link, int agc_release = 8) {
  static const FilterBank bank = design_filterbank(250.0, 7000.0, 2.0);
  side.load_coefficients(bank.words(), std::vector<int>(bank.stream.begin(), bank.stream.end()));
  side.map_agc_link = agc_link;
  side.commit(agc_link ? agc_map(agc_release) : make_map(bin_spec()));
  side.write(kRegCtrl, kCtrlRun | (stimulate ? 0u : kCtrlHostMute));
}

bool bring_up(Harness& h, BinPair& pair, const BinRun& run) {
  place_and_boot(pair, run);
  start_side(pair.leader(), run.leader_stim, run.agc_link, run.agc_release);
  if (pair.active[1]) start_side(pair.follower(), run.follower_stim, run.agc_link, run.agc_release);
  bool ok = true;
  for (int i = 0; i < 2; ++i) {
    if (!pair.active[i]) continue;
    BinSide& side = *pair.sides[i];
    const bool stimulate = i == 0 ? run.leader_stim : run.follower_stim;
    if (!stimulate) continue;
    const bool started = side.run_until([&] { return side.top->mute_o == 0; }, 80 * kMsCycles);
    h.expect(started, side.name + ": stimulation starts before the link is enabled");
    ok = ok && started;
  }
  return ok;
}

// The follower is brought up alone first and the leader placed after it, because the drift
// during a stimulating bring-up of tens of milliseconds would move the initial grid error
// by hundreds of cycles. The leader only boots, so the error moves by about one cycle.
bool bring_up_follower_first(Harness& h, BinPair& pair, const BinRun& run) {
  BinSide& leader = pair.leader();
  BinSide& follower = pair.follower();
  leader.pdm.source.set_tone(run.leader_tone, 1000.0);
  follower.pdm.source.set_tone(run.follower_tone, 1000.0);
  pair.active[0] = false;
  follower.hold_reset(16);
  follower.release_reset();
  const uint64_t follower_slot_zero = follower.cycle + 2;
  follower.boot(false);
  start_side(follower, run.follower_stim, run.agc_link);
  if (run.follower_stim) {
    const bool started = follower.run_until([&] { return follower.top->mute_o == 0; }, 80 * kMsCycles);
    h.expect(started, "RIGHT: stimulation starts before the link is enabled");
    if (!started) return false;
  }

  pair.active[0] = true;
  pair.start[0] = pair.now + pair.period[1];
  leader.hold_reset(16);
  // the follower's slots still last 2,560 of its cycles, so its grid is known
  const int64_t lead = ((run.offset + run.initial_error) % kBinSlotCycles + kBinSlotCycles) % kBinSlotCycles;
  const int64_t earliest = pair.time_of(0, leader.cycle + 8);
  uint64_t slot = (follower.cycle - follower_slot_zero) / kBinSlotCycles;
  int64_t target = 0;
  do {
    target = pair.time_of(1, follower_slot_zero + slot * kBinSlotCycles) - lead * pair.period[0];
    ++slot;
  } while (target < earliest);
  while (pair.time_of(0, leader.cycle + 2) < target) leader.advance();
  leader.release_reset();
  leader.boot(false);
  return true;
}

void enable_link(BinPair& pair, const BinRun& run, int leader_role = kBinLeader, int follower_role = kBinFollower) {
  for (int i = 0; i < 2; ++i) {
    if (!pair.active[i]) continue;
    BinSide& side = *pair.sides[i];
    side.write(kRegBinTiming, bin_timing_word(run.modem_delay, run.offset));
    side.write(kRegBinCtrl, bin_ctrl_word(true, i == 0 ? leader_role : follower_role, run.down_slots));
  }
}

struct GridPoint {
  uint64_t follower_cycle = 0;
  int64_t time = 0;
  double error = 0.0;
};

// E = t_F - t_L - OFFSET of every follower frame from 'from' on, in leader cycles
std::vector<GridPoint> grid_errors(BinPair& pair, int offset, uint64_t from) {
  std::vector<GridPoint> points;
  const auto& leader = pair.leader().own_frames;
  if (leader.empty()) return points;
  for (auto& frame : pair.follower().own_frames) {
    if (frame.start_cycle < from) continue;
    const int64_t target = frame.start_time - static_cast<int64_t>(offset) * pair.period[0];
    auto it = std::lower_bound(leader.begin(), leader.end(), target,
                               [](const BinSeen& seen, int64_t value) { return seen.start_time < value; });
    double best = 1e18;
    for (auto candidate : {it, it == leader.begin() ? it : it - 1}) {
      if (candidate == leader.end()) continue;
      const double error = static_cast<double>(frame.start_time - candidate->start_time) / static_cast<double>(pair.period[0]) - offset;
      if (std::fabs(error) < std::fabs(best)) best = error;
    }
    if (best > 1e17) continue;
    points.push_back({frame.start_cycle, frame.start_time, best});
  }
  return points;
}

// The slot ticks of a side from 'from' on, from the probe, which reads one cycle after each
// tick. The probe can also fire once in the reset, from registers not yet reset, so the
// first slot is left out.
std::vector<uint64_t> slot_ticks(const BinSide& side, uint64_t from) {
  std::vector<uint64_t> cycles;
  for (auto& tick : side.ticks)
    if (tick.cycle > static_cast<uint64_t>(kBinSlotCycles) && tick.cycle - 1 >= from) cycles.push_back(tick.cycle - 1);
  return cycles;
}

// The receive rules of the model replayed over what one block received, in its own cycles
struct ModelReplay {
  BinLinkModel link;
  std::vector<std::pair<uint64_t, int>> states;
  uint64_t up_cycle = 0;
  uint64_t down_cycle = 0;
};

ModelReplay replay_link(BinSide& side, int role, int down_slots, uint64_t from, const std::vector<GridPoint>& errors) {
  ModelReplay replay;
  replay.link.role = role;
  replay.link.down_slots = down_slots;
  replay.link.enable();
  struct Event {
    uint64_t cycle;
    int kind;
    const BinSeen* frame;
  };
  std::vector<Event> events;
  for (uint64_t tick : slot_ticks(side, from)) events.push_back({tick, 1, nullptr});
  for (auto& frame : side.far_frames)
    if (link_strobe(frame) >= from) events.push_back({link_strobe(frame), 0, &frame});
  // a strobe in the cycle of a slot tick counts as after that tick
  std::stable_sort(events.begin(), events.end(), [](const Event& a, const Event& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.kind > b.kind;
  });
  size_t error_index = 0;
  double error = 0.0;
  for (auto& event : events) {
    const int before = replay.link.status.state;
    replay.link.now = event.cycle;
    if (event.kind == 1) {
      replay.link.slot_tick();
    } else if (event.frame->good) {
      while (error_index < errors.size() && errors[error_index].follower_cycle <= event.cycle)
        error = errors[error_index++].error;
      replay.link.good(event.frame->fields, static_cast<int>(std::lround(error)));
    } else {
      replay.link.bad();
    }
    const int after = replay.link.status.state;
    if (after != before) {
      replay.states.push_back({event.cycle, after});
      if (after >= kBinUp && before == kBinDown && !replay.up_cycle) replay.up_cycle = event.cycle;
      if (after == kBinDown) replay.down_cycle = event.cycle;
    }
  }
  return replay;
}

// Polls BIN_STATUS of both sides once a slot for a number of slots
struct StatusLog {
  std::vector<std::pair<uint64_t, BinStatus>> side[2];
};

void run_polling(BinPair& pair, long slots, StatusLog& log, long poll_slots = 1) {
  const uint64_t end = pair.leader().cycle + static_cast<uint64_t>(slots) * kBinSlotCycles;
  while (pair.leader().cycle < end) {
    for (int i = 0; i < 2; ++i) {
      if (!pair.active[i]) continue;
      BinSide& side = *pair.sides[i];
      const ApbResult result = side.apb(false, kRegBinStatus, 0);
      log.side[i].push_back({result.done_cycle, bin_status_decode(result.data)});
    }
    pair.leader().run(static_cast<uint64_t>(poll_slots) * kBinSlotCycles);
  }
}

void print_cover(BinPair& pair) {
  for (int i = 0; i < 2; ++i) {
    if (!pair.active[i]) continue;
    BinSide& side = *pair.sides[i];
    long good = 0;
    for (auto& frame : side.far_frames) good += frame.good;
    std::printf("COVER %s binaural frames sent %zu, received %zu (good %ld), modem lost %ld broken %ld\n", side.name.c_str(),
                side.own_frames.size(), side.far_frames.size(), good, pair.modem[1 - i].frames_lost,
                pair.modem[1 - i].frames_broken);
  }
}

// Every pulse on one electrode after 'from' against the map's minimum interval, in leader cycles
long interval_violations(BinPair& pair, int index, const MapDesc& map, uint64_t from, double& shortest_slots) {
  std::map<int, double> last;
  long violations = 0;
  shortest_slots = 1e9;
  BinSide& side = *pair.sides[index];
  for (auto& frame : side.frames) {
    if (frame.start_cycle < from || frame.kind() != kFrameStim || !frame.crc_ok) continue;
    const double at = pair.leader_cycles(pair.time_of(index, frame.start_cycle));
    auto found = last.find(frame.electrode());
    if (found != last.end()) {
      const double interval = at - found->second;
      const long slots = std::lround(interval / kBinSlotCycles);
      shortest_slots = std::min(shortest_slots, interval / kBinSlotCycles);
      const double allowed = static_cast<double>(map.min_interval) * kBinSlotCycles - static_cast<double>(slots);
      if (interval < allowed - 0.5) {
        if (violations < 5)
          std::printf("NOTE: %s electrode %d pulses %.1f leader cycles apart at cycle %llu, the map allows %.0f\n",
                      side.name.c_str(), frame.electrode(), interval, static_cast<unsigned long long>(frame.start_cycle), allowed);
        ++violations;
      }
    }
    last[frame.electrode()] = at;
  }
  return violations;
}

// Forward frames between two cycles whose start is not 2,560 cycles after the one before
long odd_slots(const BinSide& side, uint64_t from, uint64_t to, uint64_t* first = nullptr) {
  long odd = 0;
  for (size_t k = 1; k < side.frames.size(); ++k) {
    const FwdFrame& frame = side.frames[k];
    if (frame.start_cycle < from || frame.start_cycle >= to || side.frames[k - 1].start_cycle < from) continue;
    if (frame.start_cycle - side.frames[k - 1].start_cycle != static_cast<uint64_t>(kBinSlotCycles)) {
      if (!odd && first) *first = frame.start_cycle;
      ++odd;
    }
  }
  return odd;
}

// Reads a side's event log until it is empty
std::vector<LogEntry> drain_side_log(BinSide& side) {
  std::vector<LogEntry> log;
  for (int round = 0; round < 8; ++round) {
    const int count = static_cast<int>(side.read(kRegEventCount) & 0x3F);
    if (!count) break;
    for (int i = 0; i < count; ++i) {
      LogEntry entry;
      entry.time = side.read(kRegEventTime);
      const uint32_t data = side.read(kRegEventData);
      entry.code = static_cast<int>(data >> 24);
      entry.arg = data & 0xFFFFFF;
      log.push_back(entry);
    }
  }
  return log;
}

std::vector<LogEntry> with_code(const std::vector<LogEntry>& log, std::initializer_list<int> codes) {
  std::vector<LogEntry> kept;
  for (auto& entry : log)
    if (std::find(codes.begin(), codes.end(), entry.code) != codes.end()) kept.push_back(entry);
  return kept;
}

// The logged events of the given codes against the model's, in order with their arguments
void compare_events(Harness& h, const std::string& what, const std::vector<LogEntry>& log, const std::vector<BinEvent>& model,
                    std::initializer_list<int> codes) {
  std::vector<BinEvent> expected;
  for (auto& event : model)
    if (std::find(codes.begin(), codes.end(), event.code) != codes.end()) expected.push_back(event);
  const std::vector<LogEntry> got = with_code(log, codes);
  long differ = 0;
  for (size_t k = 0; k < std::max(got.size(), expected.size()); ++k) {
    const bool same = k < got.size() && k < expected.size() && got[k].code == expected[k].code && got[k].arg == expected[k].arg;
    if (!same && differ++ < 4)
      std::printf("NOTE: %s event %zu: log 0x%02X arg 0x%06X, model 0x%02X arg 0x%06X\n", what.c_str(), k,
                  k < got.size() ? got[k].code : 0, k < got.size() ? got[k].arg : 0u, k < expected.size() ? expected[k].code : 0,
                  k < expected.size() ? expected[k].arg : 0u);
  }
  std::printf("%s: %zu binaural events logged, %zu expected by the model, %ld differ\n", what.c_str(), got.size(), expected.size(),
              differ);
  h.expect(differ == 0, what + ": the binaural events and their arguments are those the model expects");
}

// ------------------------------------------------------------------------------------------
// Hand-worked values of the specification against the model

int test_bin_model_selftest(Harness& h) {
  // the specification's example frame
  BinFields fields = bin_fields(kBinLeader, kBinLocked, 0x00012345u, 1000, 0);
  const uint64_t bits = bin_pack(fields);
  h.expect(bits == 0x4A90080000ull, "example frame packs to 0x4A90080000");
  h.expect(fields.atten == 16 && fields.count_piece == 0x24, "example attenuation code 16 and count piece 0x24");
  h.expect(crc16_bits(bits, 40) == 0x29F4, "example frame CRC-16 is 0x29F4");
  const std::vector<uint8_t> chips = bin_chips(fields);
  h.expect(chips.size() == 128, "a binaural frame holds 128 chips");
  FwdFrame decoded = decode_forward(chips.data() + 16);
  h.expect(decoded.crc_ok && ((static_cast<uint64_t>(decoded.nibble) << 36) | decoded.body) == bits,
           "example frame decodes back with a good CRC");

  // attenuation code rounds up and saturates
  h.expect(bin_atten_encode(0) == 0 && bin_atten_encode(1) == 1 && bin_atten_encode(64) == 1 && bin_atten_encode(65) == 2,
           "attenuation code rounds up");
  h.expect(bin_atten_encode(kBinAttenFull) == 2047 && bin_atten_decode(2047) == kBinAttenFull && bin_atten_decode(2046) == 130944,
           "attenuation code 2047 stands for 2^17");
  bool never_smaller = true;
  for (uint32_t a = 0; a <= kBinAttenFull; a += 37) never_smaller = never_smaller && bin_atten_decode(bin_atten_encode(a)) >= a;
  h.expect(never_smaller, "a decoded code is never smaller than its attenuation");

  // count assembly over four frames, across carries of every field
  long assembled = 0;
  long wrong = 0;
  for (uint32_t base : {0x00012345u, 0x0000000Du, 0x000007FDu, 0x0003FFFEu, 0x01FFFFFDu, 0xFFFFFFFEu, 0x7F00000Fu}) {
    BinCountAssembler assembler;
    for (uint32_t k = 0; k < 8; ++k) {
      const uint32_t count = base + k;
      uint32_t out = 0;
      if (assembler.good(bin_fields(kBinLeader, kBinUp, count, 0, 0), static_cast<long>(k), out)) {
        ++assembled;
        wrong += out != count;
      }
    }
  }
  h.expect(assembled == 35 && wrong == 0, "counts assembled from four frames from the fourth on, across carries");

  // down rule: DOWN_SLOTS = 3, last good strobe in slot 40, down at the slot tick of slot 45
  BinLinkModel link;
  link.role = kBinFollower;
  link.down_slots = 3;
  link.enable();
  int slot = 36;
  for (int k = 0; k < 5; ++k) {
    link.slot_tick();
    ++slot;
    if (slot <= 40) link.good(bin_fields(kBinLeader, kBinUp, static_cast<uint32_t>(slot), 0, 0), 0);
  }
  int down_slot = -1;
  for (int k = 0; k < 8 && down_slot < 0; ++k) {
    link.slot_tick();
    ++slot;
    if (link.status.state == kBinDown) down_slot = slot;
  }
  h.expect(down_slot == 45, "DOWN_SLOTS 3 with the last good strobe in slot 40 goes down at slot 45 (model " +
                                std::to_string(down_slot) + ")");

  // a strobe in the tick cycle of slot 40 counts after that tick: DOWN_SLOTS 1 goes down at
  // the tick of slot 43, and one cycle earlier, at phase 2,559 of slot 39, at slot 42
  for (int on_tick = 1; on_tick >= 0; --on_tick) {
    BinLinkModel edge;
    edge.role = kBinFollower;
    edge.down_slots = 1;
    edge.enable();
    int tick_slot = 35;
    for (int k = 0; k < 4; ++k) {
      edge.slot_tick();
      ++tick_slot;
      edge.good(bin_fields(kBinLeader, kBinUp, static_cast<uint32_t>(tick_slot), 0, 0), 0);
    }
    if (on_tick) {
      edge.slot_tick();
      ++tick_slot;
      edge.good(bin_fields(kBinLeader, kBinUp, static_cast<uint32_t>(tick_slot), 0, 0), 0);
    }
    int edge_down = -1;
    for (int k = 0; k < 6 && edge_down < 0; ++k) {
      edge.slot_tick();
      ++tick_slot;
      if (edge.status.state == kBinDown) edge_down = tick_slot;
    }
    const int expected = on_tick ? 43 : 42;
    h.expect(edge_down == expected, std::string("DOWN_SLOTS 1 with the last good strobe ") +
                                        (on_tick ? "in the tick cycle of slot 40" : "at phase 2,559 of slot 39") +
                                        " goes down at slot " + std::to_string(expected) + " (model " + std::to_string(edge_down) + ")");
  }

  // pairing example: the follower's frames show 3 from count 101 on and the leader's from
  // 104 on, so both sides pair from sample 107 on
  {
    BinAgcPairModel side_model[2];
    int first_paired[2] = {-1, -1};
    const uint32_t linking_from[2] = {104, 101};
    for (auto& model : side_model) model.enable();
    std::map<uint32_t, BinFields> sent[2];
    for (uint32_t slot = 90; slot < 120; ++slot) {
      for (int i = 0; i < 2; ++i) {
        BinFields frame = bin_fields(i, slot >= linking_from[i] ? kBinLinking : kBinLocked, slot, 640u * (slot % 7), 0);
        sent[i][slot] = frame;
      }
      // each side hears the far frame of the slot before the next tick
      for (int i = 0; i < 2; ++i) {
        const BinFields* own = slot >= 90 + kBinAgcDelay - 1 ? &sent[i][slot - (kBinAgcDelay - 1)] : nullptr;
        const BinAgcPairModel::Decision decision = side_model[i].tick(own);
        if (decision.paired && first_paired[i] < 0) first_paired[i] = static_cast<int>(slot);
        side_model[i].received(sent[1 - i][slot]);
      }
    }
    h.expect(first_paired[0] == 107 && first_paired[1] == 107,
             "pairing starts at sample 107 on both sides (model " + std::to_string(first_paired[0]) + " and " +
                 std::to_string(first_paired[1]) + ")");
  }

  // hold example: agc_slow_release 9, last linked 448, own attenuation 0, the hold ends 448 samples later
  {
    BinAgcHoldModel hold;
    hold.slow_release = 9;
    hold.sample(true, 448, 0);
    long held = 0;
    while (held < 1000 && hold.sample(false, 0, 0) > 0) ++held;
    h.expect(held == 448, "a hold of 448 with agc_slow_release 9 ends after 448 samples (model " + std::to_string(held) + ")");
    // 2^17 with agc_slow_release 11: 9,682 samples to fall below 2,048 and 11,729 in all
    hold.slow_release = 11;
    hold.sample(true, kBinAttenFull, 0);
    long below = -1;
    long total = 0;
    while (total < 200000 && hold.hold > 0) {
      hold.sample(false, 0, 0);
      ++total;
      if (below < 0 && hold.hold < 2048) below = total;
    }
    h.expect(below == 9682 && total == 11729, "a hold of 2^17 with agc_slow_release 11 falls below 2,048 after 9,682 samples and "
                                              "reaches 0 after 11,729 (model " + std::to_string(below) + " and " +
                                              std::to_string(total) + ")");
  }

  // lost count example: e = 14, idle frame number 2 counts four
  BinMailModel mail;
  mail.good(bin_fields(kBinLeader, kBinUp, 0, 0, 13));
  h.expect(mail.expected_next() == 14, "first frame only sets e");
  mail.good(bin_fields(kBinLeader, kBinUp, 1, 0, 2));
  h.expect(mail.lost == 4 && mail.expected_next() == 3, "e = 14 and an idle frame with number 2 count four lost, e = 3");
  mail.good(bin_fields(kBinLeader, kBinUp, 2, 0, 2));
  h.expect(mail.lost == 4, "e = 3 and the same frame count none");

  // timed commit verdicts
  h.expect(bin_commit_verdict(false, 10, 5) == kBinCommitRejectedInvalid, "no valid count rejects");
  h.expect(bin_commit_verdict(true, 5 + 65535, 5) == kBinCommitPending_, "d = 65,535 is pending");
  h.expect(bin_commit_verdict(true, 5 + 65536, 5) == kBinCommitRejectedRange, "d = 65,536 is out of range");
  h.expect(bin_commit_verdict(true, 5 - 65536, 5) == kBinCommitLateNow, "d = 2^32 - 65,536 is late");
  h.expect(bin_at_or_after(101, 100) && !bin_at_or_after(99, 100), "S or later");

  // the largest pull-in gap of the specification: E = 33 at 200 ppm takes 1,002 slots
  const long slots = bin_pull_in_slots(33, -2560.0 * 200e-6);
  h.expect(slots >= 1002 && slots <= 1003, "pull-in from E = 33 at 200 ppm takes about 1,002 slots (model " +
                                               std::to_string(slots) + ")");
  std::printf("bin_model_selftest: pull-in from E = 33 takes %ld slots (%.1f ms)\n", slots, slots * 2560.0 / 61440.0);
  return 0;
}

// ------------------------------------------------------------------------------------------
// With the link disabled both blocks give the frames they give alone

int test_bin_disabled_alone(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  BinPair pair(h, pair_options(h, run));
  // each side hears good leader frames all the time, which a disabled link must ignore
  std::vector<uint8_t> frames;
  for (uint32_t count = 0; count < 16; ++count) {
    const std::vector<uint8_t> chips = bin_chips(bin_fields(kBinLeader, kBinLocked, 0x1000 + count, 5000, 0));
    frames.insert(frames.end(), chips.begin(), chips.end());
  }
  pair.modem[0].pattern = frames;
  pair.modem[1].pattern = frames;
  place_and_boot(pair, run);
  start_side(pair.leader(), true, false);
  start_side(pair.follower(), true, false);
  bool quiet = true;
  const uint64_t end = pair.leader().cycle + 600ull * kBinSlotCycles;
  while (pair.leader().cycle < end) {
    pair.leader().advance();
    quiet = quiet && pair.leader().bin_tx() == 0 && pair.follower().bin_tx() == 0;
  }
  h.expect(quiet, "bin_tx_o stays low on both sides with the link disabled");
  for (int i = 0; i < 2; ++i) {
    uint64_t first = 0;
    const long odd = odd_slots(*pair.sides[i], 0, UINT64_MAX, &first);
    if (odd) std::printf("NOTE: %s: %ld slots not 2,560 cycles long with the link disabled, the first ending at cycle %llu\n",
                         pair.sides[i]->name.c_str(), odd, static_cast<unsigned long long>(first));
    h.expect(odd == 0, pair.sides[i]->name + ": every slot lasts 2,560 cycles with the link disabled");
  }
  for (int i = 0; i < 2; ++i) {
    long good = 0;
    for (auto& frame : pair.sides[i]->far_frames) good += frame.good;
    h.expect(good > 500, pair.sides[i]->name + ": good binaural frames arrived on bin_rx_i while disabled");
    const BinStatus status = pair.sides[i]->status();
    h.expect(status.state == kBinDown && !status.count_valid, pair.sides[i]->name + ": STATE down and no count while disabled");
    h.expect(!(pair.sides[i]->read(kRegIrqStatus) & (kIrqBinChange | kIrqMailRx | kIrqMailTxDone | kIrqTimedDone)),
             pair.sides[i]->name + ": no binaural interrupt while disabled");
  }

  // each block again on its own, its host pins replayed cycle by cycle
  for (int i = 0; i < 2; ++i) {
    BinSide& together = *pair.sides[i];
    BinPairOptions options = pair_options(h, run);
    options.two_sides = false;
    options.follower_alone = i == 1;
    BinPair solo(h, options);
    BinSide& alone = solo.leader();
    alone.pdm.source.set_tone(i == 0 ? run.leader_tone : run.follower_tone, 1000.0);
    alone.replay = &together.host_changes;
    alone.safety.maps = together.safety.maps;
    alone.safety.map_cycles = together.safety.map_cycles;
    alone.run(together.cycle);
    const size_t count = std::min(together.frames.size(), alone.frames.size());
    long differ = 0;
    long stim = 0;
    for (size_t k = 0; k < count; ++k) {
      const FwdFrame& a = together.frames[k];
      const FwdFrame& b = alone.frames[k];
      stim += b.kind() == kFrameStim;
      const bool same = a.start_cycle == b.start_cycle && a.nibble == b.nibble && a.body == b.body && a.crc_ok == b.crc_ok;
      if (!same && differ++ < 3)
        std::printf("NOTE: %s frame %zu differs: cycle %llu, kind %d electrode %d level %d, alone cycle %llu, kind %d electrode %d "
                    "level %d\n",
                    together.name.c_str(), k, static_cast<unsigned long long>(a.start_cycle), a.kind(), a.electrode(), a.level(),
                    static_cast<unsigned long long>(b.start_cycle), b.kind(), b.electrode(), b.level());
    }
    std::printf("bin_disabled_alone: %s compared %zu frames (%ld STIM) with the block alone, %ld differ\n", together.name.c_str(),
                count, stim, differ);
    h.expect(together.frames.size() == alone.frames.size(), together.name + ": as many frames as alone");
    h.expect(count > 500 && stim > 100, together.name + ": at least 500 frames and 100 STIM frames compared");
    h.expect(differ == 0, together.name + ": every frame equal to the run of the block alone");
  }
  return 0;
}

// ------------------------------------------------------------------------------------------
// Follower alignment, stimulating (pull-in) or muted (step)

int alignment(Harness& h, bool stimulating) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.follower_stim = stimulating;
  run.leader_stim = false;
  BinPair pair(h, pair_options(h, run));
  if (!bring_up_follower_first(h, pair, run)) return 1;

  const uint64_t enable_cycle = pair.follower().cycle;
  uint64_t first_odd = 0;
  const long odd = odd_slots(pair.follower(), 0, enable_cycle, &first_odd);
  if (odd) std::printf("NOTE: RIGHT: %ld slots not 2,560 cycles long before the link was enabled, the first ending at cycle %llu\n", odd,
                       static_cast<unsigned long long>(first_odd));
  std::printf("%s: %zu forward frames of the follower before its link was enabled\n", h.options.test.c_str(), pair.follower().frames.size());
  h.expect(odd == 0, "every slot of the follower lasts 2,560 cycles before its link is enabled");
  enable_link(pair, run);
  StatusLog log;
  const long limit_slots = stimulating ? 1440 + 200 : 24 + 80;
  run_polling(pair, limit_slots, log, 4);
  print_cover(pair);

  const std::vector<GridPoint> errors = grid_errors(pair, run.offset, enable_cycle);
  h.expect(!errors.empty(), "the follower's frames are measured against the leader's");
  if (errors.empty()) return 1;
  const double initial = errors.front().error;
  ModelReplay model = replay_link(pair.follower(), kBinFollower, run.down_slots, enable_cycle, errors);
  h.expect(model.up_cycle != 0, "the model sees the follower's link go up");
  if (!model.up_cycle) return 1;

  // pull-in: the first frame from which on every frame stays within one link bit
  uint64_t aligned_cycle = 0;
  for (size_t k = errors.size(); k-- > 0;) {
    if (std::fabs(errors[k].error) > kBinAlignCycles) break;
    aligned_cycle = errors[k].follower_cycle;
  }
  // a grid already within one link bit at link up counts as no pull-in
  const double pull_in_ms =
      aligned_cycle ? std::max(0.0, (static_cast<double>(aligned_cycle) - static_cast<double>(model.up_cycle)) / kMsCycles) : -1.0;
  double worst_locked = 0.0;
  for (auto& point : errors)
    if (aligned_cycle && point.follower_cycle >= aligned_cycle) worst_locked = std::max(worst_locked, std::fabs(point.error));
  // the error the follower had when its link went up decides the pull-in that the model expects
  double error_at_up = initial;
  for (auto& point : errors)
    if (point.follower_cycle <= model.up_cycle) error_at_up = point.error;
  const double drift = -2560.0 * run.ppm * 1e-6;
  const long model_slots = stimulating ? bin_pull_in_slots(static_cast<int>(std::lround(error_at_up)), drift) : 1;
  std::printf("%s: ppm %+.0f, offset %d, modem delay %d, grid error %.1f cycles at enable and %.1f at link up (G = %d), "
              "pull-in %.2f ms after link up (model %ld slots, %.2f ms), worst alignment while locked %.1f cycles\n",
              h.options.test.c_str(), run.ppm, run.offset, run.modem_delay, initial, error_at_up,
              bin_step_cycles(static_cast<int>(std::lround(error_at_up))), pull_in_ms, model_slots, model_slots * 2560.0 / kMsCycles,
              worst_locked);
  h.expect(aligned_cycle != 0, "the follower's grid comes within one link bit and stays there");
  if (stimulating) {
    h.expect(pull_in_ms >= 0.0 && pull_in_ms <= 60.0, "alignment within one link bit within 60 ms of link up while stimulating");
    h.expect(pull_in_ms * kMsCycles / 2560.0 <= model_slots + 8,
             "pull-in no slower than the model's min(3, G) per slot against the drift, plus 8 slots");
    // a stimulating follower never steps, so its slot never exceeds 2,563 cycles
    long long_slots = 0;
    const auto& own = pair.follower().own_frames;
    for (size_t k = 1; k < own.size(); ++k)
      if (own[k].start_cycle >= enable_cycle && own[k].start_cycle - own[k - 1].start_cycle > 2563) ++long_slots;
    h.expect(long_slots == 0, "no slot of the stimulating follower is longer than 2,563 cycles (" + std::to_string(long_slots) + ")");
  } else {
    h.expect(pull_in_ms >= 0.0 && pull_in_ms <= 1.0, "alignment within one link bit within 1 ms of link up while not stimulating");
  }
  h.expect(worst_locked <= kBinAlignCycles, "alignment stays within one link bit once pulled in");

  // PHASE_ERROR while locked: 3 cycles for the estimate, 2 for the drift since its frame and
  // one for a tracking move made after the follower's last frame started
  long estimate_checked = 0;
  long estimate_wrong = 0;
  for (auto& poll : log.side[1]) {
    if (poll.second.state != kBinLocked) continue;
    double true_error = 0.0;
    bool seen = false;
    for (auto& point : errors)
      if (point.follower_cycle <= poll.first) {
        true_error = point.error;
        seen = true;
      }
    if (!seen) continue;
    ++estimate_checked;
    if (std::fabs(poll.second.phase_error - true_error) > 6.0 && estimate_wrong++ < 3)
      std::printf("NOTE: PHASE_ERROR %d at cycle %llu, grid error %.1f\n", poll.second.phase_error,
                  static_cast<unsigned long long>(poll.first), true_error);
  }
  std::printf("%s: PHASE_ERROR compared with the grid error at %ld locked polls, %ld more than 6 cycles off\n",
              h.options.test.c_str(), estimate_checked, estimate_wrong);
  h.expect(estimate_checked > 10 && estimate_wrong == 0, "PHASE_ERROR within 6 cycles of the grid error while locked");

  // the follower's polled state matches the model at polls clear of its transitions; where the
  // grid error is within 6 cycles of the lock window's edge the estimate decides, so either state is right
  long compared = 0;
  long differ = 0;
  for (auto& poll : log.side[1]) {
    int expected = kBinDown;
    bool near = false;
    for (auto& change : model.states) {
      if (change.first <= poll.first) expected = change.second;
      near = near || (poll.first + 3 * kBinSlotCycles > change.first && poll.first < change.first + 3 * kBinSlotCycles);
    }
    if (near || poll.first < enable_cycle) continue;
    double grid_error = 0.0;
    for (auto& point : errors)
      if (point.follower_cycle <= poll.first) grid_error = point.error;
    const bool edge = std::fabs(std::fabs(grid_error) - kBinLockWindow) <= 6.0;
    if (edge && expected != kBinDown && poll.second.state != kBinDown) continue;
    ++compared;
    if (poll.second.state != expected && differ++ < 3) {
      double true_error = 0.0;
      for (auto& point : errors)
        if (point.follower_cycle <= poll.first) true_error = point.error;
      std::printf("NOTE: follower STATE %s with PHASE_ERROR %d at cycle %llu, model %s with E %.1f\n",
                  bin_state_name(poll.second.state).c_str(), poll.second.phase_error, static_cast<unsigned long long>(poll.first),
                  bin_state_name(expected).c_str(), true_error);
    }
  }
  std::printf("%s: follower state compared with the model at %ld polls, %ld differ\n", h.options.test.c_str(), compared, differ);
  h.expect(compared > 10 && differ == 0, "the follower's STATE follows the model's link rules");
  // BinStep: one step of G from the grid error at link up while muted, none while stimulating
  const std::vector<LogEntry> steps = with_code(drain_side_log(pair.follower()), {kEvBinStep});
  const int model_step = bin_step_cycles(static_cast<int>(std::lround(error_at_up)));
  std::printf("%s: %zu BinStep events, the first with G = %d, model G = %d from the grid error at link up\n", h.options.test.c_str(),
              steps.size(), steps.empty() ? -1 : static_cast<int>(steps.front().arg), model_step);
  if (stimulating) {
    h.expect(steps.empty(), "a stimulating follower logs no BinStep");
  } else {
    const int apart = steps.empty() ? kBinSlotCycles : std::abs(bin_wrap_error(static_cast<long>(steps.front().arg) - model_step));
    h.expect(!steps.empty() && apart <= 6, "the muted follower's first BinStep carries G within 6 cycles of the model's");
  }
  bool locked_at_end = !log.side[0].empty() && log.side[0].back().second.state == kBinLocked &&
                       !log.side[1].empty() && log.side[1].back().second.state == kBinLocked;
  h.expect(locked_at_end, "both sides read locked at the end");

  // pulses on the leader's grid
  const MapDesc map = make_map(bin_spec());
  double shortest = 0.0;
  const long violations = interval_violations(pair, 1, map, aligned_cycle ? aligned_cycle : enable_cycle, shortest);
  std::printf("%s: shortest pulse interval on the follower %.3f slots in leader cycles, map minimum %d\n", h.options.test.c_str(),
              shortest, map.min_interval);
  if (stimulating) h.expect(shortest < 1e8, "the follower stimulated after alignment");
  h.expect(violations == 0,
           "no pulse interval shorter than the map allows, plus one cycle per slot, on the leader's grid");
  return 0;
}

int test_bin_align_stim(Harness& h) { return alignment(h, true); }
int test_bin_align_quiet(Harness& h) { return alignment(h, false); }

// ------------------------------------------------------------------------------------------
// Linked AGC: both sides pair the same samples and apply the same linked attenuation

// What one side did at the slot tick of sample j, next to what the model expects there
struct PairSample {
  bool paired = false;
  uint32_t value = 0;
  bool model_paired = false;
  uint32_t model_value = 0;
  bool far_missing = false;
};

// The model's pairing replayed over the frames one side sent and received, tick by tick
std::map<uint32_t, PairSample> replay_pairing(BinSide& side, uint64_t enable_cycle) {
  std::map<uint32_t, PairSample> samples;
  const bool trace = side.pair.h.arg("trace_pairs", "0") == "1";
  BinAgcPairModel model;
  model.enable();
  // our frame of each slot, by the cycle of the tick that starts the slot as the testbench dates it
  std::map<uint64_t, const BinFields*> sent;
  for (auto& frame : side.own_frames)
    if (frame.start_cycle >= enable_cycle + kTickToFrame) sent[frame.start_cycle - kTickToFrame] = &frame.fields;
  auto sent_in_slot = [&](uint64_t tick) -> const BinFields* {
    auto found = sent.lower_bound(tick > 0 ? tick - 1 : 0);
    return found != sent.end() && found->first <= tick + kHeldInSync ? found->second : nullptr;
  };
  const auto& far = side.far_frames;
  size_t next_far = 0;
  std::vector<uint64_t> tick_cycles;
  for (auto& tick : side.ticks) {
    // the probe reads the link one cycle after the tick
    if (tick.cycle <= enable_cycle) continue;
    const uint64_t tick_cycle = tick.cycle - 1;
    tick_cycles.push_back(tick_cycle);
    while (next_far < far.size() && link_strobe(far[next_far]) < tick_cycle) {
      if (far[next_far].good && link_strobe(far[next_far]) >= enable_cycle) model.received(far[next_far].fields);
      ++next_far;
    }
    const BinFields* own = nullptr;
    if (tick_cycles.size() >= static_cast<size_t>(kBinAgcDelay)) {
      own = sent_in_slot(tick_cycles[tick_cycles.size() - kBinAgcDelay]);
    }
    const BinAgcPairModel::Decision decision = model.tick(own);
    if (trace)
      std::printf("TRACE %s tick %llu j %u valid %d active %d linked %u | model paired %d value %u missing %d own %d far %d\n",
                  side.name.c_str(), static_cast<unsigned long long>(tick_cycle), tick.shared_count, tick.count_valid,
                  tick.link_active, tick.linked_atten, decision.paired, decision.value, decision.far_missing, decision.own_code,
                  decision.far_code);
    PairSample& sample = samples[tick.shared_count];
    sample.paired = tick.link_active;
    sample.value = tick.linked_atten;
    sample.model_paired = decision.paired;
    sample.model_value = decision.value;
    sample.far_missing = decision.far_missing;
  }
  return samples;
}

int test_bin_agc_link(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.agc_link = true;
  run.follower_stim = false;
  const double loss = std::stod(h.arg("loss", "0"));
  const double errors = std::stod(h.arg("errors", "0"));
  BinPair pair(h, pair_options(h, run));
  if (!bring_up(h, pair, run)) return 1;
  const uint64_t enable_cycle[2] = {pair.leader().cycle, pair.follower().cycle};
  enable_link(pair, run);
  StatusLog log;
  run_polling(pair, 60, log, 2);
  for (auto& modem : pair.modem) {
    modem.loss_rate = loss;
    modem.error_rate = errors;
  }
  run_polling(pair, 60, log, 2);
  // loudness changes on the leader so that the attenuations move while the sides pair
  pair.leader().pdm.source.set_tone(0.6, 1000.0);
  run_polling(pair, 120, log, 2);
  pair.leader().pdm.source.set_tone(0.05, 1000.0);
  run_polling(pair, 120, log, 2);
  for (auto& modem : pair.modem) {
    modem.loss_rate = 0.0;
    modem.error_rate = 0.0;
  }
  run_polling(pair, 20, log, 2);
  print_cover(pair);

  // each side against the model over its own frames
  std::map<uint32_t, PairSample> samples[2];
  for (int i = 0; i < 2; ++i) {
    samples[i] = replay_pairing(*pair.sides[i], enable_cycle[i]);
    long paired = 0;
    long model_paired = 0;
    long pairing_wrong = 0;
    long value_wrong = 0;
    long missing = 0;
    std::set<uint32_t> values;
    for (auto& entry : samples[i]) {
      const PairSample& sample = entry.second;
      paired += sample.paired;
      model_paired += sample.model_paired;
      missing += sample.model_paired && sample.far_missing;
      if (sample.paired) values.insert(sample.value);
      if (sample.paired != sample.model_paired) {
        if (pairing_wrong++ < 3)
          std::printf("NOTE: %s sample %u: %s by the link, %s by the model\n", pair.sides[i]->name.c_str(), entry.first,
                      sample.paired ? "paired" : "not paired", sample.model_paired ? "paired" : "not paired");
      }
      if (sample.paired && sample.value != sample.model_value && value_wrong++ < 3) {
        std::printf("NOTE: %s sample %u: linked attenuation %u, model %u\n", pair.sides[i]->name.c_str(), entry.first, sample.value,
                    sample.model_value);
      }
    }
    std::printf("bin_agc_link: %s: %zu slot ticks, %ld paired (model %ld, %ld with the far frame missing), %ld decided otherwise "
                "than the model, %ld linked values wrong, %zu distinct linked values up to %u\n",
                pair.sides[i]->name.c_str(), samples[i].size(), paired, model_paired, missing, pairing_wrong, value_wrong,
                values.size(), values.empty() ? 0u : *values.rbegin());
    h.expect(pairing_wrong == 0, pair.sides[i]->name + ": pairs exactly the samples whose two frames show state 3");
    h.expect(value_wrong == 0, pair.sides[i]->name + ": applies the larger decoded code of sample j - K, or of the repeated far code");
    h.expect(values.size() >= 5 && *values.rbegin() > 2048, pair.sides[i]->name + ": the linked attenuation moves over more than one log2 unit");
  }

  // the two sides against each other
  const MapDesc map = agc_map(run.agc_release);
  const int shift = std::min({map.agc_fast_attack, map.agc_fast_release, map.agc_slow_attack, map.agc_slow_release});
  const double bound = 69632.0 * std::ldexp(1.0, -shift) + 130.0;
  long both = 0;
  long unequal = 0;
  long unexplained = 0;
  long over_bound = 0;
  long one_sided = 0;
  long missing = 0;
  uint32_t first = 0;
  uint32_t last = 0;
  bool any = false;
  for (auto& entry : samples[0]) {
    auto other = samples[1].find(entry.first);
    if (other == samples[1].end()) continue;
    const PairSample& a = entry.second;
    const PairSample& b = other->second;
    const bool frame_missing = a.far_missing || b.far_missing;
    if (a.paired != b.paired && !frame_missing && one_sided++ < 3)
      std::printf("NOTE: sample %u paired on %s alone, with no far frame missing\n", entry.first, a.paired ? "LEFT" : "RIGHT");
    if (!a.paired || !b.paired) continue;
    if (!any) first = entry.first;
    any = true;
    last = entry.first;
    ++both;
    missing += frame_missing;
    if (a.value == b.value) continue;
    ++unequal;
    const double difference = std::fabs(static_cast<double>(a.value) - static_cast<double>(b.value));
    if (!frame_missing && unexplained++ < 3)
      std::printf("NOTE: sample %u linked attenuation %u on the leader, %u on the follower, both far frames good\n", entry.first,
                  a.value, b.value);
    if (difference > bound && over_bound++ < 3)
      std::printf("NOTE: sample %u linked attenuations %u and %u differ by more than %.0f\n", entry.first, a.value, b.value, bound);
  }
  const bool edges_equal = any && samples[0][first].value == samples[1][first].value && samples[0][last].value == samples[1][last].value;
  long linked_polls = 0;
  for (int i = 0; i < 2; ++i)
    for (auto& poll : log.side[i]) linked_polls += poll.second.agc_linked;
  std::printf("bin_agc_link: ppm %+.0f, offset %d, modem delay %d, loss %.2f, errors %.2f: %ld samples paired on both sides, %ld of "
              "them with a far frame missing on a side, %ld unequal (%.2f per missing frame, %ld with both far frames good), largest "
              "allowed difference %.0f (%ld above it), %ld samples paired on one side only with no frame missing, first and last "
              "paired samples %u and %u %s, AGC_LINKED read 1 in %ld polls\n",
              run.ppm, run.offset, run.modem_delay, loss, errors, both, missing, unequal, missing ? static_cast<double>(unequal) / missing : 0.0,
              unexplained, bound, over_bound, one_sided, first, last, edges_equal ? "equal on both sides" : "NOT equal", linked_polls);
  h.expect(both >= 200, "at least 200 samples paired on both sides");
  h.expect(unexplained == 0, "bit-equal linked attenuation in every sample both pair whose far frames arrived good on both sides");
  h.expect(unequal <= missing, "at most one unequal sample per missing far frame");
  h.expect(over_bound == 0, "a missing frame changes the linked attenuation by no more than the AGC's rates allow");
  h.expect(one_sided == 0, "both sides pair the same samples where no far frame is missing");
  h.expect(edges_equal, "the first and the last samples paired are bit-equal on both sides");
  if (loss > 0.0 || errors > 0.0) h.expect(missing > 0, "far frames went missing while the sides paired");
  h.expect(linked_polls > 0, "AGC_LINKED reads 1 while the sides pair");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Linked AGC: the hold after the lock is lost, sample by sample

int test_bin_agc_decay(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.agc_link = true;
  run.follower_stim = false;
  run.leader_tone = 0.6;
  run.follower_tone = std::stod(h.arg("quiet", "0.03"));
  run.agc_release = std::stoi(h.arg("release", "6"));
  BinPair pair(h, pair_options(h, run));

  // every sample's AGC input and output, and the attenuation the AGC gives the link
  struct Trace {
    std::vector<std::pair<uint64_t, int32_t>> input;
    std::vector<std::pair<uint64_t, int32_t>> output;
  };
  Trace trace[2];
  ProbeSubscription watch([&](const ProbeEvent& event) {
    BinSide* side = bin_side_in_edge();
    if (!side) return;
    if (event.point == kProbeBeam) trace[side->index].input.push_back({side->cycle, static_cast<int32_t>(event.a)});
    if (event.point == kProbeAgc) trace[side->index].output.push_back({side->cycle, static_cast<int32_t>(event.a)});
  });
  if (!bring_up(h, pair, run)) return 1;
  enable_link(pair, run);
  BinSide& follower = pair.follower();
  const bool paired = follower.run_until([&] { return !follower.ticks.empty() && follower.ticks.back().link_active; }, 80 * kBinSlotCycles);
  h.expect(paired, "the follower pairs its AGC with the leader's");
  if (!paired) return 1;
  follower.run_slots(40);
  const uint64_t cut_cycle = follower.cycle;
  for (auto& modem : pair.modem) modem.cuts.push_back({pair.now, INT64_MAX});
  const long slots = std::stol(h.arg("slots", "700"));
  follower.run_slots(slots);

  for (int i = 0; i < 2; ++i) {
    BinSide& side = *pair.sides[i];
    BinAgcHoldModel hold;
    hold.slow_release = run.agc_release;
    size_t next_input = 0;
    size_t next_own = 0;
    size_t next_tick = 0;
    const BinTick* tick = nullptr;
    long compared = 0;
    long wrong = 0;
    long held = 0;
    long unmatched = 0;
    uint32_t hold_start = 0;
    uint64_t hold_end_cycle = 0;
    uint64_t last_paired_cycle = 0;
    long after_end = 0;
    for (auto& output : trace[i].output) {
      // the input kAgcLatency cycles before, and the attenuation the AGC handed the link for it
      while (next_input + 1 < trace[i].input.size() && trace[i].input[next_input + 1].first + kAgcLatency <= output.first)
        ++next_input;
      while (next_own + 1 < side.agc_samples.size() && side.agc_samples[next_own + 1].first <= output.first + 16) ++next_own;
      // the probe can fire once in the reset, from registers that are not reset yet, so that tick is skipped
      while (next_tick < side.ticks.size() && side.ticks[next_tick].cycle <= output.first) {
        if (side.ticks[next_tick].cycle > static_cast<uint64_t>(kBinSlotCycles)) tick = &side.ticks[next_tick];
        ++next_tick;
      }
      if (trace[i].input.empty() || side.agc_samples.empty()) break;
      const auto& input = trace[i].input[next_input];
      const auto& own = side.agc_samples[next_own];
      if (input.first + kAgcLatency != output.first || own.first + 20 < output.first || own.first > output.first + 16) {
        ++unmatched;
        continue;
      }
      const bool linked = tick && tick->link_active;
      const bool was_holding = hold.holding && !linked;
      if (was_holding && !hold_start) hold_start = hold.hold;
      const uint32_t applied = hold.sample(linked, tick ? tick->linked_atten : 0u, static_cast<uint32_t>(own.second));
      if (linked) last_paired_cycle = output.first;
      if (was_holding && output.first > cut_cycle) {
        ++held;
        if (!hold.holding && !hold_end_cycle) hold_end_cycle = output.first;
      }
      if (hold_end_cycle && output.first > hold_end_cycle) ++after_end;
      const int32_t expected = bin_agc_output(input.second, applied);
      ++compared;
      if (expected != output.second && wrong++ < 4)
        std::printf("NOTE: %s AGC output %d at cycle %llu, model %d (input %d, attenuation applied %u, own %d, %s)\n",
                    side.name.c_str(), output.second, static_cast<unsigned long long>(output.first), expected, input.second, applied,
                    own.second, linked ? "paired" : (hold.holding ? "held" : "own"));
    }
    const double hold_slots = hold_end_cycle && last_paired_cycle ? (hold_end_cycle - last_paired_cycle) / 2560.0 : -1.0;
    std::printf("bin_agc_decay: %s, agc_slow_release %d: %ld samples compared with the model, %ld differ, %zu left unmatched; the "
                "hold started at %u after the last paired sample and ended after %ld held samples (%.1f slots), %ld samples "
                "compared after its end\n",
                side.name.c_str(), run.agc_release, compared, wrong, static_cast<size_t>(unmatched), hold_start, held, hold_slots,
                after_end);
    h.expect(compared > slots / 2, side.name + ": AGC samples compared with the model");
    h.expect(unmatched <= 4, side.name + ": every AGC output has its input and its own attenuation");
    h.expect(wrong == 0, side.name + ": every AGC output equals the model's, paired, held or own");
    if (i == 1) {
      h.expect(hold_start > 4096 && held > 20, "the follower holds a linked attenuation well above its own after the loss");
      h.expect(hold_end_cycle != 0 && after_end >= 20, "the follower's hold ends within the run, and 20 samples after its end are compared");
    }
  }
  return 0;
}

// Two leaders or two followers never lock and never link
int test_bin_equal_roles(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.agc_link = true;
  run.follower_stim = false;
  run.leader_stim = false;
  for (int role : {kBinLeader, kBinFollower}) {
    BinPair pair(h, pair_options(h, run));
    if (!bring_up(h, pair, run)) return 1;
    const uint64_t enable_cycle = pair.follower().cycle;
    enable_link(pair, run, role, role);
    StatusLog log;
    run_polling(pair, 80, log, 2);
    long locked = 0;
    long linked = 0;
    long mismatch = 0;
    for (int i = 0; i < 2; ++i)
      for (auto& poll : log.side[i]) {
        locked += poll.second.state == kBinLocked;
        linked += poll.second.agc_linked;
        mismatch += poll.second.state == kBinUp && poll.second.role_mismatch;
      }
    long paired = 0;
    for (int i = 0; i < 2; ++i)
      for (auto& tick : pair.sides[i]->ticks) paired += tick.link_active;
    const std::vector<GridPoint> errors = grid_errors(pair, run.offset, enable_cycle);
    const double moved = errors.size() > 2 ? std::fabs(errors.back().error - errors.front().error) : 1e9;
    const double drift = static_cast<double>(errors.size()) * 2560.0 * std::fabs(run.ppm) * 1e-6;
    std::printf("bin_equal_roles: two %s: %ld locked polls, %ld linked polls, %ld polls up with ROLE_MISMATCH, %ld paired slot "
                "ticks, grid moved %.1f cycles against %.1f of drift\n",
                role == kBinLeader ? "leaders" : "followers", locked, linked, mismatch, paired, moved, drift);
    h.expect(locked == 0 && linked == 0 && paired == 0, "equal roles never lock and never pair their AGC");
    h.expect(mismatch > 20, "ROLE_MISMATCH reads 1 while the link is up with equal roles");
    h.expect(moved <= drift + 2.0, "neither side adjusts its grid with equal roles");
  }
  return 0;
}

// ------------------------------------------------------------------------------------------
// Mailbox under lost frames, bit errors and cuts

int test_bin_mailbox(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.follower_stim = false;
  run.leader_stim = false;
  run.down_slots = 2;
  BinPair pair(h, pair_options(h, run));
  if (!bring_up(h, pair, run)) return 1;
  const uint64_t enable_cycle = pair.follower().cycle;
  enable_link(pair, run);
  BinSide& sender = pair.leader();
  BinSide& receiver = pair.follower();
  const bool up = sender.run_until([&] { return sender.status().state == kBinLocked; }, 40 * kBinSlotCycles);
  h.expect(up, "the link locks before the mailbox traffic starts");
  drain_side_log(receiver);
  std::vector<LogEntry> receiver_log;

  pair.modem[0].loss_rate = std::stod(h.arg("loss", "0.06"));
  pair.modem[0].error_rate = std::stod(h.arg("errors", "0.06"));
  const int messages = std::stoi(h.arg("messages", "90"));
  std::vector<uint32_t> words;
  std::vector<std::pair<int, uint32_t>> read_back;
  std::vector<uint64_t> read_cycles;
  std::mt19937 random(h.options.seed);
  long refused = 0;
  int written = 0;
  long slots = 0;
  while ((written < messages || bin_mail_status_decode(sender.read(kRegBinMailStatus)).tx_busy) && slots < 40L * messages) {
    if (written < messages && !bin_mail_status_decode(sender.read(kRegBinMailStatus)).tx_busy) {
      const uint32_t word = random();
      refused += sender.apb(true, kRegBinMailTx, word).error;
      words.push_back(word);
      ++written;
      // a cut of one to three slots now and then, starting anywhere in a frame
      if (written % 15 == 7) {
        const int64_t from = pair.now + static_cast<int64_t>(std::uniform_int_distribution<int>(0, 4 * 2560)(random)) * pair.period[0];
        const int64_t length = static_cast<int64_t>(std::uniform_int_distribution<int>(300, 3 * 2560)(random)) * pair.period[0];
        pair.modem[0].cuts.push_back({from, from + length});
      }
    }
    const BinMailStatus status = bin_mail_status_decode(receiver.read(kRegBinMailStatus));
    if (status.rx_valid) {
      const ApbResult word = receiver.apb(false, kRegBinMailRx, 0);
      read_back.push_back({status.rx_num, word.data});
      read_cycles.push_back(word.done_cycle);
    }
    sender.run(kBinSlotCycles / 2);
    ++slots;
    // the log holds 28 events, so it is read as the traffic goes
    if (slots % 16 == 0) {
      const std::vector<LogEntry> part = drain_side_log(receiver);
      receiver_log.insert(receiver_log.end(), part.begin(), part.end());
    }
  }
  pair.modem[0].loss_rate = 0.0;
  pair.modem[0].error_rate = 0.0;
  receiver.run_slots(12);
  BinMailStatus status = bin_mail_status_decode(receiver.read(kRegBinMailStatus));
  if (status.rx_valid) {
    const ApbResult word = receiver.apb(false, kRegBinMailRx, 0);
    read_back.push_back({status.rx_num, word.data});
    read_cycles.push_back(word.done_cycle);
  }
  status = bin_mail_status_decode(receiver.read(kRegBinMailStatus));
  print_cover(pair);

  // the model over the frames the receiver was given
  BinMailModel model;
  long breaks_by_position[4] = {};
  std::set<uint32_t> sent(words.begin(), words.end());
  size_t next_read = 0;
  for (auto& frame : receiver.far_frames) {
    if (frame.strobe_cycle < enable_cycle) continue;
    // a read clears RX_VALID in its access cycle, one cycle before it completes
    while (next_read < read_cycles.size() && read_cycles[next_read] <= frame.strobe_cycle) {
      model.read();
      ++next_read;
    }
    if (frame.good) model.good(frame.fields);
    else model.bad();
  }
  // which byte positions lost a frame or had it broken: frames the sender sent that arrived not good
  const auto& arrived = receiver.far_frames;
  for (auto& frame : sender.own_frames) {
    if (!frame.fields.mail_valid) continue;
    const int64_t expected = frame.start_time + pair.modem[0].delay;
    bool good = false;
    for (auto it = arrived.rbegin(); it != arrived.rend(); ++it) {
      const double gap = std::fabs(static_cast<double>(it->start_time - expected)) / static_cast<double>(pair.period[0]);
      if (gap < 200.0) {
        good = it->good;
        break;
      }
      if (it->start_time < expected - 3 * 2560 * pair.period[0]) break;
    }
    if (!good) ++breaks_by_position[frame.fields.mail_pos & 3];
  }
  long started = 0;
  for (auto& frame : sender.own_frames) started += frame.fields.mail_valid && frame.fields.mail_pos == 0;

  long delivered_ok = 0;
  long unknown = 0;
  for (auto& entry : read_back) {
    if (sent.count(entry.second)) ++delivered_ok;
    else ++unknown;
  }
  std::set<uint32_t> unique;
  for (auto& entry : read_back) unique.insert(entry.second);
  const long duplicates = static_cast<long>(read_back.size() - unique.size());
  std::printf("bin_mailbox: %d words written (%ld refused), %ld messages started, %ld delivered and read, %ld counted lost "
              "(model: %zu delivered, %ld lost), frames not arriving good by byte position %ld %ld %ld %ld\n",
              written, refused, started, static_cast<long>(read_back.size()), static_cast<long>(status.lost), model.delivered.size(),
              model.lost, breaks_by_position[0], breaks_by_position[1], breaks_by_position[2], breaks_by_position[3]);
  h.expect(refused == 0, "every mailbox write while not busy is accepted");
  h.expect(unknown == 0 && duplicates == 0, "every delivered word is a word that was sent, and none twice");
  h.expect(static_cast<long>(read_back.size()) + status.lost == started,
           "every message started is delivered once or counted lost");
  h.expect(static_cast<long>(read_back.size()) == static_cast<long>(model.delivered.size()) && status.lost == model.lost,
           "deliveries and LOST as the model counts them from the frames received");
  long order_errors = 0;
  for (size_t k = 0; k < read_back.size() && k < model.delivered.size(); ++k)
    order_errors += read_back[k].second != model.delivered[k].word || read_back[k].first != model.delivered[k].number;
  h.expect(order_errors == 0, "words and numbers delivered in the model's order");

  // BIN_MAIL_STATUS, the interrupts and BinMailLost against the model
  const std::vector<LogEntry> rest = drain_side_log(receiver);
  receiver_log.insert(receiver_log.end(), rest.begin(), rest.end());
  std::vector<BinEvent> lost_events;
  for (int counted : model.lost_events) lost_events.push_back({0, kEvBinMailLost, static_cast<uint32_t>(counted)});
  compare_events(h, "bin_mailbox RIGHT", receiver_log, lost_events, {kEvBinMailLost});
  const BinMailStatus sent_status = bin_mail_status_decode(sender.read(kRegBinMailStatus));
  const int expected_tx_num = started ? static_cast<int>((started - 1) % 15 + 1) : 0;
  std::printf("bin_mailbox: sender TX_NUM %d (model %d) TX_BUSY %d, receiver RX_NUM %d (model %d) RX_VALID %d\n", sent_status.tx_num,
              expected_tx_num, sent_status.tx_busy, status.rx_num, model.delivered.empty() ? 0 : model.delivered.back().number,
              status.rx_valid);
  h.expect(sent_status.tx_num == expected_tx_num && !sent_status.tx_busy, "the sender's TX_NUM names the last message started");
  h.expect(status.rx_num == (model.delivered.empty() ? 0 : model.delivered.back().number) && !status.rx_valid,
           "the receiver's RX_NUM names the last message delivered, and its word was read");
  h.expect(sender.read(kRegIrqStatus) & kIrqMailTxDone, "MAIL_TX_DONE set on the sender");
  h.expect(receiver.read(kRegIrqStatus) & kIrqMailRx, "MAIL_RX set on the receiver");
  for (int p = 0; p < 4; ++p)
    h.expect(breaks_by_position[p] > 0, "a frame with byte " + std::to_string(p) + " was lost, broken or cut");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Link loss: down within DOWN_SLOTS + 1 missed frames

// Phase of every far strobe in the side's own slot, from the tick of the slot it falls in
struct StrobePhases {
  long on_tick = 0;
  long before_tick = 0;
  long after_tick = 0;
  int lowest = kBinSlotCycles;
  int highest = -1;
  long frames = 0;
  // phase of the last good strobe, -1 for the cycle before a tick
  int last_phase = -2;
};

StrobePhases strobe_phases(const BinSide& side, uint64_t from, uint64_t to) {
  StrobePhases phases;
  const std::vector<uint64_t> ticks = slot_ticks(side, 0);
  size_t k = 0;
  for (auto& frame : side.far_frames) {
    const uint64_t strobe = link_strobe(frame);
    if (strobe < from || strobe >= to || !frame.good) continue;
    while (k + 1 < ticks.size() && ticks[k + 1] <= strobe) ++k;
    if (ticks.empty() || ticks[k] > strobe) continue;
    const int phase = static_cast<int>(strobe - ticks[k]);
    ++phases.frames;
    phases.lowest = std::min(phases.lowest, phase);
    phases.highest = std::max(phases.highest, phase);
    phases.on_tick += phase == 0;
    phases.after_tick += phase == 1;
    // the next tick comes one cycle after the strobe
    const bool before = k + 1 < ticks.size() && ticks[k + 1] == strobe + 1;
    phases.before_tick += before;
    phases.last_phase = before ? -1 : phase;
  }
  return phases;
}

int test_bin_link_loss(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.follower_stim = false;
  run.leader_stim = false;
  long checked = 0;
  long near_tick = 0;
  for (int down_slots : {1, 4}) {
    run.down_slots = down_slots;
    BinPair pair(h, pair_options(h, run));
    if (!bring_up(h, pair, run)) return 1;
    for (int i = 0; i < 2; ++i) drain_side_log(*pair.sides[i]);
    const uint64_t enable_cycle = pair.follower().cycle;
    const uint64_t leader_enable = pair.leader().cycle;
    enable_link(pair, run);
    StatusLog log;
    run_polling(pair, 40, log, 1);
    // the line goes quiet in both directions in the middle of a frame
    const int64_t cut = pair.now + 1111 * pair.period[0];
    pair.modem[0].cuts.push_back({cut, INT64_MAX});
    pair.modem[1].cuts.push_back({cut, INT64_MAX});
    const uint64_t cut_cycle = pair.follower().cycle;
    StatusLog after;
    const uint64_t end = pair.follower().cycle + static_cast<uint64_t>(down_slots + 6) * kBinSlotCycles;
    while (pair.follower().cycle < end)
      for (int i = 0; i < 2; ++i) {
        const ApbResult result = pair.sides[i]->apb(false, kRegBinStatus, 0, 0);
        after.side[i].push_back({result.done_cycle, bin_status_decode(result.data)});
      }
    for (int i = 0; i < 2; ++i) {
      BinSide& side = *pair.sides[i];
      // with the far grid on ours plus OFFSET, a far strobe comes at this phase of our slot
      const int sign = i == 0 ? 1 : -1;
      const int expected_phase =
          ((static_cast<int>(kTickToFrame) + run.modem_delay + kBinRxStrobeLatency + sign * run.offset) % kBinSlotCycles +
           kBinSlotCycles) % kBinSlotCycles;
      const StrobePhases phases = strobe_phases(side, i == 0 ? leader_enable : enable_cycle, UINT64_MAX);
      long latency_seen = -1;
      if (!side.far_frames.empty()) latency_seen = static_cast<long>(link_strobe(side.far_frames.back()) - side.far_frames.back().start_cycle);
      std::printf("bin_link_loss: DOWN_SLOTS %d, %s: modem delay %d, model strobe phase %d with no grid error, good strobes at "
                  "phases %d to %d, %ld on a slot tick, %ld one cycle before, %ld one cycle after, of %ld, the last at phase %d; "
                  "the last strobe came %ld cycles after its first chip, %d with 20-cycle chips\n",
                  down_slots, side.name.c_str(), run.modem_delay, expected_phase, phases.lowest, phases.highest, phases.on_tick,
                  phases.before_tick, phases.after_tick, phases.frames, phases.last_phase, latency_seen, kBinRxStrobeLatency);
      h.expect(phases.frames > 20, side.name + ": far strobes measured against the slot ticks");
      near_tick += phases.on_tick + phases.before_tick + phases.after_tick;

      const std::vector<GridPoint> errors = grid_errors(pair, run.offset, enable_cycle);
      ModelReplay model = replay_link(side, i, down_slots, i == 0 ? leader_enable : enable_cycle, errors);
      uint64_t dut_down = 0;
      for (auto& poll : after.side[i])
        if (!dut_down && poll.second.state == kBinDown) dut_down = poll.first;
      const uint64_t model_down = model.down_cycle > cut_cycle ? model.down_cycle : 0;
      std::printf("bin_link_loss: DOWN_SLOTS %d, %s reads down %.2f slots after the cut, model %.2f slots\n", down_slots,
                  side.name.c_str(), dut_down ? (static_cast<double>(dut_down) - cut_cycle) / 2560.0 : -1.0,
                  model_down ? (static_cast<double>(model_down) - cut_cycle) / 2560.0 : -1.0);
      h.expect(model_down != 0 && dut_down != 0, side.name + ": link loss detected");
      h.expect(dut_down + 2 >= model_down && dut_down <= model_down + 8 + 40,
               side.name + ": STATE reads down by the eighth cycle after the (DOWN_SLOTS + 2)-th slot tick after the last good "
                           "strobe, and not before");
      ++checked;
      const uint32_t irq = side.read(kRegIrqStatus);
      h.expect(irq & kIrqBinChange, side.name + ": IRQ_STATUS.BIN_CHANGE set by the fall to down");
      h.expect(side.top->mute_o == 1, side.name + ": the muted side stays muted, a binaural loss changes no mute");
      compare_events(h, "bin_link_loss DOWN_SLOTS " + std::to_string(down_slots) + " " + side.name, drain_side_log(side),
                     model.link.events, {kEvBinState, kEvBinMismatch});
    }
  }
  h.expect(checked == 4, "both sides checked at two DOWN_SLOTS values");
  if (h.arg("near_tick", "0") == "1")
    h.expect(near_tick > 0, "good strobes fell within one cycle of a slot tick (" + std::to_string(near_tick) + ")");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Timed commit agreed through the mailbox

struct SwapSeen {
  bool found = false;
  uint32_t shared = 0;
};

// the shared count of the side's SwapCompute record, from its TIMESTAMP and the count offset
SwapSeen swap_of(BinSide& side) {
  SwapSeen seen;
  const int count = static_cast<int>(side.read(kRegEventCount) & 0x3F);
  const uint32_t offset = side.read(kRegBinSharedCount) - side.read(kRegTimestamp);
  for (int i = 0; i < count; ++i) {
    const uint32_t time = side.read(kRegEventTime);
    const uint32_t data = side.read(kRegEventData);
    if (static_cast<int>(data >> 24) == kEvSwapComputeCode && !seen.found) {
      seen.found = true;
      seen.shared = time + offset;
    }
  }
  return seen;
}

bool stage_timed(BinSide& side, const MapDesc& map, uint32_t slot) {
  const MapImage image = side.map_image(map);
  for (int i = 0; i < kMapWords; ++i) side.apb(true, kRegMapStaging + 4u * i, image[i], 0);
  side.write(kRegBinCommitSlot, slot);
  side.write(kRegBinCommitCtrl, kBinCommitArm);
  side.write(kRegMapCommit, kCommitKey);
  uint32_t status = 0;
  side.run_until(
      [&] {
        status = side.read(kRegMapStatus);
        return !(status & kMapStatusBusy);
      },
      200000);
  const int reason = static_cast<int>((status >> 2) & 0x1F);
  std::printf("NOTE: %s timed commit for S = %u at shared count %u: MAP_STATUS 0x%X (reason %d), BIN_COMMIT_CTRL 0x%X\n",
              side.name.c_str(), slot, side.read(kRegBinSharedCount), status, reason, side.read(kRegBinCommitCtrl));
  return status & kMapStatusAccepted;
}

// An access whose first access cycle is the given cycle of the side
ApbResult access_at(BinSide& side, bool write, uint32_t address, uint32_t data, uint64_t access_cycle) {
  if (side.cycle + 1 > access_cycle) side.pair.h.abort_test(side.name + ": access cycle " + std::to_string(access_cycle) + " already passed");
  side.run(access_cycle - 1 - side.cycle);
  return side.apb(write, address, data, 0);
}

// Soft reset by a write whose access cycle is returned
uint64_t start_soft_reset(BinSide& side, uint32_t ctrl) {
  const ApbResult write = side.apb(true, kRegCtrl, ctrl | kCtrlSoftReset, 0);
  side.pair.h.expect(!write.error, side.name + ": SOFT_RESET write accepted");
  return write.done_cycle - 1;
}

// ------------------------------------------------------------------------------------------
// Soft reset and block reset of one side in mid-traffic, with an access in the first cycle after each

int test_bin_resets(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.follower_stim = false;
  run.leader_stim = false;
  BinPair pair(h, pair_options(h, run));
  if (!bring_up(h, pair, run)) return 1;
  enable_link(pair, run);
  BinSide& leader = pair.leader();
  BinSide& follower = pair.follower();
  h.expect(follower.run_until([&] { return follower.status().state == kBinLocked; }, 60 * kBinSlotCycles),
           "the follower locks");
  h.expect(leader.run_until([&] { return leader.status().state == kBinLocked; }, 20 * kBinSlotCycles), "the leader locks");
  follower.run_slots(8);
  for (BinSide* side : {&leader, &follower}) drain_side_log(*side);

  // both sides arm a timed commit for one S, so that it is pending through the resets
  const MapDesc next_map = [] {
    MapSpec spec = bin_spec();
    spec.t_level = 50;
    return make_map(spec);
  }();
  const uint32_t slot = follower.read(kRegBinSharedCount) + 160;
  h.expect(stage_timed(follower, next_map, slot) && stage_timed(leader, next_map, slot), "a timed commit is pending on both sides");

  // soft reset of the follower while the leader sends a message; the first access after the
  // reset is a command push, which the datapath refuses while it is in reset
  const uint32_t push = (static_cast<uint32_t>(kCmdStatusPoll) << 24) | 0x000051;
  leader.write(kRegBinMailTx, 0xC0FFEE01u);
  follower.run(3 * kBinSlotCycles + 700);
  const uint32_t count_before = follower.read(kRegBinSharedCount);
  const uint64_t soft_write = start_soft_reset(follower, kCtrlRun | kCtrlHostMute);
  const ApbResult first = access_at(follower, true, kRegCmdPush, push, soft_write + kSoftResetCycles + 1);
  std::printf("bin_resets: soft reset written in cycle %llu, CMD_PUSH in access cycle %llu: %s, %d wait cycles\n",
              static_cast<unsigned long long>(soft_write), static_cast<unsigned long long>(soft_write + kSoftResetCycles + 1),
              first.error ? "PSLVERR" : "OKAY", first.waits);
  h.expect(!first.error && first.waits == 0, "a command push in the first cycle after the soft reset is served");
  const ApbResult soft_flag = follower.apb(false, kRegCtrl, 0, 0);
  h.expect(!(soft_flag.data & kCtrlSoftReset), "SOFT_RESET reads 0 after the reset");
  const BinStatus after_soft = follower.status();
  h.expect(after_soft.state == kBinLocked && after_soft.count_valid, "the link is still locked with a valid count after the soft reset");
  const uint32_t count_after = follower.read(kRegBinSharedCount);
  h.expect(count_after - count_before <= 2, "the shared count runs on through the soft reset");
  h.expect(follower.read(kRegBinCommitCtrl) == (kBinCommitArm | kBinCommitPending), "the timed commit stays pending through the soft reset");
  const bool delivered = follower.run_until(
      [&] { return bin_mail_status_decode(follower.apb(false, kRegBinMailStatus, 0, 0).data).rx_valid; }, 12 * kBinSlotCycles);
  h.expect(delivered && follower.read(kRegBinMailRx) == 0xC0FFEE01u, "the message sent across the soft reset is delivered whole");

  // a second soft reset, with the push in its last cycle: refused
  follower.run(5000);
  const uint64_t second_write = start_soft_reset(follower, kCtrlRun | kCtrlHostMute);
  const ApbResult last = access_at(follower, true, kRegCmdPush, push, second_write + kSoftResetCycles);
  std::printf("bin_resets: CMD_PUSH in the last cycle of the soft reset (%llu): %s\n",
              static_cast<unsigned long long>(second_write + kSoftResetCycles), last.error ? "PSLVERR" : "OKAY");
  h.expect(last.error, "a command push in the last cycle of the soft reset ends with PSLVERR");
  const ApbResult during = access_at(follower, false, kRegBinCommitCtrl, 0, follower.cycle + 1);
  h.expect(!during.error, "the binaural registers stay readable around the soft reset");

  // block reset of the leader in the middle of a frame and of a message, with a commit pending
  leader.write(kRegBinMailTx, 0x5EED0002u);
  leader.run(kBinSlotCycles + 1300);
  leader.hold_reset(8);
  leader.release_reset();
  const uint64_t risen = leader.cycle;
  const uint64_t first_free = risen + kResetReleaseCycles;
  // the setup phase in the first cycle after the release, served as usual
  const uint32_t timing = bin_timing_word(run.modem_delay, run.offset);
  const ApbResult first_write = access_at(leader, true, kRegBinTiming, timing, first_free + 1);
  std::printf("bin_resets: rst_ni high from cycle %llu, BIN_TIMING write with its setup in cycle %llu: %s, %d wait cycles\n",
              static_cast<unsigned long long>(risen), static_cast<unsigned long long>(first_free), first_write.error ? "PSLVERR" : "OKAY",
              first_write.waits);
  h.expect(!first_write.error && first_write.waits == 0, "a binaural write set up in the first cycle after the block reset is served as usual");
  h.expect(leader.read(kRegBinCtrl) == 0, "BIN_CTRL reads 0 after the block reset");
  h.expect(leader.read(kRegBinTiming) == timing, "BIN_TIMING holds the first write");
  h.expect(leader.read(kRegBinCommitCtrl) == 0, "the pending timed commit is gone with the block reset");
  h.expect(leader.read(kRegBinMailStatus) == 0, "the mailbox restarts with the block reset");
  const ApbResult shared_after = leader.apb(false, kRegBinSharedCount, 0, 0);
  const BinStatus status_after = leader.status();
  std::printf("bin_resets: after the block reset BIN_SHARED_COUNT reads %u in cycle %llu (%llu cycles after rst_ni rose), BIN_STATUS "
              "COUNT_VALID %d, STATE %d\n",
              shared_after.data, static_cast<unsigned long long>(shared_after.done_cycle),
              static_cast<unsigned long long>(shared_after.done_cycle - risen), status_after.count_valid, status_after.state);
  h.expect(!status_after.count_valid && status_after.state == kBinDown, "no valid count and STATE down after the block reset");
  const uint32_t timestamp_after = leader.read(kRegTimestamp);
  h.expect(shared_after.data == timestamp_after, "the leader's BIN_SHARED_COUNT reads its TIMESTAMP after the block reset (" +
                                                     std::to_string(shared_after.data) + " and " + std::to_string(timestamp_after) + ")");
  h.expect(leader.bin_tx() == 0, "bin_tx_o low while the link is disabled after the block reset");

  // the follower goes down after DOWN_SLOTS + 1 missed frames and holds its count
  const bool down = follower.run_until([&] { return follower.status().state == kBinDown; }, (run.down_slots + 4) * kBinSlotCycles);
  h.expect(down, "the follower goes down after the leader's block reset");
  const BinStatus holdover = follower.status();
  h.expect(holdover.count_valid, "the follower keeps COUNT_VALID in holdover");
  const uint32_t hold_a = follower.read(kRegBinSharedCount);
  follower.run_slots(10);
  const uint32_t hold_b = follower.read(kRegBinSharedCount);
  h.expect(hold_b - hold_a >= 9 && hold_b - hold_a <= 11, "the held shared count runs on by one per slot");

  // the follower's pending commit swaps on time at S in holdover
  const bool swapped = follower.run_until([&] { return !(follower.read(kRegBinCommitCtrl) & kBinCommitPending); }, 200 * kBinSlotCycles);
  const SwapSeen seen = swap_of(follower);
  const uint32_t commit_ctrl = follower.read(kRegBinCommitCtrl);
  std::printf("bin_resets: the follower swapped at shared count %u for S = %u in holdover, BIN_COMMIT_CTRL 0x%X\n", seen.shared, slot,
              commit_ctrl);
  h.expect(swapped && seen.found && bin_at_or_after(seen.shared, slot) && seen.shared - slot <= 8u,
           "the follower swaps its pending commit at the first compute tick at or after S");
  h.expect(!(commit_ctrl & kBinCommitLate), "a link loss alone does not make the commit late");

  // a second block reset, the write set up in its last cycle: held and then served a cycle late
  leader.hold_reset(8);
  leader.release_reset();
  const ApbResult held = access_at(leader, true, kRegBinTiming, timing, leader.cycle + kResetReleaseCycles);
  std::printf("bin_resets: BIN_TIMING write with its setup in the last cycle of the block reset: %s, %d wait cycles\n",
              held.error ? "PSLVERR" : "OKAY", held.waits);
  h.expect(!held.error && held.waits == 1, "a write set up in the block reset is held one cycle and then served");
  h.expect(leader.read(kRegBinTiming) == timing, "BIN_TIMING holds the held write");

  // the leader comes back and the pair locks again
  leader.write(kRegBinCtrl, bin_ctrl_word(true, kBinLeader, run.down_slots));
  h.expect(leader.read(kRegBinCtrl) == bin_ctrl_word(true, kBinLeader, run.down_slots), "BIN_CTRL reads back as written");
  const bool relocked = follower.run_until([&] { return follower.status().state == kBinLocked; }, 80 * kBinSlotCycles);
  h.expect(relocked, "the follower locks again after the leader returns");
  const uint32_t shared_follower = follower.read(kRegBinSharedCount);
  const uint32_t shared_leader = leader.read(kRegBinSharedCount);
  const uint32_t timestamp = leader.read(kRegTimestamp);
  h.expect(shared_leader == timestamp || shared_leader + 1 == timestamp, "the leader's shared count is its TIMESTAMP");
  h.expect(static_cast<int32_t>(shared_follower - shared_leader) >= -2 && static_cast<int32_t>(shared_follower - shared_leader) <= 2,
           "after the re-lock the follower counts with the leader's new count");
  return 0;
}

int test_bin_timed_commit(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.follower_stim = false;
  run.leader_stim = false;
  BinPair pair(h, pair_options(h, run));
  if (!bring_up(h, pair, run)) return 1;
  enable_link(pair, run);
  BinSide& leader = pair.leader();
  BinSide& follower = pair.follower();
  h.expect(follower.run_until([&] { return follower.status().state == kBinLocked; }, 60 * kBinSlotCycles) &&
               leader.run_until([&] { return leader.status().state == kBinLocked; }, 20 * kBinSlotCycles),
           "both sides lock");
  for (BinSide* side : {&leader, &follower}) swap_of(*side);

  // the leader proposes S through the mailbox, the follower takes it
  MapSpec next_spec = bin_spec();
  next_spec.t_level = 50;
  const MapDesc next_map = make_map(next_spec);
  const int frame_slots = next_map.frame_slots;
  const uint32_t proposed = leader.read(kRegBinSharedCount) + 120;
  leader.write(kRegBinMailTx, proposed);
  const bool heard = follower.run_until(
      [&] { return bin_mail_status_decode(follower.apb(false, kRegBinMailStatus, 0, 0).data).rx_valid; }, 20 * kBinSlotCycles);
  const uint32_t agreed = heard ? follower.read(kRegBinMailRx) : 0;
  h.expect(heard && agreed == proposed, "S arrives through the mailbox");
  const bool accepted_leader = stage_timed(leader, next_map, agreed);
  const bool accepted_follower = stage_timed(follower, next_map, agreed);
  h.expect(accepted_leader && accepted_follower, "the timed commit is accepted on both sides");
  h.expect((leader.read(kRegBinCommitCtrl) & kBinCommitPending) && (follower.read(kRegBinCommitCtrl) & kBinCommitPending),
           "PENDING on both sides");

  // a fade of the link between agreement and S: the count goes on in holdover
  const int64_t fade = pair.now;
  for (auto& modem : pair.modem) modem.cuts.push_back({fade, fade + 12LL * 2560 * pair.period[0]});
  const bool swapped = follower.run_until(
      [&] { return !(follower.read(kRegBinCommitCtrl) & kBinCommitPending) && !(leader.read(kRegBinCommitCtrl) & kBinCommitPending); },
      200 * kBinSlotCycles);
  h.expect(swapped, "the timed commit swaps on both sides");
  for (BinSide* side : {&leader, &follower}) {
    const SwapSeen seen = swap_of(*side);
    const uint32_t ctrl = side->read(kRegBinCommitCtrl);
    std::printf("bin_timed_commit: %s swapped at shared count %u for S = %u (F = %d)\n", side->name.c_str(), seen.shared, agreed,
                frame_slots);
    h.expect(seen.found && bin_at_or_after(seen.shared, agreed) && seen.shared - agreed < static_cast<uint32_t>(frame_slots) + 1,
             side->name + ": swap at the first compute tick at or after S");
    h.expect(!(ctrl & kBinCommitLate) && (side->read(kRegIrqStatus) & kIrqTimedDone), side->name + ": on time, TIMED_DONE set");
  }

  // the swap finishes at the playout boundary after the compute tick, and staging is refused until then
  for (BinSide* side : {&leader, &follower})
    h.expect(side->run_until([&] { return !(side->read(kRegStatus) & kStatusSwapPending); }, 20 * kBinSlotCycles),
             side->name + ": the timed swap completes");

  // S out of range is rejected with RejCommitSlot
  const uint32_t far_slot = follower.read(kRegBinSharedCount) + 70000;
  const bool accepted_far = stage_timed(follower, make_map(bin_spec()), far_slot);
  const uint32_t status = follower.read(kRegMapStatus);
  h.expect(!accepted_far && static_cast<int>((status >> 2) & 0x1F) == kRejCommitSlot,
           "S 70,000 slots ahead rejected with RejCommitSlot");

  // S in the past swaps at the next compute tick, late
  drain_side_log(follower);
  follower.write(kRegIrqStatus, 0xFFFFFFFFu);
  const uint32_t past = follower.read(kRegBinSharedCount) - 50;
  h.expect(stage_timed(follower, make_map(bin_spec()), past), "S 50 slots back is accepted late");
  h.expect(follower.read(kRegBinCommitSlot) == past, "BIN_COMMIT_SLOT reads back S");
  h.expect(follower.run_until([&] { return !(follower.read(kRegBinCommitCtrl) & kBinCommitPending); }, 20 * kBinSlotCycles),
           "the late commit swaps");
  h.expect(follower.read(kRegBinCommitCtrl) == (kBinCommitArm | kBinCommitLate), "BIN_COMMIT_CTRL reads ARM and LATE after S in the past");
  h.expect(follower.read(kRegIrqStatus) & kIrqTimedDone, "TIMED_DONE set by the late swap");
  h.expect(follower.run_until([&] { return !(follower.read(kRegStatus) & kStatusSwapPending); }, 20 * kBinSlotCycles),
           "the late swap completes");
  const std::vector<LogEntry> late_log = with_code(drain_side_log(follower), {kEvTimedLate, kEvTimedCancel});
  std::printf("bin_timed_commit: S in the past: %zu TimedLate or TimedCancel events, the first 0x%02X with argument %u\n",
              late_log.size(), late_log.empty() ? 0 : late_log.front().code, late_log.empty() ? 99u : late_log.front().arg);
  h.expect(late_log.size() == 1 && late_log.front().code == kEvTimedLate && late_log.front().arg == 0,
           "one TimedLate with argument 0 for S passed at the check");

  // a cancel drops a pending commit
  follower.write(kRegIrqStatus, 0xFFFFFFFFu);
  const uint32_t later = follower.read(kRegBinSharedCount) + 400;
  h.expect(stage_timed(follower, next_map, later), "a commit for S 400 slots ahead is accepted");
  h.expect(follower.read(kRegBinCommitCtrl) == (kBinCommitArm | kBinCommitPending), "LATE clears when the next timed commit is accepted");
  h.expect(!(follower.read(kRegIrqStatus) & kIrqTimedDone), "no TIMED_DONE while the commit waits");
  follower.write(kRegBinCommitCtrl, kBinCommitArm | kBinCommitCancel);
  const uint32_t after_cancel = follower.read(kRegBinCommitCtrl);
  h.expect(after_cancel == (kBinCommitArm | kBinCommitCancelled), "CANCEL drops the pending commit, CANCELLED set and CANCEL reads 0");
  h.expect(!(follower.read(kRegStatus) & kStatusSwapPending), "no swap pending after the cancel");
  h.expect(follower.read(kRegIrqStatus) & kIrqTimedDone, "TIMED_DONE set by the cancel");
  const std::vector<LogEntry> cancel_log = with_code(drain_side_log(follower), {kEvTimedLate, kEvTimedCancel, kEvSwapComputeCode});
  h.expect(cancel_log.size() == 1 && cancel_log.front().code == kEvTimedCancel && cancel_log.front().arg == 0,
           "one TimedCancel with argument 0, and no swap");
  // a cancel with nothing pending does nothing
  follower.write(kRegBinCommitCtrl, kBinCommitArm | kBinCommitCancel);
  h.expect(follower.read(kRegBinCommitCtrl) == (kBinCommitArm | kBinCommitCancelled), "a cancel with nothing pending changes nothing");
  h.expect(with_code(drain_side_log(follower), {kEvTimedCancel}).empty(), "and logs nothing");

  // the set-up registers read back
  for (BinSide* side : {&leader, &follower}) {
    const int role = side == &leader ? kBinLeader : kBinFollower;
    h.expect(side->read(kRegBinCtrl) == bin_ctrl_word(true, role, run.down_slots), side->name + ": BIN_CTRL reads back as written");
    h.expect(side->read(kRegBinTiming) == bin_timing_word(run.modem_delay, run.offset), side->name + ": BIN_TIMING reads back as written");
  }
  return 0;
}

// ------------------------------------------------------------------------------------------
// Re-lock with a new offset, and COUNT_VALID falling, while a timed commit is pending

// Counts of a side's frames from 'from' on, where four frames in a row give the whole count
std::vector<std::pair<size_t, uint32_t>> frame_counts(const BinSide& side, uint64_t from) {
  std::vector<std::pair<size_t, uint32_t>> counts;
  BinCountAssembler assembler;
  const auto& own = side.own_frames;
  for (size_t k = 0; k < own.size(); ++k) {
    if (own[k].start_cycle < from) continue;
    uint32_t count = 0;
    if (assembler.good(own[k].fields, static_cast<long>(k), count)) counts.push_back({k, count});
  }
  return counts;
}

// The change of a side's sent count, less one per slot, between two cycles
bool count_change(const BinSide& side, uint64_t before, uint64_t after, int64_t& change) {
  const auto counts = frame_counts(side, 0);
  const std::pair<size_t, uint32_t>* first = nullptr;
  const std::pair<size_t, uint32_t>* last = nullptr;
  for (auto& entry : counts) {
    if (side.own_frames[entry.first].start_cycle <= before) first = &entry;
    if (side.own_frames[entry.first].start_cycle >= after && !last) last = &entry;
  }
  if (!first || !last) return false;
  change = static_cast<int32_t>(last->second - first->second - static_cast<uint32_t>(last->first - first->first));
  return true;
}

uint32_t signed24(int64_t value) { return static_cast<uint32_t>(value) & 0xFFFFFFu; }

// The follower's sent counts against the leader's count of the lined-up slot, whose frame
// starts nearest to the follower's less OFFSET, over the follower's frames in [from, to)
struct CountMatch {
  long compared = 0;
  long differ = 0;
};

CountMatch follower_counts_match(BinPair& pair, int offset, uint64_t from, uint64_t to) {
  CountMatch match;
  const auto leader_counts = frame_counts(pair.leader(), 0);
  const auto follower_counts = frame_counts(pair.follower(), 0);
  const auto& leader = pair.leader().own_frames;
  const auto& follower = pair.follower().own_frames;
  std::map<size_t, uint32_t> leader_count;
  for (auto& entry : leader_counts) leader_count[entry.first] = entry.second;
  for (auto& entry : follower_counts) {
    const BinSeen& frame = follower[entry.first];
    if (frame.start_cycle < from || frame.start_cycle >= to || frame.fields.state < kBinLocked) continue;
    const int64_t target = frame.start_time - static_cast<int64_t>(offset) * pair.period[0];
    size_t best = leader.size();
    int64_t best_gap = INT64_MAX;
    for (size_t k = 0; k < leader.size(); ++k) {
      const int64_t gap = std::llabs(leader[k].start_time - target);
      if (gap < best_gap) {
        best_gap = gap;
        best = k;
      }
    }
    auto found = leader_count.find(best);
    if (found == leader_count.end() || best_gap > 40 * pair.period[0]) continue;
    ++match.compared;
    if (found->second != entry.second && match.differ++ < 3)
      std::printf("NOTE: RIGHT sent count %u at cycle %llu, the leader's lined-up slot has %u\n", entry.second,
                  static_cast<unsigned long long>(frame.start_cycle), found->second);
  }
  return match;
}

// Both sides locked, then six more slots so that the follower has learned the count
static bool lock_both(Harness& h, BinPair& pair) {
  BinSide& leader = pair.leader();
  BinSide& follower = pair.follower();
  const bool locked = follower.run_until([&] { return follower.status().state == kBinLocked; }, 60 * kBinSlotCycles) &&
                      leader.run_until([&] { return leader.status().state == kBinLocked; }, 20 * kBinSlotCycles);
  h.expect(locked, "both sides lock");
  if (!locked) return false;
  follower.run_slots(6);
  return true;
}

int test_bin_relock_commit(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.follower_stim = false;
  run.leader_stim = false;
  BinPair pair(h, pair_options(h, run));
  if (!bring_up(h, pair, run)) return 1;
  enable_link(pair, run);
  BinSide& leader = pair.leader();
  BinSide& follower = pair.follower();
  if (!lock_both(h, pair)) return 1;
  const MapDesc map_a = make_map(bin_spec());
  MapSpec spec_b = bin_spec();
  spec_b.t_level = 50;
  const MapDesc map_b = make_map(spec_b);
  const int frame_slots = map_b.frame_slots;

  // case 1: the leader is reset, so the follower learns another offset while its commit waits
  const uint32_t slot = follower.read(kRegBinSharedCount) + 3000;
  h.expect(stage_timed(follower, map_b, slot), "a timed commit 3,000 slots ahead is accepted");
  h.expect(follower.read(kRegBinCommitCtrl) == (kBinCommitArm | kBinCommitPending), "BIN_COMMIT_CTRL reads ARM and PENDING");
  drain_side_log(follower);
  follower.write(kRegIrqStatus, 0xFFFFFFFFu);
  const uint64_t before_reset = follower.cycle;
  leader.run(900);
  leader.hold_reset(8);
  leader.release_reset();
  leader.run(2);
  leader.write(kRegBinTiming, bin_timing_word(run.modem_delay, run.offset));
  leader.write(kRegBinCtrl, bin_ctrl_word(true, kBinLeader, run.down_slots));
  const bool swapped = follower.run_until([&] { return !(follower.read(kRegBinCommitCtrl) & kBinCommitPending); }, 120 * kBinSlotCycles);
  h.expect(swapped, "the pending commit swaps after the re-lock");
  const uint64_t swap_cycle = follower.cycle;
  follower.run_slots(6);
  const uint32_t ctrl = follower.read(kRegBinCommitCtrl);
  const uint32_t irq = follower.read(kRegIrqStatus);
  const std::vector<LogEntry> log = drain_side_log(follower);
  int64_t change = 0;
  const bool measured = count_change(follower, before_reset, swap_cycle + kBinSlotCycles, change);
  const std::vector<LogEntry> jumps = with_code(log, {kEvBinCountJump});
  const std::vector<LogEntry> late = with_code(log, {kEvTimedLate});
  const std::vector<LogEntry> swaps = with_code(log, {kEvSwapComputeCode});
  std::printf("bin_relock_commit: count jump %lld slots in the follower's frames, BinCountJump logged %zu times (arg 0x%06X, "
              "model 0x%06X), TimedLate %zu (arg %u), SwapCompute %zu, BIN_COMMIT_CTRL 0x%X, IRQ_STATUS 0x%X\n",
              static_cast<long long>(change), jumps.size(), jumps.empty() ? 0u : jumps.front().arg, signed24(change), late.size(),
              late.empty() ? 99u : late.front().arg, swaps.size(), ctrl, irq);
  h.expect(measured && std::llabs(change) > 1, "the follower's sent count jumps by more than one slot at the re-lock");
  // the counts on both sides of the jump are the leader's, so the change is the leader's own
  const CountMatch before_match = follower_counts_match(pair, run.offset, 0, before_reset);
  const CountMatch after_match = follower_counts_match(pair, run.offset, swap_cycle, follower.cycle);
  std::printf("bin_relock_commit: the follower's locked frames carry the leader's lined-up count in %ld of %ld frames before the "
              "reset and %ld of %ld after the re-lock\n",
              before_match.compared - before_match.differ, before_match.compared, after_match.compared - after_match.differ,
              after_match.compared);
  h.expect(before_match.compared >= 4 && before_match.differ == 0 && after_match.compared >= 2 && after_match.differ == 0,
           "the follower sends the leader's count of the lined-up slot before the reset and after the re-lock");
  h.expect(jumps.size() == 1 && jumps.front().arg == signed24(change), "one BinCountJump with the change of the shared count");
  h.expect(late.size() == 1 && late.front().arg == 1, "TimedLate with argument 1 after the count jump");
  h.expect(swaps.size() == 1, "the pending commit swaps once");
  if (!jumps.empty() && !swaps.empty())
    h.expect(swaps.front().time >= jumps.front().time && swaps.front().time - jumps.front().time <= static_cast<uint32_t>(frame_slots),
             "the swap comes at the next compute tick after the jump");
  h.expect(ctrl == (kBinCommitArm | kBinCommitLate), "BIN_COMMIT_CTRL reads ARM and LATE after the late swap");
  h.expect((irq & kIrqTimedDone) && (irq & kIrqBinChange), "TIMED_DONE and BIN_CHANGE set");
  h.expect(follower.run_until([&] { return !(follower.read(kRegStatus) & kStatusSwapPending); }, 20 * kBinSlotCycles),
           "the late swap completes");

  // case 2: COUNT_VALID falls when the follower's link is disabled
  const uint32_t slot_2 = follower.read(kRegBinSharedCount) + 500;
  h.expect(stage_timed(follower, map_a, slot_2), "a second timed commit is accepted");
  h.expect(follower.read(kRegBinCommitCtrl) == (kBinCommitArm | kBinCommitPending), "LATE clears when the next timed commit is accepted");
  drain_side_log(follower);
  follower.write(kRegIrqStatus, 0xFFFFFFFFu);
  follower.write(kRegBinCtrl, bin_ctrl_word(false, kBinFollower, run.down_slots));
  const BinStatus off = follower.status();
  h.expect(!off.count_valid && off.state == kBinDown, "COUNT_VALID clears and the state is down once ENABLE is cleared");
  const bool swapped_2 = follower.run_until([&] { return !(follower.read(kRegBinCommitCtrl) & kBinCommitPending); }, 20 * kBinSlotCycles);
  h.expect(swapped_2, "the pending commit swaps after COUNT_VALID falls");
  follower.run_slots(2);
  const uint32_t ctrl_2 = follower.read(kRegBinCommitCtrl);
  const uint32_t irq_2 = follower.read(kRegIrqStatus);
  const std::vector<LogEntry> log_2 = drain_side_log(follower);
  const std::vector<LogEntry> late_2 = with_code(log_2, {kEvTimedLate});
  const std::vector<LogEntry> states_2 = with_code(log_2, {kEvBinState});
  std::printf("bin_relock_commit: ENABLE cleared with a commit pending: TimedLate %zu (arg %u), BinState %zu, BIN_COMMIT_CTRL 0x%X, "
              "IRQ_STATUS 0x%X\n",
              late_2.size(), late_2.empty() ? 99u : late_2.front().arg, states_2.size(), ctrl_2, irq_2);
  h.expect(late_2.size() == 1 && late_2.front().arg == 2, "TimedLate with argument 2 when COUNT_VALID falls");
  h.expect(states_2.empty() && !(irq_2 & kIrqBinChange), "clearing ENABLE logs no BinState and sets no BIN_CHANGE");
  h.expect(ctrl_2 == (kBinCommitArm | kBinCommitLate) && (irq_2 & kIrqTimedDone), "LATE and TIMED_DONE after the swap");
  h.expect(with_code(log_2, {kEvSwapComputeCode}).size() == 1, "the commit swaps once");
  return 0;
}

// ------------------------------------------------------------------------------------------
// A leader reset whose new grid stays in the follower's lock window, with its first frames lost

// BIN_STATUS of one side, read a few times per slot
struct StatePoll {
  uint64_t cycle = 0;
  BinStatus status;
};

int test_bin_leader_reset_16(Harness& h) {
  if (!require_ports(h)) return 1;
  BinRun run = run_from_args(h);
  run.follower_stim = false;
  run.leader_stim = false;
  run.down_slots = 15;
  const long old_count = std::stol(h.arg("old_count", "400"));
  const uint64_t grid_move = std::stoull(h.arg("grid_move", "3"));
  constexpr long kLostFrames = 6;
  // the reset starts after the last chip of the slot's frames, so that no frame is cut
  constexpr int kResetPhase = 2540;
  constexpr uint64_t kReenableCycles = 600;
  BinPair pair(h, pair_options(h, run));
  if (!bring_up(h, pair, run)) return 1;
  enable_link(pair, run);
  BinSide& leader = pair.leader();
  BinSide& follower = pair.follower();
  if (!lock_both(h, pair)) return 1;
  h.expect(follower.status().count_valid, "the follower has learned the leader's count");

  // run the leader to the slot whose TIMESTAMP is old_count
  const long reset_slot = old_count - 1;
  if (leader.timebase.slot() + 4 >= reset_slot) {
    h.expect(false, "the leader's count is still below " + std::to_string(old_count) + " when the reset is placed");
    return 1;
  }
  leader.run_until([&] { return leader.timebase.slot() == reset_slot - 1 && leader.timebase.phase() >= 1000; },
                   static_cast<uint64_t>(old_count + 2) * kBinSlotCycles);
  drain_side_log(follower);
  follower.write(kRegIrqStatus, 0xFFFFFFFFu);
  leader.run_until([&] { return leader.timebase.slot() == reset_slot && leader.timebase.phase() >= 1000; }, 2 * kBinSlotCycles);
  const uint32_t timestamp_before = leader.read(kRegTimestamp);
  const uint32_t shared_before = follower.read(kRegBinSharedCount);
  h.expect(timestamp_before == static_cast<uint32_t>(old_count),
           "the leader's TIMESTAMP reads " + std::to_string(old_count) + " in the slot of the reset (" + std::to_string(timestamp_before) + ")");
  h.expect(shared_before == timestamp_before, "the follower counts with the leader's count before the reset");

  // block reset of the leader, its new slot 0 placed grid_move cycles after its old slot
  // boundary, and its next six frames lost on the modem
  leader.run_until([&] { return leader.timebase.phase() >= kResetPhase; }, kBinSlotCycles);
  const uint64_t old_boundary = leader.cycle + static_cast<uint64_t>(kBinSlotCycles - leader.timebase.phase());
  const uint64_t release = old_boundary + grid_move - kResetReleaseCycles;
  for (long k = 0; k < kLostFrames; ++k) pair.modem[0].lose_frames.push_back(pair.modem[0].frames_in + k);
  const uint64_t follower_reset_cycle = follower.cycle;
  leader.hold_reset(8);
  leader.run(release - leader.cycle);
  leader.release_reset();
  const uint64_t slot_zero = leader.cycle + kResetReleaseCycles;
  // The host enables the link well after the follower's frame of slot 0 has started, because
  // the specification leaves open whether a frame that started before ENABLE counts.
  leader.run(kReenableCycles);
  leader.write(kRegBinTiming, bin_timing_word(run.modem_delay, run.offset));
  leader.write(kRegBinCtrl, bin_ctrl_word(true, kBinLeader, run.down_slots));
  std::printf("bin_leader_reset_16: leader reset in its slot of count %u, old slot boundary at cycle %llu, new slot 0 from cycle %llu; "
              "follower's shared count %u\n",
              timestamp_before, static_cast<unsigned long long>(old_boundary), static_cast<unsigned long long>(slot_zero), shared_before);

  // BIN_STATUS of the follower four times a slot while it hears the leader again
  std::vector<StatePoll> polls;
  const uint64_t watch_end = leader.cycle + 30ull * kBinSlotCycles;
  while (leader.cycle < watch_end) {
    const ApbResult result = follower.apb(false, kRegBinStatus, 0);
    polls.push_back({result.done_cycle, bin_status_decode(result.data)});
    follower.run(kBinSlotCycles / 4);
  }
  long up_reads = 0;
  bool down_seen = false;
  for (auto& poll : polls) {
    up_reads += poll.status.state == kBinUp;
    down_seen = down_seen || poll.status.state == kBinDown;
  }
  h.expect(!down_seen, "the follower never goes down, because fewer than DOWN_SLOTS + 1 frames are missed");
  h.expect(pair.modem[0].frames_lost == kLostFrames, "the modem lost six of the leader's frames (" +
                                                         std::to_string(pair.modem[0].frames_lost) + ")");

  // the follower counts with the leader's new count, read in the middle of the leader's slot
  leader.run_until([&] { return leader.timebase.phase() >= 1000 && leader.timebase.phase() < 1100; }, kBinSlotCycles);
  const uint32_t model_count = follower.timebase.slot_count(follower.timebase.slot());
  const uint32_t leader_first = leader.read(kRegTimestamp);
  const uint32_t shared_after = follower.read(kRegBinSharedCount);
  const uint32_t leader_last = leader.read(kRegTimestamp);
  const uint32_t status_word = follower.read(kRegBinStatus);
  const BinStatus final_status = bin_status_decode(status_word);

  // the log against the model's BinState and BinCountJump
  const std::vector<LogEntry> log = drain_side_log(follower);
  std::vector<BinEvent> expected;
  for (auto& event : follower.timebase.events())
    if (event.cycle >= follower_reset_cycle) expected.push_back(event);
  const std::vector<LogEntry> states = with_code(log, {kEvBinState});
  const std::vector<LogEntry> jumps = with_code(log, {kEvBinCountJump});
  std::vector<BinEvent> expected_jumps;
  for (auto& event : expected)
    if (event.code == kEvBinCountJump) expected_jumps.push_back(event);
  bool fell = false;
  bool relocked = false;
  for (auto& entry : states) {
    if (entry.arg == ((kBinLocked << 2) | kBinUp)) fell = true;
    if (fell && entry.arg == ((kBinUp << 2) | kBinLocked)) relocked = true;
  }
  const int32_t predicted = expected_jumps.empty() ? 0 : static_cast<int32_t>(expected_jumps.front().arg << 8) >> 8;
  std::printf("bin_leader_reset_16: after the reset the follower logged %zu BinState and %zu BinCountJump (arg 0x%06X), the model "
              "%zu events with %zu BinCountJump of %d slots; %ld of %zu BIN_STATUS reads show up; BIN_SHARED_COUNT %u (model %u), "
              "leader's TIMESTAMP %u and %u, BIN_STATUS 0x%X\n",
              states.size(), jumps.size(), jumps.empty() ? 0u : jumps.front().arg, expected.size(), expected_jumps.size(),
              predicted, up_reads, polls.size(), shared_after, model_count, leader_first, leader_last,
              status_word);
  compare_events(h, "bin_leader_reset_16: RIGHT", log, expected, {kEvBinState});
  compare_events(h, "bin_leader_reset_16: RIGHT", log, expected, {kEvBinCountJump});
  h.expect(fell && relocked, "the follower falls from locked to up and locks again");
  // new slot 0 has TIMESTAMP 1 and lines up with the old slot of count old_count + 1
  h.expect(expected_jumps.size() == 1 && predicted == -old_count,
           "the model expects one BinCountJump of -" + std::to_string(old_count) + " slots");
  h.expect(jumps.size() == 1 && !expected_jumps.empty() && jumps.front().arg == expected_jumps.front().arg,
           "one BinCountJump with the change of the shared count that the model learned");
  h.expect(final_status.state == kBinLocked && final_status.count_valid && final_status.far_role == kBinLeader &&
               !final_status.role_mismatch,
           "BIN_STATUS reads locked with COUNT_VALID and a leader on the far side");
  h.expect(leader_first == leader_last, "no slot tick of the leader between the count reads");
  h.expect(shared_after == leader_first, "the follower's BIN_SHARED_COUNT equals the leader's TIMESTAMP of the lined-up slot");
  h.expect(shared_after == model_count, "the follower's BIN_SHARED_COUNT is the model's shared count");
  const CountMatch after_match = follower_counts_match(pair, run.offset, follower.cycle - 8ull * kBinSlotCycles, follower.cycle);
  std::printf("bin_leader_reset_16: the follower's locked frames carry the leader's lined-up count in %ld of %ld frames after the "
              "re-lock\n",
              after_match.compared - after_match.differ, after_match.compared);
  h.expect(after_match.compared >= 4 && after_match.differ == 0, "the follower sends the leader's count of the lined-up slot");
  return 0;
}

// ------------------------------------------------------------------------------------------
// Auxiliary tone from a codec 300 ppm off through the resampler

int test_bin_aux_resampler(Harness& h) {
  BinRun run = run_from_args(h);
  run.two_sides = false;
  BinPair pair(h, pair_options(h, run));
  BinSide& side = pair.leader();
  const double codec_ppm = std::stod(h.arg("codec_ppm", "300"));
  const double seconds = std::stod(h.arg("seconds", "3"));
  const double hz = 1000.0;
  const double amplitude = 0.9;
  side.use_free_codec = true;
  side.free_codec.ppm = codec_ppm;
  side.free_codec.source.set_tone(amplitude, hz);
  std::vector<std::pair<uint64_t, int64_t>> aux;
  ProbeSubscription watch([&](const ProbeEvent& event) {
    if (event.point == kProbeAux) {
      int64_t value = event.a & 0xFFFFFF;
      if (value & 0x800000) value -= 0x1000000;
      aux.push_back({side.cycle, value});
    }
  });
  place_and_boot(pair, run);
  side.run(static_cast<uint64_t>(seconds * 61.44e6));

  // least-squares fit of the tone over the samples after the buffer settled
  const size_t skip = aux.size() / 5;
  double sums[3][3] = {};
  double rhs[3] = {};
  std::vector<std::array<double, 4>> rows;
  for (size_t k = skip; k < aux.size(); ++k) {
    const double t = static_cast<double>(aux[k].first) / 61.44e6;
    const double y = static_cast<double>(aux[k].second) / 8388607.0;
    const double basis[3] = {std::sin(2 * kPi * hz * t), std::cos(2 * kPi * hz * t), 1.0};
    for (int a = 0; a < 3; ++a) {
      rhs[a] += basis[a] * y;
      for (int b = 0; b < 3; ++b) sums[a][b] += basis[a] * basis[b];
    }
    rows.push_back({basis[0], basis[1], basis[2], y});
  }
  if (FILE* file = std::fopen((h.options.out_dir + "/aux.csv").c_str(), "w")) {
    for (auto& sample : aux) std::fprintf(file, "%llu,%lld\n", static_cast<unsigned long long>(sample.first), static_cast<long long>(sample.second));
    std::fclose(file);
  }
  h.expect(rows.size() > 1000, "auxiliary samples delivered (" + std::to_string(aux.size()) + ")");
  if (rows.size() <= 1000) return 1;
  // solve the 3 x 3 normal equations
  double m[3][4];
  for (int a = 0; a < 3; ++a) {
    for (int b = 0; b < 3; ++b) m[a][b] = sums[a][b];
    m[a][3] = rhs[a];
  }
  for (int p = 0; p < 3; ++p)
    for (int r = 0; r < 3; ++r) {
      if (r == p) continue;
      const double f = m[r][p] / m[p][p];
      for (int c = 0; c < 4; ++c) m[r][c] -= f * m[p][c];
    }
  const double coef[3] = {m[0][3] / m[0][0], m[1][3] / m[1][1], m[2][3] / m[2][2]};
  double residual = 0.0;
  for (auto& row : rows) {
    const double fit = coef[0] * row[0] + coef[1] * row[1] + coef[2] * row[2];
    residual += (row[3] - fit) * (row[3] - fit);
  }
  const double tone_rms = std::hypot(coef[0], coef[1]) / std::sqrt(2.0);
  const double error_db = 20.0 * std::log10(std::sqrt(residual / static_cast<double>(rows.size())) / tone_rms);
  // the codec's clock is slower by the ppm, so the block sees the tone lower by the same share
  std::printf("bin_aux_resampler: codec %+.0f ppm, %.1f s, %zu samples, fitted amplitude %.4f, error %.1f dB\n", codec_ppm, seconds,
              aux.size(), std::hypot(coef[0], coef[1]), error_db);

  long slips = 0;
  const int count = static_cast<int>(side.read(kRegEventCount) & 0x3F);
  for (int i = 0; i < count; ++i) {
    side.read(kRegEventTime);
    slips += static_cast<int>(side.read(kRegEventData) >> 24) == kLogI2sSlipCode;
  }
  h.expect(slips == 0, "no I2sSlip logged with a codec " + std::to_string(static_cast<int>(codec_ppm)) + " ppm off");
  h.expect(error_db <= -70.0, "resampled tone within -70 dB of the ideal resampling");
  return 0;
}

// ------------------------------------------------------------------------------------------
// The receiver on a follower: noise while it tracks, and no step while it plays

bool require_receiver(Harness& h) {
  h.expect(kTopHasRcvPorts, "the top has the ports rcv_pdm_o and rcv_en_o");
  return kTopHasRcvPorts;
}

int side_receiver_enable(BinSide& side) {
  int bit = 0;
  int enable = 0;
  read_rcv_ports(*side.top, bit, enable);
  return enable;
}

// Every map this side commits carries the acoustic fields
void give_acoustic(BinSide& side, const AcMap& ac) {
  side.acoustic_on = true;
  side.map_image_hook = [ac](MapImage& image) { put_acoustic(image, ac); };
}

bool wait_for_receiver(Harness& h, BinSide& side, uint32_t volume) {
  side.write(kRegAcVolume, volume);
  const bool playing = side.run_until([&] { return side_receiver_enable(side) != 0; }, 20 * kMsCycles);
  h.expect(playing, side.name + ": rcv_en_o rises with the acoustic path on");
  // the volume ramp
  side.run((volume / 128 + 4) * static_cast<uint64_t>(kBinSlotCycles));
  return playing;
}

// Review finding 33: the in-band noise of a follower's receiver while it tracks 200 ppm
int test_ac_follower_noise(Harness& h) {
  if (!require_ports(h) || !require_receiver(h)) return 1;
  const size_t count = static_cast<size_t>(std::stoul(h.arg("samples", "2048")));
  BinRun run = run_from_args(h);
  BinPair pair(h, pair_options(h, run));
  AcMap ac;
  // the clamp at the MPO ceiling sits at -6.53 dBFS, so the -6 dBFS tone plays 1.37 dB lower
  const uint32_t volume = 28000;
  give_acoustic(pair.follower(), ac);
  if (!bring_up(h, pair, run)) return 1;
  BinSide& follower = pair.follower();
  follower.pdm.source.set_tone(0.5, 1000.0);
  if (!wait_for_receiver(h, follower, volume)) return 1;
  enable_link(pair, run);
  StatusLog log;
  run_polling(pair, 120, log, 10);
  const bool locked = !log.side[1].empty() && log.side[1].back().second.state == kBinLocked;
  h.expect(locked, "the follower is locked before the receiver is measured");

  const uint64_t from = follower.cycle;
  follower.run(static_cast<uint64_t>(count) * ReceiverModel::kDecimation + 2 * kBinSlotCycles);
  const ReceiverModel& receiver = follower.acoustic.receiver;
  const ToneAnalysis result = analyse_tone(receiver.sound, receiver.index_after(from), count, 1000.0, 20.0, 10000.0);
  uint64_t first_odd = 0;
  const long odd = odd_slots(follower, from, follower.cycle, &first_odd);
  std::printf("ac_follower_noise: ppm %+.0f, %ld follower slots not 2,560 cycles long while measured; tone %.2f dBFS, noise and "
              "distortion to 10 kHz %.1f dB below full scale, largest bin %.1f dB at %.0f Hz\n",
              run.ppm, odd, result.tone_db, -result.noise_db, result.worst_db, result.worst_hz);
  h.expect(odd > 0, "the follower adjusted its slots while the receiver was measured");
  h.expect(result.valid && result.tone_db > -9.0, "the tone reaches the follower's receiver");
  h.expect(result.noise_db <= -90.0, "in-band noise and distortion on the follower at least 90 dB below full scale");
  long falls = 0;
  for (auto& edge : receiver.enable_edges) falls += edge.first >= from && edge.second == 0;
  h.expect(falls == 0, "the follower's receiver plays throughout");
  return 0;
}

// Review finding 35: link up with the coil off and the receiver playing, with no step
int test_ac_follower_step(Harness& h) {
  if (!require_ports(h) || !require_receiver(h)) return 1;
  BinRun run = run_from_args(h);
  run.initial_error = std::stoi(h.arg("error", "1000"));
  run.follower_stim = false;
  run.leader_stim = false;
  BinPair pair(h, pair_options(h, run));
  AcMap ac;
  give_acoustic(pair.follower(), ac);
  if (!bring_up_follower_first(h, pair, run)) return 1;
  BinSide& follower = pair.follower();
  // stimulation runs but the coil is off, so only the receiver plays
  follower.implant.options.coil_off = true;
  follower.model.declare_outside_causes(kCauseLinkLoss, follower.cycle, true);
  follower.write(kRegCtrl, kCtrlRun);
  follower.pdm.source.set_tone(0.1, 1000.0);
  if (!wait_for_receiver(h, follower, kAcVolumeOne)) return 1;

  const uint64_t enable_cycle = follower.cycle;
  enable_link(pair, run);
  StatusLog log;
  // a stimulating follower must be aligned within 1,440 slots of the link going up
  run_polling(pair, 1440 + 200, log, 10);
  const std::vector<GridPoint> errors = grid_errors(pair, run.offset, enable_cycle);
  h.expect(!errors.empty(), "the follower's frames are measured against the leader's");
  uint64_t aligned_cycle = 0;
  for (size_t k = errors.size(); k-- > 0;) {
    if (std::fabs(errors[k].error) > kBinAlignCycles) break;
    aligned_cycle = errors[k].follower_cycle;
  }
  long long_slots = 0;
  const auto& own = follower.own_frames;
  for (size_t k = 1; k < own.size(); ++k)
    if (own[k].start_cycle >= enable_cycle && own[k].start_cycle - own[k - 1].start_cycle > 2563) ++long_slots;
  const std::vector<LogEntry> steps = with_code(drain_side_log(follower), {kEvBinStep});

  // the tone fitted in every millisecond: a dropped stretch of bits leaves a residual in its window
  const ReceiverModel& receiver = follower.acoustic.receiver;
  const double kRate = ReceiverModel::kRate;
  const size_t window = static_cast<size_t>(kRate / 1000.0);
  double worst = -400.0;
  double amplitude_low = 1.0;
  for (size_t start = receiver.index_after(enable_cycle); start + window <= receiver.sound.size(); start += window) {
    double phase = 0.0;
    const double amplitude = tone_amplitude(receiver.sound, start, window, kRate, 1000.0, &phase);
    double mean = 0.0;
    for (size_t n = start; n < start + window; ++n) mean += receiver.sound[n];
    mean /= static_cast<double>(window);
    double residual = 0.0;
    for (size_t n = start; n < start + window; ++n) {
      const double fit = amplitude * std::cos(2.0 * kPi * 1000.0 * static_cast<double>(n) / kRate + phase) + mean;
      residual += (receiver.sound[n] - fit) * (receiver.sound[n] - fit);
    }
    residual = std::sqrt(residual / static_cast<double>(window));
    worst = std::max(worst, 20.0 * std::log10(std::max(residual, 1e-20) / std::max(amplitude, 1e-20)));
    amplitude_low = std::min(amplitude_low, amplitude);
  }
  long falls = 0;
  for (auto& edge : receiver.enable_edges) falls += edge.first >= enable_cycle && edge.second == 0;
  std::printf("ac_follower_step: grid error %.1f cycles at enable, aligned %.2f ms after it, %zu BinStep events, %ld slots over "
              "2,563 cycles; worst tone residual in a 1 ms window %.1f dB, lowest amplitude %.2f dBFS\n",
              errors.empty() ? 0.0 : errors.front().error,
              aligned_cycle ? static_cast<double>(aligned_cycle - enable_cycle) / kMsCycles : -1.0, steps.size(), long_slots, worst,
              20.0 * std::log10(std::max(amplitude_low, 1e-20)));
  h.expect(steps.empty(), "a follower whose receiver plays logs no BinStep");
  h.expect(long_slots == 0, "the follower pulls in by lengthening slots by at most three cycles");
  h.expect(aligned_cycle != 0, "the follower's grid comes within one link bit and stays there");
  h.expect(falls == 0, "the receiver plays throughout the pull-in");
  h.expect(worst <= -40.0, "no glitch on the receiver's tone during the pull-in (residual at most -40 dB in every millisecond)");
  h.expect(follower.top->mute_o != 0, "stimulation stays muted while the coil is off");
  return 0;
}

}  // namespace

const std::vector<TestEntry>& binaural_test_table() {
  static const std::vector<TestEntry> table = {
      {"bin_model_selftest", test_bin_model_selftest, 1000},
      {"bin_disabled_alone", test_bin_disabled_alone, 20000000},
      {"bin_align_stim", test_bin_align_stim, 30000000},
      {"bin_align_quiet", test_bin_align_quiet, 20000000},
      {"bin_agc_link", test_bin_agc_link, 20000000},
      {"bin_agc_decay", test_bin_agc_decay, 30000000},
      {"bin_equal_roles", test_bin_equal_roles, 20000000},
      {"bin_mailbox", test_bin_mailbox, 30000000},
      {"bin_link_loss", test_bin_link_loss, 20000000},
      {"bin_resets", test_bin_resets, 20000000},
      {"bin_timed_commit", test_bin_timed_commit, 20000000},
      {"bin_relock_commit", test_bin_relock_commit, 30000000},
      {"bin_leader_reset_16", test_bin_leader_reset_16, 20000000},
      {"bin_aux_resampler", test_bin_aux_resampler, 400000000},
      {"ac_follower_noise", test_ac_follower_noise, 40000000},
      {"ac_follower_step", test_ac_follower_step, 40000000},
  };
  return table;
}

}  // namespace blw
