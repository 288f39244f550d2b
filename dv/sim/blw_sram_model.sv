// Behaviour shared by the SG13G2 SRAM macro models

module blw_sram_model #(
    parameter int unsigned Words = 1024,
    parameter int unsigned DataW = 64,
    parameter int unsigned Ports = 1
) (
    input  logic [Ports-1:0]                    clk_i,
    input  logic [Ports-1:0]                    men_i,
    input  logic [Ports-1:0]                    wen_i,
    input  logic [Ports-1:0]                    ren_i,
    input  logic [Ports-1:0][$clog2(Words)-1:0] addr_i,
    input  logic [Ports-1:0][        DataW-1:0] din_i,
    input  logic [Ports-1:0]                    dly_i,
    output logic [Ports-1:0][        DataW-1:0] dout_o,
    input  logic [Ports-1:0][        DataW-1:0] bm_i,
    input  logic [Ports-1:0]                    bist_en_i,
    input  logic [Ports-1:0]                    bist_men_i,
    output logic [DataW-1:0]                    memory_o  [Words]
);

  // Each port writes on its own clock, as in the macro
  // verilator lint_off MULTIDRIVEN
  logic [DataW-1:0] memory[Words];
  // verilator lint_on MULTIDRIVEN
  string scope_name = "";

  assign memory_o = memory;

  function automatic int unsigned name_hash(string name);
    int unsigned hash = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ 32'(name[i])) * 32'h01000193;
    end
    return hash;
  endfunction

  // Random power-up contents, drawn from the seed. The model's instance name is mixed in
  // because some simulators give every instance of a module the same sequence.
  function automatic void power_up(string scope);
    int unsigned salt;
    scope_name = scope;
    salt = name_hash(scope);
    for (int word = 0; word < Words; word++) begin
      for (int chunk = 0; chunk < DataW; chunk += 32) begin
        memory[word][chunk+:32] = $urandom ^ (salt * (2 * word + 1 + chunk));
      end
    end
  endfunction

  // Invert one stored bit, as a soft error would
  function automatic void flip_bit(int addr, int bit_index);
    if (addr < 0 || addr >= Words || bit_index < 0 || bit_index >= DataW) begin
      $error("%s.flip_bit: flip_bit(%0d, %0d) out of range", scope_name, addr, bit_index);
    end else begin
      memory[addr][bit_index] = ~memory[addr][bit_index];
    end
  endfunction

  for (genvar p = 0; p < Ports; p++) begin : g_port
    localparam string Name = (p == 0) ? "A" : "B";

    logic [DataW-1:0] written;
    logic [DataW-1:0] dout_q;

    assign written = (memory[addr_i[p]] & ~bm_i[p]) | (din_i[p] & bm_i[p]);

    always @(posedge clk_i[p]) begin
      if (men_i[p]) begin
        if (dly_i[p] !== 1'b1) begin
          $error("%s: %s_DLY must be tied high", scope_name, Name);
        end
        if (wen_i[p]) begin
          memory[addr_i[p]] <= written;
        end
        if (ren_i[p]) begin
          dout_q <= wen_i[p] ? written : memory[addr_i[p]];
        end
      end
    end

    // BIST mode is not modelled
    always @(posedge clk_i[p]) begin
      if (bist_en_i[p] !== 1'b0 || bist_men_i[p] !== 1'b0) begin
        if (Ports == 1) begin
          $error("%s: BIST port used", scope_name);
        end else begin
          $error("%s: BIST port %s used", scope_name, Name);
        end
      end
    end

    assign dout_o[p] = dout_q;
  end

endmodule
