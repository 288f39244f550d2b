// Top-level harness around blw_top
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vblw_top.h"
#include "acoustic.h"
#include "blw_link.h"
#include "blw_map.h"
#include "blw_tlm.h"
#include "implant.h"
#include "probe.h"
#include "sources.h"
#include "verilated.h"

namespace blw {

// cycle of the first rising edge in a list of (cycle, level) changes, -1 without one
inline long long first_rise(const std::vector<std::pair<uint64_t, int>>& edges) {
  for (auto& edge : edges)
    if (edge.second) return static_cast<long long>(edge.first);
  return -1;
}

// Register offsets and fields as the interface specification gives them
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegCtrl = 0x004,
  kRegStatus = 0x008,
  kRegIrqStatus = 0x00C,
  kRegIrqEnable = 0x010,
  kRegFaultStatus = 0x014,
  kRegFaultClear = 0x018,
  kRegMapCommit = 0x01C,
  kRegMapStatus = 0x020,
  kRegElecDisable = 0x024,
  kRegElecAutoDisable = 0x028,
  kRegWdogLoad = 0x02C,
  kRegWdogKick = 0x030,
  kRegTimestamp = 0x034,
  kRegFrameCount = 0x038,
  kRegCoefAddr = 0x040,
  kRegCoefData = 0x044,
  kRegStreamSel0 = 0x048,
  kRegStreamSel1 = 0x04C,
  kRegEventCount = 0x050,
  kRegEventTime = 0x054,
  kRegEventData = 0x058,
  kRegFaultTime = 0x060,
  kRegLinkStatus = 0x080,
  kRegCmdPush = 0x084,
  kRegCmdStatus = 0x088,
  kRegScrubCtrl = 0x08C,
  kRegScrubStatus = 0x090,
  kRegImpedance = 0x100,
  kRegMapStaging = 0x200,
  kRegMapActive = 0x400,
};

constexpr uint32_t kBlockId = 0x424C5731;
constexpr uint32_t kCommitKey = 0x434D4954;
constexpr uint32_t kCtrlRun = 1u << 0;
constexpr uint32_t kCtrlHostMute = 1u << 1;
constexpr uint32_t kCtrlSoftReset = 1u << 2;
constexpr uint32_t kStatusMapValid = 1u << 0;
constexpr uint32_t kStatusSwapPending = 1u << 1;
constexpr uint32_t kStatusMuted = 1u << 2;
constexpr uint32_t kStatusLinkLocked = 1u << 3;
constexpr uint32_t kStatusInitBusy = 1u << 4;
constexpr uint32_t kMapStatusBusy = 1u << 0;
constexpr uint32_t kMapStatusAccepted = 1u << 1;

enum FaultClass { kFaultRamDed = 0, kFaultMapCrc = 1, kFaultLoudness = 2, kFaultFramer = 3, kFaultWatchdog = 4, kFaultLinkLoss = 5 };
enum EventCode { kEvFaultRamDed = 0x80, kEvFaultMapCrc = 0x81, kEvFaultLoudness = 0x82, kEvFaultFramer = 0x83 };

// Every input of the block low, with the clock low and the reset asserted
inline void quiet_ports(Vblw_top& top) {
  top.clk_i = 0;
  top.rst_ni = 0;
  top.psel_i = 0;
  top.penable_i = 0;
  top.pwrite_i = 0;
  top.paddr_i = 0;
  top.pwdata_i = 0;
  top.pstrb_i = 0;
  top.pprot_i = 0;
  top.pdm_data_i = 0;
  top.i2s_sck_i = 0;
  top.i2s_ws_i = 0;
  top.i2s_sd_i = 0;
  top.bt_rx_i = 0;
}

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  int waits = 0;
  uint64_t done_cycle = 0;
};

struct TestAbort {
  std::string reason;
};

struct HarnessOptions {
  std::string test;
  uint32_t seed = 1;
  uint64_t max_cycles = 20000000;
  int max_apb_gap = 3;
  std::string out_dir = ".";
  bool verbose = false;
  std::string model_name = "TOP";
  std::vector<std::string> args;
};

