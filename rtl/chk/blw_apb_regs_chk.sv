// APB completer, coefficient port and command handshakes

module blw_apb_regs_chk
  import blw_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic        [         11:0] paddr_i,
    input logic        [         31:0] pwdata_i,
    input logic        [          3:0] pstrb_i,
    input logic                        pready_o,
    input logic                        pslverr_o,
    input logic                        dp_rst_no,
    input logic                        run_q,
    input logic                        host_req_o,
    input logic                        host_gnt_i,
    input logic                        host_we_o,
    input logic        [CoefAddrW-1:0] host_addr_o,
    input logic        [CoefDataW-1:0] host_wdata_o,
    input logic                        cmd_valid_o,
    input logic                        cmd_ready_i,
    input cmd_opcode_e                 cmd_opcode_o,
    input logic        [         23:0] cmd_arg_o
);

  // Completer outputs only in the access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);

  // No transfer completes while the completer is in reset
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o && !pslverr_o);

  // Requester rules that the completer relies on
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  // Coefficient port
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_req_o && !host_gnt_i |=> host_req_o && $stable(
      host_we_o
  ) && $stable(
      host_addr_o
  ) && $stable(
      host_wdata_o
  ));

  // Only fitted-path words are reached while running
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_req_o |-> dp_rst_no && (!run_q || (host_addr_o >= CoefAddrW'(FitPathBase))));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_req_o |-> host_addr_o < CoefAddrW'(FitPathBase + FitPathWords));

  // Host commands
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_opcode_o
  ) && $stable(
      cmd_arg_o
  ));

  // Fitted-path rewrite while running
  cov_ctrl_fit_write_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      run_q && host_req_o && host_gnt_i && host_we_o);

endmodule

bind blw_apb_regs blw_apb_regs_chk u_blw_apb_regs_chk (.*);
