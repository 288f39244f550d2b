// Acoustic forward path from the beamformer output to the 24 kHz receiver sample:
// alignment delay, crossovers into four bands, band gains and compressors, band sum
// and frequency shift, volume, limiter and MPO clamp. Each beam sample takes its own
// copy of the acoustic map fields, so a map swap changes the path between samples.
// Every beam sample gives exactly one receiver sample a fixed number of cycles later.

module blw_ac_path
  import blw_pkg::*;
  import blw_ac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic blk_rst_ni,
    blw_tick_if.dst tick,
    blw_map_if.unit map,
    blw_sample_if.rx beam,
    blw_sample_if.tx rcv_sample,
    blw_ac_ctrl_if.path ac_ctrl,
    blw_event_if.src events
);

  // Sample and map copy
  logic                                              in_valid_q;
  logic signed  [     SampleW-1:0]                   in_sample_q;
  logic         [AcAlignAddrW-1:0]                   align_delay_q;
  logic         [    AcXovers-1:0][AcXoverCodeW-1:0] xover_q;
  map_ac_band_t [     AcBands-1:0]                   band_q;
  logic         [  AcShiftHzW-1:0]                   shift_hz_q;
  logic         [  AcReleaseW-1:0]                   lim_release_q;
  logic         [      AcMpoW-1:0]                   mpo_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q    <= 1'b0;
      in_sample_q   <= '0;
      align_delay_q <= '0;
      xover_q       <= '0;
      band_q        <= '0;
      shift_hz_q    <= '0;
      lim_release_q <= '0;
      mpo_q         <= '0;
    end else begin
      in_valid_q <= beam.valid;
      if (beam.valid) begin
        in_sample_q   <= beam.data;
        align_delay_q <= map.fields.ac.align_delay;
        xover_q       <= map.fields.ac.xover;
        band_q        <= map.fields.ac.band;
        shift_hz_q    <= map.fields.ac.shift_hz;
        lim_release_q <= map.fields.ac.lim_release;
        mpo_q         <= map.fields.ac.mpo;
      end
    end
  end

  // Alignment delay
  logic                           aligned_valid;
  logic signed [     SampleW-1:0] aligned;
  logic                           align_init;
  logic                           align_single;
  logic                           align_double;
  logic        [AcAlignAddrW-1:0] align_error_addr;

  blw_ac_align u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (in_valid_q),
      .sample_i    (in_sample_q),
      .delay_i     (align_delay_q),
      .valid_o     (aligned_valid),
      .sample_o    (aligned),
      .init_o      (align_init),
      .single_o    (align_single),
      .double_o    (align_double),
      .error_addr_o(align_error_addr)
  );

  // Crossovers
  logic                                    split_valid;
  logic signed [AcBands-1:0][AcXoverW-1:0] split;

  blw_ac_xover u_xover (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (aligned_valid),
      .sample_i(aligned),
      .codes_i (xover_q),
      .valid_o (split_valid),
      .bands_o (split)
  );

  // Band gains and compressors
  logic                                   gained_valid;
  logic signed [AcBands-1:0][AcWideW-1:0] gained;

  blw_ac_comp u_comp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (split_valid),
      .bands_i (split),
      .params_i(band_q),
      .valid_o (gained_valid),
      .bands_o (gained)
  );

  // Sum and frequency shift
  logic                      shifted_valid;
  logic signed [AcWideW-1:0] shifted;

  blw_ac_shift u_shift (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (gained_valid),
      .bands_i   (gained),
      .shift_hz_i(shift_hz_q),
      .valid_o   (shifted_valid),
      .sample_o  (shifted)
  );

  // Volume, limiter and clamp
  logic                      out_valid;
  logic signed [SampleW-1:0] out_sample;
  logic        [SampleW-1:0] clamp_level;
  logic                      ramping;
  logic                      limiting;

  blw_ac_limit u_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (shifted_valid),
      .sample_i  (shifted),
      .mpo_i     (mpo_q),
      .release_i (lim_release_q),
      .mute_i    (ac_ctrl.rcv_mute),
      .volume_i  (ac_ctrl.volume),
      .valid_o   (out_valid),
      .sample_o  (out_sample),
      .clamp_o   (clamp_level),
      .ramping_o (ramping),
      .limiting_o(limiting)
  );

  assign rcv_sample.valid        = out_valid;
  assign rcv_sample.data         = out_sample;

  // Status and fault strobe to control
  assign ac_ctrl.ramping         = ramping;
  assign ac_ctrl.limiting        = limiting;
  assign ac_ctrl.align_init      = align_init;
  assign ac_ctrl.fault_align_ram = align_double;

  // Events: the fault leaves before a waiting correction
  // The error strobes are registers that the datapath reset clears, so in reset they can
  // be high in its first cycle only, with a read made before it. They raise there, as
  // AC_FAULT counts the double error.
  logic                  fault_held;
  logic [ EventArgW-1:0] fault_arg;
  logic [ EventArgW-1:0] fault_arg_held;
  logic [EventLostW-1:0] fault_lost;
  logic                  fix_held;
  logic [ EventArgW-1:0] fix_arg;
  logic [ EventArgW-1:0] fix_arg_held;
  logic [EventLostW-1:0] fix_lost;
  logic                  take_fault;
  logic                  take_fix;

  always_comb begin
    fault_arg = '0;
    fault_arg[AcAlignAddrW-1:0] = align_error_addr;
    fix_arg = '0;
    fix_arg[EventArgW-1-:2] = RamAlign;
    fix_arg[AcAlignAddrW-1:0] = align_error_addr;
  end

  assign take_fault = events.ready && fault_held;
  assign take_fix   = events.ready && !fault_held && fix_held;

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(EventLostW)
  ) u_fault_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(EventLostW'(align_double)),
      .arg_i        (fault_arg),
      .take_i       (take_fault),
      .held_o       (fault_held),
      .arg_o        (fault_arg_held),
      .lost_o       (fault_lost)
  );

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(EventLostW)
  ) u_fix_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(EventLostW'(align_single)),
      .arg_i        (fix_arg),
      .take_i       (take_fix),
      .held_o       (fix_held),
      .arg_o        (fix_arg_held),
      .lost_o       (fix_lost)
  );

  always_comb begin
    events.valid = fault_held || fix_held;
    events.lost  = fault_lost + fix_lost;
    if (fault_held) begin
      events.evt = '{code: EvFaultAcRam, arg: fault_arg_held};
    end else begin
      events.evt = '{code: EvRamCorrected, arg: fix_arg_held};
    end
  end

  // The unit runs on its own sample, so the timebase and the rest of the map are not read
  logic unused_inputs;
  assign unused_inputs = ^{
    tick.pdm_clk,
    tick.pdm_fall_en,
    tick.pdm_rise_en,
    tick.slot_tick,
    tick.slot_phase,
    tick.chip_en,
    tick.bit_en,
    tick.bt_sample_en,
    tick.compute_tick,
    tick.playout_tick,
    tick.slot_count,
    tick.frame_count,
    map.valid,
    map.bank,
    map.derived,
    map.elec_disable,
    clamp_level
  };

endmodule
