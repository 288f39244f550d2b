[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top blw_event_log_formal blw_pkg.sv blw_ram_2p.sv blw_event_log.sv blw_event_log_formal.sv
prep -top blw_event_log_formal

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/lib/blw_ram_2p.sv
../../../rtl/ctrl/blw_event_log.sv
blw_event_log_formal.sv
