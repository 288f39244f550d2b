// Mailbox accept rule and lost count of blw_bin_mailbox against its own monitor

module blw_bin_mailbox_formal_chk
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    enable_i,
    input logic                    slot_tick_i,
    input logic                    rx_frame_valid_i,
    input logic                    rx_mail_valid_i,
    input logic [ BinMailNumW-1:0] rx_num_i,
    input logic [ BinMailPosW-1:0] rx_pos_i,
    input logic [             7:0] rx_byte_i,
    input logic [BinCountLowW-1:0] rx_count_i,
    input logic                    rx_read_i,
    input logic                    rx_valid_o,
    input logic [BinMailWordW-1:0] rx_word_o,
    input logic [ BinMailNumW-1:0] rx_num_o,
    input logic                    rx_new_o,
    input logic [BinMailLostW-1:0] lost_o,
    input logic                    lost_event_o,
    input logic [ BinMailNumW-1:0] lost_inc_o
);

  localparam int unsigned History = BinMailBytes - 1;
  localparam int unsigned NumbersW = BinMailNumW + 1;
  localparam logic [NumbersW-1:0] Numbers = NumbersW'(BinMailNumLast);
  localparam logic [BinMailPosW-1:0] LastPos = BinMailPosW'(BinMailBytes - 1);
  localparam logic [BinMailLostW:0] LostMax = (BinMailLostW + 1)'({BinMailLostW{1'b1}});

  logic strobe;

  assign strobe = rx_frame_valid_i && enable_i;

  // Last three good frames, newest first
  typedef struct packed {
    logic                    present;
    logic                    mail;
    logic [BinMailNumW-1:0]  number;
    logic [BinMailPosW-1:0]  position;
    logic [7:0]              data;
    logic [BinCountLowW-1:0] count;
    logic                    close;
  } frame_t;

  frame_t [History-1:0] history_q;
  logic   [        1:0] ticks_q;
  frame_t               current;

  always_comb begin
    current.present = 1'b1;
    current.mail = rx_mail_valid_i;
    current.number = rx_num_i;
    current.position = rx_pos_i;
    current.data = rx_byte_i;
    current.count = rx_count_i;
    // A slot tick in the cycle of the new strobe lies between the two frames
    current.close = ticks_q + 3'(slot_tick_i) <= 3'd2;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !enable_i) begin
      history_q <= '0;
    end else if (strobe) begin
      history_q <= {history_q[History-2:0], current};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || strobe) begin
      ticks_q <= '0;
    end else if (slot_tick_i && ticks_q != 2'd3) begin
      ticks_q <= ticks_q + 2'd1;
    end
  end

  // Accept rule
  frame_t [BinMailBytes-1:0] window;
  logic                      whole;

  assign window = {history_q, current};

  always_comb begin
    whole = strobe && current.number != '0;
    for (int i = 0; i < BinMailBytes; i++) begin
      whole = whole && window[i].present && window[i].mail &&
          window[i].number == current.number && window[i].position == LastPos - BinMailPosW'(i);
      if (i > 0) begin
        whole = whole && window[i].count + 1'b1 == window[i-1].count && window[i-1].close;
      end
    end
  end

  // Next number neither delivered nor counted, as 0 to 14
  logic                  next_valid_q;
  logic [  NumbersW-1:0] next_q;
  logic                  seen_valid_q;
  logic [  NumbersW-1:0] seen_q;
  logic [  NumbersW-1:0] number;
  logic [  NumbersW-1:0] expected;
  logic [  NumbersW-1:0] next;
  logic                  word_waiting_q;
  logic [BinMailLostW:0] lost_q;

  function automatic logic [NumbersW-1:0] distance(input logic [NumbersW-1:0] from,
                                                   input logic [NumbersW-1:0] to);
    return (to + Numbers - from) % Numbers;
  endfunction

  assign number = NumbersW'(rx_num_i) - 1'b1;

  always_comb begin
    expected = '0;
    next = next_q;
    if (rx_num_i == '0) begin
      if (next_valid_q && seen_valid_q) begin
        expected = distance(next_q, (seen_q + 1'b1) % Numbers);
      end
      next = '0;
    end else if (rx_mail_valid_i) begin
      if (next_valid_q) begin
        expected = distance(next_q, number);
      end
      next = whole ? (number + 1'b1) % Numbers : number;
    end else begin
      if (next_valid_q) begin
        expected = distance(next_q, (number + 1'b1) % Numbers);
      end
      next = (number + 1'b1) % Numbers;
    end
    if (whole && word_waiting_q && !rx_read_i) begin
      expected = expected + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !enable_i) begin
      next_valid_q <= 1'b0;
      seen_valid_q <= 1'b0;
      next_q       <= '0;
      seen_q       <= '0;
    end else if (strobe) begin
      next_valid_q <= 1'b1;
      next_q       <= next;
      seen_valid_q <= rx_num_i != '0;
      seen_q       <= number;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_waiting_q <= 1'b0;
      lost_q         <= '0;
    end else begin
      if (whole) begin
        word_waiting_q <= 1'b1;
      end else if (rx_read_i) begin
        word_waiting_q <= 1'b0;
      end
      if (strobe) begin
        lost_q <= (lost_q + (BinMailLostW + 1)'(expected) > LostMax) ? LostMax :
            lost_q + (BinMailLostW + 1)'(expected);
      end
    end
  end

  logic [BinMailWordW-1:0] word;

  assign word = {window[0].data, window[1].data, window[2].data, window[3].data};

  // The link passes good frames only while enabled
  mail_strobe_enabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_frame_valid_i |-> enable_i)
  else $error("%m: good frame while the link is disabled");

  // Delivery
  mail_deliver_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) whole |=> rx_new_o)
  else $error("%m: message %0d not delivered", $past(rx_num_i));

  mail_deliver_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !whole |=> !rx_new_o)
  else $error("%m: delivery without four frames of one message");

  mail_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) whole |=> rx_word_o == $past(
      word
  ) && rx_num_o == $past(
      rx_num_i
  ))
  else $error("%m: delivered word differs from its four frames");

  mail_rx_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_o == word_waiting_q)
  else $error("%m: RX_VALID differs from the deliveries and reads");

  mail_next_number_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      whole |-> next_valid_q && next_q == number)
  else $error("%m: message %0d delivered out of turn", rx_num_i);

  // Lost messages
  logic                live_q;
  logic [NumbersW-1:0] expected_q;

  always_ff @(posedge clk_i) begin
    live_q     <= rst_ni;
    expected_q <= strobe ? expected : '0;
  end

  mail_lost_inc_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q |-> NumbersW'(lost_inc_o) == expected_q)
  else $error("%m: frame counted %0d lost, expected %0d", lost_inc_o, expected_q);

  mail_lost_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q |-> lost_event_o == (expected_q != '0))
  else $error("%m: lost event does not match the count");

  mail_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (BinMailLostW + 1)'(lost_o) == lost_q)
  else $error("%m: LOST reads %0d, expected %0d", lost_o, lost_q);

endmodule

bind blw_bin_mailbox blw_bin_mailbox_formal_chk u_bin_mailbox_formal_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .enable_i        (enable_i),
    .slot_tick_i     (slot_tick_i),
    .rx_frame_valid_i(rx_frame_valid_i),
    .rx_mail_valid_i (rx_mail_valid_i),
    .rx_num_i        (rx_num_i),
    .rx_pos_i        (rx_pos_i),
    .rx_byte_i       (rx_byte_i),
    .rx_count_i      (rx_count_i),
    .rx_read_i       (rx_read_i),
    .rx_valid_o      (rx_valid_o),
    .rx_word_o       (rx_word_o),
    .rx_num_o        (rx_num_o),
    .rx_new_o        (rx_new_o),
    .lost_o          (lost_o),
    .lost_event_o    (lost_event_o),
    .lost_inc_o      (lost_inc_o)
);
