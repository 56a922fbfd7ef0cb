+incdir+dv/tb
dv/tb/ol_tb_pkg.sv
dv/tb/ol_tb_mm.sv
dv/tb/ol_tb_pcs.sv
dv/tb/ol_tb_talker.sv
dv/tb/ol_tb_listener.sv
dv/tb/ol_tb_host.sv
dv/tb/ol_tb_axil.sv
dv/chk/ol_fifo_chk.sv
dv/chk/ol_rx_chk.sv
dv/chk/ol_tx_chk.sv
dv/chk/ol_tx_charge_chk.sv
dv/chk/ol_tx_cells_chk.sv
dv/chk/ol_frer_rtag_chk.sv
dv/chk/ol_buf_chk.sv
dv/chk/ol_buf_ctx_chk.sv
dv/chk/ol_buf_cnt_chk.sv
dv/chk/ol_buf_commit_chk.sv
dv/chk/ol_buf_rd_chk.sv
dv/chk/ol_cls_chk.sv
dv/chk/ol_frer_chk.sv
dv/chk/ol_qm_chk.sv
dv/chk/ol_qm_port_chk.sv
dv/chk/ol_qm_flush_chk.sv
dv/chk/ol_qm_admk_chk.sv
dv/chk/ol_qm_shaper_chk.sv
dv/chk/ol_csr_chk.sv
dv/chk/ol_csr_host_cells_chk.sv
dv/chk/ol_switch_port_chk.sv
dv/chk/ol_lib_binds.sv
dv/chk/ol_rx_bind.sv
dv/chk/ol_tx_bind.sv
dv/chk/ol_buf_bind.sv
dv/chk/ol_cls_bind.sv
dv/chk/ol_frer_bind.sv
dv/chk/ol_qm_bind.sv
dv/chk/ol_csr_bind.sv
dv/tb/tb_top.sv
