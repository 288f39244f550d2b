// Flat-port shell around the noise reduction stage for the equivalence proof

module noise_red_flat
  import blw_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     map_valid_i,
    input  logic                     map_bank_i,
    input  map_fields_t              map_fields_i,
    input  map_derived_t             map_derived_i,
    input  logic [NumElectrodes-1:0] map_elec_disable_i,
    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    input  logic [        ChanW-1:0] in_chan_i,
    input  logic                     in_last_i,
    input  env_result_t              in_data_i,
    output logic                     out_valid_o,
    input  logic                     out_ready_i,
    output logic [        ChanW-1:0] out_chan_o,
    output logic                     out_last_o,
    output nr_result_t               out_data_o
);

  blw_map_if map ();
  blw_chan_if #(.payload_t(env_result_t)) in_stream ();
  blw_chan_if #(.payload_t(nr_result_t)) out_stream ();

  assign map.valid        = map_valid_i;
  assign map.bank         = map_bank_i;
  assign map.fields       = map_fields_i;
  assign map.derived      = map_derived_i;
  assign map.elec_disable = map_elec_disable_i;

  assign in_stream.valid = in_valid_i;
  assign in_stream.chan  = in_chan_i;
  assign in_stream.last  = in_last_i;
  assign in_stream.data  = in_data_i;
  assign in_ready_o      = in_stream.ready;

  assign out_valid_o      = out_stream.valid;
  assign out_stream.ready = out_ready_i;
  assign out_chan_o       = out_stream.chan;
  assign out_last_o       = out_stream.last;
  assign out_data_o       = out_stream.data;

  blw_noise_red u_noise_red (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .map   (map),
      .in    (in_stream),
      .out   (out_stream)
  );

endmodule
