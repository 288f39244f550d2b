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

  logic [DataW-1:0] memory[Words];
  logic [DataW-1:0] a_dout_q;
  logic [DataW-1:0] b_dout_q;
  logic [DataW-1:0] a_written;
  logic [DataW-1:0] b_written;

  export "DPI-C" function flip_bit;

  function automatic int unsigned name_hash(string name);
    int unsigned hash = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ 32'(name[i])) * 32'h01000193;
    end
    return hash;
  endfunction

  // Invert one stored bit, as a soft error would
  function automatic void flip_bit(int addr, int bit_index);
    if (addr < 0 || addr >= Words || bit_index < 0 || bit_index >= DataW) begin
      $error("%m: flip_bit(%0d, %0d) out of range", addr, bit_index);
    end else begin
      memory[addr][bit_index] = ~memory[addr][bit_index];
    end
  endfunction

  // Random power-up contents, drawn from the seed. The instance name is mixed in
  // because some simulators give every instance of a module the same sequence.
  initial begin
    int unsigned salt;
    salt = name_hash($sformatf("%m"));
    for (int word = 0; word < Words; word++) begin
      memory[word] = $urandom ^ (salt * (2 * word + 1));
    end
  end

  assign a_written = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  assign b_written = (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);

  // Collisions between the ports are left to the wrapper checker, as the macro has no handling for them
  always @(posedge A_CLK) begin
    if (A_MEN) begin
      if (A_DLY !== 1'b1) begin
        $error("%m: A_DLY must be tied high");
      end
      if (A_WEN) begin
        memory[A_ADDR] <= a_written;
      end
      if (A_REN) begin
        a_dout_q <= A_WEN ? a_written : memory[A_ADDR];
      end
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN) begin
      if (B_DLY !== 1'b1) begin
        $error("%m: B_DLY must be tied high");
      end
      if (B_WEN) begin
        memory[B_ADDR] <= b_written;
      end
      if (B_REN) begin
        b_dout_q <= B_WEN ? b_written : memory[B_ADDR];
      end
    end
  end

  // BIST mode is not modelled
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0 || A_BIST_MEN !== 1'b0) begin
      $error("%m: BIST port A used");
    end
  end

  always @(posedge B_CLK) begin
    if (B_BIST_EN !== 1'b0 || B_BIST_MEN !== 1'b0) begin
      $error("%m: BIST port B used");
    end
  end

  assign A_DOUT = a_dout_q;
  assign B_DOUT = b_dout_q;

  logic unused_bist;
  assign unused_bist = ^{
    A_BIST_CLK, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM,
    B_BIST_CLK, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR, B_BIST_DIN, B_BIST_BM
  };

endmodule
