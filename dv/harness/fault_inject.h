// Fault injection through the SRAM models' DPI exports
#pragma once

#include <string>

namespace blw {

// Scope names of the RAM macro models under TOP, from blw_top and the RAM wrappers
struct RamScope {
  const char* name;
  const char* scope;
  int words;
  int bits;
};

extern const RamScope kCoefRamLow;
extern const RamScope kCoefRamHigh;
extern const RamScope kHistRam;
extern const char* kMapBankScope;

// Returns false with a reason when the scope or the export is missing
bool flip_ram_bit(const RamScope& ram, int address, int bit, std::string& reason);
bool flip_map_bit(int bank, int word, int bit, std::string& reason);

}  // namespace blw
