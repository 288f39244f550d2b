// Forward link framer
//
// We latch the slot content on the slot tick, check a pulse against the playout map
// in the next few cycles, and start the frame at phase 8 with 16 sync chips followed
// by 56 Manchester-coded bits (type, body and CRC-16). A pulse that fails the final
// check goes out as an IDLE frame and raises a framer fault. A command from the
// supervisor is taken only in a slot without a pulse.

module blw_link_framer
  import blw_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            blk_rst_ni,
           blw_tick_if.dst  tick,
           blw_slot_if.rx   slot,
           blw_cmd_if.rx    cmd,
           blw_map_if.unit  playout_map,
    input  logic            mute_i,
    output logic            link_tx_o,
           blw_event_if.src events
);

  localparam int unsigned SyncLen = 16;
  localparam int unsigned HeadBits = 40;
  localparam int unsigned CrcBits = 16;
  localparam int unsigned DataBits = HeadBits + CrcBits;
  localparam int unsigned ChipIndexW = 7;
  localparam int unsigned ChargeProductW = CurrentW + 8;
  localparam int unsigned CheckStages = 3;
  localparam int unsigned ElecSpan = 2 ** ElecW;

  // Last chip of the type and body, after which the CRC replaces the shifted-out head
  localparam logic [ChipIndexW-1:0] LastHeadChip = ChipIndexW'(SyncLen + 2 * HeadBits - 1);

  typedef struct packed {
    logic              stim;
    logic              first_slot;
    logic [ElecW-1:0]  electrode;
    logic [LevelW-1:0] level;
  } slot_content_t;

  // Slot capture
  logic                               armed_q;
  logic                               content_valid_q;
  slot_content_t                      content_q;
  logic                               cmd_taken_q;
  cmd_body_t                          cmd_q;

  // Final check pipeline
  logic          [   CheckStages-1:0] stage_q;
  logic                               elec_in_range;
  logic          [         ElecW-1:0] elec_index;
  map_elec_t     [      ElecSpan-1:0] elec_span;
  logic          [      ElecSpan-1:0] disable_span;
  logic                               enable_ok_q;
  logic                               disabled_q;
  logic                               level_ok_q;
  logic          [      CurrentW-1:0] current_q;
  logic          [               7:0] width_q;
  logic          [               7:0] gap_q;
  logic          [       ChargeW-1:0] limit_q;
  logic          [ChargeProductW-1:0] charge_q;
  logic                               check_done_q;
  logic                               check_ok_q;

  // Frame
  logic                               frame_start;
  logic                               frame_active_q;
  logic          [    ChipIndexW-1:0] chip_index_q;
  logic          [      DataBits-1:0] shift_q;
  logic                               link_tx_q;
  logic                               send_stim;
  frame_head_t                        head;
  stim_body_t                         stim_body;
  cmd_body_t                          cmd_body;
  logic                               crc_en;
  logic          [       CrcBits-1:0] crc;

  logic                               event_pending;
  event_t                             event_q;
  logic                               check_failed;

  // Command handshake
  assign cmd.ready = rst_ni && slot.valid && !slot.stim;

  // Final check
  assign elec_in_range = content_q.electrode < ElecW'(NumElectrodes);
  assign elec_index = content_q.electrode;

  // Zero-padded copies, so that no index can pass the end of the map arrays
  assign elec_span = (ElecSpan * $bits(map_elec_t))'(playout_map.fields.elec);
  assign disable_span = ElecSpan'(playout_map.elec_disable);

  // The first stage runs one cycle after the slot tick, when a boundary slot
  // already sees the new playout map.
  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      current_q <= CurrentW'(blw_current_pkg::blw_current(content_q.level));
      width_q <= playout_map.fields.phase_width;
      gap_q <= playout_map.fields.phase_gap;
      limit_q <= elec_span[elec_index].charge_limit;
      enable_ok_q <= playout_map.valid && elec_in_range && elec_span[elec_index].enable;
      disabled_q <= disable_span[elec_index];
      level_ok_q <= content_q.level <= elec_span[elec_index].c_level;
    end
    if (stage_q[1]) begin
      charge_q <= current_q * width_q;
    end
  end

  // A run-time disable can land between the scheduler's check and ours, so a
  // disabled electrode only turns the pulse into IDLE. Everything else is a fault.
  assign check_failed = stage_q[2] && content_q.stim &&
      !(enable_ok_q && level_ok_q && (ChargeW'(charge_q) <= limit_q));

  // Frame assembly
  assign frame_start = tick.chip_en && (tick.slot_phase == SlotPhaseW'(FrameStartPhase)) && armed_q;
  assign send_stim = content_valid_q && content_q.stim && check_done_q && check_ok_q && !mute_i;

  always_comb begin
    stim_body = '0;
    stim_body.electrode = content_q.electrode;
    stim_body.level = content_q.level;
    stim_body.phase_width = width_q;
    stim_body.phase_gap = gap_q;

    cmd_body = cmd_q;
    cmd_body.reserved = '0;

    head = '0;
    head.first_slot = content_valid_q && content_q.first_slot;
    if (send_stim) begin
      head.kind = FrmStim;
      head.body = stim_body;
    end else if (content_valid_q && cmd_taken_q) begin
      head.kind = FrmCmd;
      head.body = cmd_body;
    end else begin
      head.kind = FrmIdle;
    end
  end

  // Chips go out MSB first; the CRC takes each data bit on its first chip
  assign crc_en = tick.chip_en && frame_active_q && !frame_start &&
      (chip_index_q >= ChipIndexW'(SyncLen)) && (chip_index_q <= LastHeadChip) && !chip_index_q[0];

  blw_crc16 #(
      .DataW(1)
  ) u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(frame_start),
      .en_i   (crc_en),
      .data_i (shift_q[DataBits-1]),
      .crc_o  (crc)
  );

  assign link_tx_o = link_tx_q;
  assign events.valid = event_pending;
  assign events.evt = event_q;
  // Fault event
  logic   event_lost;
  event_t framer_event;
  logic   fault_raise;

  assign events.lost = EventLostW'(event_lost);

  always_comb begin
    framer_event = '0;
    framer_event.code = EvFaultFramer;
    framer_event.arg[LevelW-1:0] = content_q.level;
    framer_event.arg[8+:ElecW] = content_q.electrode;
  end

  assign fault_raise = rst_ni && check_failed;

  blw_event_hold #(
      .ArgW  ($bits(event_t)),
      .CountW(1)
  ) u_event_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(fault_raise),
      .arg_i        (framer_event),
      .take_i       (event_pending && events.ready),
      .held_o       (event_pending),
      .arg_o        (event_q),
      .lost_o       (event_lost)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      content_valid_q <= 1'b0;
      content_q <= '0;
      cmd_taken_q <= 1'b0;
      cmd_q <= '0;
      stage_q <= '0;
      check_done_q <= 1'b0;
      check_ok_q <= 1'b0;
      frame_active_q <= 1'b0;
      chip_index_q <= '0;
      shift_q <= '0;
      link_tx_q <= 1'b0;
    end else begin
      if (tick.slot_tick) begin
        armed_q <= 1'b1;
      end

      // Slot capture; content is used by the next frame start only
      stage_q <= {stage_q[CheckStages-2:0], slot.valid};
      if (slot.valid) begin
        content_valid_q <= 1'b1;
        content_q.stim <= slot.stim;
        content_q.first_slot <= slot.first_slot;
        content_q.electrode <= slot.electrode;
        content_q.level <= slot.level;
        cmd_taken_q <= cmd.valid && cmd.ready;
        cmd_q <= cmd.cmd;
        check_done_q <= 1'b0;
        check_ok_q <= 1'b0;
      end else if (frame_start) begin
        content_valid_q <= 1'b0;
        cmd_taken_q <= 1'b0;
      end
      if (stage_q[2]) begin
        check_done_q <= 1'b1;
        check_ok_q   <= !check_failed && !disabled_q;
      end

      // Chip output
      if (frame_start) begin
        frame_active_q <= 1'b1;
        chip_index_q <= ChipIndexW'(1);
        link_tx_q <= SyncChips[SyncLen-1];
        shift_q <= {head, CrcBits'(0)};
      end else if (tick.chip_en && frame_active_q) begin
        chip_index_q <= chip_index_q + 1'b1;
        if (chip_index_q < ChipIndexW'(SyncLen)) begin
          link_tx_q <= SyncChips[4'(SyncLen-1-chip_index_q)];
        end else if (!chip_index_q[0]) begin
          link_tx_q <= shift_q[DataBits-1];
        end else begin
          link_tx_q <= !shift_q[DataBits-1];
          if (chip_index_q == LastHeadChip) begin
            shift_q <= {crc, HeadBits'(0)};
          end else begin
            shift_q <= {shift_q[DataBits-2:0], 1'b0};
          end
        end
      end
    end
  end

endmodule
