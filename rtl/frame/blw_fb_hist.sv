// History RAM ports: arbitration, SECDED and read tags
//
// During a pass the MAC reads both ports, the near tap on port a and the far
// tap on port b. Port a otherwise serves the zero sweep and the half-band tree,
// port b the scrubber. A scrub write-back on port b takes the cycle from the
// tree on port a, and a scrub read is refused in any cycle in which port a
// writes the same word, so the two ports never meet on one address with a
// write, and no tree write can land between a scrub read and its write-back
// unnoticed.

module blw_fb_hist
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         blk_rst_ni,
    // zero sweep
    input  logic                         clear_i,
    input  logic         [HistAddrW-1:0] clear_addr_i,
    // tree, port a
    input  logic                         tree_req_i,
    input  logic                         tree_we_i,
    input  logic         [HistAddrW-1:0] tree_addr_i,
    input  logic         [  SampleW-1:0] tree_wdata_i,
    output logic                         tree_gnt_o,
    // scrub write-back, port b
    input  logic                         writeback_i,
    input  logic         [HistAddrW-1:0] writeback_addr_i,
    input  logic         [  SampleW-1:0] writeback_data_i,
    // MAC reads, both ports
    input  logic                         mac_req_i,
    input  logic         [HistAddrW-1:0] mac_near_addr_i,
    input  logic         [HistAddrW-1:0] mac_far_addr_i,
    // scrub reads, port b
    input  logic                         scrub_req_i,
    input  logic         [HistAddrW-1:0] scrub_addr_i,
    output logic                         scrub_gnt_o,
    // port a writes of this cycle, for the scrubber
    output logic                         write_o,
    output logic         [HistAddrW-1:0] write_addr_o,
    // decoded port a reads
    output logic                         a_valid_o,
    output logic         [HistAddrW-1:0] a_addr_o,
    output logic         [  SampleW-1:0] a_data_o,
    output logic                         a_single_o,
    output logic                         a_double_o,
    // decoded port b reads
    output logic                         b_valid_o,
    output read_source_e                 b_source_o,
    output logic         [HistAddrW-1:0] b_addr_o,
    output logic         [  SampleW-1:0] b_data_o,
    output logic                         b_single_o,
    output logic                         b_double_o
);

  logic                         a_req;
  logic                         a_we;
  logic         [HistAddrW-1:0] a_addr;
  logic         [  SampleW-1:0] a_data;
  logic         [HistCodeW-1:0] a_wcode;
  logic         [HistCodeW-1:0] a_rcode;
  logic                         b_req;
  logic                         b_we;
  logic         [HistAddrW-1:0] b_addr;
  logic         [HistCodeW-1:0] b_wcode;
  logic         [HistCodeW-1:0] b_rcode;
  read_source_e                 b_source;
  logic                         a_read_q;
  logic         [HistAddrW-1:0] a_addr_q;
  logic                         b_read_q;
  read_source_e                 b_source_q;
  logic         [HistAddrW-1:0] b_addr_q;

  // Port a
  always_comb begin
    tree_gnt_o = 1'b0;
    a_req      = 1'b0;
    a_we       = 1'b0;
    a_addr     = tree_addr_i;
    a_data     = tree_wdata_i;
    if (clear_i) begin
      a_req  = 1'b1;
      a_we   = 1'b1;
      a_addr = clear_addr_i;
      a_data = '0;
    end else if (mac_req_i) begin
      a_req  = 1'b1;
      a_addr = mac_near_addr_i;
    end else if (tree_req_i && !writeback_i) begin
      tree_gnt_o = 1'b1;
      a_req      = 1'b1;
      a_we       = tree_we_i;
    end

    // No access in reset, when the requesters' state is not yet defined
    if (!blk_rst_ni) begin
      a_req      = 1'b0;
      tree_gnt_o = 1'b0;
    end
  end

  assign write_o      = a_req && a_we;
  assign write_addr_o = a_addr;

  // Port b
  always_comb begin
    scrub_gnt_o = 1'b0;
    b_req       = 1'b1;
    b_we        = 1'b0;
    b_addr      = mac_far_addr_i;
    b_source    = ReadMac;
    if (writeback_i) begin
      b_we   = 1'b1;
      b_addr = writeback_addr_i;
    end else if (mac_req_i) begin
      b_addr = mac_far_addr_i;
    end else if (scrub_req_i && !(write_o && write_addr_o == scrub_addr_i)) begin
      scrub_gnt_o = 1'b1;
      b_addr      = scrub_addr_i;
      b_source    = ReadScrub;
    end else begin
      b_req = 1'b0;
    end

    if (!blk_rst_ni) begin
      b_req       = 1'b0;
      scrub_gnt_o = 1'b0;
    end
  end

  // Encoders and RAM
  blw_secded_enc #(
      .DataW(SampleW)
  ) u_encoder_a (
      .data_i(a_data),
      .code_o(a_wcode)
  );

  blw_secded_enc #(
      .DataW(SampleW)
  ) u_encoder_b (
      .data_i(writeback_data_i),
      .code_o(b_wcode)
  );

  blw_ram_2p #(
      .Depth     (HistDepth),
      .Width     (HistCodeW),
      .WritebackB(1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .a_req_i  (a_req),
      .a_we_i   (a_we),
      .a_addr_i (a_addr),
      .a_wdata_i(a_wcode),
      .a_rdata_o(a_rcode),
      .b_req_i  (b_req),
      .b_we_i   (b_we),
      .b_addr_i (b_addr),
      .b_wdata_i(b_wcode),
      .b_rdata_o(b_rcode)
  );

  // Read tags
  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      a_read_q   <= 1'b0;
      a_addr_q   <= '0;
      b_read_q   <= 1'b0;
      b_source_q <= ReadMac;
      b_addr_q   <= '0;
    end else begin
      a_read_q <= a_req && !a_we;
      b_read_q <= b_req && !b_we;
      if (a_req && !a_we) begin
        a_addr_q <= a_addr;
      end
      if (b_req && !b_we) begin
        b_source_q <= b_source;
        b_addr_q   <= b_addr;
      end
    end
  end

  // Decoders
  blw_secded_dec #(
      .DataW(SampleW)
  ) u_decoder_a (
      .code_i  (a_rcode),
      .data_o  (a_data_o),
      .single_o(a_single_o),
      .double_o(a_double_o)
  );

  blw_secded_dec #(
      .DataW(SampleW)
  ) u_decoder_b (
      .code_i  (b_rcode),
      .data_o  (b_data_o),
      .single_o(b_single_o),
      .double_o(b_double_o)
  );

  assign a_valid_o  = a_read_q;
  assign a_addr_o   = a_addr_q;
  assign b_valid_o  = b_read_q;
  assign b_source_o = b_source_q;
  assign b_addr_o   = b_addr_q;

endmodule
