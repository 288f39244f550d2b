// One place for a pending event: a new event takes the place when it is empty or being
// taken in the same cycle, and is otherwise dropped and counted. Several events of the
// kind in one cycle keep one and count the others.

module blw_event_hold #(
    parameter int unsigned ArgW   = 24,
    parameter int unsigned CountW = 3
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [CountW-1:0] raise_count_i,
    input  logic [  ArgW-1:0] arg_i,
    input  logic              take_i,
    output logic              held_o,
    output logic [  ArgW-1:0] arg_o,
    output logic [CountW-1:0] lost_o
);

  logic            held_q;
  logic [ArgW-1:0] arg_q;
  logic            raise;
  logic            keep;

  assign raise = (raise_count_i != '0);
  assign keep  = raise && (!held_q || take_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      arg_q  <= '0;
    end else begin
      if (keep) begin
        held_q <= 1'b1;
        arg_q  <= arg_i;
      end else if (take_i) begin
        held_q <= 1'b0;
      end
    end
  end

  assign held_o = held_q;
  assign arg_o  = arg_q;
  assign lost_o = raise_count_i - CountW'(keep);

endmodule
