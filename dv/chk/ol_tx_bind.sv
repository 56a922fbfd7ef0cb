`include "ol_defs.vh"

bind ol_tx ol_tx_chk u_ol_tx_chk (
    .clk           (clk),
    .rst           (rst),
    .m_tx_data     (m_tx_data),
    .m_tx_ctrl     (m_tx_ctrl),
    .m_tx_valid    (m_tx_valid),
    .m_tx_ready    (m_tx_ready),
    .s_rd_valid    (s_rd_valid),
    .s_rd_ready    (s_rd_ready),
    .frame_event   (frame_event),
    .underrun_event(underrun_event),
    .stage_valid   (u_feed.stage_valid_reg),
    .stage_first   (u_feed.stage_first_reg),
    .crc_run       (u_feed.crc_reg),
    .mm_active     (mm_active),
    .verify_status (mm_status[`OL_MMST_VERIFY]),
    .hold          (hold),
    .add_frag      (cfg_mm_reg[`OL_MMCFG_ADD_FRAG]),
    .p_pop         (p_pop),
    .p_split       (p_split),
    .p_count       (p_entry[`OL_TXE_CNT]),
    .p_first       (p_entry[`OL_TXE_FIRST]),
    .p_last        (p_entry[`OL_TXE_LAST]),
    .start_taken   (u_emit.start_taken),
    .start_src     (u_emit.start_src),
    .tx_en         (u_emit.tx_en),
    .p_held        (u_emit.p_held_reg),
    .frag_count    (u_emit.frag_count_reg),
    .frag_event    (frag_event),
    .ends_push     (u_pfeed.stage_move && u_pfeed.stage_last_reg),
    .ends_room     (u_pfeed.u_ends.s_ready),
    .p_valid       (p_present),
    .lens_push     (u_frag.lens_push),
    .lens_room     (u_frag.u_lens.s_ready),
    .lens_valid    (u_frag.lens_valid),
    .lens_head     (u_frag.lens_head),
    .count_frame   (tx_event[`OL_TXEV_FRAME]),
    .count_len     (tx_event[`OL_TXEV_LEN])
);

bind ol_frer_rtag ol_frer_rtag_chk u_ol_frer_rtag_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_word (s_word),
    .s_op   (s_op),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_word (m_word),
    .m_ready(m_ready),
    .index  (index_reg),
    .drain  (drain_reg)
);

bind ol_tx ol_tx_charge_chk u_ol_tx_charge_chk (
    .clk        (clk),
    .rst        (rst),
    .tx_charge  (tx_charge),
    .done       ({g_charge[1].done_reg, g_charge[0].done_reg}),
    .queue_valid({g_charge[1].queue_valid, g_charge[0].queue_valid}),
    .first_read ({g_charge[1].first_read, g_charge[0].first_read}),
    .queue_room (queue_room),
    .owed       ({g_charge[1].owed_reg, g_charge[0].owed_reg})
);

bind ol_tx ol_tx_cells_chk #(
    .EXPRESS_DEPTH(EXPRESS_DEPTH),
    .PREEMPT_DEPTH(PREEMPT_DEPTH)
) u_ol_tx_cells_chk (
    .clk(clk),
    .rst(rst),
    .m_tx_ready(m_tx_ready),
    .rd_take(rd_take),
    .s_rd_cell(s_rd_cell),
    .cell_done(cell_done),
    .carry_mark({u_prtag.carry_mark_reg, u_rtag.carry_mark_reg}),
    .stage_valid({u_pfeed.stage_valid_reg, u_feed.stage_valid_reg}),
    .stage_cells({u_pfeed.stage_cells_reg, u_feed.stage_cells_reg}),
    .slice_valid({u_pfeed.out_valid_reg, u_feed.out_valid_reg}),
    .slice_cells({u_pfeed.out_entry_reg[`OL_TXE_CELLS], u_feed.out_entry_reg[`OL_TXE_CELLS]}),
    .e_fifo_level(u_feed.u_words.level_reg),
    .e_fifo_read(u_feed.u_words.read_ptr_reg),
    .e_fifo_cells({
      u_feed.u_words.mem[3][`OL_TXE_CELLS],
      u_feed.u_words.mem[2][`OL_TXE_CELLS],
      u_feed.u_words.mem[1][`OL_TXE_CELLS],
      u_feed.u_words.mem[0][`OL_TXE_CELLS]
    }),
    .p_fifo_level(u_pfeed.u_words.level_reg),
    .p_fifo_read(u_pfeed.u_words.read_ptr_reg),
    .p_fifo_cells({
      u_pfeed.u_words.mem[7][`OL_TXE_CELLS],
      u_pfeed.u_words.mem[6][`OL_TXE_CELLS],
      u_pfeed.u_words.mem[5][`OL_TXE_CELLS],
      u_pfeed.u_words.mem[4][`OL_TXE_CELLS],
      u_pfeed.u_words.mem[3][`OL_TXE_CELLS],
      u_pfeed.u_words.mem[2][`OL_TXE_CELLS],
      u_pfeed.u_words.mem[1][`OL_TXE_CELLS],
      u_pfeed.u_words.mem[0][`OL_TXE_CELLS]
    }),
    .e_now(u_emit.e_now_reg),
    .p_now(u_emit.p_now_reg),
    .e_later(u_emit.e_later_reg),
    .p_later(u_emit.p_later_reg),
    .e_drop(u_emit.e_drop),
    .p_drop(u_emit.p_drop)
);
