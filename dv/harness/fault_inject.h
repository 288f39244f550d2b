// Fault injection into the SRAM models and the map bank registers
#pragma once

#include <cstdint>
#include <string>

namespace blw {

// Scope names of the RAM macro models under TOP, from blw_top and the RAM wrappers
struct RamScope {
  const char* name;
  const char* scope;
  int words;
  int bits;
};

extern const RamScope kCoefRam;
extern const RamScope kHistRam;

// Returns false with a reason when the scope, the export or the register is missing
bool flip_ram_bit(const RamScope& ram, int address, int bit, std::string& reason);
// RAM bits flipped so far, so the harness can tell the model that corrections can be logged
long ram_flips();
bool read_map_word(const std::string& model, int bank, int word, uint32_t& value, std::string& reason);
bool write_map_word(const std::string& model, int bank, int word, uint32_t value, std::string& reason);
bool flip_map_bit(const std::string& model, int bank, int word, int bit, std::string& reason);

}  // namespace blw
