// Simulation model of the SG13G2 256 x 32 single-port SRAM macro

module RM_IHPSG13_1P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM
);

  localparam int Words = 256;
  localparam int DataW = 32;

  // Stored words, as the core holds them
  logic [DataW-1:0] memory[Words];

  export "DPI-C" function flip_bit;

  // Invert one stored bit, as a soft error would
  function automatic void flip_bit(int addr, int bit_index);
    u_core.flip_bit(addr, bit_index);
  endfunction

  // Random contents, salted with this instance's name
  initial u_core.power_up($sformatf("%m"));

  blw_sram_model #(
      .Words(Words),
      .DataW(DataW),
      .Ports(1)
  ) u_core (
      .clk_i     (A_CLK),
      .men_i     (A_MEN),
      .wen_i     (A_WEN),
      .ren_i     (A_REN),
      .addr_i    (A_ADDR),
      .din_i     (A_DIN),
      .dly_i     (A_DLY),
      .dout_o    (A_DOUT),
      .bm_i      (A_BM),
      .bist_en_i (A_BIST_EN),
      .bist_men_i(A_BIST_MEN),
      .memory_o  (memory)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};

endmodule
