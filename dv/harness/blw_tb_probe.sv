// Testbench probe and fault hooks, bound into blw_top by the harness build only.
// Every accepted transfer at a watched point goes to the C++ side through
// blw_probe, and blw_hook is read once a cycle to switch the testbench forces.

module blw_tb_probe
  import blw_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    // Audio half
    input logic                     front_valid_i,
    input logic signed [SampleW-1:0] front_data_i,
    input logic                     rear_valid_i,
    input logic signed [SampleW-1:0] rear_data_i,
    input logic                     aux_valid_i,
    input logic signed [SampleW-1:0] aux_data_i,
    input logic                     beam_valid_i,
    input logic signed [SampleW-1:0] beam_data_i,
    input logic                     agc_valid_i,
    input logic signed [SampleW-1:0] agc_data_i,
    // Frame half
    input logic                     fb_fire_i,
    input logic        [  ChanW-1:0] fb_chan_i,
    input fb_result_t               fb_data_i,
    input logic                     env_fire_i,
    input logic        [  ChanW-1:0] env_chan_i,
    input env_result_t              env_data_i,
    input logic                     nr_fire_i,
    input logic        [  ChanW-1:0] nr_chan_i,
    input nr_result_t               nr_data_i,
    input logic                     loud_fire_i,
    input logic        [  ChanW-1:0] loud_chan_i,
    input loud_result_t             loud_data_i,
    // Pulse list
    input logic                     pulse_fire_i,
    input pulse_t                   pulse_i,
    input logic                     list_done_fire_i,
    input logic  [FrameSlotsW-1:0]  list_count_i
);

  // Point numbers, the same as ProbePoint in probe.h
  localparam int PointFront = 0;
  localparam int PointRear = 1;
  localparam int PointAux = 2;
  localparam int PointBeam = 3;
  localparam int PointAgc = 4;
  localparam int PointFilterbank = 5;
  localparam int PointEnvelope = 6;
  localparam int PointNoiseRed = 7;
  localparam int PointLoudness = 8;
  localparam int PointPulse = 9;
  localparam int PointListDone = 10;

  // Hook bits, the same as ProbeHook in probe.h
  localparam int HookLoudnessCorrupt = 0;
  localparam int HookFilterbankHold = 1;
  localparam int HookEventStall = 2;

  import "DPI-C" function void blw_probe(
    input int     point,
    input int     chan,
    input longint a,
    input longint b
  );
  import "DPI-C" function int blw_hook();

  // Transfers
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (front_valid_i) blw_probe(PointFront, 0, longint'(front_data_i), 0);
      if (rear_valid_i) blw_probe(PointRear, 0, longint'(rear_data_i), 0);
      if (aux_valid_i) blw_probe(PointAux, 0, longint'(aux_data_i), 0);
      if (beam_valid_i) blw_probe(PointBeam, 0, longint'(beam_data_i), 0);
      if (agc_valid_i) blw_probe(PointAgc, 0, longint'(agc_data_i), 0);
      if (fb_fire_i) begin
        blw_probe(PointFilterbank, int'(fb_chan_i), longint'(fb_data_i.re), longint'(fb_data_i.im));
      end
      if (env_fire_i) begin
        blw_probe(PointEnvelope, int'(env_chan_i), longint'({1'b0, env_data_i.env}), 0);
      end
      if (nr_fire_i) begin
        blw_probe(PointNoiseRed, int'(nr_chan_i), longint'({1'b0, nr_data_i.env}),
                  longint'(nr_data_i.gain));
      end
      if (loud_fire_i) begin
        blw_probe(PointLoudness, int'(loud_chan_i), longint'({1'b0, loud_data_i.electrode}),
                  longint'({1'b0, loud_data_i.level}));
      end
      if (pulse_fire_i) begin
        blw_probe(PointPulse, int'(pulse_i.chan),
                  longint'({1'b0, pulse_i.slot}) * 65536 + longint'({1'b0, pulse_i.electrode}),
                  longint'({1'b0, pulse_i.level}));
      end
      if (list_done_fire_i) blw_probe(PointListDone, 0, longint'({1'b0, list_count_i}), 0);
    end
  end

  // Hooks
  int hook_q = 0;

  always_ff @(posedge clk_i) begin
    hook_q <= blw_hook();
  end

  // Path B's level is forced to the complement of path A's, so every record
  // the comparator closes while the hook is set is a mismatch.
  always @(hook_q[HookLoudnessCorrupt]) begin
    if (hook_q[HookLoudnessCorrupt]) begin
      force u_loudness.b_level_q = ~u_loudness.a_level_q;
    end else begin
      release u_loudness.b_level_q;
    end
  end

  // The loudness checker expects the mismatch from the first forced record
  // up to the next record after the release, because the forced value stays
  // in the register until path B answers again.
  always @(posedge clk_i) begin
    if (hook_q[HookLoudnessCorrupt]) begin
      u_loudness.u_loudness_chk.allow_mismatch = 1'b1;
    end else if (u_loudness.in_fire) begin
      u_loudness.u_loudness_chk.allow_mismatch = 1'b0;
    end
  end

  // The filterbank checker reports the compute tick that a held pass loses.
  always @(hook_q[HookFilterbankHold]) begin
    if (hook_q[HookFilterbankHold]) begin
      force u_filterbank.hold = 1'b1;
    end else begin
      release u_filterbank.hold;
    end
  end

  // With no valid request the log takes nothing, so every source holds its
  // events and drops and counts the ones that find their place taken.
  always @(hook_q[HookEventStall]) begin
    if (hook_q[HookEventStall]) begin
      force u_control.src_valid = '0;
    end else begin
      release u_control.src_valid;
    end
  end

endmodule

bind blw_top blw_tb_probe u_tb_probe (
    .clk_i           (clk_i),
    .rst_ni          (dp_rst_n),
    .front_valid_i   (front.valid),
    .front_data_i    (front.data),
    .rear_valid_i    (rear.valid),
    .rear_data_i     (rear.data),
    .aux_valid_i     (aux.valid),
    .aux_data_i      (aux.data),
    .beam_valid_i    (beam.valid),
    .beam_data_i     (beam.data),
    .agc_valid_i     (agc_out.valid),
    .agc_data_i      (agc_out.data),
    .fb_fire_i       (fb_out.valid && fb_out.ready),
    .fb_chan_i       (fb_out.chan),
    .fb_data_i       (fb_out.data),
    .env_fire_i      (env_out.valid && env_out.ready),
    .env_chan_i      (env_out.chan),
    .env_data_i      (env_out.data),
    .nr_fire_i       (nr_out.valid && nr_out.ready),
    .nr_chan_i       (nr_out.chan),
    .nr_data_i       (nr_out.data),
    .loud_fire_i     (loud_out.valid && loud_out.ready),
    .loud_chan_i     (loud_out.chan),
    .loud_data_i     (loud_out.data),
    .pulse_fire_i    (pulse_list.valid && pulse_list.ready),
    .pulse_i         (pulse_list.pulse),
    .list_done_fire_i(pulse_list.done && pulse_list.ready),
    .list_count_i    (pulse_list.count)
);
