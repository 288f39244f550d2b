// Two blocks, one per ear, joined through a modem model on their binaural ports
#include "binaural.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "blw_audio_model.h"
#include "blw_crc.h"
#include "fault_inject.h"
#include "probe.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace blw {

namespace {

BinSide*& current_side() {
  static BinSide* side = nullptr;
  return side;
}

template <class T>
auto read_bin_tx(const T& top, int) -> decltype(static_cast<int>(top.bin_tx_o)) {
  return top.bin_tx_o;
}
template <class T>
int read_bin_tx(const T&, long) {
  return 0;
}
template <class T>
auto drive_bin_rx(T& top, int value, int) -> decltype(top.bin_rx_i = 0, void()) {
  top.bin_rx_i = static_cast<uint8_t>(value);
}
template <class T>
void drive_bin_rx(T&, int, long) {}

constexpr int kChip = 20;
constexpr double kUnitsPerCycle = 1e6;

}  // namespace

}  // namespace blw

// Called by the binaural probe inside the clock edge of whichever block is being stepped
extern "C" void blw_bin_probe(int kind, long long a, long long b, long long c) {
  blw::BinSide* side = blw::current_side();
  if (!side) return;
  if (kind == 0) {
    blw::BinTick tick;
    tick.cycle = side->cycle;
    tick.shared_count = static_cast<uint32_t>(a & 0xFFFFFFFFll);
    tick.count_valid = (a >> 32) & 1;
    tick.linked_atten = static_cast<uint32_t>(b & 0xFFFFFFFFll);
    tick.sample_index = static_cast<int>((b >> 32) & 0xF);
    tick.link_active = (b >> 40) & 1;
    tick.remote_atten = static_cast<uint32_t>(c);
    side->ticks.push_back(tick);
  } else if (kind == 1) {
    side->agc_samples.push_back({side->cycle, static_cast<int>(a)});
  }
}

