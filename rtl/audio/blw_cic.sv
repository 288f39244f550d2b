// Fourth-order CIC decimator for one PDM bit stream. The integrators run on every
// PDM bit in registered form, so each stage adds the previous stage's old value.
// The comb section runs one stage per cycle after each dump strobe. Arithmetic
// wraps modulo 2^Width, which is exact as long as Width covers the output range.

module blw_cic #(
    parameter int unsigned Width = 22,
    parameter int unsigned Order = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic                    bit_i,
    input  logic                    dump_i,
    output logic                    valid_o,
    output logic signed [Width-1:0] data_o
);

  logic signed [Width-1:0] integ_q[Order];
  logic signed [Width-1:0] delay_q[Order];
  logic signed [Width-1:0] comb_q[Order+1];
  logic [Order:0] comb_valid_q;
  logic signed [Width-1:0] input_value;

  assign input_value = bit_i ? Width'(1) : -Width'(1);

  // Integrators
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Order; s++) begin
        integ_q[s] <= '0;
      end
    end else if (valid_i) begin
      integ_q[0] <= integ_q[0] + input_value;
      for (int unsigned s = 1; s < Order; s++) begin
        integ_q[s] <= integ_q[s] + integ_q[s-1];
      end
    end
  end

  // Combs, one stage a cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      comb_valid_q <= '0;
      for (int unsigned s = 0; s < Order; s++) begin
        delay_q[s] <= '0;
      end
      for (int unsigned s = 0; s <= Order; s++) begin
        comb_q[s] <= '0;
      end
    end else begin
      comb_valid_q <= {comb_valid_q[Order-1:0], dump_i};
      if (dump_i) begin
        comb_q[0] <= integ_q[Order-1];
      end
      for (int unsigned s = 0; s < Order; s++) begin
        if (comb_valid_q[s]) begin
          comb_q[s+1] <= comb_q[s] - delay_q[s];
          delay_q[s]  <= comb_q[s];
        end
      end
    end
  end

  assign valid_o = comb_valid_q[Order];
  assign data_o  = comb_q[Order];

endmodule
