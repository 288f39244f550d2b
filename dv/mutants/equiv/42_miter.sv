// Both copies of the binaural transmitter side by side, their data shift registers
// allowed to differ only in the fill bits shifted in since the last load
module tx_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        chip_en,
    input logic [11:0] phase,
    input logic [39:0] payload
);

  logic [55:0] gold_shift, gate_shift;
  logic [7:0] gold_index, gate_index;
  logic gold_active, gate_active;
  logic [15:0] gold_crc, gate_crc;
  logic gold_tx_line, gate_tx_line, gold_start, gate_start, gold_end, gate_end;
  logic init = 1'b1;

  gold_tx u_gold (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(enable),
      .chip_en_i(chip_en),
      .slot_phase_i(phase),
      .payload_i(payload),
      .frame_start_o(gold_start),
      .frame_end_o(gold_end),
      .tx_o(gold_tx_line),
      .shift_q(gold_shift),
      .chip_index_q(gold_index),
      .frame_active_q(gold_active),
      .crc_state(gold_crc)
  );

  gate_tx u_gate (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(enable),
      .chip_en_i(chip_en),
      .slot_phase_i(phase),
      .payload_i(payload),
      .frame_start_o(gate_start),
      .frame_end_o(gate_end),
      .tx_o(gate_tx_line),
      .shift_q(gate_shift),
      .chip_index_q(gate_index),
      .frame_active_q(gate_active),
      .crc_state(gate_crc)
  );

  // Fill bits shifted in since the last load, for the chips before the index
  function automatic [55:0] fill_mask(input [7:0] index);
    if (index <= 8'd16) fill_mask = '0;
    else if (index <= 8'd94) fill_mask = (56'd1 << ((index - 8'd17) / 2 + 1)) - 1;
    else if (index <= 8'd96) fill_mask = '0;
    else fill_mask = (56'd1 << ((index - 8'd97) / 2 + 1)) - 1;
  endfunction

  always @(posedge clk) init <= 1'b0;

  always @* begin
    if (init) assume (!rst_n);
    if (!init) begin
      assert (gold_tx_line == gate_tx_line);
      assert (gold_start == gate_start);
      assert (gold_end == gate_end);
      assert (gold_index == gate_index);
      assert (gold_active == gate_active);
      assert (gold_crc == gate_crc);
      if (gold_active) begin
        assert (gold_index <= 8'd127);
        assert ((gold_shift ^ gate_shift) == fill_mask(gold_index));
      end
    end
  end

endmodule
