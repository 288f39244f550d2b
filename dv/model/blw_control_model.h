// Event log, interrupt, watchdog and link supervisor as the host sees them
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "blw_link.h"

namespace blw {

// Event codes of the log
enum LogCode : int {
  kLogMapAccepted = 0x01,
  kLogMapRejected = 0x02,
  kLogSwapCompute = 0x03,
  kLogSwapPlayout = 0x04,
  kLogMicFlags = 0x10,
  kLogMicsBothOut = 0x11,
  kLogI2sSlip = 0x12,
  kLogBfReset = 0x13,
  kLogPulseDropped = 0x20,
  kLogListOverrun = 0x21,
  kLogListPoisoned = 0x22,
  kLogLinkLost = 0x30,
  kLogLinkLocked = 0x31,
  kLogCmdDone = 0x32,
  kLogCmdFailed = 0x33,
  kLogBtCrcError = 0x34,
  kLogImpDisable = 0x35,
  kLogRamCorrected = 0x40,
  kLogScrubCorrected = 0x41,
  kLogWatchdogFirst = 0x50,
  kLogFaultRamDed = 0x80,
  kLogFaultMapCrc = 0x81,
  kLogFaultLoudness = 0x82,
  kLogFaultFramer = 0x83,
  kLogFaultWatchdog = 0x84,
};

// Interrupt bits of IRQ_STATUS and IRQ_ENABLE
enum IrqBit : int { kIrqBitEvent = 0, kIrqBitFault, kIrqBitMapDone, kIrqBitWdog, kIrqBitCmdDone, kIrqBitLinkChange, kIrqBitImpReport, kIrqBitCount };

// IRQ_ENABLE also holds bits 7 to 10 of the binaural link and bits 11 and 12 of the acoustic
// path, which this model does not predict
constexpr int kIrqEnableBits = 13;
constexpr uint32_t kIrqAcousticBits = 3u << 11;

// The control unit takes an event within 41 cycles of its source offering it, and a fault record
// within 11. A source with several places offers them one at a time, so an event that waits
// behind another of its own source gets twice the time.
constexpr uint64_t kTakeCycles = 42;
constexpr uint64_t kFaultTakeCycles = 12;

// TIMESTAMP in a cycle: it steps on the edge that ends each slot tick, so it reads s in the tick
// cycle of slot s and s + 1 for the rest of that slot
inline uint32_t timestamp_at(uint64_t first_cycle, uint64_t cycle) {
  if (cycle <= first_cycle) return 0;
  return static_cast<uint32_t>((cycle - first_cycle - 1) / kSlotCycles + 1);
}

struct PredictedRecord {
  int code = 0;
  uint32_t arg = 0;
  uint32_t arg_mask = 0xFFFFFF;
  // cycles in which the control unit can take the event
  uint64_t earliest = 0;
  uint64_t latest = 0;
  // the specification leaves open whether this record is written
  bool optional = false;
};

// a log record that a read can find, with the cycle from which the control unit can have taken it
struct MatchedRecord {
  bool found = false;
  uint64_t earliest = 0;
};

struct ObservedRecord {
  uint64_t pop_cycle = 0;
  bool timed = false;
  uint32_t time = 0;
  int code = 0;
  uint32_t arg = 0;
};

// EVENT_COUNT.DROPPED as the host read it, to tell a dropped record from a missing one
class DropHistory {
 public:
  void clear() { reads_.clear(); }
  void read(uint64_t cycle, uint32_t dropped) { reads_.push_back({cycle, dropped}); }
  // whether DROPPED has grown since the last read at or before this cycle
  bool dropped_since(uint64_t cycle) const;
  // whether any read has found a dropped event
  bool any() const { return !reads_.empty() && reads_.back().second != 0; }