// A model that follows the acoustic path can be told about a fault planted past its view
template <class M>
auto declare_acoustic_to(M& model, uint64_t cycle, int) -> decltype(model.declare_acoustic_outside(cycle), void()) {
  model.declare_acoustic_outside(cycle);
}
template <class M>
void declare_acoustic_to(M&, uint64_t, long) {}

class Harness {
 public:
  explicit Harness(const HarnessOptions& options);
  ~Harness();

  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t timeout);
  void run_slots(long slots) { run(static_cast<uint64_t>(slots) * kSlotCycles); }
  void hold_reset(int cycles);
  void release_reset();

  ApbResult apb(bool write, uint32_t address, uint32_t data, int strobe = 0xF, int gap = -1);
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data);
  void set_disable(uint32_t mask);
  // the causes of a mute that this test plants (OutsideCause bits), declared when it plants them
  void declare_outside_causes(unsigned causes, bool reaches_datapath = true) {
    reference.declare_outside_causes(causes, cycle, reaches_datapath);
  }
  // a forced acoustic sample, a patched acoustic map field or an error planted in the alignment
  // RAM or a fitted path
  void declare_acoustic_outside() { declare_acoustic_to(reference, cycle, 0); }

  bool boot();
  bool load_coefficients(const std::vector<uint32_t>& words, const std::vector<int>& streams);
  bool commit(const MapDesc& map, bool expect_accept = true, int* reason = nullptr);
  bool start_run(uint32_t extra_ctrl = 0);
  bool wait_for_stim(uint64_t timeout_cycles);

  void expect(bool condition, const std::string& what);
  void note(const std::string& text);
  int finish();
  void abort_test(const std::string& reason) { throw TestAbort{reason}; }
  bool mute_at(uint64_t cycle) const;
  long errors() const;
  long checks() const { return checks_ + safety.stats.checks; }
  std::string arg(const std::string& name, const std::string& fallback) const;

  HarnessOptions options;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vblw_top> top;
  uint64_t cycle = 0;
  std::mt19937 random;
  PdmPair pdm;
  I2sCodec i2s;
  // the receiver, its feedback paths to the capsules and the record of rcv_pdm_o and rcv_en_o
  AcousticLoop acoustic;
  // set by a test that turns the acoustic path on; otherwise rcv_en_o and rcv_pdm_o must stay low
  bool acoustic_on = false;
  // called in every cycle out of reset after the reference model, with rcv_pdm_o and rcv_en_o
  std::function<void(int bit, int enable)> on_receiver_ports;
  // applied to every map image before it is staged, for fields that the map description lacks
  std::function<void(MapImage&)> map_image_hook;
  LinkReceiver receiver;
  SafetyChecker safety;
  Scoreboard scoreboard;
  ReferenceModel reference;
  // the audio half of the reference model, for checks next to the probe
  AudioModel* audio = nullptr;
  std::unique_ptr<ProbeSubscription> probe_subscription;
  Implant implant;
  std::vector<FwdFrame> frames;
  std::vector<std::pair<uint64_t, int>> mute_edges;
  uint32_t ctrl_shadow = 0;
  uint32_t disable_shadow = 0;
  bool record_frames = true;
  // one digest of every input and output pin per slot, from the reset on
  bool record_pin_digest = false;
  std::vector<uint64_t> pin_digest;
  // A test announces a soft reset in this window. Only the one frame on the line when the
  // reset starts may then be cut or broken.
  uint64_t cut_allowed_from = 0;
  uint64_t cut_allowed_until = 0;
  void allow_cut_frame(uint64_t from, uint64_t until) {
    cut_allowed_from = from;
    cut_allowed_until = until;
    cut_taken_ = false;
    soft_reset_start_ = 0;
  }

 private:
  void on_frame(FwdFrame& frame);
  bool cut_allowed(uint64_t start);
  bool cut_taken_ = false;
  uint64_t soft_reset_start_ = 0;
  void drain_log_for_model();
  int last_mute_ = 0;
  long ram_flips_seen_ = 0;
  bool sampled_ready_ = false;
  bool sampled_error_ = false;
  uint32_t sampled_data_ = 0;
  long checks_ = 0;
  std::vector<std::string> failures_;
  bool in_reset_ = false;
  bool reset_taken_ = false;
  int design_errors_ = 0;
  uint64_t digest_ = 0;
};

}  // namespace blw
