// Binaural mailbox
//
// The send side takes one host word, numbers it, and hands the transmitter one byte
// per frame for four consecutive frames. The receive side assembles a word only from
// four good frames of one message number, positions 0 to 3 in order, whose shared
// count bits rise by one from frame to frame. Any other pattern drops the message,
// and every number that went by without a delivery adds one to the lost count, so
// each message is either delivered once or counted.

module blw_bin_mailbox
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    tx_enable_i,
    // Send side
    input  logic                    tx_valid_i,
    output logic                    tx_ready_o,
    input  logic [BinMailWordW-1:0] tx_word_i,
    output logic                    tx_busy_o,
    output logic [ BinMailNumW-1:0] tx_num_o,
    output logic                    tx_done_o,
    input  logic                    frame_start_i,
    input  logic                    frame_end_i,
    output logic                    field_valid_o,
    output logic [ BinMailNumW-1:0] field_num_o,
    output logic [ BinMailPosW-1:0] field_pos_o,
    output logic [             7:0] field_byte_o,
    // Receive side
    input  logic                    rx_frame_valid_i,
    input  logic                    rx_frame_error_i,
    input  logic                    rx_mail_valid_i,
    input  logic [ BinMailNumW-1:0] rx_num_i,
    input  logic [ BinMailPosW-1:0] rx_pos_i,
    input  logic [             7:0] rx_byte_i,
    input  logic [BinCountLowW-1:0] rx_count_i,
    output logic                    rx_valid_o,
    output logic [BinMailWordW-1:0] rx_word_o,
    output logic [ BinMailNumW-1:0] rx_num_o,
    output logic                    rx_new_o,
    input  logic                    rx_read_i,
    output logic [BinMailLostW-1:0] lost_o
);

  localparam logic [BinMailPosW-1:0] LastPos = BinMailPosW'(BinMailBytes - 1);
  // Numbers run 1 to 15 and back to 1, so a distance between two of them is mod 15
  localparam int unsigned NumCycle = BinMailNumLast;
  localparam int unsigned GapW = BinMailNumW + 1;
  localparam int unsigned LostIncW = GapW + 1;

  // Send side
  logic                                        busy_q;
  logic                                        last_sent_q;
  logic [ BinMailPosW-1:0]                     send_pos_q;
  logic [ BinMailNumW-1:0]                     send_num_q;
  logic [BinMailBytes-1:0][               7:0] send_word_q;
  logic                                        done_q;
  logic                                        accept;
  logic [ BinMailNumW-1:0]                     next_num;

  // Receive side
  typedef enum logic [1:0] {
    RxNone,
    RxAssembling,
    RxClosed
  } rx_state_e;

  rx_state_e                                   rx_state_q;
  logic      [ BinMailNumW-1:0]                rx_cur_num_q;
  logic      [ BinMailPosW-1:0]                rx_next_pos_q;
  logic      [BinCountLowW-1:0]                rx_last_count_q;
  logic      [BinMailBytes-2:0][          7:0] rx_bytes_q;
  logic                                        rx_valid_q;
  logic      [BinMailWordW-1:0]                rx_word_q;
  logic      [ BinMailNumW-1:0]                rx_num_q;
  logic                                        rx_new_q;
  logic      [BinMailLostW-1:0]                lost_q;

  logic                                        new_number;
  logic                                        in_order;
  logic                                        deliver;
  logic      [        GapW-1:0]                distance;
  logic      [    LostIncW-1:0]                lost_inc;
  logic      [    BinMailLostW:0]              lost_sum;

  // Send
  assign accept = tx_valid_i && tx_ready_o;
  assign next_num = (send_num_q == BinMailNumW'(BinMailNumLast)) ? BinMailNumW'(1) :
      send_num_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      last_sent_q <= 1'b0;
      send_pos_q <= '0;
      send_num_q <= '0;
      send_word_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (accept) begin
        busy_q <= 1'b1;
        last_sent_q <= 1'b0;
        send_pos_q <= '0;
        send_num_q <= next_num;
        send_word_q <= tx_word_i;
      end else if (busy_q) begin
        // A disabled link drops the message, which the far side counts as lost
        if (!tx_enable_i) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end else if (last_sent_q && frame_end_i) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end else if (frame_start_i && !last_sent_q) begin
          send_pos_q <= send_pos_q + 1'b1;
          last_sent_q <= (send_pos_q == LastPos);
        end
      end
    end
  end

  assign tx_ready_o = tx_enable_i && !busy_q;
  assign tx_busy_o = busy_q;
  assign tx_num_o = send_num_q;
  assign tx_done_o = done_q;

  assign field_valid_o = busy_q && !last_sent_q;
  assign field_num_o = send_num_q;
  assign field_pos_o = send_pos_q;
  assign field_byte_o = send_word_q[send_pos_q];

  // Receive
  assign new_number = (rx_state_q == RxNone) || (rx_num_i != rx_cur_num_q);
  assign in_order = rx_mail_valid_i && (rx_pos_i == rx_next_pos_q) &&
      (rx_count_i == rx_last_count_q + 1'b1);
  assign deliver = rx_frame_valid_i && !new_number && (rx_state_q == RxAssembling) && in_order &&
      (rx_pos_i == LastPos);

  // Numbers skipped between the last one seen and this one. After 0, the number
  // of a sender fresh from reset, the next message is 1.
  always_comb begin
    if (rx_cur_num_q == '0) begin
      distance = GapW'(rx_num_i);
    end else if (rx_num_i >= rx_cur_num_q) begin
      distance = GapW'(rx_num_i - rx_cur_num_q);
    end else begin
      distance = GapW'(rx_num_i) + GapW'(NumCycle) - GapW'(rx_cur_num_q);
    end
  end

  always_comb begin
    lost_inc = '0;
    if (rx_frame_error_i) begin
      lost_inc = LostIncW'(rx_state_q == RxAssembling);
    end else if (rx_frame_valid_i && new_number && (rx_state_q != RxNone)) begin
      // The open message, the skipped ones, and this one if its start was missed.
      // Number 0 means the sender was reset, and nothing before it is counted.
      lost_inc = LostIncW'(rx_state_q == RxAssembling);
      if (rx_num_i != '0) begin
        lost_inc = lost_inc + LostIncW'(distance) - 1'b1;
        if (!(rx_mail_valid_i && rx_pos_i == '0)) begin
          lost_inc = lost_inc + 1'b1;
        end
      end
    end else if (rx_frame_valid_i && (rx_state_q == RxAssembling) && !in_order) begin
      lost_inc = LostIncW'(1);
    end
  end

  // The count saturates rather than wrap, so a host never reads a small number
  // after a long outage.
  assign lost_sum = {1'b0, lost_q} + (BinMailLostW + 1)'(lost_inc);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_state_q <= RxNone;
      rx_cur_num_q <= '0;
      rx_next_pos_q <= '0;
      rx_last_count_q <= '0;
      rx_bytes_q <= '0;
      rx_valid_q <= 1'b0;
      rx_word_q <= '0;
      rx_num_q <= '0;
      rx_new_q <= 1'b0;
      lost_q <= '0;
    end else begin
      rx_new_q <= 1'b0;
      lost_q <= lost_sum[BinMailLostW] ? '1 : lost_sum[BinMailLostW-1:0];

      if (rx_frame_error_i) begin
        if (rx_state_q == RxAssembling) begin
          rx_state_q <= RxClosed;
        end
      end else if (rx_frame_valid_i) begin
        if (new_number) begin
          rx_cur_num_q <= rx_num_i;
          rx_next_pos_q <= BinMailPosW'(1);
          rx_last_count_q <= rx_count_i;
          rx_bytes_q[0] <= rx_byte_i;
          if (rx_mail_valid_i && rx_pos_i == '0) begin
            rx_state_q <= RxAssembling;
          end else begin
            rx_state_q <= RxClosed;
          end
        end else if (rx_state_q == RxAssembling) begin
          if (!in_order) begin
            rx_state_q <= RxClosed;
          end else if (deliver) begin
            rx_state_q <= RxClosed;
            rx_valid_q <= 1'b1;
            rx_new_q <= 1'b1;
            rx_num_q <= rx_cur_num_q;
            rx_word_q <= {rx_byte_i, rx_bytes_q[2], rx_bytes_q[1], rx_bytes_q[0]};
          end else begin
            rx_next_pos_q <= rx_next_pos_q + 1'b1;
            rx_last_count_q <= rx_count_i;
            rx_bytes_q[rx_next_pos_q] <= rx_byte_i;
          end
        end
      end

      if (rx_read_i && !deliver) begin
        rx_valid_q <= 1'b0;
      end
    end
  end

  assign rx_valid_o = rx_valid_q;
  assign rx_word_o = rx_word_q;
  assign rx_num_o = rx_num_q;
  assign rx_new_o = rx_new_q;
  assign lost_o = lost_q;

endmodule
