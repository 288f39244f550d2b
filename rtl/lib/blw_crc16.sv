// CRC-16/CCITT-FALSE over DataW bits a cycle, most significant bit first

module blw_crc16 #(
    parameter int unsigned DataW = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             en_i,
    input  logic [DataW-1:0] data_i,
    output logic [     15:0] crc_o
);

  localparam logic [15:0] Poly = 16'h1021;
  localparam logic [15:0] Init = 16'hFFFF;

  logic [15:0] crc_q;
  logic [15:0] crc_d;
  logic [15:0] crc_next;

  // A clear together with en_i starts a new message with this data
  always_comb begin
    crc_next = clear_i ? Init : crc_q;
    for (int i = DataW - 1; i >= 0; i--) begin
      if (crc_next[15] ^ data_i[i]) begin
        crc_next = {crc_next[14:0], 1'b0} ^ Poly;
      end else begin
        crc_next = {crc_next[14:0], 1'b0};
      end
    end
  end

  always_comb begin
    crc_d = crc_q;
    if (en_i) begin
      crc_d = crc_next;
    end else if (clear_i) begin
      crc_d = Init;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_q <= Init;
    end else begin
      crc_q <= crc_d;
    end
  end

  assign crc_o = crc_q;

endmodule
