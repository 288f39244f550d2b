// Simulation model of the SG13G2 2048 x 64 single-port SRAM macro

module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [10:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [10:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int Words = 2048;
  localparam int DataW = 64;

  logic [DataW-1:0] memory  [Words];
  logic [DataW-1:0] dout_q;
  logic [DataW-1:0] written;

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
      for (int chunk = 0; chunk < DataW; chunk += 32) begin
        memory[word][chunk+:32] = $urandom ^ (salt * (2 * word + 1 + chunk));
      end
    end
  end

  assign written = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  always @(posedge A_CLK) begin
    if (A_MEN) begin
      if (A_DLY !== 1'b1) begin
        $error("%m: A_DLY must be tied high");
      end
      if (A_WEN) begin
        memory[A_ADDR] <= written;
      end
      if (A_REN) begin
        dout_q <= A_WEN ? written : memory[A_ADDR];
      end
    end
  end

  // BIST mode is not modelled
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0 || A_BIST_MEN !== 1'b0) begin
      $error("%m: BIST port used");
    end
  end

  assign A_DOUT = dout_q;

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};

endmodule
