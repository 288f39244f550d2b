// Audio front end: PDM receiver, one CIC and half-band chain per microphone, the
// I2S receiver with its resampler and the microphone health monitor. The CIC dumps at
// four fixed slot phases, the last one just after the sample's last PDM bit, so the
// decimators stay aligned to the timebase. All three streams deliver at SamplePhase,
// where the resampler is read, and events from the health monitor and the resampler
// wait in one register each until the event port takes them.

module blw_frontend
  import blw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic blk_rst_ni,
    blw_tick_if.dst tick,
    input logic pdm_data_i,
    input logic i2s_sck_i,
    input logic i2s_ws_i,
    input logic i2s_sd_i,
    output logic pdm_clk_o,
    blw_map_if.unit map,
    blw_sample_if.tx front,
    blw_sample_if.tx rear,
    blw_sample_if.tx aux,
    output logic [1:0] mic_excluded_o,
    blw_event_if.src events
);

  localparam int unsigned CicW = 22;
  localparam int unsigned CicOrder = 4;
  localparam int unsigned DumpCycles = 640;
  localparam int unsigned DumpsPerSample = SlotCycles / DumpCycles;

  logic running_q;
  logic front_bit_valid;
  logic front_bit;
  logic rear_bit_valid;
  logic rear_bit;
  logic dump;
  logic [1:0] dump_index;
  logic [1:0] dump_index_q;
  logic front_cic_valid;
  logic rear_cic_valid;
  logic signed [CicW-1:0] front_cic;
  logic signed [CicW-1:0] rear_cic;
  logic front_hb_valid;
  logic rear_hb_valid;
  logic signed [SampleW-1:0] front_hb;
  logic signed [SampleW-1:0] rear_hb;
  logic signed [SampleW-1:0] front_q;
  logic signed [SampleW-1:0] rear_q;
  logic sample_tick;

  logic i2s_valid;
  logic signed [SampleW-1:0] i2s_word;
  logic signed [SampleW-1:0] aux_data;
  logic slip;
  logic slip_drop;
  logic mic_event;
  logic [EventArgW-1:0] mic_event_arg;

  logic mic_pending;
  logic [EventArgW-1:0] mic_arg;
  logic slip_pending;
  logic [EventArgW-1:0] slip_arg;
  logic evt_valid_q;
  event_t evt_q;

  // Streams run from the first sample phase after reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign sample_tick = (tick.slot_phase == SlotPhaseW'(SamplePhase)) && running_q;

  // PDM pin
  blw_pdm_rx u_pdm_rx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pdm_clk_i    (tick.pdm_clk),
      .pdm_fall_en_i(tick.pdm_fall_en),
      .pdm_rise_en_i(tick.pdm_rise_en),
      .pdm_data_i   (pdm_data_i),
      .pdm_clk_o    (pdm_clk_o),
      .front_valid_o(front_bit_valid),
      .front_bit_o  (front_bit),
      .rear_valid_o (rear_bit_valid),
      .rear_bit_o   (rear_bit)
  );

  // CIC dump schedule
  // Dump 3 is the last of a sample. It falls one cycle after the sample's last rear
  // bit has passed all four registered integrators, three bits after it entered the
  // first, and the others follow at 640-cycle steps around the slot.
  always_comb begin
    dump = 1'b0;
    dump_index = '0;
    for (int unsigned d = 0; d < DumpsPerSample; d++) begin
      if (tick.slot_phase == SlotPhaseW'((SampleDumpPhase + (d + 1) * DumpCycles) % SlotCycles)) begin
        dump = 1'b1;
        dump_index = 2'(d);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dump_index_q <= '0;
    end else if (dump) begin
      dump_index_q <= dump_index;
    end
  end

  // Decimators
  blw_cic #(
      .Width(CicW),
      .Order(CicOrder)
  ) u_front_cic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(front_bit_valid),
      .bit_i  (front_bit),
      .dump_i (dump),
      .valid_o(front_cic_valid),
      .data_o (front_cic)
  );

  blw_cic #(
      .Width(CicW),
      .Order(CicOrder)
  ) u_rear_cic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rear_bit_valid),
      .bit_i  (rear_bit),
      .dump_i (dump),
      .valid_o(rear_cic_valid),
      .data_o (rear_cic)
  );

  blw_halfband_dec #(
      .InW(CicW)
  ) u_front_hb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (front_cic_valid),
      .data_i   (front_cic),
      .compute_i(dump_index_q[0]),
      .last_i   (dump_index_q[1]),
      .valid_o  (front_hb_valid),
      .data_o   (front_hb)
  );

  blw_halfband_dec #(
      .InW(CicW)
  ) u_rear_hb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (rear_cic_valid),
      .data_i   (rear_cic),
      .compute_i(dump_index_q[0]),
      .last_i   (dump_index_q[1]),
      .valid_o  (rear_hb_valid),
      .data_o   (rear_hb)
  );

  // Hold until the sample phase
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      front_q <= '0;
      rear_q  <= '0;
    end else begin
      if (front_hb_valid) begin
        front_q <= front_hb;
      end
      if (rear_hb_valid) begin
        rear_q <= rear_hb;
      end
    end
  end

  assign front.valid = sample_tick;
  assign front.data  = front_q;
  assign rear.valid  = sample_tick;
  assign rear.data   = rear_q;

  // Auxiliary input
  blw_i2s_rx u_i2s_rx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sck_i  (i2s_sck_i),
      .ws_i   (i2s_ws_i),
      .sd_i   (i2s_sd_i),
      .valid_o(i2s_valid),
      .data_o (i2s_word)
  );

  blw_i2s_resamp u_i2s_resamp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (i2s_valid),
      .push_data_i(i2s_word),
      .read_i     (sample_tick),
      .data_o     (aux_data),
      .slip_o     (slip),
      .slip_drop_o(slip_drop)
  );

  assign aux.valid = sample_tick;
  assign aux.data  = aux_data;

  // Microphone health
  blw_mic_health u_mic_health (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .front_bit_valid_i(front_bit_valid),
      .front_bit_i      (front_bit),
      .rear_bit_valid_i (rear_bit_valid),
      .rear_bit_i       (rear_bit),
      .sample_valid_i   (sample_tick),
      .front_i          (front_q),
      .rear_i           (rear_q),
      .map              (map),
      .excluded_o       (mic_excluded_o),
      .event_valid_o    (mic_event),
      .event_arg_o      (mic_event_arg)
  );

  // Events
  // A new event that finds one of its kind still pending is dropped and
  // counted, so the log keeps the first flags of a burst. The health flags are
  // registered after the change that raises them, so a change seen in the first
  // reset cycle came before the reset and is still raised. A slip is decoded in the
  // cycle that moves the read position, a move the reset cancels.
  logic evt_free;
  logic mic_raise;
  logic slip_raise;
  logic mic_move;
  logic slip_move;
  logic mic_lost;
  logic slip_lost;

  assign mic_raise  = mic_event;
  assign slip_raise = slip && rst_ni;
  assign evt_free   = !evt_valid_q || events.ready;
  assign mic_move   = evt_free && mic_pending;
  assign slip_move  = evt_free && !mic_pending && slip_pending;

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(1)
  ) u_mic_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(mic_raise),
      .arg_i        (mic_event_arg),
      .take_i       (mic_move),
      .held_o       (mic_pending),
      .arg_o        (mic_arg),
      .lost_o       (mic_lost)
  );

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(1)
  ) u_slip_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(slip_raise),
      .arg_i        (EventArgW'(slip_drop)),
      .take_i       (slip_move),
      .held_o       (slip_pending),
      .arg_o        (slip_arg),
      .lost_o       (slip_lost)
  );

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '{code: EvMicFlags, arg: '0};
    end else begin
      if (mic_move) begin
        evt_valid_q <= 1'b1;
        evt_q <= '{code: EvMicFlags, arg: mic_arg};
      end else if (slip_move) begin
        evt_valid_q <= 1'b1;
        evt_q <= '{code: EvI2sSlip, arg: slip_arg};
      end else if (evt_free) begin
        evt_valid_q <= 1'b0;
      end
    end
  end

  assign events.valid = evt_valid_q;
  assign events.evt   = evt_q;
  assign events.lost  = EventLostW'(mic_lost) + EventLostW'(slip_lost);

endmodule
