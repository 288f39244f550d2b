// Crossover tree of the acoustic path: three fourth-order Linkwitz-Riley crossovers
// built from 14 direct-form I biquads, with an all-pass in each branch so that the four
// bands add up to an all-pass. One multiplier serves every section. A section takes
// eight cycles (five products, then the pipeline drains and the states are written),
// so each section sees the output its input section produced for the same sample.

module blw_ac_xover
  import blw_pkg::*;
  import blw_ac_pkg::*;
  import blw_ac_rom_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         valid_i,
    input  logic signed [ SampleW-1:0]                   sample_i,
    input  logic        [AcXovers-1:0][AcXoverCodeW-1:0] codes_i,
    output logic                                         valid_o,
    output logic signed [ AcBands-1:0][    AcXoverW-1:0] bands_o
);

  localparam int unsigned Sections = 14;
  // State and table slots, a power of two so that every section index is in range
  localparam int unsigned Slots = 16;
  localparam int unsigned SectionW = 4;
  localparam int unsigned Steps = 8;
  localparam int unsigned StepW = 3;
  localparam int unsigned Terms = AcSectionCoefs;
  localparam int unsigned GuardW = 3;

  typedef logic signed [AcXoverW-1:0] word_t;
  typedef logic [SectionW-1:0] section_t;
  typedef logic [StepW-1:0] step_t;

  typedef enum logic [1:0] {
    KindLow  = 2'd0,
    KindHigh = 2'd1,
    KindAll  = 2'd2
  } kind_e;

  // Section order: low and high pass of the middle crossover, the branch all-passes,
  // then the low and high pass of the outer crossovers. Input 15 is the aligned sample.
  localparam logic [Slots-1:0][1:0] SectionXover = {
    2'd0, 2'd0, 2'd2, 2'd2, 2'd2, 2'd2, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd2, 2'd1, 2'd1, 2'd1, 2'd1
  };
  localparam logic [Slots-1:0][1:0] SectionKind = {
    KindLow,
    KindLow,
    KindHigh,
    KindHigh,
    KindLow,
    KindLow,
    KindHigh,
    KindHigh,
    KindLow,
    KindLow,
    KindAll,
    KindAll,
    KindHigh,
    KindHigh,
    KindLow,
    KindLow
  };
  localparam section_t FromSample = section_t'(15);
  localparam logic [Slots-1:0][SectionW-1:0] SectionInput = {
    4'd0,
    4'd0,
    4'd12,
    4'd5,
    4'd10,
    4'd5,
    4'd8,
    4'd4,
    4'd6,
    4'd4,
    4'd3,
    4'd1,
    4'd2,
    FromSample,
    4'd0,
    FromSample
  };
  localparam section_t LastSection = section_t'(Sections - 1);
  localparam section_t Band0 = section_t'(7);
  localparam section_t Band1 = section_t'(9);
  localparam section_t Band2 = section_t'(11);
  localparam section_t Band3 = section_t'(13);

  // Section states
  word_t    x1_q       [Slots];
  word_t    x2_q       [Slots];
  word_t    y1_q       [Slots];
  word_t    y2_q       [Slots];
  word_t    sample_q;

  // Sequencer
  logic     busy_q;
  section_t section_q;
  step_t    step_q;
  logic     write_back;

  assign write_back = busy_q && (step_q == step_t'(Steps - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      section_q <= '0;
      step_q    <= '0;
      sample_q  <= '0;
    end else if (valid_i) begin
      busy_q    <= 1'b1;
      section_q <= '0;
      step_q    <= '0;
      sample_q  <= word_t'(sample_i) <<< AcWordFrac;
    end else if (busy_q) begin
      step_q <= step_q + step_t'(1);
      if (write_back) begin
        section_q <= section_q + section_t'(1);
        if (section_q == LastSection) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Operands
  word_t                          section_in;
  logic        [AcXoverCodeW-1:0] code;
  logic signed [     AcCoefW-1:0] coefficient;
  word_t                          operand;
  logic                           issue;

  always_comb begin
    section_in = (SectionInput[section_q] == FromSample) ? sample_q : y1_q[SectionInput[section_q]];
    unique case (SectionXover[section_q])
      2'd0: code = codes_i[0];
      2'd1: code = codes_i[1];
      default: code = codes_i[2];
    endcase
    coefficient = '0;
    operand = '0;
    issue = busy_q && (step_q < step_t'(Terms));
    for (int k = 0; k < AcSections; k++) begin
      for (int t = 0; t < Terms; t++) begin
        if (issue && SectionKind[section_q] == 2'(k) && step_q == step_t'(t)) begin
          coefficient = AcXoverCoef[code][k][t];
        end
      end
    end
    if (issue) begin
      unique case (step_q)
        3'd0: operand = section_in;
        3'd1: operand = x1_q[section_q];
        3'd2: operand = x2_q[section_q];
        3'd3: operand = y1_q[section_q];
        default: operand = y2_q[section_q];
      endcase
    end
  end

  // Multiply, accumulate, round and saturate
  logic  issue_first;
  word_t section_out;

  assign issue_first = issue && (step_q == '0);

  blw_ac_mac #(
      .OperandW(AcXoverW),
      .CoefW   (AcCoefW),
      .GuardW  (GuardW),
      .FracW   (AcCoefFrac),
      .ResultW (AcXoverW)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_i      (issue_first),
      .operand_i    (operand),
      .coefficient_i(coefficient),
      .result_o     (section_out)
  );

  // Write the section states
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        x1_q[s] <= '0;
        x2_q[s] <= '0;
        y1_q[s] <= '0;
        y2_q[s] <= '0;
      end
    end else if (write_back) begin
      x2_q[section_q] <= x1_q[section_q];
      x1_q[section_q] <= section_in;
      y2_q[section_q] <= y1_q[section_q];
      y1_q[section_q] <= section_out;
    end
  end

  // Bands
  logic valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= write_back && (section_q == LastSection);
    end
  end

  assign valid_o = valid_q;
  assign bands_o = {y1_q[Band3], y1_q[Band2], y1_q[Band1], y1_q[Band0]};

endmodule
