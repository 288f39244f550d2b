// Binaural link reference model at transaction level
#include "blw_bin_model.h"

#include <algorithm>
#include <cmath>

#include "blw_audio_model.h"
#include "blw_link.h"

namespace blw {

uint32_t bin_ctrl_word(bool enable, int role, int down_slots) {
  return (enable ? kBinCtrlEnable : 0u) | (role == kBinFollower ? kBinCtrlFollower : 0u) |
         (static_cast<uint32_t>(down_slots & 0xF) << 8);
}

uint32_t bin_timing_word(int modem_delay, int offset) {
  return (static_cast<uint32_t>(modem_delay) & 0xFFFu) | ((static_cast<uint32_t>(offset) & 0xFFFu) << 16);
}

static int sign_extend(uint32_t value, int bits) {
  const uint32_t sign = 1u << (bits - 1);
  return static_cast<int>((value ^ sign) - sign);
}

BinStatus bin_status_decode(uint32_t word) {
  BinStatus status;
  status.state = static_cast<int>(word & 3u);
  status.far_role = static_cast<int>((word >> 2) & 1u);
  status.role_mismatch = (word >> 3) & 1u;
  status.count_valid = (word >> 4) & 1u;
  status.agc_linked = (word >> 5) & 1u;
  status.phase_error = sign_extend((word >> 16) & 0xFFFu, 12);
  return status;
}

BinMailStatus bin_mail_status_decode(uint32_t word) {
  BinMailStatus status;
  status.tx_busy = word & 1u;
  status.rx_valid = (word >> 1) & 1u;
  status.tx_num = static_cast<int>((word >> 4) & 0xFu);
  status.rx_num = static_cast<int>((word >> 8) & 0xFu);
  status.lost = static_cast<int>(word >> 16);
  return status;
}

// Frame fields

uint64_t bin_pack(const BinFields& f) {
  uint64_t bits = 0;
  bits |= static_cast<uint64_t>(f.role & 1) << 39;
  bits |= static_cast<uint64_t>(f.state & 3) << 37;
  bits |= static_cast<uint64_t>(f.count_low & 0xF) << 33;
  bits |= static_cast<uint64_t>(f.count_piece & 0x7F) << 26;
  bits |= static_cast<uint64_t>(f.atten & 0x7FF) << 15;
  bits |= static_cast<uint64_t>(f.mail_valid & 1) << 14;
  bits |= static_cast<uint64_t>(f.mail_num & 0xF) << 10;
  bits |= static_cast<uint64_t>(f.mail_pos & 3) << 8;
  bits |= static_cast<uint64_t>(f.mail_byte & 0xFF);
  return bits;
}

BinFields bin_unpack(uint64_t bits) {
  BinFields f;
  f.role = static_cast<int>((bits >> 39) & 1);
  f.state = static_cast<int>((bits >> 37) & 3);
  f.count_low = static_cast<int>((bits >> 33) & 0xF);
  f.count_piece = static_cast<int>((bits >> 26) & 0x7F);
  f.atten = static_cast<int>((bits >> 15) & 0x7FF);
  f.mail_valid = static_cast<int>((bits >> 14) & 1);
  f.mail_num = static_cast<int>((bits >> 10) & 0xF);
  f.mail_pos = static_cast<int>((bits >> 8) & 3);
  f.mail_byte = static_cast<int>(bits & 0xFF);
  return f;
}

int bin_count_piece(uint32_t count) {
  const int j = static_cast<int>(count & 3u);
  return static_cast<int>((count >> (4 + 7 * j)) & 0x7Fu);
}

BinFields bin_fields(int role, int state, uint32_t count, uint32_t atten, int mail_num) {
  BinFields f;
  f.role = role;
  f.state = state;
  f.count_low = static_cast<int>(count & 0xFu);
  f.count_piece = bin_count_piece(count);
  f.atten = bin_atten_encode(atten);
  f.mail_num = mail_num;
  return f;
}

std::vector<uint8_t> bin_chips(const BinFields& fields) {
  const uint64_t bits = bin_pack(fields);
  return encode_forward(static_cast<int>(bits >> 36), bits & 0xFFFFFFFFFull);
}

// Attenuation code

int bin_atten_encode(uint32_t atten) {
  const uint32_t code = (atten + 63u) / 64u;
  return static_cast<int>(std::min<uint32_t>(code, kBinAttenCodeMax));
}

uint32_t bin_atten_decode(int code) {
  return code >= kBinAttenCodeMax ? kBinAttenFull : static_cast<uint32_t>(code) * 64u;
}

uint32_t bin_linked_atten(int own_code, int far_code) {
  return std::max(bin_atten_decode(own_code), bin_atten_decode(far_code));
}

// Count assembly: four good frames, count_low rising by one, no bad frame between,
// at most two slot ticks between two strobes

bool BinCountAssembler::good(const BinFields& f, long tick_index, uint32_t& count) {
  const bool follows = run_ > 0 && f.count_low == ((last_low_ + 1) & 0xF) && tick_index - last_tick_ <= 2;
  run_ = follows ? run_ + 1 : 1;
  last_low_ = f.count_low;
  last_tick_ = tick_index;
  pieces_[f.count_low & 3] = static_cast<uint32_t>(f.count_piece);
  if (run_ < 4) return false;

  // Field j came from the frame b = (c - j) mod 4 slots back, so c >> s is that frame's
  // field plus the borrow that subtracting b from the bits below s would take.
  uint32_t value = static_cast<uint32_t>(f.count_low);
  for (int j = 0; j < 4; ++j) {
    const int shift = 4 + 7 * j;
    const uint32_t back = static_cast<uint32_t>(((f.count_low & 3) - j + 4) & 3);
    const uint32_t below = value & ((1u << shift) - 1u);
    const uint32_t borrow = below < back ? 1u : 0u;
    value |= ((pieces_[j] + borrow) & 0x7Fu) << shift;
  }
  count = value;
  return true;
}

// Link states

void BinLinkModel::enable() {
  enabled_ = true;
  status = BinStatus{};
  good_run_ = 0;
  ticks_since_good_ = 0;
  heard_ = false;
}

void BinLinkModel::disable() {
  enabled_ = false;
  status.state = kBinDown;
  status.count_valid = false;
  good_run_ = 0;
}

void BinLinkModel::set_state(int next) {
  if (next == status.state) return;
  state_changes.push_back({status.state, next});
  events.push_back({now, kEvBinState, static_cast<uint32_t>((status.state << 2) | next)});
  ++bin_change_irqs;
  status.state = next;
}

void BinLinkModel::strobe_good() {
  if (!enabled_) return;
  ticks_since_good_ = 0;
  heard_ = true;
}

void BinLinkModel::good(const BinFields& f, int phase_error, bool restart_count) {
  if (!enabled_) return;
  if (restart_count) strobe_good();
  if (good_run_ > 0 && f.count_low == ((last_low_ + 1) & 0xF)) ++good_run_;
  else good_run_ = 1;
  last_low_ = f.count_low;
  status.far_role = f.role;
  if (status.state == kBinDown && good_run_ >= 4) set_state(kBinUp);
  if (status.state == kBinDown) return;

  const bool mismatch = f.role == role;
  if (mismatch && !status.role_mismatch) {
    events.push_back({now, kEvBinMismatch, static_cast<uint32_t>(role & 1)});
    ++mismatch_events;
    ++bin_change_irqs;
  }
  status.role_mismatch = mismatch;
  bool aligned = false;
  if (role == kBinFollower) {
    status.phase_error = phase_error;
    aligned = f.role == kBinLeader && f.state >= kBinUp && std::abs(phase_error) <= kBinLockWindow;
  } else {
    status.phase_error = 0;
    aligned = f.role == kBinFollower && f.state >= kBinLocked;
  }
  set_state(!mismatch && aligned ? kBinLocked : kBinUp);
  if (status.state == kBinLocked) status.count_valid = true;
}

void BinLinkModel::count_mismatch() {
  if (status.state == kBinLocked) set_state(kBinUp);
}

// A bad frame neither restarts the down count nor changes the state, but it breaks the run to up
void BinLinkModel::bad() {
  if (!enabled_) return;
  good_run_ = 0;
}

void BinLinkModel::slot_tick() {
  if (!enabled_ || !heard_) return;
  ++ticks_since_good_;
  if (status.state != kBinDown && ticks_since_good_ >= down_slots + 2) {
    set_state(kBinDown);
    status.role_mismatch = false;
    good_run_ = 0;
  }
}

// Mailbox receiver

void BinMailModel::reset() {
  first_ = true;
  e_ = 1;
  last_seen_ = 0;
  assembly_ = 0;
}

void BinMailModel::count_lost(int from, int to_inclusive, int& counted) {
  // (to - from + 1) mod 15 numbers, none when from = to + 1
  const int k = ((to_inclusive - from + 1) % 15 + 15) % 15;
  counted += k;
}

void BinMailModel::good(const BinFields& f) {
  const int n = f.mail_num;
  int counted = 0;
  if (first_) {
    first_ = false;
    e_ = n == 0 ? 1 : (f.mail_valid ? n : next_number(n));
    last_seen_ = n;
  } else if (n == 0) {
    if (last_seen_ != 0) count_lost(e_, last_seen_, counted);
    e_ = 1;
    last_seen_ = 0;
  } else if (f.mail_valid) {
    if (n != e_) count_lost(e_, (n + 13) % 15 + 1, counted);
    e_ = n;
    last_seen_ = n;
  } else {
    count_lost(e_, n, counted);
    e_ = next_number(n);
    last_seen_ = n;
  }

  // assembly of consecutive bytes 0 to 3 of one number
  if (f.mail_valid && n != 0) {
    const bool continues = assembly_ > 0 && f.mail_pos == assembly_ && n == assembly_num_ &&
                           f.count_low == ((assembly_low_ + 1) & 0xF);
    if (f.mail_pos == 0) {
      assembly_ = 1;
      word_ = static_cast<uint32_t>(f.mail_byte);
    } else if (continues) {
      word_ |= static_cast<uint32_t>(f.mail_byte) << (8 * f.mail_pos);
      ++assembly_;
    } else {
      assembly_ = 0;
    }
    assembly_num_ = n;
    assembly_low_ = f.count_low;
    if (assembly_ == 4) {
      if (rx_valid) ++counted;
      delivered.push_back({n, word_});
      rx_valid = true;
      assembly_ = 0;
      e_ = next_number(n);
    }
  } else {
    assembly_ = 0;
  }
  if (counted) {
    lost += counted;
    lost_events.push_back(counted);
  }
}

// Linked AGC

void BinAgcPairModel::received(const BinFields& f) {
  const int index = f.count_low & 15;
  far_code_[index] = f.atten;
  far_state_[index] = f.state;
  far_arrival_[index] = ticks_;
}

void BinAgcPairModel::enable() {
  ticks_ = 0;
  for (long& arrival : far_arrival_) arrival = -100;
  used_code_ = 0;
  used_state_ = kBinDown;
}

BinAgcPairModel::Decision BinAgcPairModel::tick(const BinFields* own) {
  Decision decision;
  const long now = ticks_++;
  // without our own frame there is no count c, so no far entry is read
  const int index = own ? own->count_low & 15 : -1;
  const bool counts = index >= 0 && far_arrival_[index] >= now - 15;
  decision.far_missing = !counts;
  if (counts) {
    used_code_ = far_code_[index];
    used_state_ = far_state_[index];
  }
  decision.own_code = own ? own->atten : 0;
  decision.far_code = used_code_;
  decision.paired = own && own->state == kBinLinking && used_state_ == kBinLinking;
  decision.value = bin_linked_atten(decision.own_code, decision.far_code);
  return decision;
}

uint32_t BinAgcHoldModel::sample(bool linked, uint32_t linked_value, uint32_t own, bool agc_link) {
  if (linked) {
    holding = true;
    hold = linked_value;
    return linked_value;
  }
  if (!agc_link) holding = false;
  if (holding && hold > own) {
    const uint32_t applied = hold;
    hold -= std::max<uint32_t>(hold >> slow_release, 1u);
    return applied;
  }
  holding = false;
  return own;
}

int32_t bin_agc_output(int32_t x, uint32_t applied) {
  int32_t mantissa = 0;
  int32_t shift = 0;
  AudioModel::exp2_q12(-static_cast<int32_t>(applied), mantissa, shift);
  const int down = std::min(15 - shift, 24 + 18);
  int64_t value = static_cast<int64_t>(x) * mantissa;
  if (down > 0) value = (value + (int64_t{1} << (down - 1))) >> down;
  const int64_t high = (int64_t{1} << 23) - 1;
  return static_cast<int32_t>(std::clamp(value, -high - 1, high));
}

// Timed commit

BinCommitVerdict bin_commit_verdict(bool count_valid, uint32_t slot, uint32_t count) {
  if (!count_valid) return kBinCommitRejectedInvalid;
  const uint32_t d = slot - count;
  if (d < kBinCommitWindow) return kBinCommitPending_;
  if (d >= 0u - kBinCommitWindow) return kBinCommitLateNow;
  return kBinCommitRejectedRange;
}

bool bin_at_or_after(uint32_t count, uint32_t slot) { return count - slot < 0x80000000u; }

// Alignment

int bin_wrap_error(long cycles) {
  long e = cycles % kBinSlotCycles;
  if (e < -kBinSlotCycles / 2) e += kBinSlotCycles;
  if (e >= kBinSlotCycles / 2) e -= kBinSlotCycles;
  return static_cast<int>(e);
}

int bin_step_cycles(int grid_error) { return ((-grid_error) % kBinSlotCycles + kBinSlotCycles) % kBinSlotCycles; }

long bin_pull_in_slots(int grid_error, double drift_per_slot) {
  const int gap = bin_step_cycles(grid_error);
  if (gap <= kBinLockWindow || gap >= kBinSlotCycles - kBinLockWindow) return 0;
  const double rate = kBinPullInMax + drift_per_slot;
  if (rate <= 0.0) return -1;
  return static_cast<long>(std::ceil((gap - kBinLockWindow) / rate));
}

std::string bin_state_name(int state) {
  switch (state) {
    case kBinDown:
      return "down";
    case kBinUp:
      return "up";
    case kBinLocked:
      return "locked";
    default:
      return "state " + std::to_string(state);
  }
}

}  // namespace blw
