blw_bin_tx.sv
blw_bin_rx.sv
blw_bin_lock.sv
blw_bin_agc_pair.sv
blw_bin_mailbox.sv
blw_bin_link.sv
