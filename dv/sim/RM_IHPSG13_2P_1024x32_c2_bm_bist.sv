// Simulation model of the SG13G2 1024 x 32 two-port SRAM macro

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 9:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 9:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  localparam int Words = 1024;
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

  // Collisions between the ports are left to the wrapper checker, as the macro has no handling for them
  blw_sram_model #(
      .Words(Words),
      .DataW(DataW),
      .Ports(2)
  ) u_core (
      .clk_i     ({B_CLK, A_CLK}),
      .men_i     ({B_MEN, A_MEN}),
      .wen_i     ({B_WEN, A_WEN}),
      .ren_i     ({B_REN, A_REN}),
      .addr_i    ({B_ADDR, A_ADDR}),
      .din_i     ({B_DIN, A_DIN}),
      .dly_i     ({B_DLY, A_DLY}),
      .dout_o    ({B_DOUT, A_DOUT}),
      .bm_i      ({B_BM, A_BM}),
      .bist_en_i ({B_BIST_EN, A_BIST_EN}),
      .bist_men_i({B_BIST_MEN, A_BIST_MEN}),
      .memory_o  (memory)
  );

  logic unused_bist;
  assign unused_bist = ^{
    A_BIST_CLK, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM,
    B_BIST_CLK, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR, B_BIST_DIN, B_BIST_BM
  };

endmodule
