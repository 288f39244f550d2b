-F ../sim/sram_models.f
tb_gate_reset.sv
