module blw_ac_clamp_formal
  import blw_pkg::*;
  import blw_ac_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      valid_i,
    input logic signed [AcWideW-1:0] sample_i,
    input logic        [ AcMpoW-1:0] mpo_i,
    input logic        [        4:0] release_i,
    input logic                      mute_i,
    input logic        [ AcVolW-1:0] volume_i
);

  // The limiter holds a sample for 20 cycles, and samples come one per slot
  localparam int unsigned Gap = 21;
  localparam int unsigned GapW = 5;

  logic                      valid;
  logic signed [SampleW-1:0] sample;
  logic        [SampleW-1:0] clamp;
  logic                      ramping;
  logic                      limiting;

  blw_ac_limit u_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .sample_i  (sample_i),
      .mpo_i     (mpo_i),
      .release_i (release_i),
      .mute_i    (mute_i),
      .volume_i  (volume_i),
      .valid_o   (valid),
      .sample_o  (sample),
      .clamp_o   (clamp),
      .ramping_o (ramping),
      .limiting_o(limiting)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // One sample in the limiter at a time
  logic [GapW-1:0] since_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_q <= GapW'(Gap);
    end else if (valid_i) begin
      since_q <= '0;
    end else if (since_q != GapW'(Gap)) begin
      since_q <= since_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && valid_i) begin
      assume (since_q == GapW'(Gap));
    end
  end

  // MPO of the sample in flight and the clamp level it sets, from the specification's formula
  logic [ AcMpoW-1:0] mpo_q;
  logic [       31:0] bound_q;
  logic               mute_q;
  logic [SampleW-1:0] magnitude;

  always_ff @(posedge clk_i) begin
    mute_q <= mute_i;
    if (!rst_ni) begin
      mpo_q   <= '0;
      bound_q <= '0;
    end else if (valid_i) begin
      mpo_q   <= mpo_i;
      bound_q <= (32'(mpo_i) * 32'd43690) >> 9;
    end
  end

  assign magnitude = sample[SampleW-1] ? SampleW'(-sample) : SampleW'(sample);

  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni && valid) begin
      within_mpo_a : assert (32'(magnitude) <= (32'(mpo_q) << AcMpoShift));
      within_clamp_a : assert (32'(magnitude) <= bound_q);
      clamp_level_a : assert (32'(clamp) == bound_q);
      if (mute_q) begin
        muted_zero_a : assert (sample == '0);
      end
    end
  end

  // Reach the clamp and a mute
  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni && valid) begin
      cover (mute_q);
      cover (!mute_q && mpo_q != '0 && 32'(magnitude) == bound_q && sample[SampleW-1]);
    end
  end

  logic unused_status;
  assign unused_status = ^{ramping, limiting};

endmodule
