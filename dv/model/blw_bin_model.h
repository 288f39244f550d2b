// Binaural link reference model at transaction level
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace blw {

constexpr int kBinAgcDelay = 4;
constexpr int kBinLockWindow = 32;
constexpr int kBinAlignCycles = 40;
constexpr int kBinPullInMax = 3;
constexpr uint32_t kBinCommitWindow = 65536;
constexpr int kBinAttenCodeMax = 2047;
constexpr uint32_t kBinAttenFull = 1u << 17;
constexpr int kBinSlotCycles = 2560;
constexpr int kBinOffsetMax = 1280;
constexpr int kBinModemDelayMax = 2560;

enum BinState { kBinDown = 0, kBinUp = 1, kBinLocked = 2, kBinLinking = 3 };
enum BinRole { kBinLeader = 0, kBinFollower = 1 };

// Register offsets and fields
enum BinReg : uint32_t {
  kRegBinCtrl = 0x0A0,
  kRegBinTiming = 0x0A4,
  kRegBinStatus = 0x0A8,
  kRegBinSharedCount = 0x0AC,
  kRegBinMailTx = 0x0B0,
  kRegBinMailRx = 0x0B4,
  kRegBinMailStatus = 0x0B8,
  kRegBinCommitSlot = 0x0BC,
  kRegBinCommitCtrl = 0x0C0,
};

constexpr uint32_t kBinCtrlEnable = 1u << 0;
constexpr uint32_t kBinCtrlFollower = 1u << 1;
constexpr uint32_t kBinCommitArm = 1u << 0;
constexpr uint32_t kBinCommitCancel = 1u << 1;
constexpr uint32_t kBinCommitPending = 1u << 8;
constexpr uint32_t kBinCommitLate = 1u << 9;
constexpr uint32_t kBinCommitCancelled = 1u << 10;
constexpr uint32_t kIrqBinChange = 1u << 7;
constexpr uint32_t kIrqMailRx = 1u << 8;
constexpr uint32_t kIrqMailTxDone = 1u << 9;
constexpr uint32_t kIrqTimedDone = 1u << 10;

constexpr int kEvBinState = 0x60;
constexpr int kEvBinMismatch = 0x61;
constexpr int kEvBinCountJump = 0x62;
constexpr int kEvBinStep = 0x63;
constexpr int kEvBinMailLost = 0x64;
constexpr int kEvTimedLate = 0x65;
constexpr int kEvTimedCancel = 0x66;
constexpr int kRejCommitSlot = 20;

uint32_t bin_ctrl_word(bool enable, int role, int down_slots);
uint32_t bin_timing_word(int modem_delay, int offset);

// BIN_STATUS fields
struct BinStatus {
  int state = 0;
  int far_role = 0;
  bool role_mismatch = false;
  bool count_valid = false;
  bool agc_linked = false;
  int phase_error = 0;
};
BinStatus bin_status_decode(uint32_t word);

struct BinMailStatus {
  bool tx_busy = false;
  bool rx_valid = false;
  int tx_num = 0;
  int rx_num = 0;
  int lost = 0;
};
BinMailStatus bin_mail_status_decode(uint32_t word);

// The 40 bits between sync and CRC
struct BinFields {
  int role = 0;
  int state = 0;
  int count_low = 0;
  int count_piece = 0;
  int atten = 0;
  int mail_valid = 0;
  int mail_num = 0;
  int mail_pos = 0;
  int mail_byte = 0;
};

uint64_t bin_pack(const BinFields& fields);
BinFields bin_unpack(uint64_t bits);
int bin_count_piece(uint32_t count);
// the fields a sender gives for count c, state, role and attenuation (Q6.12), without a mailbox byte
BinFields bin_fields(int role, int state, uint32_t count, uint32_t atten, int mail_num);
// sync and Manchester chips of a whole frame
std::vector<uint8_t> bin_chips(const BinFields& fields);

int bin_atten_encode(uint32_t atten);
uint32_t bin_atten_decode(int code);
// linked attenuation of one sample from the two sides' codes of sample j - K
uint32_t bin_linked_atten(int own_code, int far_code);

// Joins the count pieces of four aligned frames into the 32-bit count
class BinCountAssembler {
 public:
  // a good frame, its strobe given as our slot tick index; returns true when count holds a whole count
  bool good(const BinFields& fields, long tick_index, uint32_t& count);
  void bad() { run_ = 0; }
  void clear() { run_ = 0; }

 private:
  int run_ = 0;
  int last_low_ = 0;
  long last_tick_ = 0;
  uint32_t pieces_[4] = {};
};

// One event the model expects in the event log, with the cycle of its cause
struct BinEvent {
  uint64_t cycle = 0;
  int code = 0;
  uint32_t arg = 0;
};

// The receive rules of one side: up, down, locked, roles and the down count
class BinLinkModel {
 public:
  int role = kBinLeader;
  int down_slots = 1;
  BinStatus status;
  std::vector<std::pair<int, int>> state_changes;
  long mismatch_events = 0;
  long bin_change_irqs = 0;
  // BinState and BinMismatch as the log should show them; the caller sets now before each call
  std::vector<BinEvent> events;
  uint64_t now = 0;

  void enable();
  void disable();
  // restart_count false leaves the down count to strobe_good(), for a caller that takes a
  // frame some cycles after its strobe
  void good(const BinFields& fields, int phase_error, bool restart_count = true);
  void strobe_good();
  void bad();
  void slot_tick();
  // a locked follower whose learned count no longer fits the leader's frames
  void count_mismatch();

 private:
  void set_state(int next);
  bool enabled_ = false;
  int good_run_ = 0;
  int last_low_ = 0;
  int ticks_since_good_ = 0;
  bool heard_ = false;
};

// The mailbox receiver: e, LOST and deliveries
class BinMailModel {
 public:
  struct Delivery {
    int number = 0;
    uint32_t word = 0;
  };
  long lost = 0;
  std::vector<int> lost_events;
  std::vector<Delivery> delivered;
  bool rx_valid = false;

  void reset();
  void good(const BinFields& fields);
  void bad() { assembly_ = 0; }
  void missed() { assembly_ = 0; }
  void read() { rx_valid = false; }
  int expected_next() const { return e_; }

 private:
  void count_lost(int from, int to_inclusive, int& counted);
  static int next_number(int n) { return n % 15 + 1; }
  bool first_ = true;
  int e_ = 1;
  int last_seen_ = 0;
  int assembly_ = 0;
  int assembly_num_ = 0;
  int assembly_low_ = 0;
  uint32_t word_ = 0;
};

// Pairing of one side. At a slot tick the side takes the frame it sent K - 1 slots
// earlier, of count c, and the far frame of count c, and pairs the sample of the slot that
// starts when both show state 3. A far frame counts when it arrived good after the tick 16
// ticks back; otherwise the far code and state used at the previous tick are repeated.
class BinAgcPairModel {
 public:
  struct Decision {
    bool paired = false;
    uint32_t value = 0;
    int own_code = 0;
    int far_code = 0;
    bool far_missing = false;
  };
  // a good far frame, in the order of the strobes
  void received(const BinFields& fields);
  // a slot tick, with the frame this side sent K - 1 slots earlier (nullptr when it sent none)
  Decision tick(const BinFields* own_frame);
  // ENABLE set: no far frame from before counts, and the repeated state is 0
  void enable();

 private:
  int far_code_[16] = {};
  int far_state_[16] = {};
  // ticks before each entry's frame arrived; an entry counts only within 16 ticks
  long far_arrival_[16] = {};
  long ticks_ = 0;
  int used_code_ = 0;
  int used_state_ = 0;
};

// The hold after a side stops pairing: H starts at the last linked attenuation, each sample
// applies max(H, A), and after a sample with H > A, H falls by max(H >> agc_slow_release, 1).
// The hold ends at the first sample with A >= H, which gets A.
class BinAgcHoldModel {
 public:
  int slow_release = 0;
  bool holding = false;
  uint32_t hold = 0;
  // one sample; linked tells whether the link paired it and gives its value
  uint32_t sample(bool linked, uint32_t linked_value, uint32_t own, bool agc_link = true);
};

// AGC output of one sample x for an applied attenuation (Q6.12), bit-true as the AGC computes it
int32_t bin_agc_output(int32_t x, uint32_t applied);

// Timed commit verdict and its swap rule
enum BinCommitVerdict { kBinCommitRejectedInvalid, kBinCommitPending_, kBinCommitLateNow, kBinCommitRejectedRange };
BinCommitVerdict bin_commit_verdict(bool count_valid, uint32_t slot, uint32_t count);
bool bin_at_or_after(uint32_t count, uint32_t slot);

// Slots a stimulating follower takes to pull a grid error E into the lock window with
// pull-in of min(3, G) against a drift of drift_per_slot cycles (positive when the
// follower's clock is fast and its error grows by itself)
long bin_pull_in_slots(int grid_error, double drift_per_slot);
int bin_step_cycles(int grid_error);
int bin_wrap_error(long cycles);

std::string bin_state_name(int state);

}  // namespace blw
