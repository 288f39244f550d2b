# Row 42: the transmitter's data shift register fills with 1 instead of 0. The miter
# carries the fill bits shifted in since the last load as an invariant, so that
# k-induction sees that they never reach the top bit within a frame.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top blw_bin_tx gold_pkg.sv gold_crc16.sv gold_tx.sv
hierarchy -top blw_bin_tx
proc
flatten
cd blw_bin_tx
rename -output u_crc.crc_q crc_state
cd ..
expose w:shift_q w:chip_index_q w:frame_active_q
design -stash gold
read_slang --top blw_bin_tx gate_pkg.sv gate_crc16.sv gate_tx.sv
hierarchy -top blw_bin_tx
proc
flatten
cd blw_bin_tx
rename -output u_crc.crc_q crc_state
cd ..
expose w:shift_q w:chip_index_q w:frame_active_q
design -stash gate
design -copy-from gold -as gold_tx blw_bin_tx
design -copy-from gate -as gate_tx blw_bin_tx
read_verilog -formal -sv 42_miter.sv
prep -top tx_miter

[files]
gold_pkg.sv gold/rtl/pkg/blw_pkg.sv
gold_crc16.sv gold/rtl/lib/blw_crc16.sv
gold_tx.sv gold/rtl/bin/blw_bin_tx.sv
gate_pkg.sv rtl/pkg/blw_pkg.sv
gate_crc16.sv rtl/lib/blw_crc16.sv
gate_tx.sv rtl/bin/blw_bin_tx.sv
42_miter.sv dv/mutants/equiv/42_miter.sv
