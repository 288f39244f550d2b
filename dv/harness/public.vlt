`verilator_config

// map bank registers, written by the harness through VPI for fault injection
public_flat_rw -module "blw_map_banks" -var "bank0_q"
public_flat_rw -module "blw_map_banks" -var "bank1_q"
