# Row 49: the band gain is cast to ReductionW - 1 bits instead of ReductionW + 1. We
# cut both copies of the compressor at the reduction stage, whose inputs come from
# unchanged logic, and prove that the gain register they feed stays the same.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top blw_ac_comp gold_pkg.sv gold_ac_pkg.sv gold_log2_rom.sv gold_log2.sv gold_exp2_rom.sv gold_exp2.sv gold_comp.sv
hierarchy -top blw_ac_comp
proc
flatten
chformal -remove
expose -input w:reduction_q w:reduction_band_q w:reduction_valid_q
expose w:gain_q w:gain_valid_q
opt_clean
design -stash gold
read_slang --top blw_ac_comp gate_pkg.sv gate_ac_pkg.sv gate_log2_rom.sv gate_log2.sv gate_exp2_rom.sv gate_exp2.sv gate_comp.sv
hierarchy -top blw_ac_comp
proc
flatten
chformal -remove
expose -input w:reduction_q w:reduction_band_q w:reduction_valid_q
expose w:gain_q w:gain_valid_q
opt_clean
design -stash gate
design -copy-from gold -as gold_comp blw_ac_comp
design -copy-from gate -as gate_comp blw_ac_comp
read_verilog -formal -sv 49_miter.sv
prep -top comp_miter

[files]
gold_pkg.sv gold/rtl/pkg/blw_pkg.sv
gold_ac_pkg.sv gold/rtl/audio/blw_ac_pkg.sv
gold_log2_rom.sv gold/rtl/lib/blw_log2_rom.sv
gold_log2.sv gold/rtl/lib/blw_log2.sv
gold_exp2_rom.sv gold/rtl/lib/blw_exp2_rom.sv
gold_exp2.sv gold/rtl/lib/blw_exp2.sv
gold_comp.sv gold/rtl/audio/blw_ac_comp.sv
gate_pkg.sv rtl/pkg/blw_pkg.sv
gate_ac_pkg.sv rtl/audio/blw_ac_pkg.sv
gate_log2_rom.sv rtl/lib/blw_log2_rom.sv
gate_log2.sv rtl/lib/blw_log2.sv
gate_exp2_rom.sv rtl/lib/blw_exp2_rom.sv
gate_exp2.sv rtl/lib/blw_exp2.sv
gate_comp.sv rtl/audio/blw_ac_comp.sv
49_miter.sv dv/mutants/equiv/49_miter.sv
