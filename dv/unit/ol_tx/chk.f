dv/chk/ol_fifo_chk.sv
dv/chk/ol_tx_chk.sv
dv/chk/ol_tx_charge_chk.sv
dv/chk/ol_tx_cells_chk.sv
dv/chk/ol_frer_rtag_chk.sv
dv/chk/ol_lib_binds.sv
dv/chk/ol_tx_bind.sv
