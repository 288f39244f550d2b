[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top blw_mailbox_formal blw_pkg.sv blw_bin_pkg.sv blw_bin_mailbox.sv blw_mailbox_formal.sv
prep -top blw_mailbox_formal

[files]
../../../rtl/pkg/blw_pkg.sv
../../../rtl/pkg/blw_bin_pkg.sv
../../../rtl/bin/blw_bin_mailbox.sv
blw_mailbox_formal.sv
