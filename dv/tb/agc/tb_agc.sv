// AGC testbench: output samples against the Python model

module tb_agc;
  import blw_pkg::*;
  import blw_bin_pkg::*;

  localparam int unsigned MaxSamples = 8192;
  localparam int unsigned SampleSpacing = 100;
  localparam int unsigned MicDelay = 40;
  localparam longint unsigned MaxCycles = 1_000_000;
  localparam int unsigned OutLatency = 17;
  localparam int unsigned OwnLatency = 10;

  logic clk;
  logic rst_n;

  blw_map_if map ();
  blw_sample_if mic ();
  blw_sample_if aux ();
  blw_sample_if out ();
  blw_bin_if bin ();

  blw_agc u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .map   (map),
      .mic   (mic),
      .aux   (aux),
      .bin   (bin),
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
  logic stim_link[MaxSamples];
  logic stim_agc_link[MaxSamples];
  logic [AgcAttenW-1:0] stim_linked[MaxSamples];
  logic [AgcAttenW-1:0] expected_own[MaxSamples];
  int unsigned owns;
  int unsigned linked_samples;
  int unsigned num_samples;

  int unsigned outputs;
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned mic_cycle[$];
  longint unsigned own_cycle[$];
  int unsigned checks;
  int unsigned changed;

  // Latency of the split pipeline, from the mic sample to the own attenuation and out
  always @(posedge clk) begin
    cycle++;
    if (rst_n && mic.valid) begin
      mic_cycle.push_back(cycle);
      own_cycle.push_back(cycle);
    end
    if (rst_n && bin.own_valid) begin
      checks++;
      if (own_cycle.size() == 0 || cycle - own_cycle[0] != OwnLatency) begin
        errors++;
        $error("own attenuation not %0d cycles after its sample", OwnLatency);
      end
      if (own_cycle.size() != 0) void'(own_cycle.pop_front());
    end
    if (rst_n && out.valid) begin
      checks++;
      if (mic_cycle.size() == 0 || cycle - mic_cycle[0] != OutLatency) begin
        errors++;
        $error("output not %0d cycles after its sample", OutLatency);
      end
      if (mic_cycle.size() != 0) void'(mic_cycle.pop_front());
    end
  end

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

  // Own attenuation handed to the link, once per sample
  always @(posedge clk) begin
    if (rst_n && bin.own_valid) begin
      checks++;
      if (owns >= num_samples) begin
        errors++;
        $error("extra own attenuation");
      end else if (bin.own_atten !== expected_own[owns]) begin
        errors++;
        if (errors < 20) begin
          $error("sample %0d: own attenuation %0d, expected %0d", owns, bin.own_atten,
                 expected_own[owns]);
        end
      end
      if (bin.agc_link !== stim_agc_link[owns]) begin
        errors++;
        $error("sample %0d: agc_link %0b, map bit %0b", owns, bin.agc_link, stim_agc_link[owns]);
      end
      owns++;
    end
  end

  initial begin
    int fd;
    int got;
    int unsigned m, a, s, w, t, sl, fa, fr, sa, sr, lk, al, la;
    rst_n = 1'b0;
    mic.valid = 1'b0;
    aux.valid = 1'b0;
    mic.data = '0;
    aux.data = '0;
    fields = '0;
    outputs = 0;
    owns = 0;
    cycle = 0;
    linked_samples = 0;
    bin.sample_index = '0;
    bin.link_active = 1'b0;
    bin.linked_atten = '0;
    bin.remote_atten = '0;
    errors = 0;
    checks = 0;
    changed = 0;

    fd = $fopen("counts.txt", "r");
    if (fd == 0) $fatal(1, "counts.txt missing, run gen.py first");
    got = $fscanf(fd, "%d", num_samples);
    $fclose(fd);
    if (got != 1 || num_samples > MaxSamples) $fatal(1, "bad counts");
    $readmemh("expected.mem", expected);
    $readmemh("own.mem", expected_own);
    fd = $fopen("stim.mem", "r");
    for (int unsigned n = 0; n < num_samples; n++) begin
      got = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h",
          m,
          a,
          s,
          w,
          t,
          sl,
          fa,
          fr,
          sa,
          sr,
          lk,
          al,
          la
      );
      if (got != 13) $fatal(1, "stim.mem line %0d unreadable", n);
      stim_link[n] = lk[0];
      stim_agc_link[n] = al[0];
      stim_linked[n] = AgcAttenW'(la);
      if (lk[0]) linked_samples++;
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
      fields.agc_link <= stim_agc_link[n];
      bin.link_active <= stim_link[n];
      bin.linked_atten <= stim_linked[n];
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
    if (owns != num_samples || linked_samples == 0) begin
      errors++;
      $error("%0d own attenuations for %0d samples, %0d linked samples", owns, num_samples,
             linked_samples);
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