namespace blw {

BinSide* bin_side_in_edge() { return current_side(); }

// Free-running codec

void FreeI2sCodec::update(double seconds) {
  const double half = bit_seconds / (2.0 * (1.0 + ppm * 1e-6));
  const long target = static_cast<long>(std::floor(seconds / half));
  while (half_periods < target) {
    ++half_periods;
    sck = !sck;
    if (sck) continue;
    const int position = static_cast<int>(bit_index % 64);
    ws = position >= 32 ? 1 : 0;
    const int slot_bit = (position + 63) % 32;
    if (position % 32 == 1) {
      const double at = static_cast<double>(half_periods) * half;
      word = static_cast<int32_t>(std::lround(std::clamp(source.value(at), -1.0, 0.9999999) * 8388607.0));
      if (position == 1) {
        sent_seconds.push_back(at);
        sent_left.push_back(word);
      }
    }
    sd = slot_bit < 24 ? (word >> (23 - slot_bit)) & 1 : 0;
    ++bit_index;
  }
}

// One block

BinSide::BinSide(BinPair& owner, int side_index, const std::string& side_name, uint32_t seed)
    : pair(owner), index(side_index), name(side_name), random(seed), implant(seed * 7919u + 13u) {
  context = std::make_unique<VerilatedContext>();
  std::vector<std::string> plusargs = {"blw_harness", "+verilator+seed+" + std::to_string(seed),
                                       "+verilator+rand+reset+" + owner.h.arg("rand_reset", "2")};
  std::vector<const char*> argv;
  for (auto& text : plusargs) argv.push_back(text.c_str());
  context->commandArgs(static_cast<int>(argv.size()), argv.data());
  context->fatalOnError(false);
  // a checker that fires in every slot would end the run at the usual limit before the
  // figures are taken, so the run goes on and every failure still fails the test
  context->errorLimit(1 << 30);
  context->assertOn(false);
  top = std::make_unique<Vblw_top>(context.get(), name.c_str());

  pdm.source.kind = Source::kSilence;
  i2s.source.kind = Source::kSilence;
  acoustic.attach(pdm);
  model.label = name;
  model.audio()->on_sample = [this](const AudioSample& sample) {
    atten_by_slot_[sample.slot] = sample.atten;
    if (atten_by_slot_.size() > 64) atten_by_slot_.erase(atten_by_slot_.begin());
  };
  timebase.debug = std::getenv("BLW_GRID_DEBUG") != nullptr;
  implant.on_back_frame = [this](uint32_t head, bool corrupted, uint64_t start) {
    if (model_live) model.back_frame(head, corrupted, grid_cycle(start));
  };
  receiver.on_frame = [this](FwdFrame& frame) {
    check_frame_phase(frame.start_cycle, "forward");
    if (model_live) {
      FwdFrame on_grid = frame;
      on_grid.start_cycle = grid_cycle(frame.start_cycle);
      model.on_frame(on_grid);
    }
    safety.check(frame, 0);
    implant.receive(frame, cycle);
    frames.push_back(frame);
  };
  own_line.on_frame = [this](FwdFrame& frame) {
    check_frame_phase(frame.start_cycle, "binaural");
    BinSeen seen;
    seen.start_cycle = frame.start_cycle;
    seen.start_time = pair.time_of(index, frame.start_cycle);
    seen.strobe_cycle = cycle;
    seen.good = frame.crc_ok;
    seen.fields = bin_unpack((static_cast<uint64_t>(frame.nibble) << 36) | frame.body);
    own_frames.push_back(seen);
    compare_bin_frame(seen);
  };
  far_line.on_frame = [this](FwdFrame& frame) {
    BinSeen seen;
    seen.start_cycle = frame.start_cycle;
    seen.start_time = pair.time_of(index, frame.start_cycle);
    // the block decides the same chip two cycles later, behind its synchronizer
    seen.strobe_cycle = cycle + 2;
    // the receiver here samples the last chip 10 cycles after it starts
    seen.block_strobe_cycle = cycle - 10 + 17;
    seen.good = frame.crc_ok;
    seen.fields = bin_unpack((static_cast<uint64_t>(frame.nibble) << 36) | frame.body);
    seen.model_good = seen.good;
    far_frames.push_back(seen);
    far_waiting_.push_back(far_frames.size() - 1);
  };

  quiet_ports(*top);
  drive_bin_rx(*top, 0, 0);
  top->eval();
}

BinSide::~BinSide() {
  if (top) top->final();
#if VM_COVERAGE
  // A test can build several pairs, so every block gets its own numbered file. The numbers
  // start at 100, clear of the files the single-block harness numbers from 1.
  static int coverage_files = 100;
  context->coveragep()->write(pair.h.options.out_dir + "/coverage_" + std::to_string(coverage_files++) + ".dat");
#endif
}

int BinSide::bin_tx() const { return read_bin_tx(*top, 0); }

void BinSide::edge(int64_t time, int rx_line) {
  current_side() = this;
  // The runtime counts $error and $finish in the thread's context, which is the last one
  // built, so every edge names its own context and puts the previous one back after.
  VerilatedContext* const thread_context = Verilated::threadContextp();
  Verilated::threadContextp(context.get());
  last_edge_time = time;
  top->pdm_data_i = pdm.drive(cycle);
  top->bt_rx_i = implant.drive(cycle);
  if (use_free_codec) {
    free_codec.update(static_cast<double>(time) / kUnitsPerCycle / kClockHz);
    top->i2s_sck_i = free_codec.sck;
    top->i2s_ws_i = free_codec.ws;
    top->i2s_sd_i = free_codec.sd;
  } else {
    i2s.step(cycle);
    top->i2s_sck_i = i2s.sck;
    top->i2s_ws_i = i2s.ws;
    top->i2s_sd_i = i2s.sd;
  }
  drive_bin_rx(*top, rx_line, 0);
  if (replay) {
    while (replay_position < replay->size() && (*replay)[replay_position].cycle <= cycle) {
      const HostPins& pins = (*replay)[replay_position++];
      if (pins.rst_n && !top->rst_ni) {
        in_reset = false;
        receiver.resync();
        own_line.resync();
        far_line.resync();
        safety.reset_history();
      } else if (!pins.rst_n && top->rst_ni) {
        in_reset = true;
      }
      if (!pins.rst_n) context->assertOn(true);
      top->rst_ni = pins.rst_n;
      top->psel_i = pins.psel;
      top->penable_i = pins.penable;
      top->pwrite_i = pins.pwrite;
      top->paddr_i = pins.paddr;
      top->pwdata_i = pins.pwdata;
      top->pstrb_i = pins.pstrb;
      top->pprot_i = pins.pprot;
    }
  }
  HostPins pins;
  pins.cycle = cycle;
  pins.rst_n = top->rst_ni;
  pins.psel = top->psel_i;
  pins.penable = top->penable_i;
  pins.pwrite = top->pwrite_i;
  pins.paddr = top->paddr_i;
  pins.pwdata = top->pwdata_i;
  pins.pstrb = top->pstrb_i;
  pins.pprot = top->pprot_i;
  if (host_changes.empty() || !host_changes.back().same(pins)) host_changes.push_back(pins);
  model_before_edge();

  top->clk_i = 0;
  top->eval();
  sampled_ready_ = top->pready_o;
  sampled_error_ = top->pslverr_o;
  sampled_data_ = top->prdata_o;
  int receiver_bit = 0;
  int receiver_enable = 0;
  read_rcv_ports(*top, receiver_bit, receiver_enable);
  // power-up values before the first edge with rst_ni low are left open
  if (reset_taken)
    acoustic.clock(receiver_bit, receiver_enable, cycle);
  else
    acoustic.clock(0, 0, cycle);
  if (!in_reset) {
    pdm.observe_clock(top->pdm_clk_o, cycle);
    receiver.sample(top->link_tx_o, cycle);
    own_line.sample(bin_tx(), cycle);
    far_line.sample(rx_line, cycle);
    follow_rx(rx_line);
  }
  model_sample();
  if (top->mute_o != last_mute_) {
    last_mute_ = top->mute_o;
    mute_edges.push_back({cycle, last_mute_});
  }
  context->timeInc(1);
  top->clk_i = 1;
  top->eval();
  context->timeInc(1);
  ++cycle;
  if (!top->rst_ni) reset_taken = true;
  current_side() = nullptr;
  Verilated::threadContextp(thread_context);
  model_after_edge();

  if (context->gotFinish()) pair.h.abort_test(name + ": $finish called inside the design");
  // every assertion fails the test, and the first few are named
  if (context->errorCount() != errors_reported_) {
    errors_reported_ = context->errorCount();
    if (errors_reported_ <= 5) pair.h.expect(false, name + ": assertion or $error in the design at cycle " + std::to_string(cycle));
  }
  if (cycle >= pair.h.options.max_cycles) pair.h.abort_test(name + ": cycle watchdog expired at " + std::to_string(cycle));
}

// Reference model feed

// the first cycle of slot 0 follows the release of rst_ni through the two-stage reset synchronizer
constexpr uint64_t kResetToSlotZero = 2;

// The host port is followed at its pins, so a replayed run is fed the same way as a driven one
void BinSide::model_before_edge() {
  const int reset_released = top->rst_ni && !model_reset_level_;
  model_reset_level_ = top->rst_ni;
  if (reset_released) {
    grid_shift_ = 0;
    timebase.reset(cycle + kResetToSlotZero);
    grid_first_cycle_ = cycle + kResetToSlotZero;
    bin_predicted_.clear();
    own_sent_.clear();
    tick_cycles_.clear();
    far_state_used_ = 0;
    far_atten_used_ = 0;
    paired_now_ = false;
    atten_by_slot_.clear();
    rx_short_runs_.clear();
    far_waiting_.clear();
    mail_busy_ = false;
    mail_started_ = false;
    mail_number_ = 0;
    model.block_reset(cycle + kResetToSlotZero);
    access_ = HostAccess();
  }
  const bool first_access_cycle = top->psel_i && top->penable_i && last_psel_ && !last_penable_;
  last_psel_ = top->psel_i;
  last_penable_ = top->penable_i;
  if (!model_live || !first_access_cycle) return;
  access_ = HostAccess();
  access_.open = true;
  access_.first_cycle = grid_cycle(cycle);
  access_.design_first_cycle = cycle;
  access_.write = top->pwrite_i;
  access_.address = top->paddr_i;
  access_.data = top->pwdata_i;
  access_.strobe = top->pstrb_i;
  access_.resets = model.block_resets;
  access_.in_reset = in_reset;
  if (!access_.write) model.access_started(access_.address, access_.first_cycle);
  access_.expected = model.predict_read(access_.address, access_.first_cycle);
  model.predict_response(access_.expected, access_.write, access_.address, access_.data, access_.strobe,
                         access_.first_cycle);
}

void BinSide::model_sample() {
  if (access_.open && !access_.done && top->pready_o) {
    access_.done = true;
    access_.waits = static_cast<int>(cycle - access_.design_first_cycle);
    access_.error = top->pslverr_o;
    if (!access_.write) access_.data = top->prdata_o;
  }
  if (in_reset) return;

  // A held cycle gives the model no cycle, and a skipped phase gives it two with the same pins.
  give_far_frames();
  const int phase = timebase.phase();
  const long slot = timebase.slot();
  // a playing receiver counts as stimulating
  int receiver_bit = 0;
  int receiver_enable = 0;
  read_rcv_ports(*top, receiver_bit, receiver_enable);
  const int worth = timebase.clock(cycle, top->mute_o && !receiver_enable);
  if (model_live && phase == 0 && worth > 0) decide_pairing(slot, cycle);
  if (model_live && phase == kFrameStartPhase && (model.bin_ctrl() & kBinCtrlEnable)) predict_bin_frame(slot, cycle);
  grid_shift_ += worth - 1;
  shift_history_[cycle % kGridHistory] = grid_shift_;
  shift_cycle_[cycle % kGridHistory] = cycle;
  if (!model_live) return;
  for (int k = worth; k > 0; --k) {
    const uint64_t at = cycle + static_cast<uint64_t>(grid_shift_) - static_cast<uint64_t>(k - 1);
    if (probe_hooks() & kHookFilterbankHold) model.mac_hold(at);
    if (probe_hooks() & kHookEventStall) model.event_stall(at);
    if (ram_flips() != ram_flips_seen_) {
      ram_flips_seen_ = ram_flips();
      model.declare_log_open(at);
    }
    if (implant.options.coil_off || implant.options.telemetry_loss) model.back_line_off(at);
    model.clock(at, top->mute_o, top->irq_o, top->pdm_data_i, top->i2s_sck_i, top->i2s_ws_i, top->i2s_sd_i);
  }
}

// the first edge of a frame ends the quiet gap before it, whatever its length
constexpr uint64_t kFrameStartSlack = 5;

void BinSide::follow_rx(int level) {
  const int filtered = (level + rx_samples_[0] + rx_samples_[1]) >= 2;
  rx_samples_[1] = rx_samples_[0];
  rx_samples_[0] = level;
  if (filtered == rx_filtered_) return;
  const uint64_t run = cycle - rx_edge_cycle_;
  bool whole = false;
  for (uint64_t chips = 1; chips <= 9 && !whole; ++chips) whole = run + 1 >= 19 * chips && run <= 21 * chips + 1;
  if (!whole && run < 189) rx_short_runs_.push_back(cycle);
  if (rx_short_runs_.size() > 64) rx_short_runs_.pop_front();
  rx_edge_cycle_ = cycle;
  rx_filtered_ = filtered;
}

bool BinSide::chip_cut_short(uint64_t from, uint64_t to) const {
  for (uint64_t end : rx_short_runs_)
    if (end >= from && end <= to) return true;
  return false;
}

// A far frame reaches the grid model one cycle before its strobe. A frame in which the line
// went quiet or changed partway through a chip, and which the receiver here still decoded,
// is given to the model as bad. Such a chip lies outside the 19 to 21 cycles that the block's
// receiver takes, and the model cannot say how the block decides it.
void BinSide::give_far_frames() {
  while (!far_waiting_.empty()) {
    BinSeen& seen = far_frames[far_waiting_.front()];
    if (seen.block_strobe_cycle > cycle + 1) break;
    far_waiting_.pop_front();
    if (seen.good && chip_cut_short(seen.start_cycle + kFrameStartSlack, cycle)) {
      seen.model_good = false;
      ++far_frames_cut_short;
    }
    timebase.far_frame(seen.start_cycle, seen.block_strobe_cycle, seen.model_good, seen.fields);
  }
}

uint64_t BinSide::grid_cycle(uint64_t at) const {
  const size_t index = at % kGridHistory;
  const int64_t shift = shift_cycle_[index] == at ? shift_history_[index] : grid_shift_;
  return static_cast<uint64_t>(static_cast<int64_t>(at) + shift);
}

void BinSide::model_after_edge() {
  if (!access_.done) return;
  HostAccess done = access_;
  access_ = HostAccess();
  if (!model_live) return;
  if (!done.in_reset && !in_reset && model.block_resets == done.resets)
    model.compare_access(done.expected, done.write, done.data, done.error, done.waits, done.first_cycle);
  const bool was_enabled = model.bin_ctrl() & kBinCtrlEnable;
  model.apb(done.first_cycle, done.write, done.address, done.data, done.error);
  if (!done.write) model.apb_read(done.first_cycle, done.address, done.data, done.error);
  if (!done.write && !done.error && done.address == kRegBinStatus) compare_bin_status(done);
  if (!done.write || done.error) return;
  if (done.address == kRegBinCtrl) timebase.write_ctrl(cycle, done.data);
  if (done.address == kRegBinCtrl && (done.data & kBinCtrlEnable) && !was_enabled) {
    enabled_cycle_ = cycle;
    far_state_used_ = 0;
    far_atten_used_ = 0;
  }
  if (done.address == kRegBinCtrl && !(done.data & kBinCtrlEnable)) {
    mail_busy_ = false;
    mail_started_ = false;
  }
  if (done.address == kRegBinMailTx) {
    mail_busy_ = true;
    mail_started_ = false;
    mail_word_ = done.data;
  }
  if (done.address == kRegBinTiming) timebase.write_timing(done.data);

  // where the model stops following this block
  if (done.address == kRegMapCommit && done.data == kCommitKey && (model.bin_commit_ctrl() & kBinCommitArm))
    stop_model("a timed commit was written, which the model does not follow");
}

// STATE and PHASE_ERROR against the slot grid model, away from its frame takes and slot ticks
void BinSide::compare_bin_status(const HostAccess& done) {
  if (!(model.bin_ctrl() & kBinCtrlEnable) || !timebase.settled(done.design_first_cycle)) return;
  const BinStatus seen = bin_status_decode(done.data);
  const int state = timebase.link().status.state;
  // PHASE_ERROR is given for the last good frame from a leader, so before the first one it is open
  const bool follower = model.bin_ctrl() & kBinCtrlFollower;
  const bool error_known = !follower || timebase.estimate_valid();
  const int error = follower ? timebase.phase_error() : 0;
  // The specification gives the estimate to within 3 cycles, so a read may differ from the
  // model by that much. A difference that changes a move shows as a frame off the grid.
  const int distance = error_known ? std::abs(bin_wrap_error(seen.phase_error - error)) : 0;
  ++status_compared;
  if (error_known && distance == 0) ++phase_exact;
  if (error_known && distance > 0 && distance <= kPhaseErrorSlack) ++phase_near;
  if (seen.state == state && distance <= kPhaseErrorSlack && seen.agc_linked == paired_now_) {
    ++status_matched;
    return;
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "BIN_STATUS read in cycle %llu shows STATE %d, PHASE_ERROR %d and AGC_LINKED %d, the models %d, %d and %d",
                static_cast<unsigned long long>(done.design_first_cycle), seen.state, seen.phase_error, seen.agc_linked, state,
                error, paired_now_);
  if (status_compared - status_matched <= 5) std::printf("MODEL MISMATCH %s: %s\n", name.c_str(), text);
  pair.h.expect(false, name + ": " + text);
}

// A frame's first chip leaves at phase 9 of the predicted grid. The receiver dates the start
// back from the edge of the last sync chip, 300 cycles in, so that edge is what is placed.
void BinSide::check_frame_phase(uint64_t start_cycle, const char* line) {
  if (!model_live || start_cycle + kSyncEdge < grid_first_cycle_) return;
  const uint64_t edge = grid_cycle(start_cycle + kSyncEdge);
  const int phase = static_cast<int>((edge - grid_first_cycle_) % kSlotCycles);
  ++frame_phases_compared;
  if (phase == kFirstChipPhase + static_cast<int>(kSyncEdge)) return;
  ++frame_phase_errors;
  char text[200];
  std::snprintf(text, sizeof text, "%s frame starting in cycle %llu has its last sync chip at phase %d of the predicted grid, not %d",
                line, static_cast<unsigned long long>(start_cycle), phase, kFirstChipPhase + static_cast<int>(kSyncEdge));
  if (frame_phase_errors <= 5) std::printf("MODEL MISMATCH %s: %s\n", name.c_str(), text);
  pair.h.expect(false, name + ": " + text);
}

// The frame that starts at phase 8 of this slot, from the grid model, the audio model and the mailbox
void BinSide::predict_bin_frame(long slot, uint64_t at) {
  PredictedBinFrame frame;
  // a locked sender whose count is the leader's and whose AGC map has agc_link sends 3
  int state = timebase.link().status.state;
  if (state == kBinLocked && timebase.count_is_leaders() && model.audio()->agc_link()) state = 3;
  frame.state_open = timebase.last_take() + 8 >= at;
  if (mail_busy_ && !mail_started_ && state >= kBinUp && timebase.far_state() >= kBinUp) {
    mail_started_ = true;
    mail_position_ = 0;
    mail_number_ = mail_number_ % 15 + 1;
  }
  const auto atten = atten_by_slot_.find(slot - 1);
  frame.atten_known = atten != atten_by_slot_.end();
  frame.fields = bin_fields((model.bin_ctrl() & kBinCtrlFollower) ? kBinFollower : kBinLeader, state,
                            timebase.slot_count(slot), frame.atten_known ? atten->second : 0, mail_number_);
  if (frame.state_open) {
    int before = timebase.state_before_take();
    if (before == kBinLocked && timebase.count_was_leaders() && model.audio()->agc_link()) before = 3;
    const uint32_t count = timebase.slot_count_before_take(slot);
    frame.state_before = before;
    frame.count_low_before = static_cast<int>(count & 0xFu);
    frame.count_piece_before = bin_count_piece(count);
  }
  own_sent_[slot] = {frame.fields, timebase.slot_count(slot)};
  if (own_sent_.size() > 32) own_sent_.erase(own_sent_.begin());
  if (mail_started_) {
    frame.fields.mail_valid = 1;
    frame.fields.mail_pos = mail_position_;
    frame.fields.mail_byte = static_cast<int>((mail_word_ >> (8 * mail_position_)) & 0xFFu);
    if (++mail_position_ == 4) mail_busy_ = mail_started_ = false;
  }

  // a frame two slots old that never came is missing
  for (auto it = bin_predicted_.begin(); it != bin_predicted_.end() && it->first + 2 < slot;) {
    ++bin_count.missing;
    if (bin_count.errors() <= 5)
      std::printf("MODEL MISMATCH %s: no binaural frame in slot %ld, where the link was enabled\n", name.c_str(), it->first);
    pair.h.expect(false, name + ": a binaural frame in every slot with the link enabled");
    it = bin_predicted_.erase(it);
  }
  bin_predicted_[slot] = frame;
}

// At the slot tick, the frame we sent K - 1 slots earlier and the far frame of its count decide
// whether the sample of the slot that starts is paired
void BinSide::decide_pairing(long slot, uint64_t tick) {
  tick_cycles_[slot] = tick;
  if (tick_cycles_.size() > 32) tick_cycles_.erase(tick_cycles_.begin());
  bool paired = false;
  uint32_t linked = 0;
  const auto own = own_sent_.find(slot - (kBinAgcDelay - 1));
  if ((model.bin_ctrl() & kBinCtrlEnable) && own != own_sent_.end()) {
    const auto oldest = tick_cycles_.find(slot - 16);
    const uint64_t after = std::max(enabled_cycle_, oldest == tick_cycles_.end() ? uint64_t{0} : oldest->second);
    for (auto it = far_frames.rbegin(); it != far_frames.rend() && it->block_strobe_cycle > after; ++it) {
      if (!it->model_good || it->block_strobe_cycle >= tick || it->fields.count_low != static_cast<int>(own->second.count & 0xFu)) continue;
      far_state_used_ = it->fields.state;
      far_atten_used_ = it->fields.atten;
      break;
    }
    paired = own->second.fields.state == 3 && far_state_used_ == 3;
    linked = bin_atten_decode(std::max(own->second.fields.atten, far_atten_used_));
  }
  paired_now_ = paired;
  paired_samples += paired;
  model.audio()->link_next(paired, linked);
}

void BinSide::compare_bin_frame(const BinSeen& seen) {
  if (!model_live || seen.start_cycle + kSyncEdge < grid_first_cycle_) return;
  const long slot = static_cast<long>((grid_cycle(seen.start_cycle + kSyncEdge) - grid_first_cycle_) / kSlotCycles);
  const auto found = bin_predicted_.find(slot);
  std::string text;
  if (found == bin_predicted_.end()) {
    ++bin_count.unexpected;
    text = "a binaural frame where none was predicted";
  } else {
    const PredictedBinFrame& want = found->second;
    const BinFields& got = seen.fields;
    ++bin_count.compared;
    bin_count.atten_known += want.atten_known;
    bin_count.atten_nonzero += got.atten != 0;
    bin_count.atten_max = std::max(bin_count.atten_max, got.atten);
    bin_count.open_state += want.state_open;
    bin_count.took_before += want.state_open && got.state == want.state_before && got.count_low == want.count_low_before &&
                             got.count_piece == want.count_piece_before;
    auto field = [&](bool differs, long& count, const char* what, int seen_value, int model_value) {
      if (!differs) return;
      ++count;
      text += std::string(text.empty() ? "" : ", ") + what + " " + std::to_string(seen_value) + " (model " +
              std::to_string(model_value) + ")";
    };
    if (!seen.good) {
      ++bin_count.bad_crc;
      text = "CRC-16 or Manchester coding wrong";
    } else {
      field(got.role != want.fields.role, bin_count.role, "role", got.role, want.fields.role);
      // right after a frame take either the old or the new state and count may go out
      const bool as_before = want.state_open && got.state == want.state_before &&
                             got.count_low == want.count_low_before && got.count_piece == want.count_piece_before;
      if (!as_before) {
        field(got.state != want.fields.state, bin_count.state, "state", got.state, want.fields.state);
        field(got.count_low != want.fields.count_low, bin_count.count, "count_low", got.count_low, want.fields.count_low);
        field(got.count_piece != want.fields.count_piece, bin_count.count, "count_piece", got.count_piece,
              want.fields.count_piece);
      }
      if (want.atten_known) field(got.atten != want.fields.atten, bin_count.atten, "atten", got.atten, want.fields.atten);
      const bool mail_differs = got.mail_valid != want.fields.mail_valid || got.mail_num != want.fields.mail_num ||
                                got.mail_pos != want.fields.mail_pos || got.mail_byte != want.fields.mail_byte;
      field(mail_differs, bin_count.mail, "mail number", got.mail_num, want.fields.mail_num);
    }
    bin_predicted_.erase(found);
  }
  if (text.empty()) return;
  if (bin_count.errors() <= 8)
    std::printf("MODEL MISMATCH %s: binaural frame of slot %ld starting in cycle %llu: %s\n", name.c_str(), slot,
                static_cast<unsigned long long>(seen.start_cycle), text.c_str());
  pair.h.expect(false, name + ": binaural frame of slot " + std::to_string(slot) + ": " + text);
}

void BinSide::stop_model(const std::string& reason) {
  if (!model_live) return;
  model_live = false;
  model_stop_cycle = cycle;
  model_stop_reason = reason;
  std::printf("NOTE: %s: the reference model stops at cycle %llu, because %s\n", name.c_str(),
              static_cast<unsigned long long>(cycle), reason.c_str());
}

void BinSide::finish_model() {
  if (!model.active()) return;
  model.finish();
  const std::string& test = pair.h.options.test;
  const unsigned seed = pair.h.options.seed;
  std::printf("MODEL %s %s seed %u: frames compared %ld (stim %ld), stim frames with the level left open %ld, "
              "model samples %ld, hypotheses forked %ld, dropped %ld, mismatches %d; probe: %ld passes and %ld "
              "filterbank inputs compared, %ld stage and %ld input differences; %s\n",
              test.c_str(), name.c_str(), seed, model.frames_compared, model.stim_compared, model.frames_level_free,
              model.samples, model.forks, model.hypotheses_dropped, model.errors(), model.passes_compared,
              model.inputs_compared, model.stage_mismatches, model.input_mismatches,
              model_live ? "scored to the end of the run"
                         : ("scored until cycle " + std::to_string(model_stop_cycle) + ", " + model_stop_reason).c_str());
  std::printf("MODEL LOG %s %s seed %u: records read %ld, compared with a prediction %ld (matched %ld), codes not "
              "predicted %ld; irq_o compared in %ld cycles, open in %ld, mismatches %ld\n",
              test.c_str(), name.c_str(), seed, model.records_read, model.records_checked, model.records_matched(),
              model.records_unchecked, model.irq_cycles_checked(), model.irq_cycles_open(), model.irq_mismatches);
  std::printf("MODEL HOST %s %s seed %u: responses compared %ld (matched %ld), access cycles %ld (matched %ld), "
              "responses open %ld\n",
              test.c_str(), name.c_str(), seed, model.responses.compared, model.responses.matched,
              model.wait_states.compared, model.wait_states.matched, model.responses_open);
  std::printf("MODEL GRID %s %s seed %u: binaural frames measured %ld (%ld too old), steps %ld (%ld held cycles), "
              "pull-in held cycles %ld, tracking slots lengthened %ld and shortened %ld; BIN_STATUS reads compared %ld "
              "(matched %ld, PHASE_ERROR equal in %ld and 1 to 3 cycles apart in %ld); frame starts placed %ld (off the grid "
              "%ld); AGC samples paired %ld; far frames taken as bad for a chip cut short %ld\n",
              test.c_str(), name.c_str(), seed, timebase.frames_measured, timebase.frames_unmeasured, timebase.steps,
              timebase.step_cycles, timebase.pull_in_cycles, timebase.track_longer, timebase.track_shorter, status_compared, status_matched,
              phase_exact, phase_near,
              frame_phases_compared, frame_phase_errors, paired_samples, far_frames_cut_short);
  std::printf("MODEL BIN %s %s seed %u: binaural frames compared %ld (starting near a frame take %ld, of which %ld as before it, "
              "atten known %ld, nonzero %ld, largest %d), missing %ld, unexpected %ld, bad %ld; fields that differ: role %ld, "
              "state %ld, count %ld, "
              "atten %ld, mailbox %ld\n",
              test.c_str(), name.c_str(), seed, bin_count.compared, bin_count.open_state, bin_count.took_before,
              bin_count.atten_known, bin_count.atten_nonzero, bin_count.atten_max,
              bin_count.missing, bin_count.unexpected, bin_count.bad_crc, bin_count.role, bin_count.state, bin_count.count,
              bin_count.atten, bin_count.mail);
  pair.h.expect(model.errors() == 0, name + ": every link frame, mute edge and host access agrees with the reference model");
  // a block that made frames for a while before the model stopped must have had them compared
  if (receiver.frames > 100 && (model_live || model_stop_cycle > 200ull * kSlotCycles))
    pair.h.expect(model.frames_compared > 0, name + ": the reference model compared link frames");
}

void BinSide::advance() { pair.step_until(index, cycle + 1); }

void BinSide::run(uint64_t cycles) { pair.step_until(index, cycle + cycles); }

bool BinSide::run_until(const std::function<bool()>& done, uint64_t timeout) {
  const uint64_t end = cycle + timeout;
  while (cycle < end) {
    if (done()) return true;
    advance();
  }
  return done();
}

ApbResult BinSide::apb(bool write_access, uint32_t address, uint32_t data, int gap) {
  const int idle = gap >= 0 ? gap : std::uniform_int_distribution<int>(0, 3)(random);
  top->psel_i = 0;
  top->penable_i = 0;
  run(static_cast<uint64_t>(idle));
  top->psel_i = 1;
  top->penable_i = 0;
  top->pwrite_i = write_access;
  top->paddr_i = address & 0xFFF;
  top->pwdata_i = write_access ? data : random();
  top->pstrb_i = write_access ? 0xF : 0;
  top->pprot_i = random() & 7;
  advance();
  ApbResult result;
  top->penable_i = 1;
  for (;;) {
    advance();
    if (sampled_ready_) break;
    if (++result.waits > 8192) pair.h.abort_test(name + ": APB access never completed");
  }
  result.data = sampled_data_;
  result.error = sampled_error_;
  result.done_cycle = cycle;
  top->psel_i = 0;
  top->penable_i = 0;
  return result;
}

uint32_t BinSide::read(uint32_t address) {
  const ApbResult result = apb(false, address, 0);
  char text[96];
  std::snprintf(text, sizeof text, "%s: read of 0x%03X completes without PSLVERR", name.c_str(), address);
  pair.h.expect(!result.error, text);
  return result.data;
}

bool BinSide::write(uint32_t address, uint32_t data) {
  const ApbResult result = apb(true, address, data);
  char text[112];
  std::snprintf(text, sizeof text, "%s: write of 0x%08X to 0x%03X completes without PSLVERR", name.c_str(), data, address);
  pair.h.expect(!result.error, text);
  return !result.error;
}

void BinSide::hold_reset(int cycles) {
  in_reset = true;
  top->rst_ni = 0;
  top->psel_i = 0;
  top->penable_i = 0;
  run(2);
  context->assertOn(true);
  run(static_cast<uint64_t>(std::max(0, cycles - 2)));
}

void BinSide::release_reset() {
  top->rst_ni = 1;
  in_reset = false;
  receiver.resync();
  own_line.resync();
  far_line.resync();
  safety.reset_history();
}

bool BinSide::boot(bool with_reset) {
  if (with_reset) {
    hold_reset(16);
    pair.h.expect(top->mute_o && !top->pready_o && !top->irq_o && bin_tx() == 0,
                  name + ": outputs at their reset values, bin_tx_o low, while rst_ni is low");
    release_reset();
  }
  run(2);
  const ApbResult id = apb(false, kRegId, 0, 0);
  pair.h.expect(!id.error && id.data == kBlockId, name + ": ID read in the first cycle after reset");
  const bool ready = run_until([&] { return !(apb(false, kRegStatus, 0, 0).data & kStatusInitBusy); }, 40000);
  pair.h.expect(ready, name + ": RAM initialization ends");
  return ready;
}

bool BinSide::load_coefficients(const std::vector<uint32_t>& words, const std::vector<int>& streams) {
  uint32_t select0 = 0;
  uint32_t select1 = 0;
  for (int c = 0; c < 24; ++c) {
    const uint32_t code = static_cast<uint32_t>(streams.empty() ? 0 : streams[c]) & 3u;
    if (c < 16) select0 |= code << (2 * c);
    else select1 |= code << (2 * (c - 16));
  }
  write(kRegStreamSel0, select0);
  write(kRegStreamSel1, select1);
  write(kRegCoefAddr, 0x80000000u);
  long refused = 0;
  for (uint32_t word : words) refused += apb(true, kRegCoefData, word, 0).error;
  pair.h.expect(refused == 0, name + ": every coefficient write accepted");
  return refused == 0;
}

// The map description has no agc_link field yet, so the bit goes into the image and the CRC is made again
MapImage BinSide::map_image(const MapDesc& map) const {
  MapImage image = build_image(map);
  if (map_image_hook) map_image_hook(image);
  if (!map_agc_link) return image;
  image[2] |= 1u << 26;
  uint8_t bytes[4 * (kMapWords - 1)];
  for (int i = 0; i < kMapWords - 1; ++i)
    for (int b = 0; b < 4; ++b) bytes[4 * i + b] = static_cast<uint8_t>(image[i] >> (8 * b));
  image[kMapWords - 1] = crc32_bytes(bytes, sizeof bytes);
  return image;
}

bool BinSide::commit(const MapDesc& map, bool expect_accept, int* reason) {
  const MapImage image = map_image(map);
  for (int i = 0; i < kMapWords; ++i) apb(true, kRegMapStaging + 4u * i, image[i], 0);
  write(kRegMapCommit, kCommitKey);
  uint32_t status = 0;
  const bool done = run_until(
      [&] {
        status = read(kRegMapStatus);
        return !(status & kMapStatusBusy);
      },
      200000);
  pair.h.expect(done, name + ": map check finishes");
  const bool accepted = status & kMapStatusAccepted;
  if (reason) *reason = static_cast<int>((status >> 2) & 0x1F);
  if (expect_accept) pair.h.expect(accepted, name + ": map accepted");
  if (accepted) {
    safety.maps.push_back(map);
    safety.map_cycles.push_back(cycle);
  }
  return accepted;
}

// Modem

void BinModem::input(int64_t time, int value) {
  if (value == last_value_) return;
  changes_.push_back({time, value});
  if (value) {
    last_rise_ = time;
  } else if (last_rise_ >= 0 && time - last_rise_ >= 5 * chip_time / 2) {
    // three high chips in a row occur only at the start of the sync pattern
    frame_start_ = time - 3 * chip_time;
    const long number = frames_in++;
    const bool lose = std::find(lose_frames.begin(), lose_frames.end(), number) != lose_frames.end() ||
                      (loss_rate > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(random) < loss_rate);
    const bool corrupt = !lose && (std::find(break_frames.begin(), break_frames.end(), number) != break_frames.end() ||
                                   (error_rate > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(random) < error_rate));
    if (lose) {
      windows_.push_back({time + chip_time / 2, frame_start_ + 126 * chip_time, false});
      ++frames_lost;
    } else if (corrupt) {
      const int bit = std::uniform_int_distribution<int>(0, 55)(random);
      const int64_t chip_start = frame_start_ + (16 + 2 * bit) * chip_time;
      windows_.push_back({chip_start, chip_start + chip_time, true});
      ++frames_broken;
    }
  }
  last_value_ = value;
}

int BinModem::output(int64_t time) {
  const int64_t at = time - delay;
  while (read_ < changes_.size() && changes_[read_].time <= at) value_at_read_ = changes_[read_++].value;
  if (read_ > 4096) {
    changes_.erase(changes_.begin(), changes_.begin() + static_cast<long>(read_));
    read_ = 0;
  }
  int value = value_at_read_;
  if (!pattern.empty()) value = pattern[static_cast<size_t>(std::max<int64_t>(at, 0) / chip_time) % pattern.size()];
  for (auto& cut : cuts)
    if (at >= cut.first && at < cut.second) return 0;
  for (auto& window : windows_)
    if (at >= window.from && at < window.to) value = window.invert ? !value : 0;
  if (windows_.size() > 64)
    windows_.erase(std::remove_if(windows_.begin(), windows_.end(), [&](const Window& w) { return w.to < at; }),
                   windows_.end());
  return value;
}

// Pair

BinPair::BinPair(Harness& harness, const BinPairOptions& pair_options) : h(harness), options(pair_options) {
  // the harness's own model is not used here, and the probe events of both blocks would reach it
  clear_probe_listeners();
  // the probe fires inside the edge of the block being stepped, so its events go to that block's model
  probe_listener_ = add_probe_listener([](const ProbeEvent& event) {
    BinSide* side = current_side();
    if (side && side->model_live && !side->in_reset) side->model.probe(event.point, event.chan, event.a, event.b, side->grid_cycle(side->cycle));
  });
  period[0] = static_cast<int64_t>(kUnitsPerCycle);
  period[1] = static_cast<int64_t>(std::llround(kUnitsPerCycle / (1.0 + options.ppm * 1e-6)));
  if (options.follower_alone) period[0] = period[1];
  sides[0] = options.follower_alone ? std::make_unique<BinSide>(*this, 0, "RIGHT", options.seed * 2 + 2)
                                    : std::make_unique<BinSide>(*this, 0, "LEFT", options.seed * 2 + 1);
  sides[1] = std::make_unique<BinSide>(*this, 1, "RIGHT", options.seed * 2 + 2);
  active[1] = options.two_sides;
  for (int i = 0; i < 2; ++i) {
    modem[i].delay = static_cast<int64_t>(options.modem_delay) * period[0];
    modem[i].chip_time = kChip * period[i];
    modem[i].random.seed(options.seed * 31 + static_cast<uint32_t>(i));
  }
}

BinPair::~BinPair() {
  std::printf("NOTE: pair cycles %llu (%s) and %llu (%s)\n", static_cast<unsigned long long>(sides[0]->cycle),
              sides[0]->name.c_str(), static_cast<unsigned long long>(sides[1]->cycle), sides[1]->name.c_str());
  remove_probe_listener(probe_listener_);
  for (int i = 0; i < 2; ++i)
    if (sides[i]) sides[i]->finish_model();
  for (int i = 0; i < 2; ++i)
    if (sides[i] && sides[i]->context->errorCount() > 5)
      h.expect(false, sides[i]->name + ": " + std::to_string(sides[i]->context->errorCount()) + " assertions or $error in all");
  for (int i = 0; i < 2; ++i)
    if (sides[i] && !sides[i]->in_reset)
      h.expect(sides[i]->safety.errors.empty(), sides[i]->name + ": every forward frame passes the implant's safety checks");
  for (int i = 0; i < 2; ++i)
    if (sides[i] && sides[i]->acoustic_on)
      h.note(sides[i]->name + ": the two-block driver does not compare the receiver samples, rcv_en_o and rcv_pdm_o "
                              "with the acoustic model");
  for (int i = 0; i < 2; ++i) {
    if (!sides[i] || sides[i]->acoustic_on || !kTopHasRcvPorts) continue;
    const ReceiverModel& receiver = sides[i]->acoustic.receiver;
    h.expect(receiver.cycles_enabled == 0 && receiver.bits_while_disabled == 0,
             sides[i]->name + ": rcv_en_o and rcv_pdm_o stay low with the acoustic path off (high for " +
                 std::to_string(receiver.cycles_enabled) + " and " + std::to_string(receiver.bits_while_disabled) +
                 " cycles, first rise of rcv_en_o at cycle " + std::to_string(first_rise(receiver.enable_edges)) + ")");
  }
}

void BinPair::step_until(int index, uint64_t target) {
  while (sides[index]->cycle < target) {
    int next = index;
    const bool both = active[0] && active[1];
    if (both) next = time_of(0, sides[0]->cycle) <= time_of(1, sides[1]->cycle) ? 0 : 1;
    const int64_t time = time_of(next, sides[next]->cycle);
    now = time;
    const int other = 1 - next;

    // When both blocks have an edge at the same time, the second one to be stepped must
    // still see the line as it was before the first one's edge, as a flop would. Its
    // value is read now and kept for that edge.
    int rx = 0;
    if (active[other]) rx = tie_time_[next] == time ? tie_rx_[next] : modem[other].output(time);
    if (both && time_of(other, sides[other]->cycle) == time) {
      tie_time_[other] = time;
      tie_rx_[other] = modem[next].output(time);
    }

    sides[next]->edge(time, rx);
    modem[next].input(time, sides[next]->bin_tx());
  }
}

}  // namespace blw
