module blw_mailbox_formal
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
    input logic                    rx_read_i
);

  localparam int unsigned History = BinMailBytes - 1;
  localparam int unsigned NumbersW = BinMailNumW + 1;
  localparam logic [NumbersW-1:0] Numbers = NumbersW'(BinMailNumLast);
  localparam logic [BinMailPosW-1:0] LastPos = BinMailPosW'(BinMailBytes - 1);

  logic                    rx_valid;
  logic [BinMailWordW-1:0] rx_word;
  logic [ BinMailNumW-1:0] rx_num;
  logic                    rx_new;
  logic [BinMailLostW-1:0] lost;
  logic                    lost_event;
  logic [ BinMailNumW-1:0] lost_inc;

  blw_bin_mailbox u_mailbox (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .slot_tick_i     (slot_tick_i),
      .both_up_i       (1'b0),
      .tx_valid_i      (1'b0),
      .tx_ready_o      (),
      .tx_word_i       ('0),
      .tx_busy_o       (),
      .tx_num_o        (),
      .tx_done_o       (),
      .frame_start_i   (1'b0),
      .frame_end_i     (1'b0),
      .field_valid_o   (),
      .field_num_o     (),
      .field_pos_o     (),
      .field_byte_o    (),
      .rx_frame_valid_i(rx_frame_valid_i),
      .rx_mail_valid_i (rx_mail_valid_i),
      .rx_num_i        (rx_num_i),
      .rx_pos_i        (rx_pos_i),
      .rx_byte_i       (rx_byte_i),
      .rx_count_i      (rx_count_i),
      .rx_valid_o      (rx_valid),
      .rx_word_o       (rx_word),
      .rx_num_o        (rx_num),
      .rx_new_o        (rx_new),
      .rx_read_i       (rx_read_i),
      .lost_o          (lost),
      .lost_event_o    (lost_event),
      .lost_inc_o      (lost_inc)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // The link passes good frames only while enabled
  always_comb begin
    assume (!rx_frame_valid_i || enable_i);
  end

  logic strobe;

  assign strobe = rx_frame_valid_i && enable_i;

  // Last three good frames
  // Entry 0 is the newest. An entry's gap flag says that at most two slot ticks fell
  // between the strobe of the entry before it and its own, counting a tick in the cycle
  // of its own strobe and not one in the cycle of the earlier strobe.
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

  // Accept rule over the current frame and the three before it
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

  // Next number neither delivered nor counted, kept as 0 to 14 for number 1 to 15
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
    end else if (strobe) begin
      next_valid_q <= 1'b1;
      next_q <= next;
      seen_valid_q <= rx_num_i != '0;
      seen_q <= number;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_waiting_q <= 1'b0;
      lost_q <= '0;
    end else begin
      if (whole) begin
        word_waiting_q <= 1'b1;
      end else if (rx_read_i) begin
        word_waiting_q <= 1'b0;
      end
      if (strobe) begin
        lost_q <= (lost_q + (BinMailLostW + 1)'(expected) > (BinMailLostW + 1)'({BinMailLostW{1'b1}}))
            ? (BinMailLostW + 1)'({BinMailLostW{1'b1}}) : lost_q + (BinMailLostW + 1)'(expected);
      end
    end
  end

  // Last cycle
  logic                    live_q;
  logic                    whole_q;
  logic [BinMailWordW-1:0] word_q;
  logic [ BinMailNumW-1:0] number_q;
  logic [    NumbersW-1:0] expected_q;

  always_ff @(posedge clk_i) begin
    live_q     <= rst_ni;
    whole_q    <= whole;
    word_q     <= {window[0].data, window[1].data, window[2].data, window[3].data};
    number_q   <= rx_num_i;
    expected_q <= strobe ? expected : '0;
  end

  // Delivery
  always_ff @(posedge clk_i) begin
    if (rst_ni && live_q) begin
      deliver_a : assert (rx_new == whole_q);
      word_a : assert (!whole_q || (rx_word == word_q && rx_num == number_q));
      valid_a : assert (rx_valid == word_waiting_q);
    end
  end

  // A delivered message is the next number that is neither delivered nor counted
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && whole) begin
      next_number_a : assert (next_valid_q && next_q == number);
    end
  end

  // Lost messages
  always_ff @(posedge clk_i) begin
    if (rst_ni && live_q) begin
      lost_inc_a : assert (NumbersW'(lost_inc) == expected_q);
      lost_event_a : assert (lost_event == (expected_q != '0));
      lost_a : assert ((BinMailLostW + 1)'(lost) == lost_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && live_q) begin
      delivered_c : cover (rx_new && lost_inc == 4'd1);
      wrapped_c : cover (lost_event && lost_inc == 4'd14);
    end
  end

endmodule
