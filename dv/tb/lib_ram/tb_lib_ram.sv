// RAM wrappers, flop and macro mappings, against an associative-array model

module tb_lib_ram;

  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned TrafficCycles = 20000;
  localparam int unsigned NumBenches = 6;
  localparam int unsigned Depths[NumBenches] = '{48, 64, 1536, 1024, 32, 256};
  localparam int unsigned Widths[NumBenches] = '{20, 16, 39, 24, 8, 30};
  localparam bit TwoPorts[NumBenches] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
  localparam int unsigned MaxWidth = 64;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;
  bit traffic = 1'b0;
  bit flip_start = 1'b0;
  bit flip_done[NumBenches];

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  import "DPI-C" context function int tb_flip_from_c(
    input string scope_name,
    input int addr,
    input int bit_index
  );

  // Flip a stored bit through the macro model at its physical address, once through C
  task automatic flip(input int unsigned bench, input int unsigned addr, input int unsigned index);
    case (bench)
      2: begin
        g_bench[2].g_single.u_ram.g_macro_2k.u_macro.flip_bit(addr, index);
      end
      3: begin
        if (addr == 5) begin
          if (tb_flip_from_c(
                  "tb_lib_ram.g_bench[3].g_dual.u_ram.g_macro_1k.u_macro", addr, index
              ) != 0) begin
            $fatal(1, "DPI scope of the 2P macro not found");
          end
        end else begin
          g_bench[3].g_dual.u_ram.g_macro_1k.u_macro.flip_bit(addr, index);
        end
      end
      5: begin
        g_bench[5].g_single.u_ram.g_macro_256.u_macro.flip_bit(addr, index);
      end
      default: $fatal(1, "bench %0d has no macro", bench);
    endcase
  endtask

  for (genvar g = 0; g < NumBenches; g++) begin : g_bench
    localparam int unsigned Depth = Depths[g];
    localparam int unsigned Width = Widths[g];
    localparam bit TwoPort = TwoPorts[g];
    localparam int unsigned AddrW = $clog2(Depth);

    logic             a_req;
    logic             a_we;
    logic [AddrW-1:0] a_addr;
    logic [Width-1:0] a_wdata;
    logic [Width-1:0] a_rdata;
    logic             b_req;
    logic             b_we;
    logic [AddrW-1:0] b_addr;
    logic [Width-1:0] b_wdata;
    logic [Width-1:0] b_rdata;
    bit               flip_active = 1'b0;

    if (TwoPort) begin : g_dual
      blw_ram_2p #(
          .Depth(Depth),
          .Width(Width)
      ) u_ram (
          .clk_i    (clk),
          .a_req_i  (a_req),
          .a_we_i   (a_we),
          .a_addr_i (a_addr),
          .a_wdata_i(a_wdata),
          .a_rdata_o(a_rdata),
          .b_req_i  (b_req),
          .b_we_i   (b_we),
          .b_addr_i (b_addr),
          .b_wdata_i(b_wdata),
          .b_rdata_o(b_rdata)
      );
    end else begin : g_single
      blw_ram_1p #(
          .Depth(Depth),
          .Width(Width)
      ) u_ram (
          .clk_i  (clk),
          .req_i  (a_req),
          .we_i   (a_we),
          .addr_i (a_addr),
          .wdata_i(a_wdata),
          .rdata_o(a_rdata)
      );
      assign b_rdata = '0;
    end

    // Half the accesses go to a few hot addresses, among them both ends
    function automatic logic [AddrW-1:0] pick_address();
      int unsigned hot[8];
      hot = '{0, 1, 2, Depth / 2 - 1, Depth / 2, Depth - 3, Depth - 2, Depth - 1};
      if ($urandom_range(1)) begin
        return AddrW'(hot[$urandom_range(7)]);
      end
      return AddrW'($urandom_range(Depth - 1));
    endfunction

    initial begin
      a_req = 1'b0;
      b_req = 1'b0;
    end

    // Random traffic; port b never meets port a on one address when either writes
    always @(negedge clk) begin
      if (traffic) begin
        a_req   = ($urandom_range(99) < 70);
        a_we    = ($urandom_range(99) < 40);
        a_addr  = pick_address();
        a_wdata = Width'({$urandom, $urandom});
        b_req   = TwoPort && ($urandom_range(99) < 70);
        b_we    = ($urandom_range(99) < 40);
        b_addr  = pick_address();
        b_wdata = Width'({$urandom, $urandom});
        if (a_req && b_req && (a_we || b_we) && a_addr == b_addr) begin
          b_req = 1'b0;
        end
      end else if (!flip_active) begin
        a_req = 1'b0;
        b_req = 1'b0;
      end
    end

    // Model: written words, and the word each port shows until its next read
    logic [Width-1:0] model[int unsigned];
    logic [Width-1:0] a_expect;
    logic [Width-1:0] b_expect;
    bit a_known = 1'b0;
    bit b_known = 1'b0;

    always @(posedge clk) begin
      if (a_known) begin
        checks++;
        if (a_rdata !== a_expect) begin
          errors++;
          $error("bench %0d port a: read %h, expected %h", g, a_rdata, a_expect);
        end
      end
      if (b_known) begin
        checks++;
        if (b_rdata !== b_expect) begin
          errors++;
          $error("bench %0d port b: read %h, expected %h", g, b_rdata, b_expect);
        end
      end
      // The flip test checks its own reads
      if (a_req && !a_we) begin
        a_known = !flip_active && model.exists(int'(a_addr));
        if (a_known) begin
          a_expect = model[int'(a_addr)];
        end
      end
      if (TwoPort && b_req && !b_we) begin
        b_known = model.exists(int'(b_addr));
        if (b_known) begin
          b_expect = model[int'(b_addr)];
        end
      end
      if (a_req && a_we) begin
        model[int'(a_addr)] = a_wdata;
      end
      if (TwoPort && b_req && b_we) begin
        model[int'(b_addr)] = b_wdata;
      end
    end

    task automatic read_back(input int unsigned addr, input logic [Width-1:0] want);
      @(negedge clk);
      a_req  = 1'b1;
      a_we   = 1'b0;
      a_addr = AddrW'(addr);
      @(negedge clk);
      a_req = 1'b0;
      @(negedge clk);
      checks++;
      if (a_rdata !== want) begin
        errors++;
        $error("bench %0d flip at %0d: read %h, expected %h", g, addr, a_rdata, want);
      end
    endtask

    if (Depth * Width > 4096) begin : g_flip_test
      initial begin
        int unsigned addresses[4];
        int unsigned index;
        logic [Width-1:0] stored;
        wait (flip_start);
        addresses   = '{0, Depth - 1, Depth / 2, 5};
        flip_active = 1'b1;
        foreach (addresses[i]) begin
          @(negedge clk);
          a_req = 1'b1;
          a_we = 1'b1;
          a_addr = AddrW'(addresses[i]);
          a_wdata = Width'({$urandom, $urandom});
          stored = a_wdata;
          index = $urandom_range(Width - 1);
          @(negedge clk);
          a_req   = 1'b0;
          a_known = 1'b0;
          flip(g, addresses[i], index);
          read_back(addresses[i], stored ^ (Width'(1) << index));
          flip(g, addresses[i], index);
          read_back(addresses[i], stored);
        end
        flip_active  = 1'b0;
        flip_done[g] = 1'b1;
      end
    end else begin : g_no_flip
      initial flip_done[g] = 1'b1;
    end
  end

  // Power-up contents of the macro models must be known and must vary from word to word
  task automatic check_power_up();
    logic [31:0] first;
    bit varied = 1'b0;
    first = g_bench[3].g_dual.u_ram.g_macro_1k.u_macro.memory[0];
    for (int word = 0; word < 16; word++) begin
      logic [31:0] value;
      value = g_bench[3].g_dual.u_ram.g_macro_1k.u_macro.memory[word];
      checks++;
      if ($isunknown(value)) begin
        errors++;
        $error("2P macro word %0d starts unknown", word);
      end
      varied |= (value != first);
    end
    checks++;
    if (!varied) begin
      errors++;
      $error("2P macro starts with 16 equal words");
    end
  endtask

  initial begin
    repeat (2) @(posedge clk);
    check_power_up();
    traffic = 1'b1;
    repeat (TrafficCycles) @(posedge clk);
    traffic = 1'b0;
    repeat (2) @(posedge clk);
    flip_start = 1'b1;
    wait (flip_done.and() == 1'b1);
    @(posedge clk);
    $display("ram: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
