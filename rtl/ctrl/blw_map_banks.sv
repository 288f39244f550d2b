// Two map banks in flops with the derived values beside each one.
// The host writes only the staging bank, and the checker's derived values are stored
// with it on a pass. Each map view is a mux of the banks by its registered bank
// select, so a view changes in the cycle after its side switches.

module blw_map_banks
  import blw_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               staging_bank_i,
    input  logic                               compute_bank_i,
    input  logic                               playout_bank_i,
    input  logic                               compute_valid_i,
    input  logic                               playout_valid_i,
    input  logic                               write_i,
    input  logic           [     MapAddrW-1:0] write_word_i,
    input  logic           [             31:0] write_data_i,
    input  logic                               derived_write_i,
    input  map_derived_t                       derived_i,
    input  logic           [NumElectrodes-1:0] elec_disable_i,
    input  logic           [     MapAddrW-1:0] read_word_i,
    output logic           [             31:0] staging_rdata_o,
    output logic           [             31:0] active_rdata_o,
    input  logic                               sweep_bank_i,
    input  logic           [     MapAddrW-1:0] sweep_word_i,
    output logic           [             31:0] sweep_rdata_o,
    output map_image_t                         staging_image_o,
           blw_map_if.ctrl                     compute_map,
           blw_map_if.ctrl                     playout_map
);

  // Two separate banks of exactly 4096 bits each, kept in flops
  map_image_t   bank0_q;
  map_image_t   bank1_q;
  map_derived_t derived0_q;
  map_derived_t derived1_q;
  map_image_t   staging_image;
  map_image_t   compute_image;
  map_image_t   playout_image;
  map_image_t   sweep_image;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bank0_q    <= '0;
      bank1_q    <= '0;
      derived0_q <= '0;
      derived1_q <= '0;
    end else begin
      if (write_i && !staging_bank_i) begin
        bank0_q[write_word_i] <= write_data_i;
      end
      if (write_i && staging_bank_i) begin
        bank1_q[write_word_i] <= write_data_i;
      end
      if (derived_write_i && !staging_bank_i) begin
        derived0_q <= derived_i;
      end
      if (derived_write_i && staging_bank_i) begin
        derived1_q <= derived_i;
      end
    end
  end

  assign staging_image            = staging_bank_i ? bank1_q : bank0_q;
  assign compute_image            = compute_bank_i ? bank1_q : bank0_q;
  assign playout_image            = playout_bank_i ? bank1_q : bank0_q;
  assign sweep_image              = sweep_bank_i ? bank1_q : bank0_q;

  // Host and sweep reads
  assign staging_rdata_o          = staging_image[read_word_i];
  assign active_rdata_o           = compute_image[read_word_i];
  assign sweep_rdata_o            = sweep_image[sweep_word_i];
  assign staging_image_o          = staging_image;

  // Map views
  assign compute_map.valid        = compute_valid_i;
  assign compute_map.bank         = compute_bank_i;
  assign compute_map.fields       = blw_map_decode(compute_image);
  assign compute_map.derived      = compute_bank_i ? derived1_q : derived0_q;
  assign compute_map.elec_disable = elec_disable_i;

  assign playout_map.valid        = playout_valid_i;
  assign playout_map.bank         = playout_bank_i;
  assign playout_map.fields       = blw_map_decode(playout_image);
  assign playout_map.derived      = playout_bank_i ? derived1_q : derived0_q;
  assign playout_map.elec_disable = elec_disable_i;

endmodule