 private:
  std::vector<std::pair<uint64_t, uint32_t>> reads_;
};

// The records one hypothesis expects in the log, oldest first
class RecordPrediction {
 public:
  void add(const PredictedRecord& record);
  // the observed record against the prediction; empty when it fits
  std::string match(const ObservedRecord& seen, const DropHistory& drops, bool open_code,
                    MatchedRecord* out = nullptr);
  // records that must have been taken before this cycle and are not read yet
  int certain_before(uint64_t cycle) const;
  // the control unit takes no event in this cycle, so every record that waits is taken later
  void stall(uint64_t cycle);
  // 1 when a record not yet read has surely been taken by this cycle, 0 when none can have
  // been, -1 open
  int level_state(uint64_t cycle) const;
  // every record taken before this cycle has been read, so an older prediction is missing
  std::string settle(uint64_t before_cycle, const DropHistory& drops);
  uint64_t signature(uint64_t hash) const;
  void clear() { pending_.clear(); }
  // every pending record of a code in [low, high] may now go unread
  void make_optional(int low, int high);
  // removes the oldest prediction that the record fits, if there is one, and checks nothing else
  bool take_if_predicted(const ObservedRecord& seen);
  size_t pending() const { return pending_.size(); }

  uint64_t first_cycle = 0;
  long matched = 0;
  long possibly_dropped = 0;
  long overflowed = 0;

 private:
  std::string missing(const PredictedRecord& record, const DropHistory& drops);
  std::deque<PredictedRecord> pending_;
};

std::string record_text(int code, uint32_t arg);

// Codes that the model predicts in full, so a record of such a code that it did not predict is an error
bool record_predicted(int code);

// A register read or access as the model predicts it: the response, and value ranges for the
// fields that it knows. Bits outside every field are left open.
struct RegisterPrediction {
  struct Field {
    uint32_t mask = 0;
    uint32_t low = 0;
    uint32_t high = 0;
  };
  bool predicted = false;
  bool error_known = false;
  bool error = false;
  std::vector<Field> fields;
  std::string name;

  void exact(uint32_t mask, uint32_t value) { range(mask, value, value); }
  void range(uint32_t mask, uint32_t low, uint32_t high);
  void respond(bool refused) {
    error_known = true;
    error = refused;
  }
  // drops every field that overlaps the mask
  void open(uint32_t mask);
  bool value_known() const { return !fields.empty(); }
  // the completed access against the prediction; empty when it fits
  std::string check(bool write, uint32_t data, bool refused) const;
};

// FAULT_STATUS bits 4:0 and FAULT_TIME, from the faults that the model raises itself and from
// the classes that a test plants, which stay open from their declaration on
class FaultModel {
 public:
  void reset(uint64_t first_cycle);
  // a fault that the control unit takes somewhere in [from, to]
  void raise(int fault_class, uint64_t from, uint64_t to);
  void open(int fault_class, uint64_t from);
  void clear(uint64_t edge, uint32_t data);
  // register contents in a cycle, as far as known
  void status(uint64_t cycle, RegisterPrediction& prediction) const;
  void time(int fault_class, uint64_t cycle, RegisterPrediction& prediction) const;

 private:
  struct Class {
    bool sticky = false;
    bool sticky_known = true;
    bool armed = true;
    bool time_known = true;
    uint32_t time_low = 0;
    uint32_t time_high = 0;
    uint32_t previous_low = 0;
    uint32_t previous_high = 0;
    uint64_t settle = 0;
    uint64_t open_from = UINT64_MAX;
  };
  uint64_t first_cycle_ = 0;
  std::array<Class, 6> classes_{};
};

// Link supervisor at the ports: lock, loss, relock acks, command acks and retries, from the back
// frames that the implant sends and the command frames seen on the link
class SupervisorModel {
 public:
  enum class State { kLost, kRelocking, kLocked };
  struct Settings {
    int timeout_slots = 36;
    int cmd_timeout = 36;
    int cmd_retries = 0;
  };

  std::function<void(const PredictedRecord&)> on_record;
  std::function<void(int bit, uint64_t from, uint64_t to)> on_irq;

