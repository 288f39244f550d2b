// Reflected CRC-32 (the zlib one) over little-endian words

module blw_crc32 #(
    parameter int unsigned DataW = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             en_i,
    input  logic [DataW-1:0] data_i,
    output logic [     31:0] crc_o
);

  localparam logic [31:0] PolyReflected = 32'hEDB88320;
  localparam logic [31:0] Init = 32'hFFFFFFFF;

  logic [31:0] state_q;
  logic [31:0] state_d;
  logic [31:0] state_next;

  // Byte 0 bit 0 goes in first, so a little-endian word is taken LSB first
  always_comb begin
    state_next = clear_i ? Init : state_q;
    for (int i = 0; i < int'(DataW); i++) begin
      if (state_next[0] ^ data_i[i]) begin
        state_next = (state_next >> 1) ^ PolyReflected;
      end else begin
        state_next = state_next >> 1;
      end
    end
  end

  // A clear together with en_i starts a new message with this word
  always_comb begin
    state_d = state_q;
    if (en_i) begin
      state_d = state_next;
    end else if (clear_i) begin
      state_d = Init;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= Init;
    end else begin
      state_q <= state_d;
    end
  end

  assign crc_o = ~state_q;

endmodule
