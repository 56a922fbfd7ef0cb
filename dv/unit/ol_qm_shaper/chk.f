dv/chk/ol_qm_shaper_chk.sv
dv/chk/ol_qm_bind.sv
