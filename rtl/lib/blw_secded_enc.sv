// SECDED encoder, odd-weight column code with the check bits on top

module blw_secded_enc #(
    parameter int unsigned DataW = 32,
    localparam int unsigned CheckW = (DataW <= 4) ? 4 :
        (DataW <= 11) ? 5 : (DataW <= 26) ? 6 : (DataW <= 57) ? 7 : (DataW <= 120) ? 8 : 9
) (
    input  logic [       DataW-1:0] data_i,
    output logic [DataW+CheckW-1:0] code_o
);

  // Column j is the j-th odd-weight pattern (weight 3, then 5) in counting order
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

  logic [CheckW-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned j = 0; j < DataW; j++) begin
      if (data_i[j]) begin
        check ^= Columns[j];
      end
    end
  end

  assign code_o = {check, data_i};

endmodule
