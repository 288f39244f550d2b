// Fractional resampler between the I2S codec and the local sample tick. Codec samples
// are written into a 64-entry buffer, and every read takes a 32-tap windowed-sinc
// interpolation at a read position that advances by a ratio close to one. A PI loop on
// the buffer fill, measured to a fraction of a sample from the cycles since the last
// write, steers that ratio so that the fill settles at 32 samples for any codec offset
// within the loop's range.

module blw_i2s_resamp
  import blw_pkg::*;
#(
    parameter  int unsigned Width        = SampleW,
    parameter  int unsigned PeriodCycles = SlotCycles,
    localparam int unsigned CountW       = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    push_i,
    input  logic signed [Width-1:0] push_data_i,
    input  logic                    read_i,
    output logic signed [Width-1:0] data_o,
    output logic                    slip_o,
    output logic                    slip_drop_o
);

  // Buffer and kernel
  localparam int unsigned Depth = 64;
  localparam int unsigned AddrW = 6;
  localparam int unsigned Taps = 32;
  localparam int unsigned TapIndexW = 5;
  localparam int unsigned Phases = 64;
  localparam int unsigned PhaseW = 6;
  localparam int unsigned StepCountW = TapIndexW + 1;
  localparam int unsigned RomIndexW = 11;
  localparam int unsigned RomHalf = Taps * Phases / 2;
  localparam int unsigned KernelW = 18;
  localparam int unsigned KernelFrac = 16;

  // Read position, fill and loop
  localparam int unsigned FracW = 32;
  localparam int unsigned InterpW = 16;
  localparam int unsigned FillTarget = 32;
  localparam int unsigned FillMin = Taps / 2 + 1;
  localparam int unsigned FillMax = Depth - Taps / 2 - 2;
  localparam int unsigned StartCount = FillTarget + Taps / 2;
  localparam int unsigned StopCycles = 3 * PeriodCycles;
  localparam int unsigned IdleW = $clog2(StopCycles + 1);
  localparam longint unsigned TauScale = ((64'd1 << FracW) + 64'(PeriodCycles / 2)) / 64'(PeriodCycles);
  localparam int unsigned TauScaleW = FracW + 1 - $clog2(PeriodCycles);
  localparam int unsigned TauProdW = IdleW + TauScaleW;
  localparam int unsigned ErrW = FracW + 12;
  localparam int unsigned PropShift = 10;
  localparam int unsigned IntShift = 22;
  localparam int unsigned StepW = FracW - PropShift + 2;
  localparam int unsigned StepMax = 2 ** (FracW - PropShift);
  localparam int unsigned PosW = CountW + FracW;
  localparam logic signed [ErrW-1:0] FillTargetErr = ErrW'(FillTarget);
  localparam logic signed [ErrW-1:0] StepLimit = ErrW'(StepMax);

  // Datapath widths
  localparam int unsigned ProdW = Width + KernelW;
  localparam int unsigned AccW = ProdW + 5;
  localparam int unsigned Guard = 6;
  localparam int unsigned BaseW = Width + Guard + 3;
  localparam int unsigned DiffW = BaseW + 1;
  localparam int unsigned InterpProdW = DiffW + InterpW + 1;

  if (TauScale >= (64'd1 << TauScaleW)) begin : gen_scale_check
    $error("fill scale does not fit its width");
  end
  if (Depth != 2 ** AddrW || Taps != 2 ** TapIndexW || Phases != 2 ** PhaseW) begin : gen_size_check
    $error("buffer, tap and phase counts must match their widths");
  end

  // Write side
  logic [CountW-1:0] wr_count_q;
  logic [IdleW-1:0] idle_q;
  logic [CountW-1:0] history_q;
  logic stopped;

  // Read position and loop state
  logic running_q;
  logic [CountW-1:0] rd_int_q;
  logic [FracW-1:0] rd_frac_q;
  logic signed [StepW-1:0] step_q;
  logic signed [StepW-1:0] integ_q;
  logic start;
  logic advance;
  logic [PosW-1:0] pos_next;

  // Fill check pipeline
  logic check1_q;
  logic check2_q;
  logic check3_q;
  logic [CountW-1:0] wr_snap_q;
  logic [IdleW-1:0] idle_snap_q;
  logic [CountW-1:0] fill_q;
  logic [TauProdW-1:0] tau_frac_q;
  logic signed [ErrW-1:0] fill_whole;
  logic signed [ErrW-1:0] fill_part;
  logic signed [ErrW-1:0] read_part;
  logic signed [ErrW-1:0] error_q;
  logic under_q;
  logic over_q;
  logic slip;

  // MAC sequencer and pipeline
  logic mac_busy_q;
  logic [StepCountW-1:0] mac_step_q;
  logic [TapIndexW-1:0] tap;
  logic row;
  logic [AddrW-1:0] ram_addr;
  logic [RomIndexW:0] rom_index;
  logic [RomIndexW-1:0] rom_half_index;
  logic signed [KernelW-1:0] rom_coef;
  logic [Width-1:0] ram_rdata;
  // Port a only writes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Width-1:0] write_port_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fetch_valid_q;
  logic fetch_row_q;
  logic fetch_first_q;
  logic fetch_last_q;
  logic signed [KernelW-1:0] coef_q;
  logic prod_valid_q;
  logic prod_row_q;
  logic prod_first_q;
  logic prod_last_q;
  logic signed [ProdW-1:0] prod_q;
  logic signed [AccW-1:0] acc_q[2];
  logic acc_done_q;

  // Interpolation between the two phases
  logic signed [BaseW-1:0] base0;
  logic signed [BaseW-1:0] base1;
  logic signed [BaseW-1:0] base_q;
  logic signed [DiffW-1:0] diff_q;
  logic [InterpW-1:0] interp_frac_q;
  logic interp1_q;
  logic interp2_q;
  logic signed [BaseW-1:0] base2_q;
  logic signed [InterpProdW-1:0] interp_prod_q;
  logic signed [BaseW:0] sum;
  logic signed [BaseW:0] rounded;
  logic signed [Width-1:0] result_q;

  // Buffer
  blw_ram_2p #(
      .Depth(Depth),
      .Width(Width)
  ) u_buffer (
      .clk_i    (clk_i),
      .a_req_i  (push_i),
      .a_we_i   (1'b1),
      .a_addr_i (wr_count_q[AddrW-1:0]),
      .a_wdata_i(push_data_i),
      .a_rdata_o(write_port_rdata),
      .b_req_i  (mac_busy_q),
      .b_we_i   (1'b0),
      .b_addr_i (ram_addr),
      .b_wdata_i('0),
      .b_rdata_o(ram_rdata)
  );

  // Write count and codec activity
  assign stopped = (idle_q == IdleW'(StopCycles));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_count_q <= '0;
      idle_q <= IdleW'(StopCycles);
      history_q <= '0;
    end else begin
      if (push_i) begin
        wr_count_q <= wr_count_q + 1'b1;
        idle_q <= '0;
      end else if (!stopped) begin
        idle_q <= idle_q + 1'b1;
      end
      if (stopped) begin
        history_q <= CountW'(push_i);
      end else if (push_i && !running_q && history_q != CountW'(StartCount)) begin
        history_q <= history_q + 1'b1;
      end
    end
  end

  // Read position
  // A read before enough history has arrived returns zero, and the first read
  // after that places the position FillTarget samples behind the newest write. A
  // fill outside its window moves the position by the whole samples that bring it
  // back to the nearer edge, normally one, so a slip repeats or drops a sample.
  assign start = read_i && !running_q && !stopped && (history_q == CountW'(StartCount));
  assign advance = read_i && running_q;
  assign pos_next = {rd_int_q, rd_frac_q} + PosW'(64'd1 << FracW) + PosW'(step_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      rd_int_q <= '0;
      rd_frac_q <= '0;
      step_q <= '0;
      integ_q <= '0;
    end else if (stopped) begin
      running_q <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
      rd_int_q <= wr_count_q - CountW'(FillTarget);
      rd_frac_q <= '0;
      step_q <= '0;
      integ_q <= '0;
    end else if (advance) begin
      {rd_int_q, rd_frac_q} <= pos_next;
    end else if (check3_q && under_q) begin
      rd_int_q <= wr_snap_q - CountW'(FillMin);
    end else if (check3_q && over_q) begin
      rd_int_q <= wr_snap_q - CountW'(FillMax);
    end else if (check3_q) begin
      integ_q <= clamp_step(ErrW'(integ_q) + (error_q >>> IntShift));
      step_q  <= clamp_step(ErrW'(integ_q) + (error_q >>> PropShift));
    end
  end

  // Fill check
  // The fill is counted in samples to a fraction: whole samples between the write
  // count and the read position, plus the part of a codec period since the last write.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check1_q <= 1'b0;
      check2_q <= 1'b0;
      check3_q <= 1'b0;
      wr_snap_q <= '0;
      idle_snap_q <= '0;
      fill_q <= '0;
      tau_frac_q <= '0;
      error_q <= '0;
      under_q <= 1'b0;
      over_q <= 1'b0;
    end else begin
      check1_q <= (start || advance) && !stopped;
      check2_q <= check1_q && running_q && !stopped;
      check3_q <= check2_q && running_q && !stopped;
      if (read_i) begin
        wr_snap_q   <= wr_count_q;
        idle_snap_q <= idle_q;
      end
      if (check1_q) begin
        fill_q <= wr_snap_q - rd_int_q;
        tau_frac_q <= TauProdW'(idle_snap_q) * TauProdW'(TauScale);
      end
      if (check2_q) begin
        error_q <= (fill_whole <<< FracW) + fill_part - read_part;
        under_q <= (fill_q < CountW'(FillMin));
        over_q  <= (fill_q > CountW'(FillMax));
      end
    end
  end

  assign fill_whole = ErrW'($signed({1'b0, fill_q})) - FillTargetErr;
  assign fill_part = ErrW'($signed({1'b0, tau_frac_q}));
  assign read_part = ErrW'($signed({1'b0, rd_frac_q}));
  assign slip = under_q || over_q;

  function automatic logic signed [StepW-1:0] clamp_step(input logic signed [ErrW-1:0] value);
    if (value > StepLimit) begin
      return StepW'(StepLimit);
    end else if (value < -StepLimit) begin
      return StepW'(-StepLimit);
    end
    return value[StepW-1:0];
  endfunction

  // MAC sequencer
  // Each tap is fetched twice, against the kernel phases on either side of the
  // position, so the two sums can be blended by the rest of the fraction.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mac_busy_q <= 1'b0;
      mac_step_q <= '0;
    end else if (check3_q && !stopped) begin
      mac_busy_q <= 1'b1;
      mac_step_q <= '0;
    end else if (mac_busy_q) begin
      mac_step_q <= mac_step_q + 1'b1;
      if (mac_step_q == StepCountW'(2 * Taps - 1)) begin
        mac_busy_q <= 1'b0;
      end
    end
  end

  assign tap = mac_step_q[StepCountW-1:1];
  assign row = mac_step_q[0];
  assign ram_addr = rd_int_q[AddrW-1:0] + AddrW'(Taps / 2) - AddrW'(tap);
  assign rom_index = (RomIndexW + 1)'(rd_frac_q[FracW-1-:PhaseW]) + (RomIndexW + 1)'(row)
      + ((RomIndexW + 1)'(tap) << PhaseW);
  assign rom_half_index = (rom_index > (RomIndexW + 1)'(RomHalf))
      ? RomIndexW'((RomIndexW + 1)'(2 * RomHalf) - rom_index) : RomIndexW'(rom_index);

  blw_resamp_rom u_rom (
      .index_i(rom_half_index),
      .coef_o (rom_coef)
  );

  // Fetch, multiply, accumulate
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_row_q <= 1'b0;
      fetch_first_q <= 1'b0;
      fetch_last_q <= 1'b0;
      coef_q <= '0;
      prod_valid_q <= 1'b0;
      prod_row_q <= 1'b0;
      prod_first_q <= 1'b0;
      prod_last_q <= 1'b0;
      prod_q <= '0;
      acc_q[0] <= '0;
      acc_q[1] <= '0;
      acc_done_q <= 1'b0;
    end else begin
      fetch_valid_q <= mac_busy_q;
      fetch_row_q <= row;
      fetch_first_q <= (tap == '0);
      fetch_last_q <= mac_busy_q && (mac_step_q == StepCountW'(2 * Taps - 1));
      coef_q <= rom_coef;

      prod_valid_q <= fetch_valid_q;
      prod_row_q <= fetch_row_q;
      prod_first_q <= fetch_first_q;
      prod_last_q <= fetch_last_q;
      prod_q <= $signed(ram_rdata) * coef_q;

      if (prod_valid_q) begin
        acc_q[prod_row_q] <= (prod_first_q ? '0 : acc_q[prod_row_q]) + AccW'(prod_q);
      end
      acc_done_q <= prod_last_q;
    end
  end

  // Blend of the two phases
  assign base0 = BaseW'(acc_q[0] >>> (KernelFrac - Guard));
  assign base1 = BaseW'(acc_q[1] >>> (KernelFrac - Guard));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      interp1_q <= 1'b0;
      interp2_q <= 1'b0;
      base_q <= '0;
      diff_q <= '0;
      interp_frac_q <= '0;
      base2_q <= '0;
      interp_prod_q <= '0;
    end else begin
      interp1_q <= acc_done_q;
      interp2_q <= interp1_q;
      if (acc_done_q) begin
        base_q <= base0;
        diff_q <= DiffW'(base1) - DiffW'(base0);
        interp_frac_q <= rd_frac_q[FracW-PhaseW-1-:InterpW];
      end
      if (interp1_q) begin
        base2_q <= base_q;
        interp_prod_q <= diff_q * $signed({1'b0, interp_frac_q});
      end
    end
  end

  assign sum = (BaseW + 1)'(base2_q) + (BaseW + 1)'(interp_prod_q >>> InterpW);
  assign rounded = (sum + (BaseW + 1)'(2 ** (Guard - 1))) >>> Guard;

  // Output
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (stopped || !running_q) begin
      result_q <= '0;
    end else if (interp2_q) begin
      if (rounded > (BaseW + 1)'(2 ** (Width - 1) - 1)) begin
        result_q <= {1'b0, {(Width - 1) {1'b1}}};
      end else if (rounded < -(BaseW + 1)'(2 ** (Width - 1))) begin
        result_q <= {1'b1, {(Width - 1) {1'b0}}};
      end else begin
        result_q <= rounded[Width-1:0];
      end
    end
  end

  assign data_o = result_q;
  assign slip_o = check3_q && slip && !stopped;
  assign slip_drop_o = check3_q && over_q && !stopped;

endmodule
