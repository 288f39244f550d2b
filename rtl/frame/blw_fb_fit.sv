// Fitted feedback paths at coefficient words 1,536 to 1,663, the canceller's side
//
// The canceller reads one word per request in cycles the MAC leaves free and gets
// the corrected tap two cycles after its grant. A double error found by any reader
// marks its word bad until the word is written again. After the block reset we zero
// the fitted words in free cycles behind the host, so the tap sweep and the host's
// first access keep their timing.

module blw_fb_fit
  import blw_pkg::*;
  import blw_fb_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         blk_rst_ni,
    input  logic                         init_busy_i,
    // canceller
    input  logic                         req_valid_i,
    output logic                         req_ready_o,
    input  logic         [FitIndexW-1:0] req_index_i,
    output logic                         rsp_valid_o,
    output logic signed  [  AfcTapW-1:0] rsp_tap_o,
    output logic                         rsp_ded_o,
    output logic         [  AfcMics-1:0] path_valid_o,
    output logic         [  AfcMics-1:0] path_written_o,
    input  logic         [  AfcMics-1:0] load_done_i,
    // coefficient RAM
    output logic                         clear_o,
    output logic         [CoefAddrW-1:0] clear_addr_o,
    input  logic                         clear_gnt_i,
    output logic                         coef_req_o,
    output logic         [CoefAddrW-1:0] coef_addr_o,
    input  logic                         coef_gnt_i,
    input  logic                         host_write_i,
    input  logic                         coef_write_i,
    input  logic         [CoefAddrW-1:0] coef_write_addr_i,
    input  logic                         coef_read_valid_i,
    input  read_source_e                 coef_read_source_i,
    input  logic         [CoefAddrW-1:0] coef_read_addr_i,
    input  logic         [CoefDataW-1:0] coef_read_data_i,
    input  logic                         coef_read_double_i,
    // fitted words not yet swept
    output logic                         busy_o,
    // a word newly marked bad
    output logic                         path_error_o,
    output logic         [FitIndexW-1:0] path_error_index_o
);

  localparam logic [FitIndexW-1:0] LastIndex = FitIndexW'(FitPathWords - 1);
  localparam int unsigned MicBit = FitIndexW - 1;

  logic                           clear_active_q;
  logic        [   FitIndexW-1:0] clear_index_q;
  logic                           rsp_valid_q;
  logic signed [     AfcTapW-1:0] rsp_tap_q;
  logic                           rsp_ded_q;
  logic                           error_q;
  logic        [   FitIndexW-1:0] error_index_q;
  logic                           touched_q;
  logic        [FitPathWords-1:0] marks_q;
  logic                           write_fit;
  logic        [   FitIndexW-1:0] write_index;
  logic                           mark_set;
  logic        [     AfcMics-1:0] loading_q;
  logic        [     AfcMics-1:0] written_in_load_q;
  logic        [     AfcMics-1:0] path_written_q;

  if (AfcMics != 2 || FitPathWords != AfcMics * AfcTaps) begin : gen_layout_check
    $error("the top index bit must name the microphone");
  end

  // Zero sweep of the fitted words
  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      clear_active_q <= 1'b1;
      clear_index_q  <= '0;
    end else if (clear_active_q && clear_gnt_i) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == LastIndex) begin
        clear_active_q <= 1'b0;
      end
    end
  end

  assign clear_o      = clear_active_q;
  assign clear_addr_o = fit_word(clear_index_q);
  assign busy_o       = clear_active_q;

  // Canceller reads
  assign coef_req_o   = req_valid_i && rst_ni && !init_busy_i;
  assign coef_addr_o  = fit_word(req_index_i);
  assign req_ready_o  = coef_gnt_i;

  // The response sits on the datapath reset with the canceller, so a read in
  // flight when a soft reset starts is dropped rather than answered afterwards
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_tap_q   <= '0;
      rsp_ded_q   <= 1'b0;
    end else begin
      rsp_valid_q <= coef_read_valid_i && (coef_read_source_i == ReadFit);
      if (coef_read_valid_i && (coef_read_source_i == ReadFit)) begin
        rsp_tap_q <= coef_read_data_i[AfcTapW-1:0];
        rsp_ded_q <= coef_read_double_i;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_tap_o   = rsp_tap_q;
  assign rsp_ded_o   = rsp_ded_q;

  // Double errors on fitted words, registered first because the decoder sits
  // right behind the RAM output
  assign write_fit   = coef_write_i && is_fit_word(coef_write_addr_i);
  assign write_index = fit_index(coef_write_addr_i);

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      error_q       <= 1'b0;
      error_index_q <= '0;
      touched_q     <= 1'b0;
    end else begin
      error_q       <= coef_read_valid_i && coef_read_double_i && is_fit_word(coef_read_addr_i);
      error_index_q <= fit_index(coef_read_addr_i);
      touched_q     <= coef_write_i && (coef_write_addr_i == coef_read_addr_i);
    end
  end

  // A write of the word after its read is newer than the error, so it wins
  assign mark_set = error_q && !touched_q && !(write_fit && (write_index == error_index_q));

  always_ff @(posedge clk_i) begin
    if (!blk_rst_ni) begin
      marks_q <= '0;
    end else begin
      if (mark_set) begin
        marks_q[error_index_q] <= 1'b1;
      end
      if (write_fit) begin
        marks_q[write_index] <= 1'b0;
      end
    end
  end

  assign path_error_o       = mark_set && !marks_q[error_index_q];
  assign path_error_index_o = error_index_q;

  for (genvar mic = 0; mic < AfcMics; mic++) begin : g_mic
    logic granted;
    logic written;

    assign path_valid_o[mic] = !(|marks_q[mic*AfcTaps+:AfcTaps]);

    // Host writes of the path since the canceller's last load. A load runs from
    // its first grant to its done pulse, and a soft reset ends it. A write that
    // lands while a load runs may have come after its word was read, so it
    // outlives that load's done pulse.
    assign granted = coef_gnt_i && (req_index_i[MicBit] == 1'(mic));
    assign written = host_write_i && write_fit && (write_index[MicBit] == 1'(mic));

    always_ff @(posedge clk_i) begin
      if (!blk_rst_ni) begin
        loading_q[mic]         <= 1'b0;
        written_in_load_q[mic] <= 1'b0;
        path_written_q[mic]    <= 1'b0;
      end else if (!rst_ni) begin
        loading_q[mic]         <= 1'b0;
        written_in_load_q[mic] <= 1'b0;
      end else if (load_done_i[mic]) begin
        loading_q[mic]         <= granted;
        written_in_load_q[mic] <= 1'b0;
        path_written_q[mic]    <= written_in_load_q[mic] || written;
      end else begin
        if (granted) begin
          loading_q[mic] <= 1'b1;
        end
        if (written) begin
          path_written_q[mic] <= 1'b1;
          if (loading_q[mic]) begin
            written_in_load_q[mic] <= 1'b1;
          end
        end
      end
    end
  end

  assign path_written_o = path_written_q;

  logic unused_data;
  assign unused_data = ^coef_read_data_i[CoefDataW-1:AfcTapW];

endmodule
