// Coefficient RAM port: fixed-priority arbitration, SECDED and read tags
//
// One single-port RAM serves the zero sweep, the scrub write-back, the MAC,
// the host, the sweep of the fitted paths, the canceller and the scrubber, in
// that order of priority. The sweep and the write-back are never refused, and
// the MAC is kept off the cycles of a write-back by its hold input, so the MAC
// is never refused either and everyone below it only gets the cycles it leaves
// free. Read data is decoded on the cycle after the read, beside a tag naming
// the reader.

module blw_fb_coef
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            blk_rst_ni,
    // zero sweep
    input  logic                            clear_i,
    input  logic         [   CoefAddrW-1:0] clear_addr_i,
    // scrub write-back
    input  logic                            writeback_i,
    input  logic         [   CoefAddrW-1:0] writeback_addr_i,
    input  logic         [   CoefDataW-1:0] writeback_data_i,
    // MAC reads
    input  logic                            mac_req_i,
    input  logic         [CoefRamAddrW-1:0] mac_addr_i,
    // zero sweep of the fitted paths
    input  logic                            fit_clear_i,
    input  logic         [   CoefAddrW-1:0] fit_clear_addr_i,
    output logic                            fit_clear_gnt_o,
    // host
    input  logic                            host_req_i,
    input  logic                            host_we_i,
    input  logic         [   CoefAddrW-1:0] host_addr_i,
    input  logic         [   CoefDataW-1:0] host_wdata_i,
    output logic                            host_gnt_o,
    // canceller reads
    input  logic                            fit_req_i,
    input  logic         [   CoefAddrW-1:0] fit_addr_i,
    output logic                            fit_gnt_o,
    // scrub reads
    input  logic                            scrub_req_i,
    input  logic         [   CoefAddrW-1:0] scrub_addr_i,
    output logic                            scrub_gnt_o,
    // writes of this cycle, for the scrubber
    output logic                            write_o,
    output logic         [   CoefAddrW-1:0] write_addr_o,
    // decoded read data, the cycle after the read
    output logic                            read_valid_o,
    output read_source_e                    read_source_o,
    output logic         [   CoefAddrW-1:0] read_addr_o,
    output logic         [   CoefDataW-1:0] read_data_o,
    output logic                            read_single_o,
    output logic                            read_double_o
);

  logic                         ram_req;
  logic                         ram_we;
  logic         [CoefAddrW-1:0] ram_addr;
  logic         [CoefDataW-1:0] ram_data;
  logic         [CoefCodeW-1:0] ram_wcode;
  logic         [CoefCodeW-1:0] ram_rcode;
  read_source_e                 source;
  logic                         read_q;
  read_source_e                 source_q;
  logic         [CoefAddrW-1:0] addr_q;

  // Arbitration
  always_comb begin
    ram_req         = 1'b1;
    ram_we          = 1'b0;
    ram_addr        = '0;
    ram_data        = '0;
    source          = ReadMac;
    fit_clear_gnt_o = 1'b0;
    host_gnt_o      = 1'b0;
    fit_gnt_o       = 1'b0;
    scrub_gnt_o     = 1'b0;
    if (clear_i) begin
      ram_we   = 1'b1;
      ram_addr = clear_addr_i;
    end else if (writeback_i) begin
      ram_we   = 1'b1;
      ram_addr = writeback_addr_i;
      ram_data = writeback_data_i;
    end else if (mac_req_i) begin
      ram_addr = CoefAddrW'(mac_addr_i);
    end else if (host_req_i) begin
      host_gnt_o = 1'b1;
      ram_we     = host_we_i;
      ram_addr   = host_addr_i;
      ram_data   = host_wdata_i;
      source     = ReadHost;
    end else if (fit_clear_i) begin
      fit_clear_gnt_o = 1'b1;
      ram_we          = 1'b1;
      ram_addr        = fit_clear_addr_i;
    end else if (fit_req_i) begin
      fit_gnt_o = 1'b1;
      ram_addr  = fit_addr_i;
      source    = ReadFit;
    end else if (scrub_req_i) begin
      scrub_gnt_o = 1'b1;
      ram_addr    = scrub_addr_i;
      source      = ReadScrub;
    end else begin
      ram_req = 1'b0;
    end

    // No access in reset, when the requesters' state is not yet defined
    if (!blk_rst_ni) begin
      ram_req         = 1'b0;
      fit_clear_gnt_o = 1'b0;
      host_gnt_o      = 1'b0;
      fit_gnt_o       = 1'b0;
      scrub_gnt_o     = 1'b0;
    end
  end

  assign write_o      = ram_req && ram_we;
  assign write_addr_o = ram_addr;

  // Encode and store
  blw_secded_enc #(
      .DataW(CoefDataW)
  ) u_encoder (
      .data_i(ram_data),
      .code_o(ram_wcode)
  );

  blw_ram_1p #(
      .Depth(CoefWords),
      .Width(CoefCodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr[CoefRamAddrW-1:0]),
      .wdata_i(ram_wcode),
      .rdata_o(ram_rcode)
  );

  // Read tag
  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      read_q   <= 1'b0;
      source_q <= ReadMac;
      addr_q   <= '0;
    end else begin
      read_q <= ram_req && !ram_we;
      if (ram_req && !ram_we) begin
        source_q <= source;
        addr_q   <= ram_addr;
      end
    end
  end

  // Decode
  blw_secded_dec #(
      .DataW(CoefDataW)
  ) u_decoder (
      .code_i  (ram_rcode),
      .data_o  (read_data_o),
      .single_o(read_single_o),
      .double_o(read_double_o)
  );

  if (CoefWords > 2 ** CoefRamAddrW) begin : gen_depth_check
    $error("the fitted paths must fit in the coefficient RAM's address range");
  end

  // Host and scrub addresses are range-checked by their sources
  logic unused_addr;
  assign unused_addr   = ^ram_addr[CoefAddrW-1:CoefRamAddrW];

  assign read_valid_o  = read_q;
  assign read_source_o = source_q;
  assign read_addr_o   = addr_q;

endmodule
