// Fault injection into the SRAM models and the map bank registers
#include "fault_inject.h"

#include <vector>

#include "svdpi.h"
#include "vpi_user.h"

// Weak, so that the harness still links against a design without the export and the test can say so
extern "C" void flip_bit(int addr, int bit) __attribute__((weak));

namespace blw {

const RamScope kCoefRam = {"coefficient RAM", "TOP.blw_top.u_filterbank.u_coef.u_ram.g_macro_2k.u_macro", 1536, 64};
const RamScope kHistRam = {"history RAM", "TOP.blw_top.u_filterbank.u_hist.u_ram.g_macro_1k.u_macro", 1024, 32};

namespace {

constexpr int kBankWords = 128;

// The banks are public only through the harness's Verilator configuration, so the RTL stays free of hooks
vpiHandle bank_handle(const std::string& model, int bank, std::string& reason) {
  const std::string name = model + ".blw_top.u_control.u_banks.bank" + std::to_string(bank & 1) + "_q";
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
  if (!handle) reason = "no VPI handle for " + name;
  else if (vpi_get(vpiSize, handle) != kBankWords * 32) reason = name + " is not " + std::to_string(kBankWords * 32) + " bits";
  else return handle;
  return nullptr;
}

bool read_bank(vpiHandle handle, std::vector<s_vpi_vecval>& words) {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  if (!value.value.vector) return false;
  words.assign(value.value.vector, value.value.vector + kBankWords);
  return true;
}

}  // namespace

namespace {
long flips_done = 0;
}  // namespace

long ram_flips() { return flips_done; }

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
  ++flips_done;
  return true;
}

bool read_map_word(const std::string& model, int bank, int word, uint32_t& value, std::string& reason) {
  vpiHandle handle = bank_handle(model, bank, reason);
  if (!handle) return false;
  std::vector<s_vpi_vecval> words;
  if (!read_bank(handle, words)) {
    reason = "VPI read of the bank failed";
    return false;
  }
  value = words[word & (kBankWords - 1)].aval;
  return true;
}

bool write_map_word(const std::string& model, int bank, int word, uint32_t value, std::string& reason) {
  vpiHandle handle = bank_handle(model, bank, reason);
  if (!handle) return false;
  std::vector<s_vpi_vecval> words;
  if (!read_bank(handle, words)) {
    reason = "VPI read of the bank failed";
    return false;
  }
  words[word & (kBankWords - 1)].aval = value;
  words[word & (kBankWords - 1)].bval = 0;
  s_vpi_value put;
  put.format = vpiVectorVal;
  put.value.vector = words.data();
  vpi_put_value(handle, &put, nullptr, vpiNoDelay);

  uint32_t check = 0;
  if (!read_map_word(model, bank, word, check, reason)) return false;
  if (check != value) {
    reason = "the bank word did not take the VPI write";
    return false;
  }
  return true;
}

bool flip_map_bit(const std::string& model, int bank, int word, int bit, std::string& reason) {
  uint32_t value = 0;
  if (!read_map_word(model, bank, word, value, reason)) return false;
  return write_map_word(model, bank, word, value ^ (1u << (bit & 31)), reason);
}

}  // namespace blw
