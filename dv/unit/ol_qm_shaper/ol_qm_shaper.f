+incdir+rtl/include
rtl/ol_qm_shaper.v
dv/unit/ol_qm_shaper/tb_ol_qm_shaper.sv
