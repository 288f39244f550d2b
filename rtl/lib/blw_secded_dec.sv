// SECDED decoder: corrects one flipped bit and flags two

module blw_secded_dec #(
    parameter int unsigned DataW = 32,
    localparam int unsigned CheckW = (DataW <= 4) ? 4 :
        (DataW <= 11) ? 5 : (DataW <= 26) ? 6 : (DataW <= 57) ? 7 : (DataW <= 120) ? 8 : 9
) (
    input  logic [DataW+CheckW-1:0] code_i,
    output logic [       DataW-1:0] data_o,
    output logic                    single_o,
    output logic                    double_o
);

  // Same columns as blw_secded_enc: the j-th odd-weight pattern (weight 3, then 5) in counting order
  function automatic logic [DataW-1:0][CheckW-1:0] build_columns();
    logic [DataW-1:0][CheckW-1:0] columns;
    int unsigned found;
    int unsigned ones;
    found   = 0;
    columns = '0;
    for (int unsigned weight = 3; weight <= CheckW; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CheckW); value++) begin
        ones = 0;
        for (int unsigned position = 0; position < CheckW; position++) begin
          ones += (value >> position) & 1;
        end
        if (ones == weight && found < DataW) begin
          columns[found] = value[CheckW-1:0];
          found++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DataW-1:0][CheckW-1:0] Columns = build_columns();

  logic [ DataW-1:0] data;
  logic [CheckW-1:0] syndrome;
  logic [ DataW-1:0] flip;
  logic              check_bit_error;

  assign data = code_i[DataW-1:0];

  // Syndrome
  always_comb begin
    syndrome = code_i[DataW+:CheckW];
    for (int unsigned j = 0; j < DataW; j++) begin
      if (data[j]) begin
        syndrome ^= Columns[j];
      end
    end
  end

  // A data column points at a data bit, weight one at a check bit
  always_comb begin
    for (int unsigned j = 0; j < DataW; j++) begin
      flip[j] = (syndrome == Columns[j]);
    end
    check_bit_error = ($countones(syndrome) == 1);
  end

  assign data_o   = data ^ flip;
  assign single_o = (|flip) || check_bit_error;
  assign double_o = (syndrome != '0) && !single_o;

endmodule
