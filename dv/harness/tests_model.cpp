// Self-test of the reference model against values worked out by hand from the specification
#include <cstdio>
#include <string>
#include <vector>

#include "blw_audio_model.h"
#include "blw_crc.h"
#include "blw_frame_model.h"
#include "tests.h"
#include "tests_common.h"

namespace blw {

namespace {

FwdFrame make_frame(long slot, int nibble, uint64_t body) {
  FwdFrame frame;
  frame.start_cycle = static_cast<uint64_t>(slot) * kSlotCycles + kFrameStartPhase + 1;
  frame.slot = slot;
  frame.nibble = nibble;
  frame.body = body;
  frame.crc = crc16_bits((static_cast<uint64_t>(nibble) << 36) | body, 40);
  frame.crc_ok = true;
  return frame;
}

// The hand-worked stream: a 4-channel CIS map at F = 6 committed after the first compute tick,
// RUN set, and the link locked by the back frames of the lock example below, in slot 69. The
// first list armed is then that of the compute tick in slot 72, which plays from slot 73. With
// zero coefficients every envelope is 0, the window puts u at 0, so every level is T = 40.
//
// The host enables MAP_DONE at cycle 100. The commit lands at cycle 900, so the verdict comes in
// cycle 900 + 649 = 1,549, in slot 0 after its tick, where TIMESTAMP reads 1. irq_o follows the
// pending bit one cycle later. The host reads the log at cycle 2,000, which holds MapAccepted
// with time 1, and clears MAP_DONE at cycle 3,000.
enum class Fault {
  kNone,
  kLevel,
  kExtraPulse,
  kLateRelease,
  kWrongOrder,
  kRecordArgument,
  kRecordTime,
  kRecordMissing,
  kIrqEarly,
  kIrqStuck,
};

int run_stream(Fault fault, long* stim_scored = nullptr) {
  ReferenceModel model;
  model.quiet = true;
  model.use_audio = false;
  model.block_reset(0);
  const TimingSpec timing;

  const MapSpec spec = cis_spec(4, 6);
  const MapDesc map = make_map(spec);
  const MapImage image = build_image(map);

  // compute ticks fall in slots 0, 6, 12 and so on, each list playing from the slot after its tick
  const long first_boundary = timing.playout_delay_slots;
  const long release_slot = 72 + first_boundary;
  const uint64_t release_cycle = static_cast<uint64_t>(release_slot) * kSlotCycles + 1 + (fault == Fault::kLateRelease);
  const long last_slot = release_slot + 19;
  const uint64_t ack_start = 100000;
  const uint64_t frame_cycles = static_cast<uint64_t>(kBtFrameChips) * kBtChipCycles;
  const uint64_t commit_cycle = static_cast<uint64_t>(timing.compute_phase) + 300;
  int word = 0;
  for (uint64_t cycle = 0; cycle < static_cast<uint64_t>(last_slot + 1) * kSlotCycles + 20; ++cycle) {
    int irq = cycle >= 1551 && cycle < 3002;
    if (fault == Fault::kIrqEarly && cycle >= 500 && cycle < 510) irq = 1;
    if (fault == Fault::kIrqStuck && cycle >= 1551) irq = 1;
    model.clock(cycle, cycle < release_cycle ? 1 : 0, irq, 0, 0, 0, 0);
    // the relock ack for the RELOCK of slot 36, then locked heartbeats back to back
    if (cycle == ack_start) model.back_frame(static_cast<uint32_t>(kBtRelockAck) << 20, false, cycle);
    if (cycle > ack_start && (cycle - ack_start) % frame_cycles == 0)
      model.back_frame(static_cast<uint32_t>(kBtStatus) << 20 | 1, false, cycle);
    if (cycle == 100) model.apb(cycle, true, 0x010, 1u << 2, false);
    if (cycle == 3000) model.apb(cycle, true, 0x00C, 1u << 2, false);
    if (cycle == 2000) {
      const bool missing = fault == Fault::kRecordMissing;
      model.apb_read(cycle, 0x050, 1, false);
      model.apb_read(cycle + 1, 0x054, fault == Fault::kRecordTime ? 3 : 1, false);
      model.apb_read(cycle + 2, 0x058, missing ? 0x10000000u : fault == Fault::kRecordArgument ? 0x02000100u : 0x01000000u,
                     false);
    }
    // staging words and the commit land between the first and the second compute tick
    if (cycle >= commit_cycle - 200 && word < kMapWords) {
      model.apb(cycle, true, 0x200u + 4u * static_cast<uint32_t>(word), image[word], false);
      ++word;
    }
    if (cycle == commit_cycle) model.apb(cycle, true, 0x01C, 0x434D4954, false);
    if (cycle == commit_cycle + 1700) model.apb(cycle, true, 0x004, 1, false);

    // the frame of slot s is complete on the line just after phase 8 of slot s + 1
    if (cycle % kSlotCycles != kFrameStartPhase + 2 || cycle < kSlotCycles) continue;
    const long slot = static_cast<long>(cycle / kSlotCycles) - 1;
    const bool first = slot % 6 == first_boundary;
    int nibble = first ? 0x8 : 0x0;
    uint64_t body = 0;
    const int position = static_cast<int>((slot - first_boundary) % 6);
    if (slot >= release_slot && position < 4) {
      // CIS order 0..3 on electrodes 23, 22, 21 and 20, phase width 20 and gap 4
      int electrode = 23 - position;
      int level = 40;
      if (fault == Fault::kLevel && slot == release_slot + 7) level = 41;
      if (fault == Fault::kWrongOrder && slot == release_slot + 6 + 1) electrode = 21;
      if (fault == Fault::kWrongOrder && slot == release_slot + 6 + 2) electrode = 22;
      nibble |= kFrameStim;
      body = stim_body(electrode, level, 20, 4);
    }
    // the first RELOCK goes at the 37th slot tick after the reset
    if (slot == 36) {
      nibble |= kFrameCmd;
      body = static_cast<uint64_t>(kCmdRelock) << 28;
    }
    if (fault == Fault::kExtraPulse && slot == release_slot + 4) {
      nibble |= kFrameStim;
      body = stim_body(19, 40, 20, 4);
    }
    model.on_frame(make_frame(slot, nibble, body));
  }
  model.finish();
  if (stim_scored) *stim_scored = model.stim_compared;
  return model.errors();
}

// The link locks from back frames worked out by hand. RELOCK seq 0 goes out in slot 36, and
// its relock ack starts on bt_rx_i in cycle 100,000, followed back to back (15,360 cycles
// each) by four locked heartbeats. The fourth starts in cycle 161,440, so its last chip
// starts in cycle 176,640. Cycle 176,642 lies 2 past a multiple of 10, so d = 8 and the
// strobe falls in cycle 176,761, phase 121 of slot 69, where TIMESTAMP reads 70. The log
// then holds LinkLocked at time 70 and nothing else the model predicts.
int run_lock(uint32_t read_time) {
  ReferenceModel model;
  model.quiet = true;
  model.use_audio = false;
  model.block_reset(0);
  const uint64_t relock_start = 36ull * kSlotCycles + kFrameStartPhase + 1;
  const uint64_t ack_start = 100000;
  const uint64_t frame_cycles = static_cast<uint64_t>(kBtFrameChips) * kBtChipCycles;
  for (uint64_t cycle = 0; cycle < 180000; ++cycle) {
    model.clock(cycle, 1, 0, 0, 0, 0, 0);
    if (cycle == relock_start + kSlotCycles) {
      FwdFrame relock = make_frame(36, kFrameCmd, static_cast<uint64_t>(kCmdRelock) << 28);
      model.on_frame(relock);
    }
    if (cycle == ack_start) model.back_frame(static_cast<uint32_t>(kBtRelockAck) << 20, false, cycle);
    for (uint64_t k = 1; k <= 4; ++k)
      if (cycle == ack_start + k * frame_cycles) model.back_frame(static_cast<uint32_t>(kBtStatus) << 20 | 1, false, cycle);
  }
  model.apb_read(179000, 0x050, 1, false);
  model.apb_read(179001, 0x054, read_time, false);
  model.apb_read(179002, 0x058, 0x31000000u, false);
  return model.errors() + (model.supervisor().locks == 1 ? 0 : 1);
}

// A hand-worked run of the I2S resampler. The codec frames below are 64 bit clocks long, and
// frame j of the steady parts starts its bit 0 (WS low) at cycle 2,021 + 2,560 j, so its
// 24th data edge falls at 2,981 + 2,560 j and the word is pushed two cycles later, at phase
// 423 of slot j + 1. Every read at phase 424 then sees T = 0, and with the fill at 32 the
// loop error is 0, so f stays 0 and the kernel picks the word at i alone. The resampler
// starts at the read of slot 48 (i = 48 - 32 = 16), which outputs 0, and slot s outputs the
// word of frame s - 33 from slot 49 on.
//
// The codec stops after frame 59 (last push at phase 423 of slot 60). Slot 61 reads with
// W - i = 31 and T = 2,560, so e = -2^32 + 2,560 x 1,677,722 = 1,024 and S = 1. Slot 62
// moves to i = 30 with f = 1, still the word of frame 30 alone. T reaches 7,680 at phase 424
// of slot 63, so that read still outputs frame 30 and every later one 0, and no slip is
// raised. The codec comes back with frame 70. Its push is the first of a new start, the
// 48th is frame 117, so slot 118 starts at i = 108 - 32 = 76, which is frame 70 + 16, and
// slot s outputs frame s - 33 again from slot 119 on.
//
// From frame 130 the codec runs five times faster (8-cycle bits), so the fill grows by
// about four words a read. Each read moves i by exactly one while f stays far below one
// sample, so the first read whose count of pushed words less i exceeds 46 drops a word,
// with I2sSlip argument 1 three cycles after it.
struct CodecFrame {
  long start = 0;
  int period = 40;
  int first_bit = 0;
  int last_bit = 64;
  int32_t word = 0;
};

int32_t frame_word(long frame) { return static_cast<int32_t>(4099 * frame - 100000); }

int resampler_case(Harness& h) {
  constexpr long kFirstStart = 2021;
  constexpr long kBurstFrame = 130;
  constexpr long kBurstFrames = 40;
  std::vector<CodecFrame> frames;
  for (long j = -1; j < kBurstFrame; ++j) {
    if (j >= 60 && j < 69) continue;
    CodecFrame frame;
    frame.start = kFirstStart + kSlotCycles * j;
    frame.word = frame_word(j);
    if (j == 59) frame.last_bit = 40;
    if (j == 69) frame.first_bit = 40;
    frames.push_back(frame);
  }
  long burst_start = kFirstStart + kSlotCycles * kBurstFrame;
  for (long j = 0; j < kBurstFrames; ++j) {
    CodecFrame frame;
    frame.start = burst_start + 8 * 64 * j;
    frame.period = 8;
    frame.word = frame_word(kBurstFrame + j);
    frames.push_back(frame);
  }
  const long slots = 150;

  // pushes as the receiver makes them, two cycles after the 24th data edge
  std::vector<long> pushes;
  for (auto& frame : frames) {
    if (frame.first_bit == 0 && frame.last_bit > 24 && frame.start >= 0) pushes.push_back(frame.start + 24 * frame.period + 2);
  }

  AudioModel audio;
  audio.reset();
  std::vector<AudioEvent> slips;
  audio.on_event = [&](const AudioEvent& event) {
    if (event.code == kAudioI2sSlip) slips.push_back(event);
  };
  size_t sck_frame = 0;
  size_t data_frame = 0;
  for (long cycle = 0; cycle < slots * kSlotCycles; ++cycle) {
    int sck = 0;
    int ws = 1;
    int sd = 0;
    while (sck_frame < frames.size() &&
           cycle >= frames[sck_frame].start + static_cast<long>(frames[sck_frame].last_bit) * frames[sck_frame].period)
      ++sck_frame;
    if (sck_frame < frames.size()) {
      const CodecFrame& f = frames[sck_frame];
      const long from = f.start + static_cast<long>(f.first_bit) * f.period;
      if (cycle >= from) sck = (cycle - f.start) % f.period < f.period / 2;
    }
    // WS and SD change on the falling edge before their bit
    while (data_frame < frames.size() &&
           cycle + frames[data_frame].period / 2 >=
               frames[data_frame].start + static_cast<long>(frames[data_frame].last_bit) * frames[data_frame].period)
      ++data_frame;
    if (data_frame < frames.size()) {
      const CodecFrame& f = frames[data_frame];
      const long offset = cycle + f.period / 2 - f.start;
      const long bit = offset >= 0 ? offset / f.period : -1;
      if (bit >= f.first_bit) {
        ws = bit < 32 ? 0 : 1;
        if (bit >= 1 && bit <= 24) sd = (f.word >> (24 - bit)) & 1;
      }
    }
    audio.clock(cycle / kSlotCycles, static_cast<int>(cycle % kSlotCycles), 0, sck, ws, sd);
  }
  std::vector<int32_t> aux(slots, -1);
  AudioSample sample;
  while (audio.pop(sample)) {
    if (sample.slot >= 0 && sample.slot < slots) aux[sample.slot] = sample.aux;
  }

  // expected outputs of the steady parts
  int wrong = 0;
  for (long s = 1; s <= 129; ++s) {
    int32_t expected = 0;
    if ((s >= 49 && s <= 63) || s >= 119) expected = frame_word(s - 33);
    if (aux[s] != expected) {
      if (wrong < 5) std::printf("reference_selftest: resampler slot %ld gives %d, hand-worked %d\n", s, aux[s], expected);
      ++wrong;
    }
  }
  h.expect(wrong == 0, "the resampler starts at slot 48, stops after slot 63 and starts again at slot 118 as worked by hand");

  // the first drop of the burst
  long first_slip = -1;
  long start = -1;
  long index = 0;
  for (long s = 118; s < slots && first_slip < 0; ++s) {
    const long read = s * kSlotCycles + 424;
    long written = 0;
    while (written < static_cast<long>(pushes.size()) && pushes[written] < read) ++written;
    if (start < 0) {
      start = s;
      index = written - 32;
    } else {
      ++index;
    }
    if (written - index > 46) first_slip = s;
  }
  const bool slip_ok = !slips.empty() && first_slip > 0 && slips.front().arg == 1 &&
                       slips.front().cycle == static_cast<uint64_t>(first_slip * kSlotCycles + 427);
  std::printf("reference_selftest: resampler drops first at slot %ld by hand, the model raises %zu slips, first at cycle %llu\n",
              first_slip, slips.size(), slips.empty() ? 0ull : static_cast<unsigned long long>(slips.front().cycle));
  h.expect(slip_ok, "the first I2sSlip is a drop, three cycles after the read worked by hand, and none comes before it");
  return wrong;
}

}  // namespace

int test_reference_selftest(Harness& h) {
  // library log2 and the loudness example of the unit specifications
  h.expect(log2_q12(12345) == 55671, "log2 of 12345 is 55671 as in the library example");
  h.expect(log2_q12(1) == 0 && log2_q12(uint64_t{1} << 28) == 28 * 4096, "log2 of powers of two is exact");
  MapDesc loud{};
  loud.win_base = 65536;
  loud.win_width = 20480;
  loud.win_recip = 13107;
  loud.loud_tab.fill(16384);
  loud.chan[0].electrode = 3;
  loud.elec[3].t_level = 40;
  loud.elec[3].c_level = 200;
  loud.elec[3].charge_limit = 0xFFFFFF;
  loud.phase_width = 20;
  h.expect(loudness_level(loud, derive(loud), 0, 75776, 0) == 120, "loudness example gives level 120");

  // the example frame of the forward link
  const uint64_t head = (uint64_t{0x9} << 36) | stim_body(5, 120, 25, 8);
  h.expect(head == 0x92BC0C8400ull, "example STIM frame type and body are 0x92BC0C8400");
  h.expect(crc16_bits(head, 40) == 0x6FDB, "example STIM frame CRC is 0x6FDB");
  h.expect(crc16_bits(0, 40) == 0x110C && crc16_bits(uint64_t{0x8} << 36, 40) == 0x33DC, "IDLE frame CRCs");

  // a 24 kHz channel with stored tap 0 at 0.25, so taps 0 and 127 both 0.25, on a constant input of
  // 65,536: re = 2^14 whole units, read 2^16 with its two fraction bits, E = 2^28 in whole units,
  // half log2 = 14 x 4,096; with env_alpha = 0.5 the state goes 0,
  // 7,340,032, 11,010,048, so the envelope reads 28,672 then 43,008, and with win_base 0 and
  // win_width 8.0 (recip 8,192) w = 2 x env, so u is 57,344 then clamps at 65,536: L = P[28] = 28,672
  // gives 40 + (160 x 28,672 + 16,384) >> 15 = 180, and L = P[32] gives 200
  FrameModel frame;
  for (int n = 0; n < 200; ++n) frame.push_sample(65536);
  CoefficientRam coefs;
  coefs.stored_taps = 64;
  coefs.words[0] = 8192;
  // a stored imaginary part of -32,768 mirrors to +32,768 at tap 127
  CoefficientRam edge;
  edge.stored_taps = 64;
  edge.words[64] = 0x80000000u;
  h.expect(edge.im(1, 0) == -32768 && edge.im(1, 127) == 32768 && edge.re(1, 127) == 0, "tap 127 is the conjugate of tap 0");
  MapDesc map{};
  map.strategy = kCis;
  map.env_alpha = 32768;
  map.win_base = 0;
  map.win_width = 32768;
  map.win_recip = 8192;
  map.phase_width = 20;
  for (int p = 0; p < kLoudPoints; ++p) map.loud_tab[p] = 1024 * p;
  map.chan[0] = {7, true, 0, 0, 0, 0};
  map.elec[7] = {40, 200, 1000, 0xFFFFFF, true};
  const MapDerived derived = derive(map);
  std::array<int, kNumChannels> streams{};
  const PassResult first = frame.pass(map, derived, coefs, streams, 1, 0);
  const PassResult second = frame.pass(map, derived, coefs, streams, 2, 0);
  h.expect(first.chan[0].re == 65536 && first.chan[0].im == 0, "filterbank result (65536, 0)");
  h.expect(first.chan[0].env == 28672 && second.chan[0].env == 43008, "envelope 28672 then 43008");
  h.expect(first.chan[0].level == 180 && second.chan[0].level == 200, "levels 180 then 200");
  h.expect(first.list[0].valid && first.list[0].electrode == 7 && first.count == 1, "CIS list holds electrode 7");

  // the whole model on a hand-worked stream, and the same stream with one fault each
  long stim_scored = 0;
  const int clean = run_stream(Fault::kNone, &stim_scored);
  // slots 73 to 92 hold the frames from the release on, four pulses in every six slots
  std::printf("reference_selftest: %d mismatches on the hand-worked stream, %ld STIM frames scored\n", clean,
              stim_scored);
  h.expect(clean == 0, "reference model accepts the hand-worked stream");
  h.expect(stim_scored == 14, "the hand-worked stream has 14 STIM frames from the release to slot 92");
  h.expect(run_stream(Fault::kLevel) > 0, "a level one step off is a mismatch");
  h.expect(run_stream(Fault::kExtraPulse) > 0, "a pulse in an idle CIS slot is a mismatch");
  h.expect(run_stream(Fault::kLateRelease) > 0, "mute_o falling one cycle late is a mismatch");
  h.expect(run_stream(Fault::kWrongOrder) > 0, "two pulses swapped in the stimulation order is a mismatch");
  h.expect(run_stream(Fault::kRecordArgument) > 0, "MapRejected in place of MapAccepted is a mismatch");
  h.expect(run_stream(Fault::kRecordTime) > 0, "MapAccepted two slots late is a mismatch");
  h.expect(run_stream(Fault::kRecordMissing) > 0, "a log read empty of MapAccepted is a mismatch");
  h.expect(run_stream(Fault::kIrqEarly) > 0, "irq_o high before the verdict is a mismatch");
  h.expect(run_stream(Fault::kIrqStuck) > 0, "irq_o high after MAP_DONE is cleared is a mismatch");
  h.expect(run_lock(70) == 0, "LinkLocked at TIMESTAMP 70 after the hand-worked back frames");
  h.expect(run_lock(69) > 0, "LinkLocked a slot early is a mismatch");
  resampler_case(h);
  return 0;
}

}  // namespace blw
