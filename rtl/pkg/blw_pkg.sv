// Billow-CI shared types, widths, map layout and link formats

package blw_pkg;

  // Timebase
  localparam int unsigned SlotCycles = 2560;
  localparam int unsigned PdmDiv = 20;
  localparam int unsigned LinkBitCycles = 40;
  localparam int unsigned LinkChipCycles = 20;
  localparam int unsigned LinkChipsPerSlot = 128;
  localparam int unsigned BtBitCycles = 320;
  localparam int unsigned BtChipCycles = 160;
  localparam int unsigned FrameStartPhase = 8;

  // Sample and compute phases
  // LastBitPhase is the slot phase whose PDM line level is the last (rear) bit of
  // a 24 kHz sample. The CIC takes it two cycles later, but its registered
  // integrators pass a bit to the last stage only three bits (60 cycles) after that,
  // so the last dump of the sample falls 63 cycles after LastBitPhase. All three
  // streams leave the front end at SamplePhase, and the compute tick follows once
  // the sample is in the history RAM. The list must be complete before the next
  // slot tick, and its first frame starts at FrameStartPhase.
  localparam int unsigned LastBitPhase = 259;
  localparam int unsigned SampleDumpPhase = LastBitPhase + 63;
  localparam int unsigned SamplePhase = 424;
  localparam int unsigned ComputePhase = 600;
  localparam int unsigned BitToFrameCycles = SlotCycles - LastBitPhase + FrameStartPhase;
  localparam int unsigned NoMapFrameSlots = 6;
  localparam int unsigned FrameSlotsMin = 6;
  localparam int unsigned FrameSlotsMax = 48;
  localparam int unsigned SlotPhaseW = 12;
  localparam int unsigned TimestampW = 32;

  // Channels and electrodes
  localparam int unsigned NumChannels = 24;
  localparam int unsigned NumElectrodes = 24;
  localparam int unsigned ChanW = 5;
  localparam int unsigned ElecW = 5;
  localparam int unsigned LevelW = 8;
  localparam int unsigned FrameSlotsW = 6;
  localparam int unsigned ChanCountMin = 4;

  // Audio words
  localparam int unsigned SampleW = 24;
  localparam int unsigned CoefW = 16;
  localparam int unsigned FirTaps = 128;
  localparam int unsigned TapW = 7;

  // Filterbank results keep FbOutFrac bits below the envelope's unit, in which a
  // full-scale tone at a band centre reads 2^23. The accumulator holds 64 pairs of
  // full-scale taps and samples with one bit to spare.
  localparam int unsigned FbOutFrac = 2;
  localparam int unsigned FbOutW = 29 + FbOutFrac;
  localparam int unsigned MacAccW = SampleW + 24;

  // Log domain (Q6.12 log2 units)
  localparam int unsigned LogW = 18;
  localparam int unsigned LogFrac = 12;
  localparam int unsigned GainW = 16;

  // Streams of the half-band tree
  typedef enum logic [1:0] {
    Stream24k = 2'd0,
    Stream12k = 2'd1,
    Stream6k  = 2'd2
  } stream_e;

  // History RAM: 24k at 0, 12k at 256, 6k at 512, every stream written at 24 kHz
  localparam int unsigned HistDepth = 1024;
  localparam int unsigned HistAddrW = 10;
  localparam int unsigned HistCheckW = 6;
  localparam int unsigned HistCodeW = SampleW + HistCheckW;

  // Coefficient RAM: channel * 64 + tap for taps 0 to 63, {im, re}. Tap 127 - j is
  // the conjugate of tap j and is never stored. CoefAddrW is the width of the
  // address in registers and event arguments, CoefRamAddrW that of the RAM.
  localparam int unsigned CoefTaps = FirTaps / 2;
  localparam int unsigned CoefTapW = TapW - 1;
  localparam int unsigned CoefDepth = NumChannels * CoefTaps;
  localparam int unsigned CoefAddrW = 12;
  localparam int unsigned CoefRamAddrW = ChanW + CoefTapW;
  localparam int unsigned CoefDataW = 2 * CoefW;
  localparam int unsigned CoefCheckW = 7;
  localparam int unsigned CoefCodeW = CoefDataW + CoefCheckW;

  // Map image
  localparam int unsigned MapWords = 128;
  localparam int unsigned MapAddrW = 7;

  localparam int unsigned MapWCfg = 0;
  localparam int unsigned MapWRate = 1;
  localparam int unsigned MapWAgc0 = 2;
  localparam int unsigned MapWAgc1 = 3;
  localparam int unsigned MapWEnv = 4;
  localparam int unsigned MapWNr0 = 5;
  localparam int unsigned MapWNr1 = 6;
  localparam int unsigned MapWNr2 = 7;
  localparam int unsigned MapWLoud0 = 8;
  localparam int unsigned MapWLoud1 = 9;
  localparam int unsigned MapWMic0 = 10;
  localparam int unsigned MapWMic1 = 11;
  localparam int unsigned MapWMic2 = 12;
  localparam int unsigned MapWBf0 = 13;
  localparam int unsigned MapWBf1 = 14;
  localparam int unsigned MapWLink = 15;
  localparam int unsigned MapWBfFir = 16;
  localparam int unsigned MapWImp = 20;
  localparam int unsigned MapWAcCfg = 21;
  localparam int unsigned MapWAcOut = 22;
  localparam int unsigned MapWAcGuard0 = 23;
  localparam int unsigned MapWAcGuard1 = 24;
  localparam int unsigned MapWAcBandA = 25;
  localparam int unsigned MapWAcBandB = 121;
  localparam int unsigned MapWChan = 32;
  localparam int unsigned MapWElecA = 56;
  localparam int unsigned MapWElecB = 80;
  localparam int unsigned MapWLoudTab = 104;
  localparam int unsigned MapWCrc = 127;

  localparam int unsigned BfFirTaps = 8;
  localparam int unsigned LoudPoints = 33;
  localparam int unsigned LoudPointW = 16;
  localparam int unsigned LoudOne = 32768;

  // Link limits
  localparam int unsigned GuardChips = 8;
  localparam int unsigned ChargeW = 24;
  localparam int unsigned CurrentW = 15;
  localparam int unsigned NlmsTaps = 8;

  typedef enum logic {
    StratCis  = 1'b0,
    StratNofM = 1'b1
  } strategy_e;

  typedef enum logic [1:0] {
    SrcMic = 2'd0,
    SrcAux = 2'd1,
    SrcMix = 2'd2
  } input_src_e;

  typedef enum logic [1:0] {
    BfOmni     = 2'd0,
    BfFixed    = 2'd1,
    BfAdaptive = 2'd2
  } bf_mode_e;

  // NLMS step normalization
  // Reciprocal of 1 + (i + 0.5) / 16 in Q1.15, shared by the beamformer and the
  // feedback cancellers
  localparam int unsigned NlmsRecipIdxW = 4;
  localparam int unsigned NlmsRecipW = 16;
  localparam logic [NlmsRecipW-1:0] NlmsRecipTable[1<<NlmsRecipIdxW] = '{
      16'd31775,
      16'd29959,
      16'd28340,
      16'd26887,
      16'd25575,
      16'd24385,
      16'd23302,
      16'd22310,
      16'd21400,
      16'd20560,
      16'd19784,
      16'd19065,
      16'd18396,
      16'd17772,
      16'd17190,
      16'd16644
  };

  // Acoustic path
  localparam int unsigned AcBands = 4;
  localparam int unsigned AcXovers = AcBands - 1;
  localparam int unsigned AcXoverCodeW = 4;
  localparam int unsigned AfcTaps = 64;
  localparam int unsigned AfcTapIdxW = 6;
  localparam int unsigned AfcMics = 2;
  localparam int unsigned AfcTapW = 24;
  localparam int unsigned AfcBulkMin = 1;
  localparam int unsigned AfcBulkMax = 63;
  localparam int unsigned AcAlignMax = 240;
  localparam int unsigned AcAlignDepth = 256;
  localparam int unsigned AcAlignAddrW = 8;
  localparam int unsigned AcShiftMaxHz = 20;
  // MPO in 2^-16 of full scale, so a 24-bit sample bound is mpo << AcMpoShift.
  // The ceiling is 1/sqrt(2) of full scale (-3.01 dBFS).
  localparam int unsigned AcMpoW = 16;
  localparam int unsigned AcMpoShift = SampleW - 1 - AcMpoW;
  localparam int unsigned AcMpoCeiling = 46341;
  // The limiter and clamp hold the 24 kHz samples at mpo x AcClampScale / 2^16, which
  // leaves room for the interpolator's overshoot bound of 1.5
  localparam int unsigned AcClampScale = 43690;
  // Largest band gain, 40 dB in log2 Q4.12
  localparam int signed AcGainMax = 27213;
  // Volume in Q1.15, the applied value moves by at most AcVolStep per sample
  localparam int unsigned AcVolW = 16;
  localparam int unsigned AcVolOne = 32768;
  localparam int unsigned AcVolStep = 128;
  // Fitted feedback paths in the coefficient RAM, mic * 64 + tap from this word
  localparam int unsigned FitPathBase = 1536;
  localparam int unsigned FitPathWords = AfcMics * AfcTaps;
  typedef struct packed {
    logic signed [GainW-1:0] gain;
    logic signed [GainW-1:0] threshold;
    logic [7:0]              slope;
    logic [4:0]              attack_shift;
    logic [4:0]              release_shift;
  } map_ac_band_t;
  typedef struct packed {
    logic                                   enable;
    logic                                   afc_adapt;
    logic [4:0]                             shift_hz;
    logic [AcXovers-1:0][AcXoverCodeW-1:0]  xover;
    logic [5:0]                             afc_bulk;
    logic [4:0]                             lim_release;
    logic [AcAlignAddrW-1:0]                align_delay;
    logic [7:0]                             afc_mu;
    logic [AcMpoW-1:0]                      mpo;
    logic [15:0]                            afc_tap_bound;
    logic [15:0]                            afc_guard_margin;
    logic [15:0]                            afc_guard_hold;
    logic [15:0]                            ovl_window;
    map_ac_band_t [AcBands-1:0]             band;
  } map_ac_t;

  // Decoded map fields
  typedef struct packed {
    logic [ElecW-1:0]  electrode;
    logic              enable;
    logic [1:0]        div_code;
    logic [2:0]        div_phase;
    logic [ChanW-1:0]  order;
    logic [GainW-1:0]  gain_offset;
  } map_chan_t;

  typedef struct packed {
    logic [LevelW-1:0]  t_level;
    logic [LevelW-1:0]  c_level;
    logic [15:0]        rate_limit;
    logic [ChargeW-1:0] charge_limit;
    logic               enable;
  } map_elec_t;

  typedef struct packed {
    strategy_e                    strategy;
    logic [ChanW-1:0]             n_select;
    logic [FrameSlotsW-1:0]       frame_slots;
    input_src_e                   input_src;
    bf_mode_e                     bf_mode;
    logic [7:0]                   phase_width;
    logic [7:0]                   phase_gap;
    logic [15:0]                  agg_rate_limit;
    logic [7:0]                   min_interval;
    logic signed [LogW-1:0]       agc_threshold;
    logic [7:0]                   agc_slope;
    logic [4:0]                   agc_fast_attack;
    logic [4:0]                   agc_fast_release;
    logic [4:0]                   agc_slow_attack;
    logic [4:0]                   agc_slow_release;
    logic                         agc_link;
    logic [15:0]                  env_alpha;
    logic [7:0]                   mix_aux_weight;
    logic [15:0]                  nr_knee;
    logic [15:0]                  nr_rise;
    logic [15:0]                  nr_floor;
    logic [8:0]                   nr_slope;
    logic [15:0]                  nr_slew_up;
    logic [15:0]                  nr_slew_down;
    logic signed [LogW-1:0]       win_base;
    logic [15:0]                  win_width;
    logic [15:0]                  win_recip;
    logic [15:0]                  mic_stuck_clocks;
    logic [15:0]                  mic_sat_level;
    logic [15:0]                  mic_sat_count;
    logic [7:0]                   mic_mismatch;
    logic [15:0]                  mic_mismatch_hold;
    logic [15:0]                  mic_recovery_hold;
    logic [7:0]                   bf_mu;
    logic [15:0]                  bf_tap_bound;
    logic [15:0]                  bf_div_margin;
    logic [15:0]                  bf_div_hold;
    logic [7:0]                   bt_timeout;
    logic [7:0]                   cmd_timeout;
    logic [3:0]                   cmd_retries;
    logic [15:0]                  imp_low;
    logic [15:0]                  imp_high;
    logic [BfFirTaps-1:0][CoefW-1:0]         bf_fir;
    map_chan_t [NumChannels-1:0]             chan;
    map_elec_t [NumElectrodes-1:0]           elec;
    logic [LoudPoints-1:0][LoudPointW-1:0]   loud_tab;
    map_ac_t                                 ac;
  } map_fields_t;

  // Values the checker derives once per map and keeps beside its bank
  typedef struct packed {
    logic [ChanW:0]                          chan_count;
    logic [FrameSlotsW-1:0]                  pulses_per_frame;
    logic [NumChannels-1:0][ChanW-1:0]       order_chan;
    logic [NumElectrodes-1:0][LevelW-1:0]    charge_level;
  } map_derived_t;

  typedef logic [MapWords-1:0][31:0] map_image_t;

  function automatic map_fields_t blw_map_decode(input map_image_t img);
    map_fields_t m;
    m = '0;
    m.strategy         = strategy_e'(img[MapWCfg][0]);
    m.n_select         = img[MapWCfg][5:1];
    m.frame_slots      = img[MapWCfg][11:6];
    m.input_src        = input_src_e'(img[MapWCfg][13:12]);
    m.bf_mode          = bf_mode_e'(img[MapWCfg][15:14]);
    m.phase_width      = img[MapWCfg][23:16];
    m.phase_gap        = img[MapWCfg][31:24];
    m.agg_rate_limit   = img[MapWRate][15:0];
    m.min_interval     = img[MapWRate][23:16];
    m.agc_threshold    = img[MapWAgc0][17:0];
    m.agc_slope        = img[MapWAgc0][25:18];
    m.agc_link         = img[MapWAgc0][26];
    m.agc_fast_attack  = img[MapWAgc1][4:0];
    m.agc_fast_release = img[MapWAgc1][12:8];
    m.agc_slow_attack  = img[MapWAgc1][20:16];
    m.agc_slow_release = img[MapWAgc1][28:24];
    m.env_alpha        = img[MapWEnv][15:0];
    m.mix_aux_weight   = img[MapWEnv][23:16];
    m.nr_knee          = img[MapWNr0][15:0];
    m.nr_rise          = img[MapWNr0][31:16];
    m.nr_floor         = img[MapWNr1][15:0];
    m.nr_slope         = img[MapWNr1][24:16];
    m.nr_slew_up       = img[MapWNr2][15:0];
    m.nr_slew_down     = img[MapWNr2][31:16];
    m.win_base         = img[MapWLoud0][17:0];
    m.win_width        = img[MapWLoud1][15:0];
    m.win_recip        = img[MapWLoud1][31:16];
    m.mic_stuck_clocks = img[MapWMic0][15:0];
    m.mic_sat_level    = img[MapWMic0][31:16];
    m.mic_sat_count    = img[MapWMic1][15:0];
    m.mic_mismatch     = img[MapWMic1][23:16];
    m.mic_mismatch_hold = img[MapWMic2][15:0];
    m.mic_recovery_hold = img[MapWMic2][31:16];
    m.bf_mu            = img[MapWBf0][7:0];
    m.bf_tap_bound     = img[MapWBf0][23:8];
    m.bf_div_margin    = img[MapWBf1][15:0];
    m.bf_div_hold      = img[MapWBf1][31:16];
    m.bt_timeout       = img[MapWLink][7:0];
    m.cmd_timeout      = img[MapWLink][15:8];
    m.cmd_retries      = img[MapWLink][19:16];
    m.imp_low          = img[MapWImp][15:0];
    m.imp_high         = img[MapWImp][31:16];
    m.ac.enable           = img[MapWAcCfg][0];
    m.ac.afc_adapt        = img[MapWAcCfg][1];
    m.ac.shift_hz         = img[MapWAcCfg][6:2];
    m.ac.xover[0]         = img[MapWAcCfg][11:8];
    m.ac.xover[1]         = img[MapWAcCfg][15:12];
    m.ac.xover[2]         = img[MapWAcCfg][19:16];
    m.ac.afc_bulk         = img[MapWAcCfg][25:20];
    m.ac.lim_release      = img[MapWAcCfg][30:26];
    m.ac.align_delay      = img[MapWAcOut][7:0];
    m.ac.afc_mu           = img[MapWAcOut][15:8];
    m.ac.mpo              = img[MapWAcOut][31:16];
    m.ac.afc_tap_bound    = img[MapWAcGuard0][15:0];
    m.ac.afc_guard_margin = img[MapWAcGuard0][31:16];
    m.ac.afc_guard_hold   = img[MapWAcGuard1][15:0];
    m.ac.ovl_window       = img[MapWAcGuard1][31:16];
    for (int b = 0; b < AcBands; b++) begin
      m.ac.band[b].gain      = img[MapWAcBandA+b][15:0];
      m.ac.band[b].threshold = img[MapWAcBandA+b][31:16];
      m.ac.band[b].slope     = img[MapWAcBandB+b][7:0];
      m.ac.band[b].attack_shift  = img[MapWAcBandB+b][12:8];
      m.ac.band[b].release_shift = img[MapWAcBandB+b][20:16];
    end
    for (int t = 0; t < BfFirTaps; t++) begin
      m.bf_fir[t] = img[MapWBfFir+t/2][16*(t%2)+:16];
    end
    for (int c = 0; c < NumChannels; c++) begin
      m.chan[c].electrode   = img[MapWChan+c][4:0];
      m.chan[c].enable      = img[MapWChan+c][5];
      m.chan[c].div_code    = img[MapWChan+c][7:6];
      m.chan[c].div_phase   = img[MapWChan+c][10:8];
      m.chan[c].order       = img[MapWChan+c][15:11];
      m.chan[c].gain_offset = img[MapWChan+c][31:16];
    end
    for (int e = 0; e < NumElectrodes; e++) begin
      m.elec[e].t_level      = img[MapWElecA+e][7:0];
      m.elec[e].c_level      = img[MapWElecA+e][15:8];
      m.elec[e].rate_limit   = img[MapWElecA+e][31:16];
      m.elec[e].charge_limit = img[MapWElecB+e][23:0];
      m.elec[e].enable       = img[MapWElecB+e][24];
    end
    for (int p = 0; p < LoudPoints; p++) begin
      m.loud_tab[p] = img[MapWLoudTab+p/2][16*(p%2)+:16];
    end
    return m;
  endfunction

  // Map checker reasons
  typedef enum logic [4:0] {
    RejNone       = 5'd0,
    RejCrc        = 5'd1,
    RejChanCount  = 5'd2,
    RejElectrode  = 5'd3,
    RejNRange     = 5'd4,
    RejOrder      = 5'd5,
    RejTAboveC    = 5'd6,
    RejSlope      = 5'd7,
    RejFrameLen   = 5'd8,
    RejPulseWidth = 5'd9,
    RejElecRate   = 5'd10,
    RejInterval   = 5'd11,
    RejAggRate    = 5'd12,
    RejWindow     = 5'd13,
    RejNrSlope    = 5'd14,
    RejLoudTable  = 5'd15,
    RejDivPhase   = 5'd16,
    RejBusy        = 5'd17,
    RejChargeFloor = 5'd18,
    RejCmdTimeout  = 5'd19,
    RejCommitSlot  = 5'd20,
    RejAcMpo       = 5'd21,
    RejAcGain      = 5'd22,
    RejAcDelay     = 5'd23,
    RejAcXover     = 5'd24
  } reject_e;

  // Checker bounds
  localparam int unsigned SlopeBoundStepsPerDb = 16;
  localparam int unsigned NrSlopeMax = 256;
  localparam int unsigned WinWidthMin = 8192;

  // Fault classes, sticky except link loss
  typedef enum logic [2:0] {
    FaultRamDed     = 3'd0,
    FaultMapCrc     = 3'd1,
    FaultLoudness   = 3'd2,
    FaultFramer     = 3'd3,
    FaultWatchdog   = 3'd4,
    FaultLinkLoss   = 3'd5
  } fault_e;
  localparam int unsigned NumFaults = 6;

  // Event codes
  typedef enum logic [7:0] {
    EvMapAccepted    = 8'h01,
    EvMapRejected    = 8'h02,
    EvSwapCompute    = 8'h03,
    EvSwapPlayout    = 8'h04,
    EvMicFlags       = 8'h10,
    EvMicsBothOut    = 8'h11,
    EvI2sSlip        = 8'h12,
    EvBfReset        = 8'h13,
    EvPulseDropped   = 8'h20,
    EvListOverrun    = 8'h21,
    EvListPoisoned   = 8'h22,
    EvLinkLost       = 8'h30,
    EvLinkLocked     = 8'h31,
    EvCmdDone        = 8'h32,
    EvCmdFailed      = 8'h33,
    EvBtCrcError     = 8'h34,
    EvImpDisable     = 8'h35,
    EvRamCorrected   = 8'h40,
    EvScrubCorrected = 8'h41,
    EvWatchdogFirst  = 8'h50,
    EvBinState       = 8'h60,
    EvBinMismatch    = 8'h61,
    EvBinCountJump   = 8'h62,
    EvBinStep        = 8'h63,
    EvBinMailLost    = 8'h64,
    EvTimedLate      = 8'h65,
    EvTimedCancel    = 8'h66,
    EvAcOverload     = 8'h70,
    EvAcPathError    = 8'h71,
    EvAcGuardReset   = 8'h72,
    EvAcRestart      = 8'h73,
    EvFaultRamDed    = 8'h80,
    EvFaultMapCrc    = 8'h81,
    EvFaultLoudness  = 8'h82,
    EvFaultFramer    = 8'h83,
    EvFaultWatchdog  = 8'h84,
    EvFaultAcMpo     = 8'h85,
    EvFaultAcOverload = 8'h86,
    EvFaultAcRam     = 8'h87,
    EvFaultAcPath    = 8'h88
  } event_code_e;

  localparam int unsigned EventArgW = 24;
  // Events one source can drop in a cycle, counted into EVENT_COUNT.DROPPED
  localparam int unsigned EventLostW = 3;

  // Scheduler drop reasons, in EvPulseDropped arg[11:8]
  typedef enum logic [3:0] {
    DropBank     = 4'd1,
    DropDisabled = 4'd2,
    DropInterval = 4'd3,
    DropRepeat   = 4'd4,
    DropCount    = 4'd5
  } drop_reason_e;

  typedef struct packed {
    event_code_e            code;
    logic [EventArgW-1:0]   arg;
  } event_t;

  // RAM identifiers in fault and event arguments
  typedef enum logic [1:0] {
    RamCoef = 2'd0,
    RamHist = 2'd1,
    RamAlign = 2'd2
  } ram_id_e;

  // Channel-stream payloads
  typedef struct packed {
    logic signed [FbOutW-1:0] re;
    logic signed [FbOutW-1:0] im;
  } fb_result_t;

  typedef struct packed {
    logic [LogW-1:0] env;
  } env_result_t;

  typedef struct packed {
    logic [LogW-1:0]        env;
    logic signed [LogW-1:0] gain;
  } nr_result_t;

  typedef struct packed {
    logic [LogW-1:0]   env;
    logic [ElecW-1:0]  electrode;
    logic [LevelW-1:0] level;
    logic              mismatch;
  } loud_result_t;

  // Pulse list entry, selector to scheduler
  typedef struct packed {
    logic [ChanW-1:0]  slot;
    logic [ChanW-1:0]  chan;
    logic [ElecW-1:0]  electrode;
    logic [LevelW-1:0] level;
  } pulse_t;

  // Forward link frame
  localparam int unsigned FrameBits = 64;
  localparam logic [15:0] SyncChips = 16'hE355;
  localparam logic [15:0] Crc16Poly = 16'h1021;
  localparam logic [15:0] Crc16Init = 16'hFFFF;
  localparam logic [31:0] Crc32Poly = 32'h04C11DB7;

  typedef enum logic [1:0] {
    FrmIdle = 2'd0,
    FrmStim = 2'd1,
    FrmCmd  = 2'd2
  } frame_kind_e;

  typedef struct packed {
    logic [ElecW-1:0]  electrode;
    logic [LevelW-1:0] level;
    logic [7:0]        phase_width;
    logic [7:0]        phase_gap;
    logic              polarity;
    logic [5:0]        reserved;
  } stim_body_t;

  typedef enum logic [3:0] {
    CmdNop        = 4'd0,
    CmdRelock     = 4'd1,
    CmdStatusPoll = 4'd2,
    CmdMeasSetup  = 4'd3
  } cmd_opcode_e;

  typedef struct packed {
    logic [3:0]  seq;
    cmd_opcode_e opcode;
    logic [23:0] arg;
    logic [3:0]  reserved;
  } cmd_body_t;

  typedef struct packed {
    logic        first_slot;
    logic        reserved;
    frame_kind_e kind;
    logic [35:0] body;
  } frame_head_t;

  // Register byte offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegFaultStatus = 12'h014;
  localparam logic [11:0] RegFaultClear = 12'h018;
  localparam logic [11:0] RegMapCommit = 12'h01C;
  localparam logic [11:0] RegMapStatus = 12'h020;
  localparam logic [11:0] RegElecDisable = 12'h024;
  localparam logic [11:0] RegElecAutoDisable = 12'h028;
  localparam logic [11:0] RegWdogLoad = 12'h02C;
  localparam logic [11:0] RegWdogKick = 12'h030;
  localparam logic [11:0] RegTimestamp = 12'h034;
  localparam logic [11:0] RegFrameCount = 12'h038;
  localparam logic [11:0] RegCoefAddr = 12'h040;
  localparam logic [11:0] RegCoefData = 12'h044;
  localparam logic [11:0] RegStreamSel0 = 12'h048;
  localparam logic [11:0] RegStreamSel1 = 12'h04C;
  localparam logic [11:0] RegEventCount = 12'h050;
  localparam logic [11:0] RegEventTime = 12'h054;
  localparam logic [11:0] RegEventData = 12'h058;
  localparam logic [11:0] RegFaultTime = 12'h060;
  localparam logic [11:0] RegLinkStatus = 12'h080;
  localparam logic [11:0] RegCmdPush = 12'h084;
  localparam logic [11:0] RegCmdStatus = 12'h088;
  localparam logic [11:0] RegScrubCtrl = 12'h08C;
  localparam logic [11:0] RegScrubStatus = 12'h090;
  localparam logic [11:0] RegAcCtrl = 12'h0D0;
  localparam logic [11:0] RegAcVolume = 12'h0D4;
  localparam logic [11:0] RegAcStatus = 12'h0D8;
  localparam logic [11:0] RegAcFault = 12'h0DC;
  localparam logic [11:0] RegAfcTapAddr = 12'h0E0;
  localparam logic [11:0] RegAfcTapData = 12'h0E4;
  localparam logic [11:0] RegAcCounts = 12'h0E8;
  localparam logic [11:0] RegImpedance = 12'h100;
  localparam logic [11:0] RegMapStaging = 12'h200;
  localparam logic [11:0] RegMapActive = 12'h400;

  localparam logic [31:0] BlockId = 32'h424C_5731;
  localparam logic [31:0] CommitKey = 32'h434D_4954;
  localparam logic [31:0] KickKey = 32'h4B49_434B;

  // Back-telemetry frame: sync 8, type 4, seq 4, payload 16, CRC 16
  localparam int unsigned BtFrameBits = 48;

  typedef enum logic [3:0] {
    BtStatus    = 4'd0,
    BtAck       = 4'd1,
    BtImpedance = 4'd2,
    BtRelockAck = 4'd3
  } bt_kind_e;

  typedef struct packed {
    bt_kind_e    kind;
    logic [3:0]  seq;
    logic [15:0] payload;
  } bt_head_t;

endpackage
