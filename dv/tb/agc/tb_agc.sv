// AGC testbench: output samples against the Python model

module tb_agc;
  import blw_pkg::*;

  localparam int unsigned MaxSamples = 4096;
  localparam int unsigned SampleSpacing = 100;
  localparam int unsigned MicDelay = 40;
  localparam longint unsigned MaxCycles = 1_000_000;

  logic clk;
  logic rst_n;

  blw_map_if map ();
  blw_sample_if mic ();
  blw_sample_if aux ();
  blw_sample_if out ();

  blw_agc u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .map   (map),
      .mic   (mic),
      .aux   (aux),
      .out   (out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  map_fields_t fields;

  always_comb begin
    map.valid = 1'b1;
    map.bank = 1'b0;
    map.fields = fields;
    map.derived = '0;
    map.elec_disable = '0;
  end

  logic [SampleW-1:0] stim_mic[MaxSamples];
  logic [SampleW-1:0] stim_aux[MaxSamples];
  logic [1:0] stim_src[MaxSamples];
  logic [7:0] stim_weight[MaxSamples];
  logic [LogW-1:0] stim_thr[MaxSamples];
  logic [7:0] stim_slope[MaxSamples];
  logic [4:0] stim_shift[MaxSamples][4];
  logic [SampleW-1:0] expected[MaxSamples];
  int unsigned num_samples;

  int unsigned outputs;
  int unsigned errors;
  int unsigned checks;
  int unsigned changed;

  always @(posedge clk) begin
    if (rst_n && out.valid) begin
      checks++;
      if (outputs >= num_samples) begin
        errors++;
        $error("extra output");
      end else begin
        if (out.data !== $signed(expected[outputs])) begin
          errors++;
          if (errors < 20) begin
            $error("sample %0d: output %0d, expected %0d", outputs, out.data,
                   $signed(expected[outputs]));
          end
        end
        if (out.data != $signed(stim_mic[outputs])) changed++;
      end
      outputs++;
    end
  end

  initial begin
    int fd;
    int got;
    int unsigned m, a, s, w, t, sl, fa, fr, sa, sr;
    rst_n = 1'b0;
    mic.valid = 1'b0;
    aux.valid = 1'b0;
    mic.data = '0;
    aux.data = '0;
    fields = '0;
    outputs = 0;
    errors = 0;
    checks = 0;
    changed = 0;

    fd = $fopen("counts.txt", "r");
    if (fd == 0) $fatal(1, "counts.txt missing, run gen.py first");
    got = $fscanf(fd, "%d", num_samples);
    $fclose(fd);
    if (got != 1 || num_samples > MaxSamples) $fatal(1, "bad counts");
    $readmemh("expected.mem", expected);
    fd = $fopen("stim.mem", "r");
    for (int unsigned n = 0; n < num_samples; n++) begin
      got = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h", m, a, s, w, t, sl, fa, fr, sa, sr);
      if (got != 10) $fatal(1, "stim.mem line %0d unreadable", n);
      stim_mic[n] = SampleW'(m);
      stim_aux[n] = SampleW'(a);
      stim_src[n] = 2'(s);
      stim_weight[n] = 8'(w);
      stim_thr[n] = LogW'(t);
      stim_slope[n] = 8'(sl);
      stim_shift[n][0] = 5'(fa);
      stim_shift[n][1] = 5'(fr);
      stim_shift[n][2] = 5'(sa);
      stim_shift[n][3] = 5'(sr);
    end
    $fclose(fd);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int unsigned n = 0; n < num_samples; n++) begin
      fields.input_src <= input_src_e'(stim_src[n]);
      fields.mix_aux_weight <= stim_weight[n];
      fields.agc_threshold <= stim_thr[n];
      fields.agc_slope <= stim_slope[n];
      fields.agc_fast_attack <= stim_shift[n][0];
      fields.agc_fast_release <= stim_shift[n][1];
      fields.agc_slow_attack <= stim_shift[n][2];
      fields.agc_slow_release <= stim_shift[n][3];
      aux.valid <= 1'b1;
      aux.data <= $signed(stim_aux[n]);
      @(posedge clk);
      aux.valid <= 1'b0;
      repeat (MicDelay - 1) @(posedge clk);
      mic.valid <= 1'b1;
      mic.data  <= $signed(stim_mic[n]);
      @(posedge clk);
      mic.valid <= 1'b0;
      repeat (SampleSpacing - MicDelay - 1) @(posedge clk);
    end
    repeat (SampleSpacing) @(posedge clk);

    checks++;
    if (outputs != num_samples) begin
      errors++;
      $error("%0d outputs for %0d samples", outputs, num_samples);
    end
    if (changed == 0) begin
      errors++;
      $error("the gain never differed from unity");
    end
    if (errors == 0 && checks > num_samples) begin
      $display("%0d samples match the model, %0d differ from the microphone input", num_samples,
               changed);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
