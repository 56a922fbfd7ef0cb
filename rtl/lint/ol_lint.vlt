`verilator_config

// the padding columns of a partly used macro are never read. A wrapper with
// more than one row of macros selects its read line by a register, so the
// warning comes only from one-row instances.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ol_ram_sp.v" -match "*'macro_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ol_ram_1r1w.v" -match "*'macro_rdata'*"

// port 8 configuration is read inside ol_csr by the host framer from its own registers
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_switch.v" -match "*'cfg_max_len'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_switch.v" -match "*'cfg_pcp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_switch.v" -match "*'cfg_pvid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_switch.v" -match "*'cfg_rx_en'*"
// the host deframer never starts a frame early, so it needs no FIFO level
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_switch.v" -match "*'rd_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_switch.v" -match "*'rd_soon'*"

// the host port has no preemptable channel, and its deframer reads neither
// the context bit nor the bad flag of a word
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_host_out.v" -match "*'s_rd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_host_out.v" -match "*'s_rd_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_host_out.v" -match "*'s_rd_cell'*"
// head, context, fanout, bad flag and source of a descriptor are not read by the transmit
// unit, nor the length of an express copy, and a preemptable copy is never cut through
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_tx.v" -match "*'e_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_tx.v" -match "*'p_desc'*"
// the queue fifos of the charge report hold back a channel when full, so no level is read
lint_off -rule PINCONNECTEMPTY -file "*rtl/ol_tx.v" -match "*'level'*"
// the host deframer uses only the source port and the queue of the express descriptor
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_host_out.v" -match "*'s_rd_desc'*"
// the ingress context bit has no meaning at egress
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_tx_feed.v" -match "*'s_rd'*"
// one transmit unit serves every port alike
lint_off -rule UNUSEDPARAM -file "*rtl/ol_tx.v" -match "*'PORT'*"
// the express feed needs no split point and the preemptable feed no cut-through start
lint_off -rule PINCONNECTEMPTY -file "*rtl/ol_tx.v" -match "*'known'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/ol_tx.v" -match "*'ct_ok'*"
// the end-offset fifo of a feed holds at most two ends, which the checker asserts
lint_off -rule PINCONNECTEMPTY -file "*rtl/ol_tx_feed.v" -match "*'s_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_tx_feed.v" -match "*'ends_level'*"
// the stored-length fifo holds one length per frame in the preemptable feed, which the
// checker asserts never overflows, so neither its room nor its level is read
lint_off -rule PINCONNECTEMPTY -file "*rtl/ol_tx_frag.v" -match "*'s_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/ol_tx_frag.v" -match "*'level'*"
// the fragment unit reads only the start and end flags and the lanes where an r-tag can start
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_tx_frag.v" -match "*'read_word'*"
// the minimum fragment is read by the fragment unit, not by verify
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_tx_verify.v" -match "*'cfg_mm'*"
// offset, first and cut-through fields of the word copy are used by the feeds and start logic only
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_tx_emit.v" -match "*'head_reg'*"

// fifo room is guaranteed by a credit count or by pacing, and asserted in the checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_cls.v" -match "*'out_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_cls.v" -match "*'out_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_cls_learn.v" -match "*'queue_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_host_in.v" -match "*'hdr_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_host_in.v" -match "*'tag_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_rx.v" -match "*'hdr_fifo_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_rx.v" -match "*'tag_fifo_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_host_out.v" -match "*'out_level'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/ol_qm.v" -match "*'level'*"
// receive uses only rx_en of the MAC merge configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_rx.v" -match "*'cfg_mm'*"
// head and end lists are fed by strobes that cannot be refused; overflow is asserted instead
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_qm.v" -match "*'end_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_qm.v" -match "*'head_ready'*"
// a shaper takes its sum only between the limits, where the upper bits are the sign
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_qm_shaper.v" -match "*'sum'*"
// the order count reads only the done flag and the queue of the preemptable charge report
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_qm_order.v" -match "*'charge'*"

// classification uses DA and VID only; the SA goes to learning by the learn record
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_cls.v" -match "*'hdr1'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_cls_arb.v" -match "*'lane_hdr'*"
// history length, reset time and reserved bits of the stream configuration are not part of
// the result
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_cls_decide.v" -match "*'stream_cfg'*"
// the one-hot grant selects the mover, so its index is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_cls_learn.v" -match "*'mover_index'*"
// request fields that queue management does not store: stream handle, recovery flag, short flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_qm.v" -match "*'q_fwd_reg'*"
// recovery reads only the context and the bad flag of an end record
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_frer.v" -match "*'end_reg'*"
// the header record does not carry the VLAN DEI bit, and the type bytes are compared as they arrive
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_rx_hdr.v" -match "*'view'*"

// AXI4-Lite protection is ignored and addresses are word aligned
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr.v" -match "*'s_axil_arprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr.v" -match "*'s_axil_awprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_regs.v" -match "*'s_axil_araddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_regs.v" -match "*'s_axil_awaddr'*"
// only the defined fields of a stream entry are kept in the staging registers
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_csr_regs.v" -match "*'st_rsp_cfg'*"

// end operations come from end records, which cannot be refused; overflow is asserted instead
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_frer_decide.v" -match "*'endq_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/ol_frer_decide.v" -match "*'level'*"
// recovery takes only its own fields from a stream table commit
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_frer.v" -match "*'st_cmd_cfg'*"
