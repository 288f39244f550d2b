// Alignment delay of the acoustic path. Each sample is written into a 256-word SECDED
// RAM and the word d samples older is read back in the next cycle, so d = 0 returns the
// sample itself. After reset the RAM is cleared to the zero codeword before it is used,
// and a sample that arrives meanwhile comes out as zero. A double error also gives zero.

module blw_ac_align
  import blw_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic signed [     SampleW-1:0] sample_i,
    input  logic        [AcAlignAddrW-1:0] delay_i,
    output logic                           valid_o,
    output logic signed [     SampleW-1:0] sample_o,
    output logic                           init_o,
    output logic                           single_o,
    output logic                           double_o,
    output logic        [AcAlignAddrW-1:0] error_addr_o
);

  localparam int unsigned CheckW = 6;
  localparam int unsigned CodeW = SampleW + CheckW;
  localparam int unsigned WordW = 32;

  typedef logic [AcAlignAddrW-1:0] addr_t;

  // RAM clear after reset
  logic  init_q;
  addr_t init_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + addr_t'(1);
      if (init_addr_q == addr_t'(AcAlignDepth - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  // Write, then read the delayed word
  logic  [CodeW-1:0] code;
  addr_t             write_addr_q;
  logic              read_pending_q;
  logic              skip_q;
  addr_t             read_addr_q;

  blw_secded_enc #(
      .DataW(SampleW)
  ) u_enc (
      .data_i(sample_i),
      .code_o(code)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_addr_q   <= '0;
      read_pending_q <= 1'b0;
      skip_q         <= 1'b0;
      read_addr_q    <= '0;
    end else begin
      read_pending_q <= valid_i;
      if (valid_i) begin
        write_addr_q <= write_addr_q + addr_t'(1);
        skip_q       <= init_q;
        read_addr_q  <= write_addr_q - delay_i;
      end
    end
  end

  logic              ram_req;
  logic              ram_we;
  addr_t             ram_addr;
  logic  [WordW-1:0] ram_wdata;
  logic  [WordW-1:0] ram_rdata;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = read_addr_q;
    ram_wdata = '0;
    if (init_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_addr_q;
    end else if (valid_i) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = write_addr_q;
      ram_wdata = WordW'(code);
    end else if (read_pending_q && !skip_q) begin
      ram_req = 1'b1;
    end
  end

  blw_ram_1p #(
      .Depth(AcAlignDepth),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Decode
  logic                      decode_q;
  logic                      zero_q;
  addr_t                     decode_addr_q;
  logic signed [SampleW-1:0] decoded;
  logic                      single;
  logic                      double;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      decode_q      <= 1'b0;
      zero_q        <= 1'b0;
      decode_addr_q <= '0;
    end else begin
      decode_q <= read_pending_q;
      if (read_pending_q) begin
        zero_q        <= skip_q;
        decode_addr_q <= read_addr_q;
      end
    end
  end

  blw_secded_dec #(
      .DataW(SampleW)
  ) u_dec (
      .code_i  (ram_rdata[CodeW-1:0]),
      .data_o  (decoded),
      .single_o(single),
      .double_o(double)
  );

  // Bits 31:30 are written as zero and never checked
  logic unused_rdata;
  assign unused_rdata = ^ram_rdata[WordW-1:CodeW];

  // Aligned sample and error report
  logic                      valid_q;
  logic signed [SampleW-1:0] sample_q;
  logic                      single_q;
  logic                      double_q;
  addr_t                     error_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      sample_q     <= '0;
      single_q     <= 1'b0;
      double_q     <= 1'b0;
      error_addr_q <= '0;
    end else begin
      valid_q  <= decode_q;
      single_q <= decode_q && !zero_q && single;
      double_q <= decode_q && !zero_q && double;
      if (decode_q) begin
        sample_q     <= (zero_q || double) ? '0 : decoded;
        error_addr_q <= decode_addr_q;
      end
    end
  end

  assign valid_o      = valid_q;
  assign sample_o     = sample_q;
  assign init_o       = init_q;
  assign single_o     = single_q;
  assign double_o     = double_q;
  assign error_addr_o = error_addr_q;

endmodule
