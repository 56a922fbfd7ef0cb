dv/chk/ol_fifo_chk.sv
dv/chk/ol_qm_chk.sv
dv/chk/ol_qm_port_chk.sv
dv/chk/ol_qm_shaper_chk.sv
dv/chk/ol_qm_flush_chk.sv
dv/chk/ol_qm_admk_chk.sv
dv/chk/ol_lib_binds.sv
dv/chk/ol_qm_bind.sv
