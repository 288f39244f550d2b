`verilator_config
// The SRAM macros are declared by their ports only, so their outputs are undriven and inputs unread
lint_off -file "*syn/blw_sram_boxes.v"
// The package states every constant of the specification; a few are read only by testbenches and models
lint_off -rule UNUSEDPARAM -file "*pkg/blw_pkg.sv"
// win_width and agg_rate_limit are checked once, from the staging image at commit; no unit reads them from a view
lint_off -rule UNUSEDSIGNAL -file "*if/blw_map_if.sv" -match "*'fields'*"
// The loudness mismatch bit travels with the record for the checkers; the fault itself goes through the event port
lint_off -rule UNUSEDSIGNAL -file "*if/blw_chan_if.sv" -match "*'data'*"
// The channel index of each pulse is carried for the checkers; the scheduler needs only the slot and electrode
lint_off -rule UNUSEDSIGNAL -file "*if/blw_list_if.sv" -match "*'pulse'*"
// The binaural package states every constant of the link's specification; some are read only by testbenches
lint_off -rule UNUSEDPARAM -file "*pkg/blw_bin_pkg.sv"
// The AGC applies only the linked attenuation; the slot's sample index and the far code alone are carried for the probe and the checkers
lint_off -rule UNUSEDSIGNAL -file "*if/blw_bin_if.sv" -match "*'sample_index'*"
lint_off -rule UNUSEDSIGNAL -file "*if/blw_bin_if.sv" -match "*'remote_atten'*"
// The host port refuses a mailbox write unless the sender is idle and enabled, so it never reads the ready
lint_off -rule UNUSEDSIGNAL -file "*if/blw_bin_if.sv" -match "*'mail_tx_ready'*"
