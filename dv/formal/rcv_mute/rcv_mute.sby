[tasks]
prove
cover
sdm_prove
sdm_cover

[options]
timeout 600
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20
sdm_prove: mode prove
sdm_prove: depth 4
sdm_cover: mode cover
sdm_cover: depth 6

[engines]
smtbmc yices

[script]
prove: read_slang --top blw_rcv_mute_formal blw_pkg.sv blw_rcv_pkg.sv blw_tick_if.sv blw_sample_if.sv blw_map_if.sv blw_event_if.sv blw_ac_ctrl_if.sv blw_event_hold.sv blw_rcv_interp.sv blw_rcv_sdm.sv blw_rcv_out.sv blw_rcv_mute_formal.sv
prove: prep -top blw_rcv_mute_formal
cover: read_slang --top blw_rcv_mute_formal blw_pkg.sv blw_rcv_pkg.sv blw_tick_if.sv blw_sample_if.sv blw_map_if.sv blw_event_if.sv blw_ac_ctrl_if.sv blw_event_hold.sv blw_rcv_interp.sv blw_rcv_sdm.sv blw_rcv_out.sv blw_rcv_mute_formal.sv
cover: prep -top blw_rcv_mute_formal
sdm_prove: read_slang --top blw_rcv_sdm_mute_formal blw_pkg.sv blw_rcv_pkg.sv blw_rcv_sdm.sv blw_rcv_sdm_mute_formal.sv
sdm_prove: prep -top blw_rcv_sdm_mute_formal
sdm_cover: read_slang --top blw_rcv_sdm_mute_formal blw_pkg.sv blw_rcv_pkg.sv blw_rcv_sdm.sv blw_rcv_sdm_mute_formal.sv
sdm_cover: prep -top blw_rcv_sdm_mute_formal

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_rcv_pkg.sv
../../../rtl/if/blw_tick_if.sv
../../../rtl/if/blw_sample_if.sv
../../../rtl/if/blw_map_if.sv
../../../rtl/if/blw_event_if.sv
../../../rtl/if/blw_ac_ctrl_if.sv
../../../rtl/lib/blw_event_hold.sv
../../../rtl/audio/blw_rcv_interp.sv
../../../rtl/audio/blw_rcv_sdm.sv
../../../rtl/audio/blw_rcv_out.sv
blw_rcv_mute_formal.sv
blw_rcv_sdm_mute_formal.sv
