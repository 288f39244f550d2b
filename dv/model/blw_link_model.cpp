// Transaction-level model of the playout side
#include "blw_link_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "blw_crc.h"

namespace blw {

namespace {

// fitted feedback paths of the cancellers in the coefficient RAM
constexpr uint32_t kFitPathFirst = 1536;
constexpr uint32_t kFitPathEnd = 1664;

constexpr uint32_t kCommitKey = 0x434D4954;

uint64_t mix(uint64_t hash, uint64_t value) {
  hash ^= value + 0x9E3779B97F4A7C15ull + (hash << 6) + (hash >> 2);
  return hash;
}

bool same_list(const PassResult& a, const PassResult& b) {
  for (int i = 0; i < kNumChannels; ++i) {
    const ListEntry& x = a.list[i];
    const ListEntry& y = b.list[i];
    if (x.valid != y.valid) return false;
    if (x.valid && (x.chan != y.chan || x.electrode != y.electrode || x.level != y.level)) return false;
  }
  return a.count == b.count;
}

bool image_crc_ok(const MapImage& image) {
  uint8_t bytes[4 * (kMapWords - 1)];
  for (int i = 0; i < kMapWords - 1; ++i)
    for (int b = 0; b < 4; ++b) bytes[4 * i + b] = static_cast<uint8_t>(image[i] >> (8 * b));
  return crc32_bytes(bytes, sizeof bytes) == image[kMapWords - 1];
}

std::string frame_text(int nibble, uint64_t body) {
  char text[160];
  const int kind = nibble & 3;
  const int first = (nibble >> 3) & 1;
  if (kind == kFrameStim) {
    std::snprintf(text, sizeof text, "STIM%s electrode %d level %d width %d gap %d%s", first ? " first" : "",
                  static_cast<int>((body >> 31) & 0x1F), static_cast<int>((body >> 23) & 0xFF),
                  static_cast<int>((body >> 15) & 0xFF), static_cast<int>((body >> 7) & 0xFF),
                  (body & 0x7F) ? " reserved bits set" : "");
  } else if (kind == kFrameCmd) {
    std::snprintf(text, sizeof text, "CMD%s seq %d opcode %d arg 0x%06X", first ? " first" : "",
                  static_cast<int>((body >> 32) & 0xF), static_cast<int>((body >> 28) & 0xF),
                  static_cast<int>((body >> 4) & 0xFFFFFF));
  } else {
    std::snprintf(text, sizeof text, "%s%s%s", kind == kFrameIdle ? "IDLE" : "kind 3", first ? " first" : "",
                  body ? " body not zero" : "");
  }
  return text;
}

}  // namespace

PlayoutModel::PlayoutModel(const TimingSpec& timing, uint64_t first_cycle)
    : timing_(timing), first_cycle_(first_cycle), cycle_(first_cycle) {
  records.first_cycle = first_cycle;
  init_busy_until_ = first_cycle + static_cast<uint64_t>(timing.block_clear_cycles);
  coefs_->stored_taps = timing.stored_taps;
  compute_bank_ = 0;
  playout_bank_ = 0;
}

long PlayoutModel::slot_of_cycle(uint64_t cycle) const {
  if (cycle < first_cycle_) return -1;
  return static_cast<long>((cycle - first_cycle_) / kSlotCycles);
}

bool PlayoutModel::release_armed_possible() const {
  return run_ && !host_mute_ && map_in_use_ && link_ != LinkState::kLost;
}

// The CRC sweep counts as clean from 132 cycles after its restart while both sides use one
// bank and from 262 while they differ. In the cycle of the restart itself it keeps the state
// from before.
bool PlayoutModel::sweep_clean(uint64_t cycle) const {
  if (cycle == sweep_restart_) return cycle >= sweep_clean_before_;
  return cycle >= sweep_clean_from_;
}

void PlayoutModel::restart_sweep(uint64_t cycle) {
  if (!map_in_use_) return;
  sweep_clean_before_ = cycle == sweep_restart_ ? sweep_clean_before_ : sweep_clean_from_;
  sweep_restart_ = cycle;
  sweep_clean_from_ = cycle + (compute_bank_ == playout_bank_ ? 132 : 262);
}

bool PlayoutModel::release_armed_certain() const {
  return release_armed_possible() && link_ == LinkState::kLocked && !external_causes;
}

const PassResult* PlayoutModel::pass_for_list(int list_number) const {
  for (auto& pass : recent_passes)
    if (static_cast<int>(pass.frame_count) == list_number) return &pass;
  return nullptr;
}

void PlayoutModel::flush_lists() {
  for (auto& list : lists_)
    if (list.open || list.complete) list.flushed = true;
  playing_ = -1;
  last_flush_ = cycle_;
}

void PlayoutModel::predict(int code, uint32_t arg, uint64_t from, bool optional, uint32_t arg_mask) {
  PredictedRecord record;
  record.code = code;
  record.arg = arg;
  record.arg_mask = arg_mask;
  record.earliest = from > 0 ? from - 1 : 0;
  record.latest = from + kTakeCycles;
  record.optional = optional;
  records.add(record);
}

void PlayoutModel::datapath_reset(uint64_t at) {
  if (std::getenv("BLW_MODEL_DEBUG"))
    std::printf("MODEL DEBUG: datapath reset at slot %ld phase %ld\n", slot_of_cycle(at),
                static_cast<long>((at - first_cycle_) % kSlotCycles));
  frame_.reset();
  lists_ = {};
  playing_ = -1;
  has_pulse_.fill(false);
  used_in_frame_.fill(false);
  frame_pulses_ = 0;
  pass_busy_until_ = 0;
  datapath_reset_until_ = at + static_cast<uint64_t>(timing_.soft_reset_cycles);
  soft_reset_from_ = at;
  init_busy_until_ = std::max(init_busy_until_, datapath_reset_until_ + static_cast<uint64_t>(timing_.history_clear_cycles));
  link_ = LinkState::kLost;
  next_seq_ = 0;
  last_cmd_ = CommandRecord();
  host_queue_.clear();
  host_sent_ = 0;
  mute_cause_from_ = at;
  mute_cause_until_ = at + kSlotCycles;
  release_pending_ = false;
  // no frame starts before the next slot tick, and the frame on the line is cut short
  for (auto it = expected_.begin(); it != expected_.end();) {
    const uint64_t start = slot_cycle(it->first) + static_cast<uint64_t>(timing_.frame_start_phase);
    if (start >= at) {
      it = expected_.erase(it);
      continue;
    }
    if (start + kSlotCycles > at) it->second.cut = true;
    ++it;
  }
}

void PlayoutModel::finish_check() {
  check_running_ = false;
  check_end_ = cycle_;
  result_cycle_ = cycle_;
  result_accepted_ = check_accepts_;
  result_reason_ = check_accepts_ ? 0 : check_verdict_.reason;
  result_index_ = check_accepts_ ? 0 : check_verdict_.index;
  result_known_ = check_accepts_ == (check_verdict_.reason == 0);
  if (!check_accepts_) {
    // a verdict that the priority checker cannot name leaves the argument open
    const uint32_t arg = static_cast<uint32_t>(check_verdict_.reason << 8 | check_verdict_.index);
    predict(kLogMapRejected, arg, cycle_, false, check_verdict_.reason ? 0xFFFFFF : 0);
    return;
  }
  predict(kLogMapAccepted, 0, cycle_);
  const int staging = 1 - compute_bank_;
  bank_[staging].id = next_map_id_++;
  bank_[staging].desc = decode_image(image_[staging]);
  bank_[staging].agc_link = (image_[staging][2] >> 26) & 1u;
  bank_[staging].derived = derive(bank_[staging].desc);
  bank_valid_[staging] = true;
  swap_pending_ = true;
  swap_compute_done_ = false;
}

void PlayoutModel::commit(uint64_t edge) {
  if (check_running_ || swap_pending_) {
    ++cover["model commit while busy"];
    predict(kLogMapRejected, 17u << 8, edge + 1);
    result_cycle_ = edge + 1;
    result_accepted_ = false;
    result_reason_ = 17;
    result_index_ = 0;
    result_known_ = true;
    return;
  }
  const int staging = 1 - compute_bank_;
  check_running_ = true;
  check_start_ = edge + 1;
  const MapDesc desc = decode_image(image_[staging]);
  check_accepts_ = image_crc_ok(image_[staging]) && check_map(desc).empty();
  check_verdict_ = map_verdict(image_[staging]);
  if (check_accepts_ != (check_verdict_.reason == 0)) ++cover["model checkers disagree"];
}

void PlayoutModel::apb_write(uint64_t edge, uint32_t address, uint32_t data, std::vector<PlayoutModel>& forks) {
  if (address == 0x004) {
    const bool was_muting = !run_ || host_mute_;
    run_ = data & 1;
    host_mute_ = (data >> 1) & 1;
    imp_auto_disable_ = (data >> 3) & 1;
    if ((!run_ || host_mute_) && !was_muting) {
      mute_cause_from_ = edge;
      mute_cause_until_ = edge + kSlotCycles;
    }
    if ((data >> 2) & 1) datapath_reset(edge + 1);
  } else if (address == 0x024) {
    change_mask(edge, data & 0xFFFFFF, auto_mask_, forks);
  } else if (address == 0x028) {
    change_mask(edge, disable_mask_, auto_mask_ & ~(data & 0xFFFFFF), forks);
  } else if (address == 0x018) {
    if (data & 0x3F) restart_sweep(edge);
  } else if (address == 0x01C) {
    if (data == kCommitKey) commit(edge);
  } else if (address == 0x040) {
    coef_addr_ = data & 0x80000FFFu;
  } else if (address == 0x044) {
    const uint32_t word = coef_addr_ & 0xFFF;
    if (word < static_cast<uint32_t>(coefs_->words_in_use())) {
      if (coefs_.use_count() > 1) coefs_ = std::make_shared<CoefficientRam>(*coefs_);
      coefs_->words[word] = data;
      if (data) coefficients_zero = false;
    } else if (word >= kFitPathFirst && word < kFitPathEnd) {
      // a fitted-path word, which the filter never reads
      if (coefs_.use_count() > 1) coefs_ = std::make_shared<CoefficientRam>(*coefs_);
      coefs_->words[word] = data;
    }
    if (coef_addr_ >> 31) coef_addr_ = (coef_addr_ & 0x80000000u) | ((word + 1) & 0xFFF);
  } else if (address == 0x048 || address == 0x04C) {
    const int base = address == 0x048 ? 0 : 16;
    for (int i = 0; i < 16 && base + i < kNumChannels; ++i) stream_sel_[base + i] = static_cast<int>((data >> (2 * i)) & 3);
  } else if (address >= 0x200 && address < 0x400) {
    if (!check_running_ && !swap_pending_) image_[1 - compute_bank_][(address - 0x200) / 4] = data;
  } else if (address == 0x084) {
    CommandRecord command;
    command.opcode = static_cast<int>((data >> 24) & 0xF);
    command.arg = static_cast<int>(data & 0xFFFFFF);
    host_queue_.push_back(command);
  }
}

void PlayoutModel::change_mask(uint64_t edge, uint32_t host_mask, uint32_t auto_mask, std::vector<PlayoutModel>& forks) {
  (void)forks;
  const uint32_t mask = host_mask | auto_mask;
  // The selector reads the mask 1,610 cycles after the compute tick, later by the cycles that the
  // pass was held, so a write up to the cycle before still marks the list.
  PulseList& list = lists_[filling_];
  if (list.has_pass && edge < list.mark_deadline && mask != effective_mask() && bank_valid_[list.bank]) {
    const MapSlot& map = bank_[list.bank];
    PassResult seen = list.pass;
    FrameModel::select(map.desc, map.derived, mask, seen);
    if (!same_list(seen, list.pass)) ++cover["model disable during selection"];
    list.pass = seen;
  }
  disable_mask_ = host_mask;
  auto_mask_ = auto_mask;
}

void PlayoutModel::impedance_report(uint64_t last_chip_cycle, int electrode, int impedance) {
  const MapSlot* map = compute_map();
  if (!imp_auto_disable_ || !map_in_use_ || !map || electrode >= kNumElectrodes) return;
  if (impedance >= map->desc.imp_low && impedance <= map->desc.imp_high) return;
  const uint32_t bit = 1u << electrode;
  bool known = (auto_mask_ & bit) != 0;
  for (auto& other : auto_pending_) known = known || (other.bit & bit);
  AutoDisable pending;
  pending.from = last_chip_cycle + static_cast<uint64_t>(timing_.back_frame_delay);
  pending.until = pending.from + static_cast<uint64_t>(timing_.back_frame_spread);
  pending.bit = bit;
  auto_pending_.push_back(pending);
  if (!known) {
    PredictedRecord record;
    record.code = kLogImpDisable;
    record.arg = static_cast<uint32_t>(electrode);
    record.earliest = pending.from - 1;
    record.latest = pending.until + kTakeCycles;
    records.add(record);
  }
}

// the register read is a check of the verdict time, with a cycle of slack for the read's sampling
void PlayoutModel::observe_check_busy(uint64_t setup_cycle, bool busy) {
  const uint64_t end = check_start_ + static_cast<uint64_t>(timing_.check_cycles);
  if (check_start_ == 0 || setup_cycle < check_start_ + 1 || (setup_cycle + 1 >= end && setup_cycle <= end + 1)) return;
  const bool expected = setup_cycle < end;
  if (busy != expected && error.empty())
    error = std::string("CHECK_BUSY reads ") + (busy ? "1" : "0") + " " + std::to_string(setup_cycle - check_start_) +
            " cycles after the MAP_COMMIT write";
  ++cover["model CHECK_BUSY read compared"];
}

void PlayoutModel::fault_seen(uint64_t from, uint64_t to) {
  for (auto& list : lists_) {
    if (!list.open && !list.complete) continue;
    const uint64_t boundary = slot_cycle(list.tick_slot + timing_.playout_delay_slots);
    if (list.tick_cycle < from && to < boundary) list.poisoned = true;
    else if (list.tick_cycle <= to && from <= boundary) list.poison_open = true;
  }
}

void PlayoutModel::link_state(bool locked, bool certain, uint64_t cycle) {
  if (!certain) {
    link_ = LinkState::kUnknown;
    return;
  }
  // leaving the locked state mutes within one slot
  if (!locked && link_ == LinkState::kLocked) {
    link_left_ = cycle;
    mute_cause_from_ = cycle;
    mute_cause_until_ = cycle + kSlotCycles;
  }
  link_ = locked ? LinkState::kLocked : LinkState::kLost;
}

void PlayoutModel::mac_hold(uint64_t cycle) {
  if (cycle >= pass_busy_until_) return;
  ++pass_busy_until_;
  ++lists_[filling_].mark_deadline;
  ++lists_[filling_].held_cycles;
  ++cover["model cycles of a held pass"];
}

void PlayoutModel::audio_sample(int32_t value) {
  if (cycle_ < datapath_reset_until_ || cycle_ < init_busy_until_) return;
  frame_.push_sample(value);
}

void PlayoutModel::clock(uint64_t cycle, int mute_o, std::vector<PlayoutModel>& forks) {
  cycle_ = cycle;
  if (cycle < first_cycle_) return;

  // mute line
  if (release_pending_ && cycle == release_cycle_) {
    release_pending_ = false;
    if (mute_o) {
      if (error.empty()) error = "mute_o stays high in the cycle after a release boundary";
    } else {
      muted_ = false;
      link_ = LinkState::kLocked;
      ++cover["model release"];
    }
  } else if (!muted_ && mute_o) {
    const bool caused = cycle >= mute_cause_from_ && cycle <= mute_cause_until_;
    if (!caused && !external_causes && error.empty()) error = "mute_o rose without a cause that the model knows";
    if (!caused) {
      link_ = LinkState::kUnknown;
      ++cover["model mute from a cause outside the model"];
    }
    muted_ = true;
    flush_lists();
  } else if (muted_ && !mute_o) {
    if (error.empty()) error = "mute_o fell outside a release boundary";
    muted_ = false;
  }

  // an auto disable lands somewhere in its window: one hypothesis takes it at the start
  uint32_t early_bits = 0;
  for (auto it = auto_pending_.begin(); it != auto_pending_.end();) {
    if ((auto_mask_ & it->bit) || cycle >= it->until) {
      if (!(auto_mask_ & it->bit)) change_mask(cycle - 1, disable_mask_, auto_mask_ | it->bit, forks);
      it = auto_pending_.erase(it);
      continue;
    }
    if (cycle >= it->from && !it->forked) {
      it->forked = true;
      early_bits |= it->bit;
    }
    ++it;
  }
  if (check_running_ && cycle >= check_start_ + static_cast<uint64_t>(timing_.check_cycles)) finish_check();

  const uint64_t offset = cycle - first_cycle_;
  const int phase = static_cast<int>(offset % kSlotCycles);
  const long slot = static_cast<long>(offset / kSlotCycles);
  if (cycle < datapath_reset_until_) {
    // the compute ticks run on through the reset, and the model does not follow them there
    if (phase == timing_.compute_phase && slot == next_compute_slot_) frame_count_known_ = false;
    return;
  }

  if (phase == 0) {
    // a hypothesis forked inside the slot tick finishes the tick on its own
    const size_t before = forks.size();
    slot_tick(cycle, slot, forks);
    for (size_t i = before; i < forks.size(); ++i) forks[i].finish_slot_tick(slot);
  }
  if (phase == 1) {
    // framer's final check one cycle after the slot tick, against the playout view
    auto found = expected_.find(slot);
    if (found != expected_.end() && (found->second.nibble & 3) == kFrameStim) {
      ExpectedFrame& frame = found->second;
      const MapSlot* map = playout_map();
      const int electrode = static_cast<int>((frame.body >> 31) & 0x1F);
      const int level = static_cast<int>((frame.body >> 23) & 0xFF);
      bool pass = map && electrode < kNumElectrodes && map->desc.elec[electrode].enable &&
                  level <= map->desc.elec[electrode].c_level &&
                  static_cast<uint64_t>(current_of_level(level)) * static_cast<uint64_t>(map->desc.phase_width) <=
                      map->desc.elec[electrode].charge_limit;
      if (!pass) {
        frame.nibble &= ~3;
        frame.body = 0;
        frame.why = "framer final check fails";
        mute_cause_from_ = cycle;
        mute_cause_until_ = cycle + kSlotCycles;
        ++cover["model framer fault"];
      } else if ((effective_mask() >> electrode) & 1) {
        frame.nibble &= ~3;
        frame.body = 0;
        frame.why = "electrode disabled between the scheduler and the framer";
        ++cover["model framer drop for a run-time disable"];
      } else {
        frame.body = stim_body(electrode, level, map->desc.phase_width, map->desc.phase_gap);
      }
    }
  }
  if (phase == timing_.frame_start_phase && muted_) {
    auto found = expected_.find(slot);
    if (found != expected_.end() && (found->second.nibble & 3) == kFrameStim) {
      found->second.nibble &= ~3;
      found->second.body = 0;
      found->second.why = "mute_o high at the frame start";
    }
  }
  if (phase == timing_.compute_phase && slot == next_compute_slot_) compute_tick(cycle, slot, forks);

  if (early_bits) {
    PlayoutModel early = *this;
    for (auto& pending : early.auto_pending_)
      if (pending.bit & early_bits) pending.until = cycle;
    early.change_mask(cycle, disable_mask_, auto_mask_ | early_bits, forks);
    ++early.forks_made;
    ++early.cover["model fork on an impedance auto disable"];
    forks.push_back(early);
  }
}

void PlayoutModel::compute_tick(uint64_t cycle, long slot, std::vector<PlayoutModel>& forks) {
  ++frame_count_;
  const int list_number = static_cast<int>(frame_count_);

  if (swap_pending_ && !swap_compute_done_) {
    const int staging = 1 - compute_bank_;
    if (map_in_use_) {
      compute_bank_ = staging;
      swap_compute_done_ = true;
      restart_sweep(cycle);
      swap_list_ = list_number;
      ++cover["model compute-side switch"];
      predict(kLogSwapCompute, static_cast<uint32_t>(compute_bank_), cycle);
    } else {
      compute_bank_ = staging;
      playout_bank_ = staging;
      map_in_use_ = true;
      restart_sweep(cycle);
      swap_pending_ = false;
      ++cover["model first map"];
      // the first map switches both sides at once and logs both switches
      predict(kLogSwapCompute, static_cast<uint32_t>(compute_bank_), cycle + 1);
      predict(kLogSwapPlayout, static_cast<uint32_t>(playout_bank_), cycle + 1);
    }
  }
  const MapSlot* map = map_in_use_ ? compute_map() : nullptr;
  const int frame_slots = map ? map->desc.frame_slots : timing_.no_map_frame_slots;
  next_compute_slot_ = slot + frame_slots;

  // open the list that is not playing
  const int index = list_number & 1;
  const PulseList& previous = lists_[1 - index];
  PulseList list;
  list.open = true;
  list.stale = timing_.open_previous_makes_stale && previous.open && !previous.complete;
  list.bank = compute_bank_;
  list.map_valid = map != nullptr;
  list.map_id = map ? map->id : -1;
  list.tick_slot = slot;
  list.tick_cycle = cycle;
  list.mask_at_tick = effective_mask();
  list.mark_deadline = cycle + static_cast<uint64_t>(timing_.mask_read_cycles);

  const bool can_pass = run_ && cycle >= init_busy_until_ && cycle >= pass_busy_until_;
  // a skipped pass inherits the overrun rule of the pass that ran into its tick
  if (run_ && cycle >= init_busy_until_ && !can_pass) list.overrun_armed = previous.overrun_armed;
  if (can_pass) {
    list.overrun_armed = map != nullptr && cycle > last_flush_;
    static const MapSlot empty_map = [] {
      MapSlot slot_zero;
      slot_zero.desc = decode_image(MapImage{});
      slot_zero.derived = derive(slot_zero.desc);
      return slot_zero;
    }();
    const MapSlot& use = map ? *map : empty_map;
    list.pass = frame_.pass(use.desc, use.derived, *coefs_, stream_sel_, frame_count_, effective_mask());
    list.pass.tick_cycle = cycle;
    list.has_pass = true;
    list.complete = true;
    list.open = false;
    pass_busy_until_ = cycle + static_cast<uint64_t>(timing_.pass_cycles);
    recent_passes.push_back(list.pass);
    if (recent_passes.size() > 8) recent_passes.pop_front();
  }
  lists_[index] = list;
  filling_ = index;
  boundaries_[slot + timing_.playout_delay_slots] = list_number;

  // release_armed on the tick: certain, impossible, or one hypothesis each way while muted
  PulseList& opened = lists_[index];
  if (!release_armed_possible() || !sweep_clean(cycle)) {
    opened.armed = false;
  } else if (release_armed_certain()) {
    opened.armed = true;
  } else if (muted_) {
    PlayoutModel armed = *this;
    armed.lists_[index].armed = true;
    ++armed.forks_made;
    ++armed.cover["model fork on release_armed at a compute tick"];
    forks.push_back(armed);
    opened.armed = false;
  } else {
    opened.armed = true;
  }
}

// a held pass ends later by the cycles it was held; near the boundary both outcomes are kept
bool PlayoutModel::list_on_time(PulseList& list, uint64_t boundary_cycle, std::vector<PlayoutModel>& forks) {
  const uint64_t done = list.tick_cycle + static_cast<uint64_t>(timing_.list_done_cycles) + list.held_cycles;
  const uint64_t margin = static_cast<uint64_t>(timing_.list_done_margin);
  if (done + margin <= boundary_cycle) return true;
  if (done >= boundary_cycle + margin) return false;
  PlayoutModel late = *this;
  PulseList& other = late.lists_[static_cast<size_t>(&list - lists_.data())];
  other.held_cycles = 0;
  other.complete = false;
  ++late.forks_made;
  ++late.cover["model fork on a held pass near its boundary"];
  late.boundary(boundary_cycle, late.slot_of_cycle(boundary_cycle), other, forks);
  forks.push_back(late);
  return true;
}

void PlayoutModel::boundary(uint64_t cycle, long slot, PulseList& list, std::vector<PlayoutModel>& forks) {
  const int list_number = boundaries_[slot];
  if (swap_pending_ && swap_compute_done_ && swap_list_ == list_number) {
    playout_bank_ = compute_bank_;
    restart_sweep(cycle);
    swap_pending_ = false;
    swap_compute_done_ = false;
    ++cover["model playout-side switch"];
    predict(kLogSwapPlayout, static_cast<uint32_t>(playout_bank_), cycle);
  }
  position_ = 0;
  frame_pulses_ = 0;
  used_in_frame_.fill(false);
  playing_ = -1;

  bool plays = false;
  if (list.poisoned || list.poison_open) {
    plays = false;
    ++cover["model list poisoned"];
    predict(kLogListPoisoned, frame_count_ & 0xFFFFFF, cycle, !list.poisoned);
  } else if (list.flushed || !list.map_valid) {
    plays = false;
  } else if (!list.complete || list.stale) {
    plays = false;
    ++cover["model list not complete or stale"];
    if (list.overrun_armed) predict(kLogListOverrun, static_cast<uint32_t>(list_number) & 0xFFFFFF, cycle);
  } else if (list.held_cycles && !list_on_time(list, cycle, forks)) {
    plays = false;
    ++cover["model list late after a held pass"];
    if (list.overrun_armed) predict(kLogListOverrun, static_cast<uint32_t>(list_number) & 0xFFFFFF, cycle);
  } else if (!muted_) {
    plays = true;
  } else if (list.armed && release_armed_possible()) {
    if (release_armed_certain()) {
      plays = true;
    } else {
      PlayoutModel waiting = *this;
      ++waiting.forks_made;
      ++waiting.cover["model fork on a release boundary"];
      forks.push_back(waiting);
      plays = true;
    }
    if (plays) {
      release_pending_ = true;
      release_cycle_ = cycle + 1;
    }
  }
  if (plays) playing_ = static_cast<int>(&list - lists_.data());
}

void PlayoutModel::slot_tick(uint64_t cycle, long slot, std::vector<PlayoutModel>& forks) {
  const bool at_boundary = boundaries_.count(slot) != 0;
  if (at_boundary) {
    const int list_number = boundaries_[slot];
    PulseList& list = lists_[list_number & 1];
    // a list slot reused by a later tick no longer holds this list
    if (list.tick_slot + timing_.playout_delay_slots != slot) {
      PulseList gone;
      boundary(cycle, slot, gone, forks);
    } else {
      boundary(cycle, slot, list, forks);
    }
  }
  finish_slot_tick(slot);
}

void PlayoutModel::finish_slot_tick(long slot) {
  issue(slot);
  for (auto it = boundaries_.begin(); it != boundaries_.end() && it->first <= slot;) it = boundaries_.erase(it);
  ++position_;
}

void PlayoutModel::issue(long slot) {
  ExpectedFrame frame;
  frame.slot = slot;
  const bool first = position_ == 0 && boundaries_.count(slot) != 0;
  frame.nibble = first ? 0x8 : 0x0;
  frame.cmd_allowed = true;
  frame.why = "no list playing";

  if (playing_ >= 0 && (!muted_ || release_pending_)) {
    const PulseList& list = lists_[playing_];
    frame.list_number = static_cast<int>(list.pass.frame_count);
    frame.position = static_cast<int>(position_);
    // the boundary slot reads the compute view, every other slot the playout view
    const MapSlot* view = first ? compute_map() : playout_map();
    const int frame_slots = view ? view->desc.frame_slots : 0;
    frame.why = "position " + std::to_string(position_) + " past F or without an entry";
    if (position_ < frame_slots && position_ < kNumChannels && list.pass.list[position_].valid) {
      const ListEntry& entry = list.pass.list[position_];
      frame.chan = entry.chan;
      frame.cmd_allowed = false;
      const int electrode = entry.electrode;
      const bool bank_ok = view && (first ? compute_bank_ : playout_bank_) == list.bank;
      const bool enabled = electrode < kNumElectrodes && view && view->desc.elec[electrode].enable &&
                           !((effective_mask() >> electrode) & 1);
      const long since = electrode < kNumElectrodes && has_pulse_[electrode]
                             ? std::min(255L, slot - last_pulse_slot_[electrode])
                             : 255L;
      int failed = 0;
      if (!bank_ok) failed = 1;
      else if (!enabled) failed = 2;
      else if (since < view->desc.min_interval) failed = 3;
      else if (used_in_frame_[electrode]) failed = 4;
      else if (frame_pulses_ >= view->derived.pulses_per_frame) failed = 5;
      if (failed) {
        frame.cmd_allowed = true;
        frame.why = "pulse dropped by issue check " + std::to_string(failed);
        ++cover["model pulse dropped, check " + std::to_string(failed)];
        predict(kLogPulseDropped, static_cast<uint32_t>(failed << 8 | (electrode & 0x1F)), slot_cycle(slot));
      } else {
        has_pulse_[electrode] = true;
        last_pulse_slot_[electrode] = slot;
        used_in_frame_[electrode] = true;
        ++frame_pulses_;
        frame.nibble |= kFrameStim;
        frame.body = stim_body(electrode, entry.level, 0, 0);
        frame.why = "pulse";
      }
    }
  }
  expected_[slot] = frame;
  while (expected_.size() > 64) expected_.erase(expected_.begin());
}

std::string PlayoutModel::check_frame(const FwdFrame& observed, long slot, bool audio_known) {
  auto found = expected_.find(slot);
  if (found == expected_.end()) return "slot " + std::to_string(slot) + ": a frame where the model has no slot tick";
  ++cover["model frame with a prediction"];
  const ExpectedFrame& expected = found->second;
  if (expected.cut) {
    ++cover["model frame cut by a datapath reset"];
    return "";
  }
  const int kind = observed.kind();
  const int expected_kind = expected.nibble & 3;
  const std::string seen = frame_text(observed.nibble, observed.body);
  const std::string want = frame_text(expected.nibble, expected.body);
  std::string mismatch;

  const uint64_t head = (static_cast<uint64_t>(observed.nibble & 0xF) << 36) | observed.body;
  if (!observed.manchester_ok || crc16_bits(head, 40) != observed.crc) mismatch = "CRC-16 or Manchester coding wrong";
  else if (((observed.nibble >> 3) & 1) != ((expected.nibble >> 3) & 1)) mismatch = "first_slot differs";
  else if (observed.type_reserved()) mismatch = "type nibble reserved bit set";
  else if (expected_kind == kFrameStim) {
    const bool level_free = !audio_known && !coefficients_zero;
    const bool electrode_free = level_free && playout_map() && playout_map()->desc.strategy == kNofM;
    uint64_t mask = ~uint64_t{0};
    if (level_free) mask &= ~(uint64_t{0xFF} << 23);
    if (electrode_free) mask &= ~(uint64_t{0x1F} << 31);
    if (kind != kFrameStim || ((observed.body ^ expected.body) & mask)) mismatch = "STIM frame differs";
  } else if (kind == kFrameStim) {
    mismatch = "STIM frame where the model has none (" + expected.why + ")";
  } else if (kind == kFrameCmd) {
    if (!expected.cmd_allowed) {
      mismatch = "command in a slot that carries a pulse";
    } else {
      const int seq = observed.cmd_seq();
      const int opcode = observed.cmd_opcode();
      const int arg = observed.cmd_arg();
      if (observed.cmd_reserved()) mismatch = "command reserved bits set";
      else if (seq == last_cmd_.seq && opcode == last_cmd_.opcode && arg == last_cmd_.arg) ++cover["model command retry"];
      else if (seq != next_seq_) mismatch = "command sequence " + std::to_string(seq) + ", model expects " + std::to_string(next_seq_);
      else if (opcode == kCmdRelock) {
        if (link_ == LinkState::kLocked && !external_causes) mismatch = "RELOCK while the model holds the link locked";
      } else if (opcode == kCmdStatusPoll || opcode == kCmdMeasSetup) {
        // the frame is decoded a slot after its tick, so a loss later in its own slot is allowed
        const bool locked_at_tick = link_left_ > slot_cycle(slot) + 1;
        if (link_ == LinkState::kLost && !locked_at_tick) mismatch = "host command while the link is lost";
        else if (host_sent_ >= host_queue_.size()) mismatch = "host command that was never pushed";
        else if (host_queue_[host_sent_].opcode != opcode || host_queue_[host_sent_].arg != arg)
          mismatch = "host command out of order or with the wrong argument";
        else ++host_sent_;
      } else {
        mismatch = "undefined opcode";
      }
      if (mismatch.empty() && !(seq == last_cmd_.seq && opcode == last_cmd_.opcode && arg == last_cmd_.arg)) {
        last_cmd_ = {seq, opcode, arg};
        next_seq_ = (seq + 1) & 0xF;
        ++cover[opcode == kCmdRelock ? "model RELOCK" : "model host command"];
      }
    }
  } else if (kind != kFrameIdle || observed.body) {
    mismatch = "IDLE frame malformed";
  }
  if (mismatch.empty()) return "";
  return "slot " + std::to_string(slot) + ": " + mismatch + ", expected " + want + " (" + expected.why + "), got " + seen;
}

void PlayoutModel::predict_read(uint64_t cycle, uint32_t address, RegisterPrediction& prediction) const {
  const uint64_t phase = cycle >= first_cycle_ ? (cycle - first_cycle_) % kSlotCycles : 0;
  // bank and swap state change at slot ticks, compute ticks and the end of a check
  const bool near_tick = phase <= 2 || (phase >= static_cast<uint64_t>(timing_.compute_phase) &&
                                        phase <= static_cast<uint64_t>(timing_.compute_phase) + 2);
  const uint64_t check_end = check_start_ + static_cast<uint64_t>(timing_.check_cycles);
  const bool near_check = check_start_ && ((cycle + 1 >= check_start_ && cycle <= check_start_ + 1) ||
                                           (cycle + 2 >= check_end && cycle <= check_end + 2));
  const bool near_result = result_cycle_ && cycle + 2 >= result_cycle_ && cycle <= result_cycle_ + 2;
  auto banks = [&](RegisterPrediction& p, int valid_bit, int pending_bit, int compute_bit, int playout_bit) {
    if (near_tick || near_check) return;
    p.exact(1u << valid_bit, map_in_use_ ? 1 : 0);
    p.exact(1u << pending_bit, swap_pending_ ? 1 : 0);
    p.exact(1u << compute_bit, static_cast<uint32_t>(compute_bank_));
    p.exact(1u << playout_bit, static_cast<uint32_t>(playout_bank_));
  };

  switch (address) {
    case 0x008: {
      banks(prediction, 0, 1, 7, 8);
      // the block reset's clearing ends exactly; a soft reset's edges are left a cycle each way
      const bool soft_edge = soft_reset_from_ && ((cycle + 1 >= soft_reset_from_ && cycle <= datapath_reset_until_ + 1) ||
                                                  (cycle + 1 >= init_busy_until_ && cycle <= init_busy_until_ + 1));
      if (!soft_edge) prediction.exact(1u << 4, cycle < init_busy_until_ ? 1 : 0);
      if (!near_check) prediction.exact(1u << 9, check_running_ ? 1 : 0);
      break;
    }
    case 0x020:
      banks(prediction, 19, 18, 16, 17);
      if (!near_check) prediction.exact(1u << 0, check_running_ ? 1 : 0);
      if (!near_result && !near_check && result_known_) {
        prediction.exact(1u << 1, result_accepted_ ? 1 : 0);
        prediction.exact(0x7Cu, static_cast<uint32_t>(result_reason_));
        prediction.exact(0xFF00u, static_cast<uint32_t>(result_index_));
      }
      break;
    case 0x024:
      prediction.exact(0xFFFFFFFF, disable_mask_);
      break;
    case 0x028: {
      uint32_t open_bits = 0;
      for (auto& pending : auto_pending_) open_bits |= pending.bit;
      for (int e = 0; e < 32; ++e)
        if (!((open_bits >> e) & 1)) prediction.exact(1u << e, (auto_mask_ >> e) & 1);
      break;
    }
    case 0x038:
      if (frame_count_known_ && !near_tick) prediction.exact(0xFFFFFFFF, frame_count_);
      break;
    case 0x040:
      prediction.exact(0xFFFFFFFF, coef_addr_ & 0x80000FFFu);
      break;
    case 0x044: {
      const uint32_t word = coef_addr_ & 0xFFF;
      if (word < static_cast<uint32_t>(coefs_->words_in_use()) || (word >= kFitPathFirst && word < kFitPathEnd))
        prediction.exact(0xFFFFFFFF, coefs_->words[word]);
      break;
    }
    case 0x048:
    case 0x04C: {
      const int base = address == 0x048 ? 0 : 16;
      uint32_t value = 0;
      for (int i = 0; i < 16 && base + i < kNumChannels; ++i) value |= static_cast<uint32_t>(stream_sel_[base + i]) << (2 * i);
      prediction.exact(0xFFFFFFFF, value);
      break;
    }
    default:
      if (address >= 0x200 && address < 0x400 && !swap_pending_ && !near_tick && !near_check)
        prediction.exact(0xFFFFFFFF, image_[1 - compute_bank_][(address - 0x200) / 4]);
      else if (address >= 0x400 && address < 0x600 && !near_tick && !near_check)
        prediction.exact(0xFFFFFFFF, image_[compute_bank_][(address - 0x400) / 4]);
      break;
  }
}

int PlayoutModel::refusal(uint64_t access, bool write, uint32_t address, uint32_t data) const {
  if (address == 0x044) {
    // the fitted-path words are open while running, the filter words only while stopped
    const uint32_t word = coef_addr_ & 0xFFF;
    const bool fitted = word >= kFitPathFirst && word < kFitPathEnd;
    if ((run_ && !fitted) || access < init_busy_until_ || access < datapath_reset_until_) return 1;
    if (!fitted && word >= static_cast<uint32_t>(coefs_->words_in_use())) return 1;
    return 0;
  }
  if (!write) return 0;
  if (address >= 0x200 && address < 0x400) {
    const uint64_t check_end = check_start_ + static_cast<uint64_t>(timing_.check_cycles);
    if (check_start_ && access + 2 >= check_end && access <= check_end + 2) return -1;
    return check_running_ || swap_pending_ ? 1 : 0;
  }
  if (address == 0x048 || address == 0x04C) {
    if (run_) return 1;
    const int fields = address == 0x048 ? 16 : kNumChannels - 16;
    for (int i = 0; i < fields; ++i)
      if (((data >> (2 * i)) & 3) == 3) return 1;
    // the upper half of STREAM_SEL1 holds no field and is not checked
    return 0;
  }
  if (address == 0x084) return access < datapath_reset_until_ ? 1 : 0;
  return 0;
}

std::string PlayoutModel::describe_state(long slot) const {
  std::string text;
  auto found = expected_.find(slot);
  if (found == expected_.end()) return "no prediction for this slot";
  const ExpectedFrame& frame = found->second;
  char line[256];
  std::snprintf(line, sizeof line, "list %d position %d channel %d, compute map %d playout map %d, %s, link %s",
                frame.list_number, frame.position, frame.chan, compute_map() ? compute_map()->id : -1,
                playout_map() ? playout_map()->id : -1, muted_ ? "muted" : "not muted",
                link_ == LinkState::kLocked ? "locked" : link_ == LinkState::kLost ? "lost" : "unknown");
  text = line;
  const PassResult* pass = frame.list_number >= 0 ? pass_for_list(frame.list_number) : nullptr;
  if (pass && frame.chan >= 0) {
    const ChannelTrace& trace = pass->chan[frame.chan];
    std::snprintf(line, sizeof line,
                  "; model stages of channel %d: filterbank (%lld, %lld), envelope %d, floor %d, gain %d, level %d",
                  frame.chan, static_cast<long long>(trace.re), static_cast<long long>(trace.im), trace.env,
                  trace.floor, trace.gain, trace.level);
    text += line;
  }
  return text;
}

uint64_t PlayoutModel::signature() const {
  uint64_t hash = frame_.signature();
  for (auto& list : lists_) {
    hash = mix(hash, (list.open << 0) | (list.complete << 1) | (list.stale << 2) | (list.poisoned << 3) |
                         (list.flushed << 4) | (list.armed << 5) | (list.map_valid << 6) | (list.has_pass << 7));
    hash = mix(hash, static_cast<uint64_t>(list.bank + 2));
    hash = mix(hash, list.held_cycles);
    for (auto& entry : list.pass.list)
      hash = mix(hash, entry.valid ? static_cast<uint64_t>(entry.electrode * 256 + entry.level + 1) : 0);
  }
  hash = mix(hash, static_cast<uint64_t>(compute_bank_ * 4 + playout_bank_ * 2 + map_in_use_));
  hash = mix(hash, static_cast<uint64_t>(swap_pending_ * 4 + swap_compute_done_ * 2 + check_running_));
  hash = mix(hash, static_cast<uint64_t>(muted_ * 4 + release_pending_ * 2) + static_cast<uint64_t>(link_) * 8);
  hash = mix(hash, static_cast<uint64_t>(next_compute_slot_));
  hash = mix(hash, static_cast<uint64_t>(playing_ + 2));
  hash = mix(hash, effective_mask());
  hash = mix(hash, auto_pending_.size());
  hash = records.signature(hash);
  for (int e = 0; e < kNumElectrodes; ++e)
    hash = mix(hash, has_pulse_[e] ? static_cast<uint64_t>(last_pulse_slot_[e] + 1) : 0);
  return hash;
}

}  // namespace blw
