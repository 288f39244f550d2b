// Block reset of the synthesized netlist, started with every register unknown

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam realtime ClockPeriod = 16.276ns;
  localparam int unsigned SlotCycles = 2560;
  localparam int unsigned PowerUpCycles = 8;
  localparam int unsigned SyncCycles = 2;
  localparam int unsigned QuietSlots = 4;
  localparam int unsigned WatchdogCycles = PowerUpCycles + (QuietSlots + 2) * SlotCycles;

  // One clock edge with rst_ni low is the shortest block reset that the
  // specification allows. A longer one is set with +reset_cycles=N.
  int unsigned        reset_cycles = 1;

  logic               clk_i = 1'b0;
  logic               rst_ni;
  logic               psel_i;
  logic               penable_i;
  logic               pwrite_i;
  logic        [11:0] paddr_i;
  logic        [31:0] pwdata_i;
  logic        [ 3:0] pstrb_i;
  logic        [ 2:0] pprot_i;
  logic        [31:0] prdata_o;
  logic               pready_o;
  logic               pslverr_o;
  logic               irq_o;
  logic               pdm_clk_o;
  logic               pdm_data_i;
  logic               i2s_sck_i;
  logic               i2s_ws_i;
  logic               i2s_sd_i;
  logic               link_tx_o;
  logic               mute_o;
  logic               bt_rx_i;
  logic               bin_tx_o;
  logic               bin_rx_i;
  logic               rcv_pdm_o;
  logic               rcv_en_o;

  int unsigned        checks = 0;
  int unsigned        errors = 0;
  int unsigned        cycle = 0;

  always #(ClockPeriod / 2) clk_i = ~clk_i;

  blw_top dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .pprot_i   (pprot_i),
      .prdata_o  (prdata_o),
      .pready_o  (pready_o),
      .pslverr_o (pslverr_o),
      .irq_o     (irq_o),
      .pdm_clk_o (pdm_clk_o),
      .pdm_data_i(pdm_data_i),
      .i2s_sck_i (i2s_sck_i),
      .i2s_ws_i  (i2s_ws_i),
      .i2s_sd_i  (i2s_sd_i),
      .link_tx_o (link_tx_o),
      .mute_o    (mute_o),
      .bt_rx_i   (bt_rx_i),
      .bin_tx_o  (bin_tx_o),
      .bin_rx_i  (bin_rx_i),
      .rcv_pdm_o (rcv_pdm_o),
      .rcv_en_o  (rcv_en_o)
  );

  // Watchdog
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  function automatic logic [8:0] control_outputs();
    return {
      mute_o, irq_o, pready_o, pslverr_o, link_tx_o, pdm_clk_o, bin_tx_o, rcv_pdm_o, rcv_en_o
    };
  endfunction

  function automatic string control_text();
    return $sformatf(
        "mute_o=%b irq_o=%b pready_o=%b pslverr_o=%b link_tx_o=%b pdm_clk_o=%b bin_tx_o=%b rcv_pdm_o=%b rcv_en_o=%b",
        mute_o,
        irq_o,
        pready_o,
        pslverr_o,
        link_tx_o,
        pdm_clk_o,
        bin_tx_o,
        rcv_pdm_o,
        rcv_en_o
    );
  endfunction

  // Reset values given by the specification
  task automatic check_in_reset(int unsigned index);
    checks++;
    if (pready_o !== 1'b0 || pslverr_o !== 1'b0 || prdata_o !== '0 || irq_o !== 1'b0 ||
        pdm_clk_o !== 1'b0 || link_tx_o !== 1'b0 || mute_o !== 1'b1 || bin_tx_o !== 1'b0 ||
        rcv_pdm_o !== 1'b0 || rcv_en_o !== 1'b0) begin
      errors++;
      $error("reset cycle %0d: %s prdata_o=%h", index, control_text(), prdata_o);
    end
  endtask

  // After the release every control output must be 0 or 1, the block stays muted
  // because no map has been loaded, and the receiver stays off with the acoustic
  // path in its reset state
  task automatic check_after_reset(int unsigned index);
    checks++;
    if ($isunknown(
            control_outputs()
        ) || mute_o !== 1'b1 || rcv_pdm_o !== 1'b0 || rcv_en_o !== 1'b0) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d after release: %s", index, control_text());
      end
    end
  endtask

  initial begin
    int unsigned pdm_edges;
    logic pdm_last;

    void'($value$plusargs("reset_cycles=%d", reset_cycles));

    // Quiet inputs throughout
    rst_ni = 1'b1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    pdm_data_i = 1'b0;
    i2s_sck_i = 1'b0;
    i2s_ws_i = 1'b0;
    i2s_sd_i = 1'b0;
    bt_rx_i = 1'b0;
    bin_rx_i = 1'b0;

    // Clock runs with every register unknown
    repeat (PowerUpCycles) @(negedge clk_i);
    $display("before reset: %s", control_text());

    rst_ni = 1'b0;
    repeat (reset_cycles) begin
      @(negedge clk_i);
      check_in_reset(checks);
    end
    rst_ni = 1'b1;

    // The reset synchronizer holds the logic for two more edges
    repeat (SyncCycles) begin
      @(negedge clk_i);
      check_in_reset(checks);
    end

    pdm_edges = 0;
    pdm_last  = pdm_clk_o;
    for (int unsigned index = 0; index < QuietSlots * SlotCycles; index++) begin
      @(negedge clk_i);
      check_after_reset(index);
      if (pdm_clk_o !== pdm_last) begin
        pdm_edges++;
      end
      pdm_last = pdm_clk_o;
    end
    $display("after %0d quiet slots: %s, %0d PDM clock edges", QuietSlots, control_text(),
             pdm_edges);

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