  void reset(uint64_t first_cycle, uint64_t until);
  void back_frame(uint32_t head, bool corrupted, uint64_t start_cycle);
  // the implant stopped driving bt_rx_i, so a frame on the line is cut
  void line_off(uint64_t cycle);
  void command_frame(int seq, int opcode, long slot, uint64_t cycle);
  void clock(uint64_t cycle, const Settings& settings);

  State state() const { return state_; }
  bool certain() const { return certain_; }
  // a host command accepted by CMD_PUSH in this access cycle
  void push(uint64_t edge);
  // LINK_STATUS and CMD_STATUS in a cycle, as far as known
  void link_status(uint64_t cycle, RegisterPrediction& prediction) const;
  void cmd_status(uint64_t cycle, RegisterPrediction& prediction) const;
  // CMD_PUSH in this access cycle is refused for a full queue, or open
  bool queue_full(uint64_t cycle, bool& known) const;
  // a state, count or queue change falls within two cycles of this one
  bool near_change(uint64_t cycle) const;
  // The forward frame of a slot against the command schedule: whether a RELOCK, a host command
  // or a retry was due in it. A slot is free when the scheduler had no pulse for it. Empty when
  // it fits. Call it before command_frame().
  std::string slot_frame(long slot, bool command, bool relock, bool free, int seq = -1, int opcode = -1);
  long command_slots_checked = 0;
  std::function<void(int fault_class, uint64_t from, uint64_t to)> on_fault;
  // an impedance report that changes IMPEDANCE[electrode] at the end of this cycle, or may
  std::function<void(int electrode, uint32_t value, uint64_t cycle, bool certain)> on_impedance;
  std::string error;
  long frames_decided = 0;
  long losses = 0;
  long locks = 0;

 private:
  struct Pending {
    uint64_t decision = 0;
    uint64_t last_chip = 0;
    int kind = 0;
    int seq = 0;
    int payload = 0;
    bool corrupted = false;
    // cut at its start by a reset, so the receiver may take it, refuse it or miss it
    bool partial = false;
  };
  struct Command {
    bool active = false;
    int seq = 0;
    int opcode = 0;
    int sends = 0;
    long last_send_slot = 0;
  };
  void decide(const Pending& frame, uint64_t cycle, const Settings& settings);
  void lose(uint64_t from, uint64_t to);
  void set_state(State state, uint64_t cycle);
  // a valid or refused back frame, or with certain false one that may be either or missed
  void count_valid(bool valid, uint64_t cycle, bool certain = true);
  void finish_command(bool done, int seq, int opcode, uint64_t from, uint64_t to);
  // a push counts in CMD_STATUS.LEVEL from the second cycle after its access
  static constexpr uint64_t kPushCycles = 1;
  void record(int code, uint32_t arg, uint64_t from, uint64_t to, bool optional = false);
  void irq(int bit, uint64_t from, uint64_t to);

  uint64_t first_cycle_ = 0;
  uint64_t quiet_until_ = 0;
  State state_ = State::kLost;
  bool certain_ = true;
  std::deque<Pending> pending_;
  int relock_seq_ = -1;
  bool relock_waiting_ = false;
  int valid_count_ = 0;
  long silence_ = 0;
  uint64_t last_valid_ = 0;
  int failed_in_row_ = 0;
  Command command_;

  // The slots in which the next command frame of each kind may go: from slot low on, and in
  // the first free slot from there at the latest, or by slot high where the specification leaves
  // a slot of play. Due from the tick at or after cycle from, and no longer from cancel on.
  struct Due {
    bool active = false;
    long low = 0;
    long high = 0;
    uint64_t from = 0;
    uint64_t cancel = UINT64_MAX;
    bool retry = false;
  };
  // A retry is taken at its slot tick, so one whose ack came in that cycle or later still goes
  // out, and its second ack is ignored.
  struct LateRetry {
    bool active = false;
    int seq = 0;
    int opcode = 0;
    long low = 0;
    uint64_t ack = 0;
  };
  LateRetry late_retry_;
  bool skip_command_frame_ = false;
  long slot_at_or_after(uint64_t cycle) const;
  void make_due(Due& due, uint64_t cycle, long low, long play = 0);
  void host_due(uint64_t cycle, long play = 0);
  std::string check_due(Due& due, const char* what, long slot, uint64_t tick, bool sent, bool free);
  Due relock_due_;
  Due command_due_;
  bool schedule_known_ = true;
  Settings settings_;

