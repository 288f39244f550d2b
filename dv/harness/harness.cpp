// Top-level harness around blw_top
#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>

#include "fault_inject.h"

// The audio comparison reads the testbench probe, which a netlist build does not bind
#if __has_include("audio_check.h") && !defined(BLW_NETLIST)
#include "audio_check.h"
#define BLW_AUDIO_CHECK 1
#endif

namespace blw {

// the first cycle of slot 0 follows the release of rst_ni through the two-stage reset synchronizer
constexpr uint64_t kResetToSlotZero = 2;

Harness::Harness(const HarnessOptions& opts) : options(opts), random(opts.seed), implant(opts.seed * 7919u + 13u) {
  context = std::make_unique<VerilatedContext>();
  std::vector<std::string> plusargs = {"blw_harness", "+verilator+seed+" + std::to_string(options.seed),
                                       "+verilator+rand+reset+2"};
  std::vector<const char*> argv;
  for (auto& text : plusargs) argv.push_back(text.c_str());
  context->commandArgs(static_cast<int>(argv.size()), argv.data());
  context->fatalOnError(false);
  context->errorLimit(1000);
  // registers hold random values until the first reset edge, so the checkers start after it
  context->assertOn(false);
  top = std::make_unique<Vblw_top>(context.get(), options.model_name.c_str());

  receiver.on_frame = [this](FwdFrame& frame) { on_frame(frame); };
  implant.verbose = options.verbose;
  receiver.on_cut = [this](uint64_t start) {
    expect(cut_allowed(start), "frame at cycle " + std::to_string(start) +
                                   " cut short, and it is not the one frame on the line when a soft reset starts");
  };
  pdm.source.kind = Source::kSilence;
  i2s.source.kind = Source::kSilence;
  acoustic.attach(pdm);

  quiet_ports(*top);
  top->eval();
  audio = reference.audio();
  probe_subscription = std::make_unique<ProbeSubscription>(
      [this](const ProbeEvent& event) { reference.probe(event.point, event.chan, event.a, event.b, cycle); });
  implant.on_back_frame = [this](uint32_t head, bool corrupted, uint64_t start) {
    reference.back_frame(head, corrupted, start);
  };
#ifdef BLW_AUDIO_CHECK
  audio_check_attach(*this);
#endif
}

Harness::~Harness() {
  if (top) top->final();
#if VM_COVERAGE
  // A test can build a second model for a reference run, so each model gets its own file
  static int coverage_files = 0;
  const std::string suffix = coverage_files == 0 ? "" : "_" + std::to_string(coverage_files);
  ++coverage_files;
  context->coveragep()->write(options.out_dir + "/coverage" + suffix + ".dat");
#endif
}

bool Harness::cut_allowed(uint64_t start) {
  if (cut_taken_ || soft_reset_start_ == 0 || start >= soft_reset_start_) return false;
  if (start < cut_allowed_from || start > cut_allowed_until) return false;
  cut_taken_ = true;
  return true;
}

bool Harness::mute_at(uint64_t at) const {
  int level = 0;
  for (auto& edge : mute_edges) {
    if (edge.first > at) break;
    level = edge.second;
  }
  return level != 0;
}

void Harness::on_frame(FwdFrame& frame) {
  frame.mute_at_start = frame.start_cycle > 0 && mute_at(frame.start_cycle - 1);
  const long offset = static_cast<long>(static_cast<int64_t>(frame.start_cycle - receiver.anchor_cycle)) -
                      (frame.slot - receiver.slot_base) * kSlotCycles;
  // A reset in the last chips of a frame leaves no quiet gap before the next frame, so
  // the receiver sees a CRC error instead of a cut. That frame is then the cut one, and
  // the implant discards it either way.
  const bool cut_by_reset = !frame.crc_ok && cut_allowed(frame.start_cycle);
  if (cut_by_reset)
    note("frame at cycle " + std::to_string(frame.start_cycle) + " broken by the announced reset");
  else
    safety.check(frame, offset);
  scoreboard.on_frame(frame);
  reference.on_frame(frame);
  implant.receive(frame, cycle);
  if (record_frames) frames.push_back(frame);
}

void Harness::step() {
  top->pdm_data_i = pdm.drive(cycle);
  top->bt_rx_i = implant.drive(cycle);
  i2s.step(cycle);
  top->i2s_sck_i = i2s.sck;
  top->i2s_ws_i = i2s.ws;
  top->i2s_sd_i = i2s.sd;

  // outputs are sampled just before the rising edge, with this cycle's inputs settled
  top->clk_i = 0;
  top->eval();
  sampled_ready_ = top->pready_o;
  sampled_error_ = top->pslverr_o;
  sampled_data_ = top->prdata_o;
  int receiver_bit = 0;
  int receiver_enable = 0;
  read_rcv_ports(*top, receiver_bit, receiver_enable);
  // Until the first edge with rst_ni low the flops hold their power-up values, which the
  // specification leaves open, so the receiver model hears silence there instead.
  if (reset_taken_)
    acoustic.clock(receiver_bit, receiver_enable, cycle);
  else
    acoustic.clock(0, 0, cycle);
  // Before the reset takes hold pdm_clk_o is a register at its power-up value, so a
  // microphone that followed it would start from a state that differs from run to run.
  if (!in_reset_) {
    pdm.observe_clock(top->pdm_clk_o, cycle);
    receiver.sample(top->link_tx_o, cycle);
    if (probe_hooks() & kHookFilterbankHold) reference.mac_hold(cycle);
    if (probe_hooks() & kHookEventStall) reference.event_stall(cycle);
    if (ram_flips() != ram_flips_seen_) {
      ram_flips_seen_ = ram_flips();
      reference.declare_log_open(cycle);
    }
    if (implant.options.coil_off || implant.options.telemetry_loss) reference.back_line_off(cycle);
    reference.clock(cycle, top->mute_o, top->irq_o, top->pdm_data_i, top->i2s_sck_i, top->i2s_ws_i, top->i2s_sd_i);
    if (on_receiver_ports) on_receiver_ports(receiver_bit, receiver_enable);
  }
  if (top->mute_o != last_mute_) {
    last_mute_ = top->mute_o;
    mute_edges.push_back({cycle, last_mute_});
  }

  if (record_pin_digest && cycle > 1) {
    const uint64_t inputs = static_cast<uint64_t>(top->pdm_data_i) | top->bt_rx_i << 1 | top->i2s_sck_i << 2 |
                            top->i2s_ws_i << 3 | top->i2s_sd_i << 4 | top->psel_i << 5 | top->penable_i << 6 |
                            top->pwrite_i << 7 | static_cast<uint64_t>(top->paddr_i) << 8 |
                            static_cast<uint64_t>(top->pwdata_i) << 20 | static_cast<uint64_t>(top->pstrb_i) << 52 |
                            static_cast<uint64_t>(top->rst_ni) << 56;
    const uint64_t outputs = static_cast<uint64_t>(top->pdm_clk_o) | top->link_tx_o << 1 | top->mute_o << 2 |
                             top->irq_o << 3 | top->pready_o << 4 | top->pslverr_o << 5 |
                             static_cast<uint64_t>(top->prdata_o) << 6 | static_cast<uint64_t>(receiver_bit) << 38 |
                             static_cast<uint64_t>(receiver_enable) << 39;
    for (uint64_t value : {inputs, outputs}) digest_ ^= value + 0x9E3779B97F4A7C15ull + (digest_ << 6) + (digest_ >> 2);
    if (cycle % kSlotCycles == 0) {
      pin_digest.push_back(digest_);
      digest_ = 0;
    }
  }
  context->timeInc(1);
  top->clk_i = 1;
  top->eval();
  context->timeInc(1);
  ++cycle;
  if (!top->rst_ni) reset_taken_ = true;

  if (context->errorCount() != design_errors_) {
    design_errors_ = context->errorCount();
    failures_.push_back("assertion or $error in the design at cycle " + std::to_string(cycle));
    if (design_errors_ <= 20)
      std::printf("ERROR: assertion or $error in the design at cycle %llu\n", static_cast<unsigned long long>(cycle));
  }
  if (context->gotFinish()) abort_test("$finish called inside the design");
  if (cycle >= options.max_cycles) abort_test("cycle watchdog expired at " + std::to_string(cycle));
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t timeout) {
  const uint64_t end = cycle + timeout;
  while (cycle < end) {
    if (done()) return true;
    step();
  }
  return done();
}

void Harness::hold_reset(int cycles) {
  in_reset_ = true;
  top->rst_ni = 0;
  top->psel_i = 0;
  top->penable_i = 0;
  run(2);
  context->assertOn(true);
  run(static_cast<uint64_t>(std::max(0, cycles - 2)));
}

// the next step after this is the first cycle out of reset
void Harness::release_reset() {
  top->rst_ni = 1;
  in_reset_ = false;
  receiver.resync();
  reference.block_reset(cycle + kResetToSlotZero);
  scoreboard.finish();
  safety.reset_history();
}

ApbResult Harness::apb(bool write_access, uint32_t address, uint32_t data, int strobe, int gap) {
  const int idle = gap >= 0 ? gap : std::uniform_int_distribution<int>(0, options.max_apb_gap)(random);
  top->psel_i = 0;
  top->penable_i = 0;
  run(static_cast<uint64_t>(idle));

  top->psel_i = 1;
  top->penable_i = 0;
  top->pwrite_i = write_access;
  top->paddr_i = address & 0xFFF;
  top->pwdata_i = write_access ? data : random();
  top->pstrb_i = write_access ? (strobe & 0xF) : 0;
  top->pprot_i = random() & 7;
  const long resets_before = reference.block_resets;
  step();

  // a read returns the value of its first access cycle, and every error is decided there
  ApbResult result;
  top->penable_i = 1;
  const uint64_t sample_cycle = cycle;
  if (!write_access) reference.access_started(address, sample_cycle);
  RegisterPrediction expected = reference.predict_read(address, sample_cycle);
  reference.predict_response(expected, write_access, address, data, strobe, sample_cycle);
  for (;;) {
    step();
    if (sampled_ready_) break;
    if (++result.waits > 8192) abort_test("APB access to 0x" + std::to_string(address) + " never completed");
  }
  result.data = sampled_data_;
  result.error = sampled_error_;
  result.done_cycle = cycle;
  // the datapath reset starts in the cycle after the write
  if (write_access && address == kRegCtrl && (data & kCtrlSoftReset) && !result.error) soft_reset_start_ = cycle;
  if (!in_reset_ && reference.block_resets == resets_before)
    reference.compare_access(expected, write_access, write_access ? data : result.data, result.error, result.waits,
                             sample_cycle);
  reference.apb(sample_cycle, write_access, address, data, result.error);
  if (!write_access) reference.apb_read(sample_cycle, address, result.data, result.error);
  top->psel_i = 0;
  top->penable_i = 0;
  return result;
}

uint32_t Harness::read(uint32_t address) {
  const ApbResult result = apb(false, address, 0);
  char text[96];
  std::snprintf(text, sizeof text, "read of 0x%03X completes without PSLVERR", address);
  expect(!result.error, text);
  return result.data;
}

void Harness::write(uint32_t address, uint32_t data) {
  const ApbResult result = apb(true, address, data);
  char text[96];
  std::snprintf(text, sizeof text, "write of 0x%08X to 0x%03X completes without PSLVERR", data, address);
  expect(!result.error, text);
  if (address == kRegCtrl) ctrl_shadow = data & ~kCtrlSoftReset;
}

void Harness::set_disable(uint32_t mask) {
  write(kRegElecDisable, mask);
  if (options.verbose) std::printf("NOTE: cycle %llu ELEC_DISABLE = 0x%06X\n", static_cast<unsigned long long>(cycle), mask);
  disable_shadow = mask;
  scoreboard.set_disable(mask, cycle);
  safety.disable_history.push_back({cycle, mask});
}

void Harness::expect(bool condition, const std::string& what) {
  ++checks_;
  if (condition) return;
  failures_.push_back(what);
  if (failures_.size() <= 30)
    std::printf("CHECK FAILED at cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
}

void Harness::note(const std::string& text) { std::printf("NOTE: %s\n", text.c_str()); }

long Harness::errors() const {
  return static_cast<long>(failures_.size() + safety.errors.size() + scoreboard.errors() + reference.errors());
}

std::string Harness::arg(const std::string& name, const std::string& fallback) const {
  const std::string prefix = "+" + name + "=";
  for (auto& text : options.args)
    if (text.rfind(prefix, 0) == 0) return text.substr(prefix.size());
  return fallback;
}

bool Harness::boot() {
  hold_reset(16);
  expect(!top->pready_o && !top->pslverr_o && !top->prdata_o && !top->irq_o && !top->pdm_clk_o &&
             !top->link_tx_o && top->mute_o,
         "outputs at their reset values while rst_ni is low");
  if (kTopHasRcvPorts) {
    int bit = 1;
    int enable = 1;
    read_rcv_ports(*top, bit, enable);
    expect(!bit && !enable, "rcv_pdm_o and rcv_en_o low while rst_ni is low");
  }
  release_reset();

  // the internal reset is released two cycles after rst_ni rises, and the next cycle may start a transfer
  run(2);
  const ApbResult first = apb(false, kRegId, 0, 0xF, 0);
  expect(!first.error && first.data == kBlockId && first.waits == 1,
         "ID read with its setup in the first cycle after reset is served in two access cycles");
  const ApbResult status = apb(false, kRegStatus, 0, 0xF, 0);
  char text[96];
  std::snprintf(text, sizeof text, "STATUS after reset shows only MUTED and INIT_BUSY (read 0x%X)", status.data);
  expect(!status.error && (status.data & ~kStatusInitBusy) == kStatusMuted, text);
  const ApbResult early_coef = apb(false, kRegCoefData, 0, 0xF, 0);
  if (status.data & kStatusInitBusy)
    expect(early_coef.error, "COEF_DATA refused while the RAMs are cleared");
  const ApbResult fault = apb(false, kRegFaultStatus, 0, 0xF, 0);
  std::snprintf(text, sizeof text, "FAULT_STATUS resets to 0x20, link lost (read 0x%X)", fault.data);
  expect(!fault.error && fault.data == 0x20, text);
  expect(!top->irq_o, "irq_o low after reset");

  // poll back to back, so the coefficient access falls right after the clearing ends
  bool ready = false;
  const uint64_t limit = cycle + 40000;
  while (!ready && cycle < limit) ready = !(apb(false, kRegStatus, 0, 0xF, 0).data & kStatusInitBusy);
  expect(ready, "RAM initialization ends within 40000 cycles");

  // review finding 6: a coefficient access right after initialization sees a zero word
  const ApbResult coef = apb(false, kRegCoefData, 0, 0xF, 0);
  expect(!coef.error && coef.data == 0, "coefficient word 0 reads zero right after initialization");
  expect(!(read(kRegFaultStatus) & 0x1F), "no sticky fault after initialization from random RAM contents");
  return ready;
}

bool Harness::load_coefficients(const std::vector<uint32_t>& words, const std::vector<int>& streams) {
  uint32_t select0 = 0;
  uint32_t select1 = 0;
  for (int c = 0; c < 24; ++c) {
    const uint32_t code = static_cast<uint32_t>(streams.empty() ? 0 : streams[c]) & 3u;
    if (c < 16) select0 |= code << (2 * c);
    else select1 |= code << (2 * (c - 16));
  }
  write(kRegStreamSel0, select0);
  write(kRegStreamSel1, select1);
  // taps 0 to 63 of each channel, channel * 64 + tap; the other 64 are their conjugates
  constexpr size_t kLoadWords = 24 * 64;
  expect(words.size() == kLoadWords, "coefficient set has 24 x 64 words");
  write(kRegCoefAddr, 0x80000000u);
  long refused = 0;
  for (size_t i = 0; i < words.size(); ++i) refused += apb(true, kRegCoefData, words[i]).error;
  expect(refused == 0, "every coefficient write accepted");

  // spot check by reading back a few words
  bool match = true;
  for (uint32_t address : {0u, 63u, 1000u, 1535u}) {
    if (address >= words.size()) continue;
    write(kRegCoefAddr, address);
    match = match && read(kRegCoefData) == words[address];
  }
  expect(match, "coefficient words read back as written");
  return refused == 0 && match;
}

bool Harness::commit(const MapDesc& map, bool expect_accept, int* reason) {
  const std::string model_reason = check_map(map);
  if (expect_accept && !model_reason.empty()) abort_test("test built an invalid map: " + model_reason);
  MapImage image = build_image(map);
  if (map_image_hook) map_image_hook(image);
  for (int i = 0; i < kMapWords; ++i) write(kRegMapStaging + 4u * i, image[i]);
  write(kRegMapCommit, kCommitKey);
  const uint64_t commit_cycle = cycle;
  if (options.verbose)
    std::printf("NOTE: cycle %llu commit of a %s map, %d channels, F = %d, P = %d\n",
                static_cast<unsigned long long>(cycle), map.strategy == kCis ? "CIS" : "n-of-m", derive(map).chan_count,
                map.frame_slots, derive(map).pulses_per_frame);
  // known to the scoreboard at once, because its frames may close before the check result is polled
  scoreboard.add_map(map, commit_cycle);
  uint32_t status = 0;
  const bool done = run_until(
      [&] {
        status = read(kRegMapStatus);
        return !(status & kMapStatusBusy);
      },
      100000);
  expect(done, "map check finishes");
  const bool accepted = status & kMapStatusAccepted;
  if (reason) *reason = static_cast<int>((status >> 2) & 0x1F);
  expect(accepted == expect_accept, expect_accept ? "map accepted" : "map rejected");
  if (!accepted) scoreboard.drop_last_map();
  if (accepted) {
    safety.maps.push_back(map);
    safety.map_cycles.push_back(commit_cycle);
  }
  return accepted;
}

bool Harness::start_run(uint32_t extra_ctrl) {
  write(kRegCtrl, kCtrlRun | extra_ctrl);
  return true;
}

bool Harness::wait_for_stim(uint64_t timeout_cycles) {
  const long before = safety.stats.stim;
  return run_until([&] { return safety.stats.stim > before; }, timeout_cycles);
}

// Reads the log empty at the end of a test, so that every record it holds is compared with the
// model, also in tests that never read it
void Harness::drain_log_for_model() {
  if (errors() != 0 || in_reset_ || !reference.active()) return;
  try {
    const int count = static_cast<int>(apb(false, kRegEventCount, 0).data & 0x3F);
    for (int i = 0; i < count; ++i) {
      apb(false, kRegEventTime, 0);
      apb(false, kRegEventData, 0);
    }
  } catch (const TestAbort& abort) {
    expect(false, "final read of the event log: " + abort.reason);
  }
}

int Harness::finish() {
  drain_log_for_model();
  if (!acoustic_on) {
    if (kTopHasRcvPorts) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "rcv_en_o and rcv_pdm_o stay low with the acoustic path off (high for %ld and %ld cycles, "
                    "first rise of rcv_en_o at cycle %lld)",
                    acoustic.receiver.cycles_enabled, acoustic.receiver.bits_while_disabled,
                    first_rise(acoustic.receiver.enable_edges));
      expect(acoustic.receiver.cycles_enabled == 0 && acoustic.receiver.bits_while_disabled == 0, text);
    } else {
      note("the top has no receiver ports, so rcv_en_o and rcv_pdm_o are not checked");
    }
  }
#ifdef BLW_AUDIO_CHECK
  audio_check_finish(*this);
#else
  std::printf("NOTE: netlist build without the testbench probe, so audio samples and pass stages are not compared\n");
#endif
  scoreboard.finish();
  if (arg("dump_frames", "0") == "1") {
    FILE* file = std::fopen((options.out_dir + "/frames.csv").c_str(), "w");
    if (file) {
      std::fprintf(file, "start_cycle,slot,kind,first_slot,electrode,level,width,gap,muted,cmd_seq,cmd_opcode\n");
      for (auto& frame : frames)
        std::fprintf(file, "%llu,%ld,%d,%d,%d,%d,%d,%d,%d,%d,%d\n", static_cast<unsigned long long>(frame.start_cycle),
                     frame.slot, frame.kind(), frame.first_slot(), frame.electrode(), frame.level(), frame.phase_width(),
                     frame.phase_gap(), frame.mute_at_start, frame.cmd_seq(), frame.cmd_opcode());
      std::fclose(file);
    }
  }
  const long total_checks = checks();
  std::printf("SUMMARY %s seed %u: cycles %llu, frames %ld (stim %ld, idle %ld, cmd %ld), playing frames %ld, "
              "scored levels %ld (worst %.2f steps outside the model range), overlaps %ld, rate violations %ld, "
              "worst frame start off the slot grid %d cycles, checks %ld, errors %ld\n",
              options.test.c_str(), options.seed, static_cast<unsigned long long>(cycle), receiver.frames,
              safety.stats.stim, safety.stats.idle, safety.stats.cmd, scoreboard.playing_frames,
              scoreboard.levels_scored, scoreboard.level_worst, safety.stats.overlaps,
              safety.stats.rate_violations + safety.stats.interval_violations, safety.stats.worst_grid_offset,
              total_checks, errors());
  reference.finish();
  if (reference.external_causes())
    std::printf("NOTE: the model accepted mute edges and link states from causes outside it (faults, link loss, "
                "watchdog), so mute timing is scored by rule only in this test\n");
  std::printf("MODEL %s seed %u: frames compared %ld (stim %ld), stim frames with the level left open %ld, "
              "model samples %ld, hypotheses forked %ld, dropped %ld, mismatches %d; probe: %ld passes and %ld "
              "filterbank inputs compared, %ld stage and %ld input differences\n",
              options.test.c_str(), options.seed, reference.frames_compared, reference.stim_compared,
              reference.frames_level_free, reference.samples, reference.forks, reference.hypotheses_dropped,
              reference.errors(), reference.passes_compared, reference.inputs_compared, reference.stage_mismatches,
              reference.input_mismatches);
  std::printf("MODEL LOG %s seed %u: records read %ld, compared with a prediction %ld (matched %ld, possibly dropped %ld), "
              "fault records of planted faults %ld, codes not predicted %ld; irq_o compared in %ld cycles, open in %ld, "
              "mismatches %ld; link model %ld frames decided, %ld locks, %ld losses\n",
              options.test.c_str(), options.seed, reference.records_read, reference.records_checked,
              reference.records_matched(), reference.records_possibly_dropped(), reference.records_declared,
              reference.records_unchecked, reference.irq_cycles_checked(), reference.irq_cycles_open(),
              reference.irq_mismatches, reference.supervisor().frames_decided, reference.supervisor().locks,
              reference.supervisor().losses);
  std::string host = "MODEL HOST " + options.test + " seed " + std::to_string(options.seed) + ": responses compared " +
                     std::to_string(reference.responses.compared) + " (matched " + std::to_string(reference.responses.matched) +
                     "), access cycles " + std::to_string(reference.wait_states.compared) + " (matched " +
                     std::to_string(reference.wait_states.matched) + "), log level " + std::to_string(reference.log_level.compared) + " (" +
                     std::to_string(reference.log_level.matched) + "), log order " + std::to_string(reference.log_order.compared) +
                     " (" + std::to_string(reference.log_order.matched) + "), command slots " +
                     std::to_string(reference.supervisor().command_slots_checked) + " (" +
                     std::to_string(reference.supervisor().command_slots_checked - reference.command_slot_errors) +
                     "), reads";
  for (auto& entry : reference.reads)
    host += " " + entry.first + " " + std::to_string(entry.second.compared) + " (" + std::to_string(entry.second.matched) + ")";
  std::printf("%s\n", host.c_str());
  std::map<std::string, long> cover = scoreboard.cover;
  for (auto& entry : reference.cover) cover[entry.first] += entry.second;
  cover["CMD frame RELOCK"] += implant.relock_commands;
  cover["CMD frame host command"] += implant.commands_received - implant.relock_commands;
  cover["command repeated by retry"] += implant.duplicates;
  cover["back frame corrupted"] += implant.back_errors_injected;
  cover["frame cut by a reset"] += receiver.cut_frames;
  cover["mute edge"] += static_cast<long>(mute_edges.size());
  for (auto& entry : cover)
    if (entry.second) std::printf("COVER %s: %ld\n", entry.first.c_str(), entry.second);
  const bool pass = errors() == 0 && total_checks > 0;
  if (!pass && total_checks == 0) std::printf("no check ran\n");
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", options.test.c_str());
  return pass ? 0 : 1;
}

}  // namespace blw
