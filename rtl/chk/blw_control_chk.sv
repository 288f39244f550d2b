// Map bank ownership, fault-to-mute time and the scrub port

module blw_control_chk
  import blw_pkg::*;
#(
    parameter int unsigned NumSources = 18
) (
    input logic                            clk_i,
    input logic                            rst_ni,
          blw_tick_if.dst                  tick,
    input logic                            staging_write,
    input logic                            staging_bank,
    input logic                            compute_bank,
    input logic                            playout_bank,
    input logic                            compute_valid,
    input logic                            playout_valid,
    input logic                            swap_pending,
    input logic                            check_busy,
    input logic                            compute_switch,
    input logic                            playout_switch,
    input logic           [NumSources-1:0] src_valid,
    input event_t                          src_evt        [NumSources],
    input logic                            mute_o,
    input logic                            dp_rst_no,
    input logic                            reset_link_lost,
    input logic                            fb_init_busy_i,
    input logic                            scrub_req,
    input logic                            scrub_gnt,
    input logic                            scrub_we,
    input ram_id_e                         scrub_ram,
    input logic           [ CoefAddrW-1:0] scrub_addr,
    input logic           [ CoefDataW-1:0] scrub_wdata
);

  // A bank in use is never written
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staging_write |-> !swap_pending && !check_busy);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staging_write |-> (!compute_valid || (staging_bank != compute_bank)) &&
      (!playout_valid || (staging_bank != playout_bank)));

  // Sides change banks only on their switch
  assert property (@(posedge clk_i) disable iff (!rst_ni) compute_bank != $past(
      compute_bank
  ) |-> $past(
      compute_switch
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) playout_bank != $past(
      playout_bank
  ) |-> $past(
      playout_switch
  ));

  // The playout side follows a compute switch at the next slot tick, its playout boundary
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      playout_switch |-> tick.playout_tick || compute_switch);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compute_switch && compute_valid |-> ##(SlotCycles - ComputePhase) playout_switch);

  // Mute rises within one slot of any fault event offered to the log
  logic fault_offered;
  logic [15:0] wait_q;

  always_comb begin
    fault_offered = 1'b0;
    for (int s = 0; s < NumSources; s++) begin
      if (src_valid[s] && (src_evt[s].code inside {EvFaultRamDed, EvFaultMapCrc, EvFaultLoudness,
                                                   EvFaultFramer, EvFaultWatchdog})) begin
        fault_offered = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || mute_o) begin
      wait_q <= '0;
    end else if (fault_offered || (wait_q != '0)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < 16'(SlotCycles));

  // The lock seen dropping in the first reset cycle was dropped by the supervisor
  // before the reset, and its record is the supervisor's
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dp_rst_no && $past(
      dp_rst_no
  ) |-> !reset_link_lost);

  // Scrub port
  // The scrubber withdraws a waiting read when the datapath reset or the RAM clearing
  // takes the responder, and reads the same word again afterwards
  logic scrub_abort;

  assign scrub_abort = !dp_rst_no || fb_init_busy_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_abort |=> !scrub_req);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_req && !scrub_gnt && !scrub_abort |=> scrub_req && $stable(
      scrub_we
  ) && $stable(
      scrub_ram
  ) && $stable(
      scrub_addr
  ) && $stable(
      scrub_wdata
  ));

endmodule

bind blw_control blw_control_chk #(.NumSources(NumSources)) u_blw_control_chk (.*);
