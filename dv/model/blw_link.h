// Forward and back-telemetry frame formats
#pragma once

#include <cstdint>
#include <vector>

#include "blw_crc.h"

namespace blw {

constexpr int kSlotCycles = 2560;
constexpr int kChipCycles = 20;
constexpr int kBitCycles = 40;
constexpr int kFrameChips = 128;
constexpr int kSyncLength = 16;
constexpr uint16_t kSyncChips = 0xE355;
constexpr int kGuardChips = 8;
constexpr int kFrameStartPhase = 8;
constexpr int kBtChipCycles = 160;
constexpr int kBtFrameChips = 96;
constexpr int kNumElectrodes = 24;
constexpr int kNumChannels = 24;

enum FrameKind { kFrameIdle = 0, kFrameStim = 1, kFrameCmd = 2 };
enum CmdOpcode { kCmdNop = 0, kCmdRelock = 1, kCmdStatusPoll = 2, kCmdMeasSetup = 3 };
enum BtKind { kBtStatus = 0, kBtAck = 1, kBtImpedance = 2, kBtRelockAck = 3 };

struct FwdFrame {
  uint64_t start_cycle = 0;
  long slot = 0;
  bool manchester_ok = true;
  bool crc_ok = false;
  int nibble = 0;
  uint64_t body = 0;
  uint16_t crc = 0;
  bool mute_at_start = false;

  bool first_slot() const { return (nibble >> 3) & 1; }
  int kind() const { return nibble & 3; }
  int type_reserved() const { return (nibble >> 2) & 1; }

  int electrode() const { return static_cast<int>((body >> 31) & 0x1F); }
  int level() const { return static_cast<int>((body >> 23) & 0xFF); }
  int phase_width() const { return static_cast<int>((body >> 15) & 0xFF); }
  int phase_gap() const { return static_cast<int>((body >> 7) & 0xFF); }
  int polarity() const { return static_cast<int>((body >> 6) & 1); }
  int stim_reserved() const { return static_cast<int>(body & 0x3F); }

  int cmd_seq() const { return static_cast<int>((body >> 32) & 0xF); }
  int cmd_opcode() const { return static_cast<int>((body >> 28) & 0xF); }
  int cmd_arg() const { return static_cast<int>((body >> 4) & 0xFFFFFF); }
  int cmd_reserved() const { return static_cast<int>(body & 0xF); }
};

inline uint64_t stim_body(int electrode, int level, int width, int gap, int polarity = 0) {
  return (static_cast<uint64_t>(electrode & 0x1F) << 31) | (static_cast<uint64_t>(level & 0xFF) << 23) |
         (static_cast<uint64_t>(width & 0xFF) << 15) | (static_cast<uint64_t>(gap & 0xFF) << 7) |
         (static_cast<uint64_t>(polarity & 1) << 6);
}

inline uint64_t cmd_body(int seq, int opcode, int arg) {
  return (static_cast<uint64_t>(seq & 0xF) << 32) | (static_cast<uint64_t>(opcode & 0xF) << 28) |
         (static_cast<uint64_t>(arg & 0xFFFFFF) << 4);
}

inline void push_manchester(std::vector<uint8_t>& chips, uint64_t value, int nbits) {
  for (int i = nbits - 1; i >= 0; --i) {
    const int bit = static_cast<int>((value >> i) & 1);
    chips.push_back(static_cast<uint8_t>(bit));
    chips.push_back(static_cast<uint8_t>(!bit));
  }
}

inline void push_sync(std::vector<uint8_t>& chips) {
  for (int i = kSyncLength - 1; i >= 0; --i) chips.push_back((kSyncChips >> i) & 1);
}

// 128 chips: sync, then type, body and CRC-16 Manchester coded
inline std::vector<uint8_t> encode_forward(int nibble, uint64_t body) {
  const uint64_t head = (static_cast<uint64_t>(nibble & 0xF) << 36) | (body & 0xFFFFFFFFFull);
  std::vector<uint8_t> chips;
  push_sync(chips);
  push_manchester(chips, head, 40);
  push_manchester(chips, crc16_bits(head, 40), 16);
  return chips;
}

// chips holds the 112 data chips after sync
inline FwdFrame decode_forward(const uint8_t* chips) {
  FwdFrame frame;
  uint64_t bits = 0;
  for (int i = 0; i < 56; ++i) {
    const int a = chips[2 * i];
    const int b = chips[2 * i + 1];
    if (a == b) frame.manchester_ok = false;
    bits = (bits << 1) | static_cast<uint64_t>(a & 1);
  }
  const uint64_t head = bits >> 16;
  frame.crc = static_cast<uint16_t>(bits & 0xFFFF);
  frame.nibble = static_cast<int>((head >> 36) & 0xF);
  frame.body = head & 0xFFFFFFFFFull;
  frame.crc_ok = frame.manchester_ok && crc16_bits(head, 40) == frame.crc;
  return frame;
}

inline uint32_t back_head(int kind, int seq, int payload) {
  return (static_cast<uint32_t>(kind & 0xF) << 20) | (static_cast<uint32_t>(seq & 0xF) << 16) |
         static_cast<uint32_t>(payload & 0xFFFF);
}

// 96 chips: sync, then kind, seq, payload and CRC-16 Manchester coded
inline std::vector<uint8_t> encode_back(int kind, int seq, int payload) {
  const uint32_t head = back_head(kind, seq, payload);
  std::vector<uint8_t> chips;
  push_sync(chips);
  push_manchester(chips, head, 24);
  push_manchester(chips, crc16_bits(head, 24), 16);
  return chips;
}

}  // namespace blw
