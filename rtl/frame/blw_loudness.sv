// Loudness stage: two independent level datapaths and their comparator.
// A record goes to both paths at once and the stage takes the next record only
// after both have answered. The comparator checks electrode and level; on a
// mismatch the record carries the mismatch bit and an EvFaultLoudness event
// with the channel number is raised.

module blw_loudness
  import blw_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            blk_rst_ni,
          blw_map_if.unit  map,
          blw_chan_if.rx   in,
          blw_chan_if.tx   out,
          blw_event_if.src fault
);

  typedef enum logic [1:0] {
    Idle,
    Busy,
    Emit
  } state_e;

  state_e state_q;
  state_e state_d;

  logic   in_fire;
  logic   out_fire;

  assign in.ready = (state_q == Idle);
  assign in_fire  = in.valid && in.ready;
  assign out_fire = out.valid && out.ready;

  // Two paths
  logic              a_valid;
  logic [ ElecW-1:0] a_electrode;
  logic [LevelW-1:0] a_level;
  // Busy is only read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              b_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              b_done;
  logic [ ElecW-1:0] b_electrode;
  logic [LevelW-1:0] b_level;

  blw_loud_path_a u_path_a (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .map        (map),
      .valid_i    (in_fire),
      .chan_i     (in.chan),
      .env_i      (in.data.env),
      .gain_i     (in.data.gain),
      .valid_o    (a_valid),
      .electrode_o(a_electrode),
      .level_o    (a_level)
  );

  blw_loud_path_b u_path_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .map        (map),
      .start_i    (in_fire),
      .chan_i     (in.chan),
      .env_i      (in.data.env),
      .gain_i     (in.data.gain),
      .busy_o     (b_busy),
      .done_o     (b_done),
      .electrode_o(b_electrode),
      .level_o    (b_level)
  );

  // Answers
  logic              a_have_q;
  logic              b_have_q;
  logic [ ElecW-1:0] a_electrode_q;
  logic [LevelW-1:0] a_level_q;
  logic [ ElecW-1:0] b_electrode_q;
  logic [LevelW-1:0] b_level_q;
  logic              both_have;
  logic              mismatch;

  assign both_have = a_have_q && b_have_q;
  assign mismatch  = (a_electrode_q != b_electrode_q) || (a_level_q != b_level_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_have_q <= 1'b0;
      b_have_q <= 1'b0;
    end else if (in_fire) begin
      a_have_q <= 1'b0;
      b_have_q <= 1'b0;
    end else begin
      if (a_valid) begin
        a_have_q <= 1'b1;
      end
      if (b_done) begin
        b_have_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid) begin
      a_electrode_q <= a_electrode;
      a_level_q <= a_level;
    end
    if (b_done) begin
      b_electrode_q <= b_electrode;
      b_level_q <= b_level;
    end
  end

  // Record
  logic         [ChanW-1:0] chan_q;
  logic                     last_q;
  logic         [ LogW-1:0] env_q;
  loud_result_t             result_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      Idle: begin
        if (in_fire) begin
          state_d = Busy;
        end
      end
      Busy: begin
        if (both_have) begin
          state_d = Emit;
        end
      end
      Emit: begin
        if (out_fire) begin
          state_d = Idle;
        end
      end
      default: state_d = Idle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= Idle;
    end else begin
      state_q <= state_d;
    end
  end

  // On a mismatch the lower level goes out, so a flipped bit in one path never
  // raises the level while mute takes effect.
  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      chan_q <= in.chan;
      last_q <= in.last;
      env_q  <= in.data.env;
    end
    if (state_q == Busy && both_have) begin
      result_q.env       <= env_q;
      result_q.electrode <= a_electrode_q;
      result_q.level     <= (b_level_q < a_level_q) ? b_level_q : a_level_q;
      result_q.mismatch  <= mismatch;
    end
  end

  assign out.valid = (state_q == Emit);
  assign out.chan  = chan_q;
  assign out.last  = last_q;
  assign out.data  = result_q;

  // Fault event
  logic                 event_pending;
  logic [EventArgW-1:0] event_arg;
  logic                 event_fire;
  logic                 raise;
  logic                 event_lost;

  assign event_fire = fault.valid && fault.ready;
  assign raise = rst_ni && (state_q == Busy) && both_have && mismatch;

  blw_event_hold #(
      .ArgW  (EventArgW),
      .CountW(1)
  ) u_event_hold (
      .clk_i        (clk_i),
      .rst_ni       (blk_rst_ni),
      .raise_count_i(raise),
      .arg_i        (EventArgW'(chan_q)),
      .take_i       (event_fire),
      .held_o       (event_pending),
      .arg_o        (event_arg),
      .lost_o       (event_lost)
  );

  assign fault.valid = event_pending;
  assign fault.evt   = '{code: EvFaultLoudness, arg: event_arg};
  assign fault.lost  = EventLostW'(event_lost);

endmodule
