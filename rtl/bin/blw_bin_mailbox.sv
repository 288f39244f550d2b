// Binaural mailbox
//
// The send side takes one host word, numbers it, and hands the transmitter one byte
// per frame for four consecutive frames once both sides are up. The receive side
// assembles a word only from four good frames of one message number, positions 0 to 3
// in order, whose count bits rise by one from frame to frame. It also keeps e, the
// next number neither delivered nor counted, and every number that goes past e without
// a delivery is counted as lost, so each message is delivered once or counted once.

module blw_bin_mailbox
  import blw_pkg::*;
  import blw_bin_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic                    slot_tick_i,
    input  logic                    both_up_i,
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
    output logic [BinMailLostW-1:0] lost_o,
    output logic                    lost_event_o,
    output logic [ BinMailNumW-1:0] lost_inc_o
);

  localparam logic [BinMailPosW-1:0] LastPos = BinMailPosW'(BinMailBytes - 1);
  // Bytes of one message also follow each other in time, at most two slot ticks apart,
  // so a sender that restarted its numbers and its count cannot join two messages
  localparam int unsigned AsmTicksW = 2;
  localparam logic [AsmTicksW-1:0] AsmTicksMax = AsmTicksW'(2);
  localparam logic [BinMailNumW-1:0] NumLast = BinMailNumW'(BinMailNumLast);
  // Numbers run 1 to 15 and back to 1, so distances between them are taken mod 15
  localparam logic [BinMailNumW-1:0] NumCycle = BinMailNumW'(BinMailNumLast);

  // Send side
  logic                         busy_q;
  logic                         sending_q;
  logic                         last_sent_q;
  logic [ BinMailPosW-1:0]      send_pos_q;
  logic [ BinMailNumW-1:0]      send_num_q;
  logic [BinMailBytes-1:0][7:0] send_word_q;
  logic                         done_q;
  logic                         accept;

  // Receive side: assembly
  logic                         assembling_q;
  logic [ BinMailNumW-1:0]      asm_num_q;
  logic [ BinMailPosW-1:0]      asm_next_pos_q;
  logic [BinCountLowW-1:0]      asm_last_count_q;
  logic [BinMailBytes-2:0][7:0] asm_bytes_q;
  logic                         continues;
  logic [   AsmTicksW-1:0]      asm_ticks_q;
  logic                         asm_in_time;
  logic                         deliver;

  // Receive side: numbers
  logic                         next_valid_q;
  logic [ BinMailNumW-1:0]      next_num_q;
  logic                         seen_valid_q;
  logic [ BinMailNumW-1:0]      seen_num_q;
  logic [ BinMailNumW-1:0]      after_rx;
  logic [ BinMailNumW-1:0]      after_seen;
  logic [ BinMailNumW-1:0]      count_to;
  logic                         count_any;
  logic [ BinMailNumW-1:0]      skipped;
  logic                         replaced;
  logic [ BinMailNumW-1:0]      lost_inc;
  logic [  BinMailLostW:0]      lost_sum;

  logic                         rx_valid_q;
  logic [BinMailWordW-1:0]      rx_word_q;
  logic [ BinMailNumW-1:0]      rx_num_q;
  logic                         rx_new_q;
  logic [BinMailLostW-1:0]      lost_q;
  logic                         lost_event_q;
  logic [ BinMailNumW-1:0]      lost_inc_q;

  function automatic logic [BinMailNumW-1:0] next_number(input logic [BinMailNumW-1:0] number);
    return (number == NumLast) ? BinMailNumW'(1) : number + 1'b1;
  endfunction

  // Numbers from first up to, not including, limit, both 1 to 15
  function automatic logic [BinMailNumW-1:0] span(input logic [BinMailNumW-1:0] first,
                                                  input logic [BinMailNumW-1:0] limit);
    return (limit >= first) ? limit - first : limit + NumCycle - first;
  endfunction

  // Send
  assign accept = tx_valid_i && tx_ready_o;

  // A message waits for a frame start with both sides up, then goes out whole
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      sending_q <= 1'b0;
      last_sent_q <= 1'b0;
      send_pos_q <= '0;
      send_num_q <= '0;
      send_word_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (!enable_i) begin
        busy_q <= 1'b0;
        sending_q <= 1'b0;
        last_sent_q <= 1'b0;
        send_pos_q <= '0;
      end else if (accept) begin
        busy_q <= 1'b1;
        sending_q <= 1'b0;
        last_sent_q <= 1'b0;
        send_pos_q <= '0;
        send_word_q <= tx_word_i;
      end else if (busy_q) begin
        if (last_sent_q && frame_end_i) begin
          busy_q <= 1'b0;
          sending_q <= 1'b0;
          done_q <= 1'b1;
        end
        if (frame_start_i && (sending_q || both_up_i) && !last_sent_q) begin
          if (!sending_q) begin
            send_num_q <= next_number(send_num_q);
          end
          sending_q   <= 1'b1;
          send_pos_q  <= send_pos_q + 1'b1;
          last_sent_q <= (send_pos_q == LastPos);
        end
      end
    end
  end

  // The fields of the frame that starts, so sending_q is looked ahead here
  assign tx_ready_o = enable_i && !busy_q;
  assign tx_busy_o = busy_q;
  assign tx_num_o = send_num_q;
  assign tx_done_o = done_q;

  assign field_valid_o = busy_q && !last_sent_q && (sending_q || both_up_i);
  // A message takes its number with its first byte, so one that waits for the link is
  // never announced and the far side cannot count it as lost before it starts
  assign field_num_o = (field_valid_o && !sending_q) ? next_number(send_num_q) : send_num_q;
  assign field_pos_o = field_valid_o ? send_pos_q : '0;
  assign field_byte_o = field_valid_o ? send_word_q[send_pos_q] : '0;

  // Assembly. A tick in the cycle of the new strobe lies between the two frames.
  assign asm_in_time = (asm_ticks_q < AsmTicksMax) || (asm_ticks_q == AsmTicksMax && !slot_tick_i);
  assign continues = assembling_q && asm_in_time && rx_mail_valid_i &&
      (rx_num_i == asm_num_q) &&
      (rx_pos_i == asm_next_pos_q) && (rx_count_i == asm_last_count_q + 1'b1);
  assign deliver = rx_frame_valid_i && continues && (rx_pos_i == LastPos);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      assembling_q <= 1'b0;
      asm_num_q <= '0;
      asm_next_pos_q <= '0;
      asm_last_count_q <= '0;
      asm_bytes_q <= '0;
    end else if (!enable_i) begin
      assembling_q <= 1'b0;
    end else if (rx_frame_valid_i) begin
      asm_num_q <= rx_num_i;
      asm_last_count_q <= rx_count_i;
      if (rx_mail_valid_i && rx_pos_i == '0 && rx_num_i != '0) begin
        assembling_q   <= 1'b1;
        asm_next_pos_q <= BinMailPosW'(1);
        asm_bytes_q[0] <= rx_byte_i;
      end else if (continues && !deliver) begin
        asm_next_pos_q <= asm_next_pos_q + 1'b1;
        asm_bytes_q[asm_next_pos_q] <= rx_byte_i;
      end else begin
        assembling_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      asm_ticks_q <= '0;
    end else if (rx_frame_valid_i) begin
      asm_ticks_q <= '0;
    end else if (slot_tick_i && asm_ticks_q != '1) begin
      asm_ticks_q <= asm_ticks_q + 1'b1;
    end
  end

  // Lost numbers of one good frame
  assign after_rx   = next_number(rx_num_i);
  assign after_seen = next_number(seen_num_q);

  always_comb begin
    count_any = 1'b0;
    count_to  = after_rx;
    if (rx_num_i == '0) begin
      count_any = seen_valid_q;
      count_to  = after_seen;
    end else if (rx_mail_valid_i) begin
      count_any = 1'b1;
      count_to  = rx_num_i;
    end else begin
      count_any = 1'b1;
      count_to  = after_rx;
    end
  end

  assign skipped  = (next_valid_q && count_any) ? span(next_num_q, count_to) : '0;
  assign replaced = deliver && rx_valid_q && !rx_read_i;
  assign lost_inc = rx_frame_valid_i ? skipped + BinMailNumW'(replaced) : '0;

  // The count saturates, so a host never reads a small number after a long outage
  assign lost_sum = {1'b0, lost_q} + (BinMailLostW + 1)'(lost_inc);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_num_q <= BinMailNumW'(1);
      seen_valid_q <= 1'b0;
      seen_num_q <= '0;
      lost_q <= '0;
      lost_event_q <= 1'b0;
      lost_inc_q <= '0;
    end else begin
      lost_event_q <= (lost_inc != '0);
      lost_inc_q <= lost_inc;
      lost_q <= lost_sum[BinMailLostW] ? '1 : lost_sum[BinMailLostW-1:0];

      if (!enable_i) begin
        next_valid_q <= 1'b0;
        seen_valid_q <= 1'b0;
      end else if (rx_frame_valid_i) begin
        next_valid_q <= 1'b1;
        if (rx_num_i == '0) begin
          next_num_q   <= BinMailNumW'(1);
          seen_valid_q <= 1'b0;
        end else begin
          seen_valid_q <= 1'b1;
          seen_num_q   <= rx_num_i;
          if (deliver || !rx_mail_valid_i) begin
            next_num_q <= after_rx;
          end else begin
            next_num_q <= rx_num_i;
          end
        end
      end
    end
  end

  // Delivery. A read in the delivery cycle takes the old word, so the new one stays
  // unread.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_word_q  <= '0;
      rx_num_q   <= '0;
      rx_new_q   <= 1'b0;
    end else begin
      rx_new_q <= 1'b0;
      if (deliver && enable_i) begin
        rx_valid_q <= 1'b1;
        rx_new_q   <= 1'b1;
        rx_num_q   <= asm_num_q;
        rx_word_q  <= {rx_byte_i, asm_bytes_q[2], asm_bytes_q[1], asm_bytes_q[0]};
      end else if (rx_read_i) begin
        rx_valid_q <= 1'b0;
      end
    end
  end

  assign rx_valid_o = rx_valid_q;
  assign rx_word_o = rx_word_q;
  assign rx_num_o = rx_num_q;
  assign rx_new_o = rx_new_q;
  assign lost_o = lost_q;
  assign lost_event_o = lost_event_q;
  assign lost_inc_o = lost_inc_q;

endmodule
