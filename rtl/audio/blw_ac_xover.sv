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
  localparam int unsigned SectionW = 4;
  localparam int unsigned Steps = 8;
  localparam int unsigned StepW = 3;
  localparam int unsigned Terms = AcSectionCoefs;
  localparam int unsigned ProductW = AcXoverW + AcCoefW;
  localparam int unsigned AccW = ProductW + 3;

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
  localparam logic [Sections-1:0][1:0] SectionXover = {
    2'd2, 2'd2, 2'd2, 2'd2, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd2, 2'd1, 2'd1, 2'd1, 2'd1
  };
  localparam logic [Sections-1:0][1:0] SectionKind = {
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
  localparam logic [Sections-1:0][SectionW-1:0] SectionInput = {
    4'd12, 4'd5, 4'd10, 4'd5, 4'd8, 4'd4, 4'd6, 4'd4, 4'd3, 4'd1, 4'd2, FromSample, 4'd0, FromSample
  };
  localparam section_t LastSection = section_t'(Sections - 1);
  localparam section_t Band0 = section_t'(7);
  localparam section_t Band1 = section_t'(9);
  localparam section_t Band2 = section_t'(11);
  localparam section_t Band3 = section_t'(13);

  // Section states
  word_t    x1_q       [Sections];
  word_t    x2_q       [Sections];
  word_t    y1_q       [Sections];
  word_t    y2_q       [Sections];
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
  word_t                     section_in;
  logic signed [AcCoefW-1:0] coefficient;
  word_t                     operand;
  logic                      issue;

  always_comb begin
    section_in = (SectionInput[section_q] == FromSample) ? sample_q : y1_q[SectionInput[section_q]];
    coefficient = '0;
    operand = '0;
    issue = busy_q && (step_q < step_t'(Terms));
    if (issue) begin
      coefficient = AcXoverCoef[codes_i[SectionXover[section_q]]][SectionKind[section_q]][step_q];
      unique case (step_q)
        3'd0: operand = section_in;
        3'd1: operand = x1_q[section_q];
        3'd2: operand = x2_q[section_q];
        3'd3: operand = y1_q[section_q];
        default: operand = y2_q[section_q];
      endcase
    end
  end

  // Multiply and accumulate
  word_t                      operand_q;
  logic signed [ AcCoefW-1:0] coefficient_q;
  logic                       operand_first_q;
  logic signed [ProductW-1:0] product_q;
  logic                       product_first_q;
  logic signed [    AccW-1:0] acc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      operand_q       <= '0;
      coefficient_q   <= '0;
      operand_first_q <= 1'b0;
      product_q       <= '0;
      product_first_q <= 1'b0;
      acc_q           <= '0;
    end else begin
      operand_q       <= operand;
      coefficient_q   <= coefficient;
      operand_first_q <= issue && (step_q == '0);
      product_q       <= operand_q * coefficient_q;
      product_first_q <= operand_first_q;
      acc_q           <= (product_first_q ? '0 : acc_q) + AccW'(product_q);
    end
  end

  // Round, saturate and write the section states
  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (AcCoefFrac - 1);
  localparam logic signed [AccW-1:0] WordMax = AccW'({1'b0, {(AcXoverW - 1) {1'b1}}});
  localparam logic signed [AccW-1:0] WordMin = -WordMax - AccW'(1);

  logic signed [AccW-1:0] shifted;
  word_t                  section_out;

  always_comb begin
    shifted = (acc_q + Half) >>> AcCoefFrac;
    if (shifted > WordMax) begin
      section_out = word_t'(WordMax);
    end else if (shifted < WordMin) begin
      section_out = word_t'(WordMin);
    end else begin
      section_out = word_t'(shifted);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sections; s++) begin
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
