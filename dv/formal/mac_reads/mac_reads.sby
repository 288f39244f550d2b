[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top blw_mac_reads_formal blw_pkg.sv blw_fb_pkg.sv blw_fifo.sv blw_fb_mac.sv blw_mac_reads_formal.sv
prep -top blw_mac_reads_formal

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/frame/blw_fb_pkg.sv
../../../rtl/lib/blw_fifo.sv
../../../rtl/frame/blw_fb_mac.sv
blw_mac_reads_formal.sv
