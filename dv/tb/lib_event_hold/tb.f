../../../rtl/lib/blw_event_hold.sv
../../../rtl/chk/blw_event_hold_chk.sv
tb_lib_event_hold.sv
