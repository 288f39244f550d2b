// Slot-counting watchdog: the first expiry interrupts, the second one is a fault

module blw_watchdog (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        enable_i,
    input  logic [15:0] load_i,
    input  logic        kick_i,
    input  logic        slot_tick_i,
    output logic        first_o,
    output logic        fault_o
);

  logic [15:0] count_q;
  logic        expired_once_q;
  logic        faulted_q;
  logic        first_q;
  logic        fault_q;
  logic [15:0] period;
  logic        expire;

  // A load of 0 counts as one slot
  assign period = (load_i == '0) ? 16'd1 : load_i;
  assign expire = enable_i && slot_tick_i && !faulted_q && ((count_q + 1'b1) >= period);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q        <= '0;
      expired_once_q <= 1'b0;
      faulted_q      <= 1'b0;
      first_q        <= 1'b0;
      fault_q        <= 1'b0;
    end else begin
      first_q <= 1'b0;
      fault_q <= 1'b0;
      if (!enable_i || kick_i) begin
        count_q        <= '0;
        expired_once_q <= 1'b0;
        faulted_q      <= 1'b0;
      end else if (expire) begin
        count_q <= '0;
        if (expired_once_q) begin
          faulted_q <= 1'b1;
          fault_q   <= 1'b1;
        end else begin
          expired_once_q <= 1'b1;
          first_q        <= 1'b1;
        end
      end else if (slot_tick_i && !faulted_q) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign first_o = first_q;
  assign fault_o = fault_q;

endmodule
