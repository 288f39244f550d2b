// Reciprocal of an NLMS energy as a table value and the position of its leading one

module blw_nlms_recip
  import blw_pkg::*;
#(
    parameter  int unsigned EnergyW    = 53,
    localparam int unsigned EnergyMsbW = $clog2(EnergyW)
) (
    input  logic [   EnergyW-1:0] energy_i,
    output logic [EnergyMsbW-1:0] msb_o,
    output logic [NlmsRecipW-1:0] recip_o
);

  logic [NlmsRecipIdxW-1:0] index;

  // Leading one
  always_comb begin
    msb_o = '0;
    for (int unsigned b = 0; b < EnergyW; b++) begin
      if (energy_i[b]) begin
        msb_o = EnergyMsbW'(b);
      end
    end
  end

  // Four bits below the leading one
  // Both users add an offset of at least 2^28 to the energy before the step reads
  // it, so the shift below never wraps.
  assign index   = NlmsRecipIdxW'(energy_i >> (msb_o - EnergyMsbW'(NlmsRecipIdxW)));
  assign recip_o = NlmsRecipTable[index];

endmodule
