module ol_tx_chk (
    input        clk,
    input        rst,
    input [63:0] m_tx_data,
    input [ 7:0] m_tx_ctrl,
    input        m_tx_valid,
    input        m_tx_ready,
    input [ 1:0] s_rd_valid,
    input [ 1:0] s_rd_ready,
    input        frame_event,
    input        underrun_event,
    input        stage_valid,
    input        stage_first,
    input [31:0] crc_run,
    input        mm_active,
    input [ 2:0] verify_status,
    input        hold,
    input [ 1:0] add_frag,
    input        p_pop,
    input        p_split,
    input [ 3:0] p_count,
    input        p_first,
    input        p_last,
    input        start_taken,
    input [ 1:0] start_src,
    input        tx_en,
    input        p_held,
    input [ 1:0] frag_count,
    input        frag_event,
    input        ends_push,
    input        ends_room,
    input        p_valid,
    input        lens_push,
    input        lens_room,
    input        lens_valid,
    input [13:0] lens_head,
    input        count_frame,
    input [13:0] count_len
);

  localparam [63:0] WORD_IDLE = {8{8'h07}};
  localparam [39:0] START_LOW_HEAD = 40'h55555555FB;
  localparam [63:0] WORD_START_HIGH = 64'h555555FB07070707;
  localparam [15:0] PREAMBLE_HIGH = 16'h5555;
  localparam [1:0] SRC_PREEMPT = 2'd1;
  localparam [2:0] VST_FAILED = 3'd4;

  function automatic bit smd_c_code(input [7:0] value);
    return value == 8'h61 || value == 8'h52 || value == 8'h9E || value == 8'h2A;
  endfunction

  // start words: the seventh preamble byte is an smd-c on a continuation
  wire is_idle = (m_tx_data == WORD_IDLE) && (m_tx_ctrl == 8'hFF);
  wire is_start_low = (m_tx_data[39:0] == START_LOW_HEAD) && (m_tx_data[47:40] == 8'h55)
      && (m_tx_data[55:48] == 8'h55 || smd_c_code(
      m_tx_data[55:48]
  )) && (m_tx_ctrl == 8'h01);
  wire is_start_high = (m_tx_data == WORD_START_HIGH) && (m_tx_ctrl == 8'h1F);
  wire is_start = is_start_low || is_start_high;

  // transmit word present from the first cycle after reset
  a_valid_out_of_reset :
  assert property (@(posedge clk) m_tx_valid == !rst);

  // start character only in lane 0 or lane 4, with its preamble
  genvar lane;
  generate
    for (lane = 1; lane < 8; lane = lane + 1) begin : g_lane
      if (lane != 4) begin : g_not_start
        a_start_lane :
        assert property (@(posedge clk) disable iff (rst)
            !(m_tx_ctrl[lane] && m_tx_data[8*lane+:8] == 8'hFB));
      end
    end
  endgenerate

  a_start_word_low :
  assert property (@(posedge clk) disable iff (rst)
      (m_tx_ctrl[0] && m_tx_data[7:0] == 8'hFB) |-> is_start_low);

  a_start_word_high :
  assert property (@(posedge clk) disable iff (rst)
      (m_tx_ctrl[4] && m_tx_data[39:32] == 8'hFB) |-> is_start_high);

  // a word is held until taken, except an idle that gives way to a start and an error word
  // standing in for an express data word that comes late
  wire is_stand_in = (m_tx_data == {{7{8'h07}}, 8'hFE} && m_tx_ctrl == 8'hFF)
      || (m_tx_data[63:32] == {{3{8'h07}}, 8'hFE} && m_tx_ctrl == 8'hF0);
  a_stand_in_held_or_data :
  assert property (@(posedge clk) disable iff (rst) !m_tx_ready && is_stand_in |=> $stable(
      m_tx_data
  ) && $stable(
      m_tx_ctrl
  ) || m_tx_ctrl[3:0] == 4'h0);
  a_word_held :
  assert property (@(posedge clk) disable iff (rst) !m_tx_ready && !is_idle && !is_stand_in |=> $stable(
      m_tx_data
  ) && $stable(
      m_tx_ctrl
  ));

  a_idle_held_or_start :
  assert property (@(posedge clk) disable iff (rst) !m_tx_ready && is_idle |=> $stable(
      m_tx_data
  ) && $stable(
      m_tx_ctrl
  ) || is_start);

  // read handshakes
  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst) s_rd_ready[0] |-> s_rd_valid[0]);

  a_preemptable_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst) s_rd_ready[1] |-> s_rd_valid[1]);

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(frame_event && underrun_event));

  // a counted frame carries its length, padded to 64 bytes at least
  a_frame_length :
  assert property (@(posedge clk) disable iff (rst) count_frame |-> count_len >= 14'd64);
  a_length_quiet :
  assert property (@(posedge clk) disable iff (rst) !count_frame |-> count_len == '0);
  // the counted frame follows the frame end by one cycle
  a_frame_delayed :
  assert property (@(posedge clk) disable iff (rst) frame_event |=> count_frame);

  // fcs starts from all ones on every frame
  a_crc_init_at_start :
  assert property (@(posedge clk) disable iff (rst)
      stage_valid && stage_first |-> crc_run == 32'hFFFFFFFF);

  // the end-offset fifo of the preemptable feed never overflows
  a_ends_room :
  assert property (@(posedge clk) disable iff (rst) ends_push |-> ends_room);

  // stored lengths: one per preemptable frame, exactly the frame as sent or zero
  a_lens_room :
  assert property (@(posedge clk) disable iff (rst) lens_push |-> lens_room);

  // gap and deficit idle count, from the words taken by the pcs
  reg     in_frame_reg;
  reg     seen_end_reg;
  reg     high_taken_reg;
  integer gap_reg;
  integer deficit_reg;
  integer gap_now;
  integer gap_start;
  integer index;
  reg     end_now;
  reg     bad_char_now;

  always @(*) begin
    gap_now = gap_reg;
    end_now = 1'b0;
    bad_char_now = 1'b0;
    for (index = 0; index < 8; index = index + 1) begin
      if (in_frame_reg && !end_now) begin
        if (m_tx_ctrl[index] && (m_tx_data[8*index+:8] == 8'hFD
            || m_tx_data[8*index+:8] == 8'hFE)) begin
          end_now = 1'b1;
          gap_now = 8 - index;
        end else if (m_tx_ctrl[index]) begin
          bad_char_now = 1'b1;
        end
      end else if (!is_start_low && !(is_start_high && index >= 4)) begin
        if (!(m_tx_ctrl[index] && m_tx_data[8*index+:8] == 8'h07)) begin
          bad_char_now = 1'b1;
        end
      end
    end
    if (!in_frame_reg && is_idle && gap_reg < 1000) begin
      gap_now = gap_reg + 8;
    end
    gap_start = is_start_high ? gap_reg + 4 : gap_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg   <= 1'b0;
      seen_end_reg   <= 1'b0;
      high_taken_reg <= 1'b0;
      gap_reg        <= 0;
      deficit_reg    <= 0;
    end else if (m_tx_ready) begin
      high_taken_reg <= 1'b0;
      if (is_start && !in_frame_reg) begin
        in_frame_reg   <= 1'b1;
        high_taken_reg <= is_start_high;
        if (seen_end_reg) begin
          deficit_reg <= (deficit_reg + 12 - gap_start < 0) ? 0 : deficit_reg + 12 - gap_start;
        end
      end else if (end_now) begin
        in_frame_reg <= 1'b0;
        seen_end_reg <= 1'b1;
      end
      gap_reg <= gap_now;
    end
  end

  // one start per mpacket: no control character, a second start included, before its end
  a_no_stray_character :
  assert property (@(posedge clk) disable iff (rst) m_tx_ready |-> !bad_char_now);

  // a start in lane 4 carries the rest of the preamble and the smd into the next word
  a_preamble_after_high :
  assert property (@(posedge clk) disable iff (rst) m_tx_ready && high_taken_reg |->
      m_tx_data[15:0] == PREAMBLE_HIGH && m_tx_ctrl[3:0] == 4'h0);

  // the inter-frame gap holds between mpackets too
  a_gap_min :
  assert property (@(posedge clk) disable iff (rst)
      m_tx_ready && is_start && !in_frame_reg && seen_end_reg |-> gap_start >= 9);

  // deficit idle count within 0 to 3, so the gap averages twelve bytes
  a_deficit_bound :
  assert property (@(posedge clk) disable iff (rst) deficit_reg >= 0 && deficit_reg <= 3);

  // preemptable frame bytes counted here from the words popped
  integer frame_bytes_reg;
  integer frag_start_reg;
  integer split_at_reg;
  integer min_frag;
  integer frame_bytes_now;

  always @(*) begin
    min_frag = 64 * (1 + add_frag) - 4;
    frame_bytes_now = (p_first ? 0 : frame_bytes_reg) + p_count;
  end

  always @(posedge clk) begin
    if (rst) begin
      frame_bytes_reg <= 0;
      frag_start_reg  <= 0;
      split_at_reg    <= -1;
    end else if (p_pop) begin
      frame_bytes_reg <= p_last ? 0 : frame_bytes_now;
      if (p_last) begin
        frag_start_reg <= 0;
        split_at_reg   <= -1;
      end else if (p_split) begin
        frag_start_reg <= frame_bytes_now;
        split_at_reg   <= frame_bytes_now;
      end else if (p_first) begin
        frag_start_reg <= 0;
        split_at_reg   <= -1;
      end
    end
  end

  // legal point: the minimum fragment sent, and 64 bytes with the fcs still to come
  a_split_min_fragment :
  assert property (@(posedge clk) disable iff (rst)
      p_pop && p_split |-> frame_bytes_now - (p_first ? 0 : frag_start_reg) >= min_frag);

  a_split_not_last :
  assert property (@(posedge clk) disable iff (rst) p_pop && p_split |-> !p_last);

  a_split_rest :
  assert property (@(posedge clk) disable iff (rst)
      p_pop && p_last && split_at_reg >= 0 |-> frame_bytes_now + 4 - split_at_reg >= 64);

  // the editor has decided by the frame's third word out
  a_lens_present :
  assert property (@(posedge clk) disable iff (rst)
      p_valid && (p_last || (!p_first && frame_bytes_reg >= 16)) |-> lens_valid);

  a_lens_exact :
  assert property (@(posedge clk) disable iff (rst)
      p_pop && p_last |-> lens_valid && (lens_head == 0 || lens_head == frame_bytes_now));

  a_split_only_active :
  assert property (@(posedge clk) disable iff (rst) p_split |-> mm_active);

  // no preemptable mpacket starts under hold or after a failed verify
  a_no_preemptable_start_held :
  assert property (@(posedge clk) disable iff (rst)
      start_taken && start_src == SRC_PREEMPT && p_held |-> !hold && mm_active);

  // with tx_en clear only a held frame's continuation starts
  a_only_continuation_without_tx_en :
  assert property (@(posedge clk) disable iff (rst)
      start_taken && !tx_en |-> start_src == SRC_PREEMPT && p_held);

  a_no_new_preemptable_under_hold :
  assert property (@(posedge clk) disable iff (rst)
      start_taken && start_src == SRC_PREEMPT |-> !hold);

  a_no_split_after_failed_verify :
  assert property (@(posedge clk) disable iff (rst) verify_status == VST_FAILED |-> !mm_active);

  // fragment counts run 0, 1, 2, 3, 0 within a frame
  reg [1:0] frag_expect_reg;

  always @(posedge clk) begin
    if (rst) begin
      frag_expect_reg <= 2'd0;
    end else if (start_taken && start_src == SRC_PREEMPT) begin
      frag_expect_reg <= p_held ? frag_expect_reg + 2'd1 : 2'd0;
    end
  end

  a_frag_count_sequence :
  assert property (@(posedge clk) disable iff (rst)
      start_taken && start_src == SRC_PREEMPT && p_held |-> frag_count == frag_expect_reg);

  a_frag_event :
  assert property (@(posedge clk) disable iff (rst)
      start_taken && start_src == SRC_PREEMPT && p_held |=> frag_event);

  // a split fragment leaves the frame held, and a held frame never restarts with smd-s
  a_split_holds :
  assert property (@(posedge clk) disable iff (rst) p_pop && p_split |=> p_held);

  a_held_resumes_first :
  assert property (@(posedge clk) disable iff (rst) p_held && p_pop |-> !p_first);

endmodule
