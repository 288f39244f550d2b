// Two blocks, one per ear, joined through a modem model on their binaural ports
#include "binaural.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "blw_crc.h"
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
  receiver.on_frame = [this](FwdFrame& frame) {
    safety.check(frame, 0);
    implant.receive(frame, cycle);
    frames.push_back(frame);
  };
  own_line.on_frame = [this](FwdFrame& frame) {
    BinSeen seen;
    seen.start_cycle = frame.start_cycle;
    seen.start_time = pair.time_of(index, frame.start_cycle);
    seen.strobe_cycle = cycle;
    seen.good = frame.crc_ok;
    seen.fields = bin_unpack((static_cast<uint64_t>(frame.nibble) << 36) | frame.body);
    own_frames.push_back(seen);
  };
  far_line.on_frame = [this](FwdFrame& frame) {
    BinSeen seen;
    seen.start_cycle = frame.start_cycle;
    seen.start_time = pair.time_of(index, frame.start_cycle);
    // the block decides the same chip two cycles later, behind its synchronizer
    seen.strobe_cycle = cycle + 2;
    seen.good = frame.crc_ok;
    seen.fields = bin_unpack((static_cast<uint64_t>(frame.nibble) << 36) | frame.body);
    far_frames.push_back(seen);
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

  top->clk_i = 0;
  top->eval();
  sampled_ready_ = top->pready_o;
  sampled_error_ = top->pslverr_o;
  sampled_data_ = top->prdata_o;
  if (!in_reset) {
    pdm.observe_clock(top->pdm_clk_o, cycle);
    receiver.sample(top->link_tx_o, cycle);
    own_line.sample(bin_tx(), cycle);
    far_line.sample(rx_line, cycle);
  }
  if (top->mute_o != last_mute_) {
    last_mute_ = top->mute_o;
    mute_edges.push_back({cycle, last_mute_});
  }
  context->timeInc(1);
  top->clk_i = 1;
  top->eval();
  context->timeInc(1);
  ++cycle;
  current_side() = nullptr;

  if (context->gotFinish()) pair.h.abort_test(name + ": $finish called inside the design");
  // every assertion fails the test, and the first few are named
  if (context->errorCount() != errors_reported_) {
    errors_reported_ = context->errorCount();
    if (errors_reported_ <= 5) pair.h.expect(false, name + ": assertion or $error in the design at cycle " + std::to_string(cycle));
  }
  if (cycle >= pair.h.options.max_cycles) pair.h.abort_test(name + ": cycle watchdog expired at " + std::to_string(cycle));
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
  for (int i = 0; i < 2; ++i)
    if (sides[i] && sides[i]->context->errorCount() > 5)
      h.expect(false, sides[i]->name + ": " + std::to_string(sides[i]->context->errorCount()) + " assertions or $error in all");
  for (int i = 0; i < 2; ++i)
    if (sides[i] && !sides[i]->in_reset)
      h.expect(sides[i]->safety.errors.empty(), sides[i]->name + ": every forward frame passes the implant's safety checks");
}

void BinPair::step_until(int index, uint64_t target) {
  while (sides[index]->cycle < target) {
    int next = index;
    if (active[0] && active[1]) {
      next = time_of(0, sides[0]->cycle) <= time_of(1, sides[1]->cycle) ? 0 : 1;
    }
    const int64_t time = time_of(next, sides[next]->cycle);
    now = time;
    const int other = 1 - next;
    const int rx = active[other] ? modem[other].output(time) : 0;
    sides[next]->edge(time, rx);
    modem[next].input(time, sides[next]->bin_tx());
  }
}

}  // namespace blw
