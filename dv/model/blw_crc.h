// Link and map CRCs
#pragma once

#include <cstddef>
#include <cstdint>

namespace blw {

inline uint16_t crc16_step(uint16_t crc, int bit) {
  const int feedback = ((crc >> 15) & 1) ^ (bit & 1);
  crc = static_cast<uint16_t>(crc << 1);
  if (feedback) crc ^= 0x1021;
  return crc;
}

// MSB first over the low nbits of value
inline uint16_t crc16_bits(uint64_t value, int nbits) {
  uint16_t crc = 0xFFFF;
  for (int i = nbits - 1; i >= 0; --i) crc = crc16_step(crc, static_cast<int>((value >> i) & 1));
  return crc;
}

inline uint16_t crc16_bytes(const uint8_t* data, size_t length) {
  uint16_t crc = 0xFFFF;
  for (size_t i = 0; i < length; ++i)
    for (int b = 7; b >= 0; --b) crc = crc16_step(crc, (data[i] >> b) & 1);
  return crc;
}

inline uint32_t crc32_bytes(const uint8_t* data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; ++i) {
    crc ^= data[i];
    for (int b = 0; b < 8; ++b) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

}  // namespace blw
