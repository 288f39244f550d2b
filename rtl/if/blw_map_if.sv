// Read-only view of one map bank and its derived values

interface blw_map_if;
  import blw_pkg::*;

  logic                     valid;
  logic                     bank;
  map_fields_t              fields;
  map_derived_t             derived;
  logic [NumElectrodes-1:0] elec_disable;

  modport ctrl(output valid, output bank, output fields, output derived, output elec_disable);
  modport unit(input valid, input bank, input fields, input derived, input elec_disable);
endinterface
