// Content of one stimulation slot, scheduler to framer, presented on the slot tick

interface blw_slot_if;
  import blw_pkg::*;

  logic              valid;
  logic              stim;
  logic              first_slot;
  logic [ElecW-1:0]  electrode;
  logic [LevelW-1:0] level;

  modport tx(output valid, output stim, output first_slot, output electrode, output level);
  modport rx(input valid, input stim, input first_slot, input electrode, input level);
endinterface
