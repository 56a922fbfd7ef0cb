+incdir+rtl/include
rtl/lib/ol_crc32_64.v
rtl/lib/ol_fifo.v
rtl/ol_frer_rtag.v
rtl/ol_tx_feed.v
rtl/ol_tx_frag.v
rtl/ol_tx_verify.v
rtl/ol_tx_emit.v
rtl/ol_tx.v
dv/unit/ol_tx/tb_ol_tx.sv
