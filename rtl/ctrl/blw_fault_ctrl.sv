// Fault state, mute and its release.
// Every fault event taken from the log arbiter sets its sticky class bit, stamps the first
// occurrence and mutes at once. Link loss follows the supervisor as a level, and only a drop
// of the lock stamps it. Mute also follows host mute, a cleared run bit and a missing map,
// and it falls only on the scheduler's release_ok while every release condition holds.

module blw_fault_ctrl
  import blw_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic            [TimestampW-1:0]                 timestamp_i,
    input  logic                                             event_taken_i,
    input  event_code_e                                      event_code_i,
    input  logic                                             link_locked_i,
    input  logic                                             host_mute_i,
    input  logic                                             run_i,
    input  logic                                             map_valid_i,
    input  logic                                             sweep_clean_i,
    input  logic            [ NumFaults-1:0]                 clear_i,
    output logic            [ NumFaults-1:0]                 fault_status_o,
    output logic            [ NumFaults-1:0][TimestampW-1:0] fault_time_o,
    output logic                                             fault_pulse_o,
    output logic                                             mute_o,
    output logic                                             release_armed_o,
           blw_mute_if.ctrl                                  mute
);

  localparam int unsigned NumSticky = NumFaults - 1;

  logic [NumSticky-1:0] sticky_q;
  logic [NumFaults-1:0] stamped_q;
  logic [NumFaults-1:0][TimestampW-1:0] time_q;
  logic link_lost_q;
  logic mute_q;
  logic pulse_q;
  logic new_fault;
  logic [NumSticky-1:0] fault_set;
  logic link_lost;
  logic link_loss_start;
  logic release_armed;
  logic release_now;

  always_comb begin
    fault_set = '0;
    if (event_taken_i) begin
      case (event_code_i)
        EvFaultRamDed: fault_set[FaultRamDed] = 1'b1;
        EvFaultMapCrc: fault_set[FaultMapCrc] = 1'b1;
        EvFaultLoudness: fault_set[FaultLoudness] = 1'b1;
        EvFaultFramer: fault_set[FaultFramer] = 1'b1;
        EvFaultWatchdog: fault_set[FaultWatchdog] = 1'b1;
        default: ;
      endcase
    end
  end

  assign link_lost = !link_locked_i;
  assign link_loss_start = link_lost && !link_lost_q;
  assign new_fault = (|fault_set) || link_loss_start;

  assign release_armed = (sticky_q == '0) && link_locked_i && !host_mute_i && run_i &&
      map_valid_i && sweep_clean_i;
  assign release_now = mute_q && mute.release_ok && release_armed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sticky_q    <= '0;
      stamped_q   <= '0;
      time_q      <= '0;
      // The link leaves reset lost, which is no new fault and raises no interrupt
      link_lost_q <= 1'b1;
      mute_q      <= 1'b1;
      pulse_q     <= 1'b0;
    end else begin
      link_lost_q <= link_lost;
      pulse_q     <= new_fault;

      // Sticky bits and first timestamps
      for (int f = 0; f < NumFaults; f++) begin
        if (clear_i[f]) begin
          stamped_q[f] <= 1'b0;
        end
      end
      for (int f = 0; f < NumSticky; f++) begin
        if (fault_set[f]) begin
          sticky_q[f] <= 1'b1;
        end else if (clear_i[f]) begin
          sticky_q[f] <= 1'b0;
        end
        if (fault_set[f] && (!stamped_q[f] || clear_i[f])) begin
          stamped_q[f] <= 1'b1;
          time_q[f]    <= timestamp_i;
        end
      end
      if (link_loss_start && (!stamped_q[FaultLinkLoss] || clear_i[FaultLinkLoss])) begin
        stamped_q[FaultLinkLoss] <= 1'b1;
        time_q[FaultLinkLoss]    <= timestamp_i;
      end

      // Mute
      if (new_fault || link_lost || host_mute_i || !run_i || !map_valid_i) begin
        mute_q <= 1'b1;
      end else if (release_now) begin
        mute_q <= 1'b0;
      end
    end
  end

  assign fault_status_o     = {link_lost, sticky_q};
  assign fault_time_o       = time_q;
  assign fault_pulse_o      = pulse_q;
  assign mute_o             = mute_q;
  assign release_armed_o    = release_armed;

  assign mute.mute          = mute_q;
  assign mute.fault_pulse   = pulse_q;
  assign mute.release_armed = release_armed;

endmodule
