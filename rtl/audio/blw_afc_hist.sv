// Receiver sample history of the feedback cancellers

module blw_afc_hist
  import blw_pkg::*;
#(
    parameter int unsigned Depth = 128
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            push_i,
    input  logic signed [      SampleW-1:0] data_i,
    input  logic        [$clog2(Depth)-1:0] offset_i,
    output logic signed [      SampleW-1:0] data_o
);

  localparam int unsigned IndexW = $clog2(Depth);

  logic signed [SampleW-1:0] hist_q[Depth];
  logic [IndexW-1:0] write_q;
  logic [IndexW-1:0] read_index;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        hist_q[i] <= '0;
      end
    end else if (push_i) begin
      hist_q[write_q] <= data_i;
      write_q <= write_q + 1'b1;
    end
  end

  // Offset j reads the sample pushed j pushes ago
  assign read_index = write_q - offset_i;
  assign data_o = hist_q[read_index];

endmodule
