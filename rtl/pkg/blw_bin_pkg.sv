// Binaural link frame, register fields and timing limits

package blw_bin_pkg;
  import blw_pkg::*;

  // Roles and link states
  typedef enum logic {
    BinLeader   = 1'b0,
    BinFollower = 1'b1
  } bin_role_e;

  typedef enum logic [1:0] {
    BinDown   = 2'd0,
    BinUp     = 2'd1,
    BinLocked = 2'd2
  } bin_state_e;

  // Link state in a frame: the state itself, or FrameLinked from a locked side whose
  // count is the leader's and whose AGC map has agc_link set
  typedef enum logic [1:0] {
    FrameDown   = 2'd0,
    FrameUp     = 2'd1,
    FrameLocked = 2'd2,
    FrameLinked = 2'd3
  } bin_frame_state_e;

  // Shared slot count. Every frame carries count bits 3:0 and one 7-bit piece of
  // bits 31:4, piece j = count[1:0], so four frames of one aligned group of four
  // slots give the whole count.
  localparam int unsigned BinCountW = TimestampW;
  localparam int unsigned BinCountLowW = 4;
  localparam int unsigned BinPieceW = 7;
  localparam int unsigned BinPieces = 4;
  localparam int unsigned BinPieceSelW = 2;

  // AGC attenuation on the link, 1/64 log2 units, rounded up. Code 2047 stands for
  // the full 2^17 of the AGC, so a decoded code is never below the value it carries.
  localparam int unsigned AgcAttenW = LogW;
  localparam int unsigned AgcAttenMax = 1 << 17;
  localparam int unsigned BinAttenW = 11;
  localparam int unsigned BinAttenShift = 6;
  localparam int unsigned BinAttenCodeMax = (1 << BinAttenW) - 1;

  // Mailbox. A message takes its number, 1 to 15 in turn, when its first byte goes
  // out. Number 0 is sent only by a side that has started no message since its reset.
  localparam int unsigned BinMailNumW = 4;
  localparam int unsigned BinMailNumLast = (1 << BinMailNumW) - 1;
  localparam int unsigned BinMailPosW = 2;
  localparam int unsigned BinMailBytes = 4;
  localparam int unsigned BinMailWordW = 32;
  localparam int unsigned BinMailLostW = 16;

  // Frame: sync as on the forward link, then 40 Manchester bits and CRC-16 over them
  localparam int unsigned BinFrameBits = 64;
  localparam int unsigned BinHeadBits = 40;
  localparam int unsigned BinCrcBits = 16;

  typedef struct packed {
    bin_role_e               role;
    bin_frame_state_e        state;
    logic [BinCountLowW-1:0] count_low;
    logic [BinPieceW-1:0]    count_piece;
    logic [BinAttenW-1:0]    atten;
    logic                    mail_valid;
    logic [BinMailNumW-1:0]  mail_num;
    logic [BinMailPosW-1:0]  mail_pos;
    logic [7:0]              mail_byte;
  } bin_head_t;

  // Lock, loss and alignment
  localparam int unsigned BinUpFrames = 4;
  localparam int unsigned BinDownSlotsW = 4;
  localparam int unsigned BinAlignCycles = LinkBitCycles;
  // The lock test sees the estimate, which can be 3 cycles off, and the grid drifts
  // between good frames, so we lock 8 cycles inside the one-bit alignment target.
  localparam int unsigned BinLockWindow = BinAlignCycles - 8;
  localparam int unsigned BinModemDelayW = 12;
  localparam int unsigned BinModemDelayMax = SlotCycles;
  localparam int unsigned BinOffsetW = 12;
  localparam int unsigned BinOffsetMax = SlotCycles / 2;
  localparam int unsigned BinPhaseErrW = 12;

  // Follower adjustments of the slot length
  localparam int unsigned SlotCyclesMin = SlotCycles - 1;
  localparam int unsigned SlotCyclesMax = SlotCycles + 3;
  localparam int unsigned BinExtendMax = 3;
  localparam int unsigned BinExtendW = 2;
  localparam int unsigned BinStepW = SlotPhaseW;
  localparam int unsigned BinStepMax = SlotCycles - 1;
  localparam logic [SlotPhaseW-1:0] BinExtendPhase0 = SlotPhaseW'(100);
  localparam logic [SlotPhaseW-1:0] BinExtendPhase1 = SlotPhaseW'(140);
  localparam logic [SlotPhaseW-1:0] BinExtendPhase2 = SlotPhaseW'(180);
  localparam logic [SlotPhaseW-1:0] BinShortenPhase = SlotPhaseW'(120);
  localparam logic [SlotPhaseW-1:0] BinStepPhase = SlotPhaseW'(SlotCycles - 1);

  typedef enum logic [1:0] {
    AdjNone    = 2'd0,
    AdjStep    = 2'd1,
    AdjExtend  = 2'd2,
    AdjShorten = 2'd3
  } bin_adjust_e;

  // Chips that the far side and the implant must accept
  localparam int unsigned ChipCyclesMin = LinkChipCycles - 1;
  localparam int unsigned ChipCyclesMax = LinkChipCycles + 1;

  // AGC pairing delay in samples and the shared sample index width
  localparam int unsigned BinAgcPairDelay = 4;
  localparam int unsigned BinIndexW = BinCountLowW;

  // Timed commit
  localparam int unsigned TimedCommitWindow = 65536;

  typedef enum logic [1:0] {
    TimedLateAtCheck = 2'd0,
    TimedLateJump    = 2'd1,
    TimedLateInvalid = 2'd2
  } timed_late_e;

  // Register offsets
  localparam logic [11:0] RegBinCtrl = 12'h0A0;
  localparam logic [11:0] RegBinTiming = 12'h0A4;
  localparam logic [11:0] RegBinStatus = 12'h0A8;
  localparam logic [11:0] RegBinSharedCount = 12'h0AC;
  localparam logic [11:0] RegBinMailTx = 12'h0B0;
  localparam logic [11:0] RegBinMailRx = 12'h0B4;
  localparam logic [11:0] RegBinMailStatus = 12'h0B8;
  localparam logic [11:0] RegBinCommitSlot = 12'h0BC;
  localparam logic [11:0] RegBinCommitCtrl = 12'h0C0;

  // BIN_CTRL
  typedef struct packed {
    logic [19:0]              reserved_hi;
    logic [BinDownSlotsW-1:0] down_slots;
    logic [5:0]               reserved_lo;
    bin_role_e                role;
    logic                     enable;
  } bin_ctrl_reg_t;

  // BIN_TIMING
  typedef struct packed {
    logic [3:0]                   reserved_hi;
    logic signed [BinOffsetW-1:0] offset;
    logic [3:0]                   reserved_lo;
    logic [BinModemDelayW-1:0]    modem_delay;
  } bin_timing_reg_t;

  // BIN_STATUS
  typedef struct packed {
    logic [3:0]                     reserved_hi;
    logic signed [BinPhaseErrW-1:0] phase_error;
    logic [9:0]                     reserved_lo;
    logic                           agc_linked;
    logic                           count_valid;
    logic                           role_mismatch;
    bin_role_e                      far_role;
    bin_state_e                     state;
  } bin_status_reg_t;

  // BIN_MAIL_STATUS
  typedef struct packed {
    logic [BinMailLostW-1:0] lost;
    logic [3:0]              reserved_hi;
    logic [BinMailNumW-1:0]  rx_num;
    logic [BinMailNumW-1:0]  tx_num;
    logic [1:0]              reserved_lo;
    logic                    rx_valid;
    logic                    tx_busy;
  } bin_mail_status_reg_t;

  // BIN_COMMIT_CTRL
  typedef struct packed {
    logic [20:0] reserved_hi;
    logic        cancelled;
    logic        late;
    logic        pending;
    logic [5:0]  reserved_lo;
    logic        cancel;
    logic        arm;
  } bin_commit_ctrl_reg_t;

  // Interrupt causes, IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IrqBinChange = 7;
  localparam int unsigned IrqMailRx = 8;
  localparam int unsigned IrqMailTxDone = 9;
  localparam int unsigned IrqTimedDone = 10;

  // Attenuation to link code, rounded up
  function automatic logic [BinAttenW-1:0] bin_atten_encode(input logic [AgcAttenW-1:0] atten);
    logic [AgcAttenW-1:0] rounded;
    rounded = (atten + AgcAttenW'((1 << BinAttenShift) - 1)) >> BinAttenShift;
    if (rounded > AgcAttenW'(BinAttenCodeMax)) begin
      return BinAttenW'(BinAttenCodeMax);
    end
    return BinAttenW'(rounded);
  endfunction

  // Link code to attenuation, the top code standing for the full range
  function automatic logic [AgcAttenW-1:0] bin_atten_decode(input logic [BinAttenW-1:0] code);
    if (code == BinAttenW'(BinAttenCodeMax)) begin
      return AgcAttenW'(AgcAttenMax);
    end
    return AgcAttenW'(code) << BinAttenShift;
  endfunction

endpackage
