+incdir+rtl/include
rtl/lib/ol_fifo.v
rtl/lib/ol_ram_sp.v
rtl/sim/fakeram7_2048x39.v
rtl/sim/fakeram7_256x256.v
rtl/sim/fakeram_256x64.v
rtl/ol_qm_sel.v
rtl/ol_qm_lrs.v
rtl/ol_qm_shaper.v
rtl/ol_qm_flush.v
rtl/ol_qm_order.v
rtl/ol_qm_port.v
rtl/ol_qm.v
dv/unit/ol_qm/tb_ol_qm.sv