  // register views
  uint64_t state_changed_ = 0;
  // the cycle of the last loss out of the locked state
  uint64_t last_loss_ = 0;
  // CMD_STATUS and LAST_SEQ are open before this cycle
  uint64_t handoff_open_until_ = 0;
  // VALID_FRAMES lies in this range
  int valid_low_ = 0;
  int valid_high_ = 0;
  bool partial_since_valid_ = false;
  uint64_t valid_changed_ = 0;
  int queue_level_ = 0;
  uint64_t last_push_ = 0;
  bool queue_known_ = true;
  bool last_known_ = true;
  bool last_done_ = false;
  bool last_failed_ = false;
  int last_seq_ = 0;
  uint64_t finish_from_ = 0;
  uint64_t finish_to_ = 0;
};

// Watchdog of the control unit, counted in slot ticks
class WatchdogModel {
 public:
  std::function<void(const PredictedRecord&)> on_record;
  std::function<void(int bit, uint64_t from, uint64_t to)> on_irq;

  void reset();
  // writes whose access cycle is the edge
  void ctrl(bool enable, uint64_t edge);
  void load(uint32_t value) { period_ = (value & 0xFFFF) ? (value & 0xFFFF) : 1; }
  void kick(uint64_t edge);
  void slot_tick(uint64_t cycle);
  // an expiry stands once no write of its own cycle has restarted the count
  void settle(uint64_t cycle);
  long expiries = 0;
  std::function<void(int fault_class, uint64_t from, uint64_t to)> on_fault;

 private:
  void restart(uint64_t edge);
  bool pending_ = false;
  uint64_t pending_cycle_ = 0;
  bool enable_ = false;
  uint32_t period_ = 1;
  uint32_t count_ = 0;
  bool first_seen_ = false;
  bool stopped_ = false;
};

// IRQ_STATUS and IRQ_ENABLE, each pending bit known, set within a window, or open
class IrqModel {
 public:
  void reset();
  void cause(int bit, uint64_t from, uint64_t to);
  void open(int bit) { bits_[bit].known = false; }
  void write_status(uint64_t edge, uint32_t data);
  void write_enable(uint64_t edge, uint32_t data);
  // irq_o as sampled in this cycle; empty when it fits
  std::string check(uint64_t cycle, int irq);
  // IRQ_STATUS.EVENT as the log level gives it in this cycle: 1, 0 or -1 when open
  int event_state = -1;
  // IRQ_STATUS bits 6:1 and IRQ_ENABLE as a read in this cycle returns them
  void status(uint64_t cycle, RegisterPrediction& prediction) const;
  void enable(uint64_t cycle, RegisterPrediction& prediction) const;
  // bits that stay open after a clear, because a cause outside the model can set them at any time
  uint32_t open_after_clear = 0;
  // the binaural link has run since the reset, so its bits 10:7 can be pending
  bool binaural_open = false;
  // the acoustic path has run since the reset, so its bits 12:11 can be pending
  bool acoustic_open = false;
  long cycles_checked = 0;
  long cycles_open = 0;

 private:
  struct Bit {
    bool set = false;
    bool known = true;
    uint64_t cause_from = 0;
    uint64_t cause_to = 0;
    uint64_t settle = 0;
  };
  std::array<Bit, kIrqBitCount> bits_{};
  uint32_t enable_ = 0;
  uint64_t enable_settle_ = 0;
};

}  // namespace blw
