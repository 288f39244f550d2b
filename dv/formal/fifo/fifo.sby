[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top blw_fifo_formal blw_fifo.sv blw_fifo_formal.sv
prep -top blw_fifo_formal

[files]
../../../rtl/lib/blw_fifo.sv
blw_fifo_formal.sv
