../../rtl/chk/blw_cover_top.sv
