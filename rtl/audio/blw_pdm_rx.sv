// Stereo PDM receiver on one shared data line

module blw_pdm_rx (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic pdm_clk_i,
    input  logic pdm_fall_en_i,
    input  logic pdm_rise_en_i,
    input  logic pdm_data_i,
    output logic pdm_clk_o,
    output logic front_valid_o,
    output logic front_bit_o,
    output logic rear_valid_o,
    output logic rear_bit_o
);

  localparam int unsigned SyncStages = 2;

  logic pdm_clk_q;
  logic data_sync;
  logic [SyncStages-1:0] fall_delay_q;
  logic [SyncStages-1:0] rise_delay_q;

  // Clock pin
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pdm_clk_q <= 1'b0;
    end else begin
      pdm_clk_q <= pdm_clk_i;
    end
  end

  assign pdm_clk_o = pdm_clk_q;

  // Data line
  blw_sync #(
      .Width (1),
      .Stages(SyncStages)
  ) u_data_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pdm_data_i),
      .q_o   (data_sync)
  );

  // Strobes delayed by the synchronizer depth
  // The strobes come one cycle before the timebase edge, and the pin follows that
  // edge one cycle later, so the synchronized bit is the line two cycles before the pin edge.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fall_delay_q <= '0;
      rise_delay_q <= '0;
    end else begin
      fall_delay_q <= {fall_delay_q[SyncStages-2:0], pdm_fall_en_i};
      rise_delay_q <= {rise_delay_q[SyncStages-2:0], pdm_rise_en_i};
    end
  end

  assign front_valid_o = fall_delay_q[SyncStages-1];
  assign front_bit_o = data_sync;
  assign rear_valid_o = rise_delay_q[SyncStages-1];
  assign rear_bit_o = data_sync;

endmodule
