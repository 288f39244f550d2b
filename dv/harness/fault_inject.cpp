// Fault injection through the SRAM models' DPI exports
#include "fault_inject.h"

#include "svdpi.h"

// Weak, so that the harness still links against a design without the export and the test can say so
extern "C" void flip_bit(int addr, int bit) __attribute__((weak));
extern "C" void map_flip_bit(int bank, int word, int bit) __attribute__((weak));

namespace blw {

const RamScope kCoefRamLow = {"coefficient RAM, words 0..2047", "TOP.blw_top.u_filterbank.u_coef.u_ram.g_macro_3k.u_low", 2048, 64};
const RamScope kCoefRamHigh = {"coefficient RAM, words 2048..3071", "TOP.blw_top.u_filterbank.u_coef.u_ram.g_macro_3k.u_high", 1024, 64};
const RamScope kHistRam = {"history RAM", "TOP.blw_top.u_filterbank.u_hist.u_ram.g_macro_1k.u_macro", 1024, 32};
const char* kMapBankScope = "TOP.blw_top.u_control.u_banks";

bool flip_ram_bit(const RamScope& ram, int address, int bit, std::string& reason) {
  if (!flip_bit) {
    reason = "the design exports no flip_bit";
    return false;
  }
  svScope scope = svGetScopeFromName(ram.scope);
  if (!scope) {
    reason = std::string("no scope ") + ram.scope;
    return false;
  }
  svSetScope(scope);
  flip_bit(address, bit);
  return true;
}

bool flip_map_bit(int bank, int word, int bit, std::string& reason) {
  if (!map_flip_bit) {
    reason = "the design exports no map_flip_bit";
    return false;
  }
  svScope scope = svGetScopeFromName(kMapBankScope);
  if (!scope) {
    reason = std::string("no scope ") + kMapBankScope;
    return false;
  }
  svSetScope(scope);
  map_flip_bit(bank, word, bit);
  return true;
}

}  // namespace blw
