`include "ol_defs.vh"

module ol_buf_chk (
    input                                clk,
    input                                rst,
    input                                init_done,
    input                                phase_reg,
    input                                ram_en_reg,
    input                                ram_we_reg,
    input [                         1:0] take_now,
    input [              `OL_CELL_W-1:0] avail_cell0,
    input [              `OL_CELL_W-1:0] avail_cell1,
    input                                count_free_valid,
    input [              `OL_CELL_W-1:0] count_free_cell,
    input                                release_valid,
    input [              `OL_CELL_W-1:0] release_cell,
    input [          `OL_CELL_CNT_W-1:0] free_cells,
    input [               `OL_PORTS-1:0] s_dw_valid,
    input [      `OL_PORTS*`OL_DW_W-1:0] s_dw,
    input                                m_head_valid,
    input [              `OL_HEAD_W-1:0] m_head,
    input                                m_end_valid,
    input [               `OL_END_W-1:0] m_end,
    input [             2*`OL_PORTS-1:0] s_desc_ready,
    input [             2*`OL_PORTS-1:0] m_rd_valid,
    input [    2*`OL_PORTS*`OL_DW_W-1:0] m_rd,
    input [  2*`OL_PORTS*`OL_DESC_W-1:0] m_rd_desc,
    input [           2*`OL_PORTS*5-1:0] m_rd_level,
    input [             2*`OL_PORTS-1:0] m_rd_ready,
    input [           2*`OL_PORTS*6-1:0] occupancy,
    input [               `OL_PORTS-1:0] half_hot_reg,
    input [             2*`OL_PORTS-1:0] rd_req,
    input [             2*`OL_PORTS-1:0] rd_grant,
    input [             2*`OL_PORTS-1:0] sending,
    input [             2*`OL_PORTS-1:0] on_line,
    input [`OL_PORTS*`OL_CELL_CNT_W-1:0] port_cells,
    input [                `OL_CELLS-1:0] free_map,
    input [                         3:0] ready_count,
    input                                search_valid,
    input                                search_found,
    input [                        63:0] flight1,
    input [                        63:0] flight2,
    input [                        63:0] flight3,
    input [             2*`OL_PORTS-1:0] done_valid,
    input [             2*`OL_PORTS-1:0] done_grant,
    input [             2*`OL_PORTS-1:0] cell_drained,
    input [             2*`OL_PORTS-1:0] m_rd_cell,
    input [  2*`OL_PORTS*`OL_DONE_W-1:0] cell_done,
    input [  2*`OL_PORTS*`OL_DONE_W-1:0] cell_done_reg,
    input                                s_ans_valid,
    input [               `OL_ANS_W-1:0] s_ans,
    input [                 `OL_CTXS-1:0] drain_req,
    input [                 `OL_CTXS-1:0] drain_zero,
    input [     `OL_CTXS*`OL_COUNT_W-1:0] drain_count,
    input [       `OL_CTXS*`OL_PORTS-1:0] drain_map,
    input                                add_valid,
    input [             `OL_COUNT_W-1:0] add_cells,
    input [               `OL_PORTS-1:0] add_map,
    input [                 `OL_CTXS-1:0] ack_valid,
    input                                ack_pop,
    input [                 `OL_CTXS-1:0] cand_final
);

  localparam CELLS = `OL_CELLS;
  localparam CHANNELS = 2 * `OL_PORTS;
  localparam CTXS = `OL_CTXS;
  localparam FIFO_DEPTH = 16;
  localparam MAX_OPEN_FRAMES = 4;
  localparam DONE_W = `OL_DONE_W;

  // one access a cycle, writes in even and reads in odd cycles of the wheel
  a_access_kind :
  assert property (@(posedge clk) disable iff (rst) ram_en_reg |-> (ram_we_reg == !phase_reg));

  // allocation shadow
  bit     [CELLS-1:0] used;
  integer             used_count;

  always @(posedge clk) begin
    if (rst) begin
      used = '0;
      used_count = 0;
    end else begin
      if (take_now >= 2'd1) begin
        a_alloc_free_cell0 :
        assert (!used[avail_cell0])
        else $error("ol_buf: cell %0d allocated twice", avail_cell0);
        used[avail_cell0] = 1'b1;
        used_count = used_count + 1;
      end
      if (take_now == 2'd2) begin
        a_alloc_free_cell1 :
        assert (!used[avail_cell1])
        else $error("ol_buf: cell %0d allocated twice", avail_cell1);
        used[avail_cell1] = 1'b1;
        used_count = used_count + 1;
      end
      if (count_free_valid) begin
        a_free_used_cell0 :
        assert (used[count_free_cell])
        else $error("ol_buf: free cell %0d freed by its readers", count_free_cell);
        used[count_free_cell] = 1'b0;
        used_count = used_count - 1;
      end
      if (release_valid) begin
        a_free_used_cell1 :
        assert (used[release_cell])
        else $error("ol_buf: free cell %0d released", release_cell);
        used[release_cell] = 1'b0;
        used_count = used_count - 1;
      end
    end
  end

  a_two_frees_distinct :
  assert property (@(posedge clk) disable iff (rst)
      count_free_valid && release_valid |-> count_free_cell != release_cell);

  a_two_allocs_distinct :
  assert property (@(posedge clk) disable iff (rst) take_now == 2'd2 |-> avail_cell0 != avail_cell1);

  // cell conservation, checked a cycle after the events
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> free_cells + used_count == CELLS);

  a_free_cells_full_after_init :
  assert property (@(posedge clk) disable iff (rst) $rose(init_done) |-> free_cells == CELLS);

  // The free list hands out no cell in use, keeps no cell in use in its
  // map, and counts exactly the cells in its map and ready queue.
  a_take_not_used0 :
  assert property (@(posedge clk) disable iff (rst) take_now != 2'd0 |-> !used[avail_cell0]);

  a_take_not_used1 :
  assert property (@(posedge clk) disable iff (rst) take_now == 2'd2 |-> !used[avail_cell1]);

  a_map_not_used :
  assert property (@(posedge clk) disable iff (rst) (free_map & used) == '0);

  a_free_count_exact :
  assert property (@(posedge clk) disable iff (rst)
      free_cells == $countones(free_map) + ready_count);

  // A search reads only a group that showed a free cell and has no pick in
  // flight, so it always finds one. An empty search leaves the ready queue a
  // cell short.
  a_search_finds_cell :
  assert property (@(posedge clk) disable iff (rst) search_valid |-> search_found);

  // each flight register marks the group of at most one search
  a_flight_onehot :
  assert property (@(posedge clk) disable iff (rst)
      $onehot0(flight1) && $onehot0(flight2) && $onehot0(flight3));

  // Done cells: the arbiter accepts every cycle with a request, so a channel
  // waits at most one grant to each other channel.
  int done_waited[CHANNELS];
  logic [CHANNELS-1:0] done_overdue;

  always @(posedge clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (rst || !done_valid[ch] || done_grant[ch]) done_waited[ch] <= 0;
      else done_waited[ch] <= done_waited[ch] + 1;
    end
  end

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      done_overdue[ch] = done_valid[ch] && done_waited[ch] >= CHANNELS - 1 && !done_grant[ch];
    end
  end

  a_done_grant_bound :
  assert property (@(posedge clk) disable iff (rst) done_overdue == '0);

  // Port occupancy stays in range and returns to zero with the buffer, the
  // prefetch fifos and the transmitters empty. A cell read ahead stays
  // counted after it is freed, until the transmitter has finished the word
  // that carries its mark.
  localparam IDLE_SETTLE = 8;
  integer idle_cycles;

  // cell marks handed to each transmitter and not yet returned as finished
  integer out_marks[CHANNELS];
  bit marks_out;

  always @(posedge clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (rst) out_marks[ch] <= 0;
      else out_marks[ch] <= out_marks[ch] + int'(m_rd_valid[ch] && m_rd_ready[ch] && m_rd_cell[ch]) -
          int'(cell_done[ch*DONE_W+:DONE_W]);
    end
  end

  always_comb begin
    marks_out = 0;
    for (int ch = 0; ch < CHANNELS; ch++) if (out_marks[ch] != 0) marks_out = 1;
  end

  always @(posedge clk) begin
    if (rst || !init_done || free_cells != CELLS || occupancy != '0 || marks_out ||
        cell_done != '0 || cell_done_reg != '0)
      idle_cycles <= 0;
    else if (idle_cycles < IDLE_SETTLE) idle_cycles <= idle_cycles + 1;
  end

  // At the end of a test with the buffer and the prefetch fifos empty, every
  // mark has come back finished and every port count is back to zero.
  final begin
    if (init_done && free_cells == CELLS && occupancy == '0) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        a_marks_back_at_end :
        assert (out_marks[ch] == 0)
        else $error("ol_buf: channel %0d ends with %0d cell marks not finished", ch, out_marks[ch]);
      end
      for (int p = 0; p < `OL_PORTS; p++) begin
        a_port_cells_zero_at_end :
        assert (port_cells[p*`OL_CELL_CNT_W+:`OL_CELL_CNT_W] == '0)
        else $error("ol_buf: port %0d ends with %0d cells in use", p,
                    port_cells[p*`OL_CELL_CNT_W+:`OL_CELL_CNT_W]);
      end
    end
  end

  // a transmitter finishes only cells whose marks it was given
  genvar mc;
  generate
    for (mc = 0; mc < CHANNELS; mc = mc + 1) begin : g_marks
      a_done_after_mark :
      assert property (@(posedge clk) disable iff (rst)
          out_marks[mc] >= int'(cell_done[mc*DONE_W+:DONE_W]));
    end
  endgenerate

  // cells leaving each channel's count, drained or finished by the transmitter
  int leave[CHANNELS];

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      leave[ch] = int'(cell_drained[ch]) + int'(cell_done_reg[ch*DONE_W+:DONE_W]);
    end
  end

  // Cells that each channel has handed to the read counts and not yet let
  // go. A cut-through copy can let a cell go just before it hands it on.
  integer held[CHANNELS];

  always @(posedge clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (rst) held[ch] <= 0;
      else held[ch] <= held[ch] + int'(done_grant[ch]) - leave[ch];
    end
  end

  // A copy's head cell counts from its answer, which can come before the
  // cell is taken. Answers and head records pair in order per context, so
  // the answers still waiting for their head record give the copies whose
  // head cell may not be in use yet.
  typedef bit [`OL_PORTS-1:0] port_map_t;
  port_map_t unheaded_maps[CTXS][$];
  int heads_ahead[CTXS];
  int unheaded[`OL_PORTS];

  always @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < CTXS; c++) begin
        unheaded_maps[c].delete();
        heads_ahead[c] = 0;
      end
      for (int p = 0; p < `OL_PORTS; p++) unheaded[p] = 0;
    end else begin
      if (s_ans_valid) begin
        automatic int c = int'(s_ans[`OL_ANS_CTX]);
        if (heads_ahead[c] > 0) begin
          heads_ahead[c]--;
        end else begin
          unheaded_maps[c].push_back(s_ans[`OL_ANS_MAP]);
          for (int p = 0; p < `OL_PORTS; p++) unheaded[p] += int'(s_ans[`OL_ANS_MAP] >> p) & 1;
        end
      end
      if (m_head_valid) begin
        automatic int c = int'(m_head[`OL_HEAD_CTX]);
        if (unheaded_maps[c].size() != 0) begin
          automatic port_map_t map = unheaded_maps[c].pop_front();
          for (int p = 0; p < `OL_PORTS; p++) unheaded[p] -= int'(map[p]);
        end else begin
          heads_ahead[c]++;
        end
      end
    end
  end

  // Further cells taken before the answer are added to their ports by a
  // job of their context, a few cycles after it. The head cell is left out.
  int early_owed[`OL_PORTS];

  always_comb begin
    for (int p = 0; p < `OL_PORTS; p++) begin
      early_owed[p] = 0;
      for (int c = 0; c < CTXS; c++) begin
        if (drain_req[c] && !drain_zero[c] && drain_map[c*`OL_PORTS+p]) begin
          early_owed[p] += int'(drain_count[c*`OL_COUNT_W+:`OL_COUNT_W]) - 1;
        end
      end
      if (add_valid && add_map[p]) early_owed[p] += int'(add_cells) - 1;
    end
  end

  genvar e;
  generate
    for (e = 0; e < `OL_PORTS; e = e + 1) begin : g_port
      wire [`OL_CELL_CNT_W-1:0] cells = port_cells[e*`OL_CELL_CNT_W+:`OL_CELL_CNT_W];
      int leaving;
      int finishing;

      always_comb begin
        leaving = leave[2*e] + leave[2*e+1];
        finishing = out_marks[2*e] + out_marks[2*e+1] + int'(cell_done_reg[2*e*DONE_W+:DONE_W]) +
            int'(cell_done_reg[(2*e+1)*DONE_W+:DONE_W]);
      end

      a_port_cells_not_negative :
      assert property (@(posedge clk) disable iff (rst) int'(cells) >= leaving);

      // Never above the cells in use, the cells freed while their words wait
      // in the port's fifos, and the head cells of answered copies not yet
      // taken. A cell not yet handed to the read counts is still in use.
      a_port_cells_in_use :
      assert property (@(posedge clk) disable iff (rst)
          int'(cells) <= used_count + held[2*e] + held[2*e+1] + unheaded[e]);

      // A cell stays counted while the word carrying its mark waits in a
      // prefetch fifo or in the transmitter, and until the finished report has
      // reached the count, so a stopped or held transmitter's words are
      // counted until they are sent or dropped.
      a_port_cells_waiting :
      assert property (@(posedge clk) disable iff (rst)
          int'(cells) + early_owed[e] >= g_rd[2*e].u_rd.u_ol_buf_rd_chk.waiting +
          g_rd[2*e+1].u_rd.u_ol_buf_rd_chk.waiting + finishing);

      a_port_cells_range :
      assert property (@(posedge clk) disable iff (rst)
          port_cells[e*`OL_CELL_CNT_W+:`OL_CELL_CNT_W] <= CELLS);

      // admission refuses best-effort copies on this count, so a drift would
      // drop frames silently
      a_port_cells_zero_when_idle :
      assert property (@(posedge clk) disable iff (rst)
          idle_cycles >= IDLE_SETTLE |-> port_cells[e*`OL_CELL_CNT_W+:`OL_CELL_CNT_W] == '0);
    end
  endgenerate

  // prefetch fifos and read data handshake
  genvar ch;
  generate
    for (ch = 0; ch < CHANNELS; ch = ch + 1) begin : g_channel
      wire [4:0] level = m_rd_level[ch*5+:5];
      wire [5:0] occupied = occupancy[ch*6+:6];
      wire valid = m_rd_valid[ch];
      wire [`OL_DW_W-1:0] word = m_rd[ch*`OL_DW_W+:`OL_DW_W];
      wire [`OL_DESC_W-1:0] desc = m_rd_desc[ch*`OL_DESC_W+:`OL_DESC_W];

      a_level_range :
      assert property (@(posedge clk) disable iff (rst) level <= FIFO_DEPTH);

      a_reserved_range :
      assert property (@(posedge clk) disable iff (rst) occupied <= FIFO_DEPTH);

      a_valid_level :
      assert property (@(posedge clk) disable iff (rst) valid == (level != 0));

      // frame structure
      reg in_frame;
      always @(posedge clk) begin
        if (rst) begin
          in_frame <= 1'b0;
        end else if (valid && m_rd_ready[ch]) begin
          in_frame <= !word[`OL_DW_END];
        end
      end

      // offer held until taken, descriptor held for the whole frame
      reg hold_reg;
      reg frame_reg;
      reg [`OL_DW_W-1:0] word_reg;
      reg [`OL_DESC_W-1:0] desc_reg;

      always @(posedge clk) begin
        if (rst) begin
          hold_reg  <= 1'b0;
          frame_reg <= 1'b0;
        end else begin
          if (hold_reg) begin
            a_rd_holds :
            assert (valid && word == word_reg && desc == desc_reg)
            else $error("ol_buf: read data of channel %0d changed while not taken", ch);
          end
          if (frame_reg) begin
            a_desc_whole_frame :
            assert (desc == desc_reg)
            else $error("ol_buf: descriptor of channel %0d changed inside a frame", ch);
          end
          hold_reg <= valid && !m_rd_ready[ch];
          frame_reg <= (in_frame || (valid && m_rd_ready[ch])) &&
              !(valid && m_rd_ready[ch] && word[`OL_DW_END]);
        end
        word_reg <= word;
        desc_reg <= desc;
      end

      a_word_count :
      assert property (@(posedge clk) disable iff (rst)
          valid |-> word[`OL_DW_CNT] <= 4'd8 && (word[`OL_DW_END] || word[`OL_DW_CNT] == 4'd8));

      a_bad_only_at_end :
      assert property (@(posedge clk) disable iff (rst)
          valid && word[`OL_DW_BAD] |-> word[`OL_DW_END]);

      a_start_between_frames :
      assert property (@(posedge clk) disable iff (rst) valid |-> word[`OL_DW_START] == !in_frame);

      a_no_ready_in_reset :
      assert property (@(posedge clk) rst ##1 rst |-> !valid && !s_desc_ready[ch]);
    end
  endgenerate

  // Read slot: one grant, to a requesting channel of the slot's port. Only
  // the channel on the line can run dry. The preemptable one gets the slot
  // when it is sending with fewer than eight words and the express frame is
  // not on the line, else express does.
  localparam DRY_WORDS = 8;

  a_read_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(rd_grant));

  genvar p;
  generate
    for (p = 0; p < `OL_PORTS; p = p + 1) begin : g_slot
      wire [5:0] preempt_occ = occupancy[(2*p+1)*6+:6];
      wire slot = !phase_reg && half_hot_reg[p];
      wire preempt_dry = sending[2*p+1] && !on_line[2*p] && preempt_occ < DRY_WORDS;

      a_grant_in_slot :
      assert property (@(posedge clk) disable iff (rst)
          rd_grant[2*p+:2] != 2'b00 |-> slot && (rd_grant[2*p+:2] & ~rd_req[2*p+:2]) == 2'b00);

      a_slot_used :
      assert property (@(posedge clk) disable iff (rst)
          slot && rd_req[2*p+:2] != 2'b00 |-> rd_grant[2*p+:2] != 2'b00);

      // an express frame that is not on the line never takes the slot from a
      // preemptable frame about to run dry
      a_preempt_when_dry :
      assert property (@(posedge clk) disable iff (rst)
          slot && rd_req[2*p+1] && (!rd_req[2*p] || preempt_dry) |-> rd_grant[2*p+1]);

      // an express frame on the line is never passed over
      a_express_otherwise :
      assert property (@(posedge clk) disable iff (rst)
          slot && rd_req[2*p] && !(rd_req[2*p+1] && preempt_dry) |-> rd_grant[2*p]);

      a_express_on_line_first :
      assert property (@(posedge clk) disable iff (rst)
          slot && rd_req[2*p] && on_line[2*p] |-> rd_grant[2*p]);
    end
  endgenerate

  // exactly one head and one end record per started frame, in order per context
  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      localparam integer PORT = (c == `OL_HOST_CTX) ? `OL_HOST_PORT : c / 2;
      wire [`OL_DW_W-1:0] word = s_dw[PORT*`OL_DW_W+:`OL_DW_W];
      wire start = s_dw_valid[PORT] && word[`OL_DW_START] &&
          ((c == `OL_HOST_CTX) || (word[`OL_DW_PCTX] == c[0]));
      wire head = m_head_valid && (m_head[`OL_HEAD_CTX] == c);
      wire tail = m_end_valid && (m_end[`OL_END_CTX] == c);

      integer starts;
      integer heads;
      integer ends;

      always @(posedge clk) begin
        if (rst) begin
          starts <= 0;
          heads  <= 0;
          ends   <= 0;
        end else begin
          starts <= starts + start;
          heads  <= heads + head;
          ends   <= ends + tail;
        end
      end

      a_head_after_start :
      assert property (@(posedge clk) disable iff (rst) heads <= starts);

      a_end_after_head :
      assert property (@(posedge clk) disable iff (rst) ends <= heads);

      a_frames_progress :
      assert property (@(posedge clk) disable iff (rst) starts - ends <= MAX_OPEN_FRAMES);

      // end record names the head of the oldest open frame
      reg [`OL_CELL_W-1:0] head_fifo[0:MAX_OPEN_FRAMES-1];
      always @(posedge clk) begin
        if (head) begin
          head_fifo[heads%MAX_OPEN_FRAMES] <= m_head[`OL_HEAD_CELL];
        end
      end

      a_end_names_head :
      assert property (@(posedge clk) disable iff (rst)
          tail && !head |-> m_end[`OL_END_CELL] == head_fifo[ends%MAX_OPEN_FRAMES]);
    end
  endgenerate


  // Order behind an ended preemptable frame. On a line port, the end record
  // of an express frame comes after the end record of every preemptable frame
  // whose end word entered before the express frame's start word. Its head
  // record carries after_pre exactly when such a frame had not had its final
  // cell decided by three cycles before the record, and always when its end
  // record has not been sent yet.
  localparam LINE = `OL_LINE_PORTS;
  // A preemptable frame with an express frame behind it has its final cell
  // decided within 18 wheel turns of its end word. Its at most three cells
  // yield only to the at most three express cells then staged and to complete
  // express cells, which come at most once in 27 cycles at 10 Gb/s.
  localparam MARK_BOUND = 18 * 18 + 2;

  int pre_ends[LINE];
  int pre_closes[LINE];
  int pre_recs[LINE];
  int close_hist[LINE][3];
  int express_starts[LINE];
  int express_heads[LINE];
  int express_ends[LINE];
  int express_target[LINE][int];
  longint pre_end_at[LINE][int];
  longint order_now;

  always @(posedge clk) begin
    if (rst) begin
      order_now = 0;
      for (int p = 0; p < LINE; p++) begin
        pre_ends[p] = 0;
        pre_closes[p] = 0;
        pre_recs[p] = 0;
        express_starts[p] = 0;
        express_heads[p] = 0;
        express_ends[p] = 0;
        for (int i = 0; i < 3; i++) close_hist[p][i] = 0;
        express_target[p].delete();
        pre_end_at[p].delete();
      end
    end else begin
      order_now++;
      for (int p = 0; p < LINE; p++) begin
        automatic logic [`OL_DW_W-1:0] word = s_dw[p*`OL_DW_W+:`OL_DW_W];
        automatic bit pre_word = s_dw_valid[p] && word[`OL_DW_PCTX];
        automatic bit express_start = s_dw_valid[p] && !word[`OL_DW_PCTX] && word[`OL_DW_START];
        automatic bit head = m_head_valid && m_head[`OL_HEAD_CTX] == 2 * p;
        automatic bit tail = m_end_valid && m_end[`OL_END_CTX] == 2 * p;
        automatic bit close = ack_valid[2*p+1] && ack_pop && cand_final[2*p+1];

        if (express_start) begin
          express_target[p][express_starts[p]] = pre_ends[p];
          express_starts[p]++;
        end

        if (head) begin
          automatic int target = express_target[p][express_heads[p]];
          automatic bit after = m_head[`OL_HEAD_AFTER_PRE];
          a_after_pre_needed :
          assert (after || pre_recs[p] >= target)
          else
            $error(
                "ol_buf: port %0d express head record without after_pre before %0d preemptable end records",
                p,
                target - pre_recs[p]
            );
          a_after_pre_exact :
          assert (after == (close_hist[p][2] < target))
          else
            $error(
                "ol_buf: port %0d express head record after_pre %0d, %0d of %0d preemptable frames closed",
                p,
                after,
                close_hist[p][2],
                target
            );
          express_heads[p]++;
        end

        if (tail) begin
          automatic int target = express_target[p][express_ends[p]];
          a_end_after_ended_preemptable :
          assert (pre_recs[p] >= target)
          else
            $error(
                "ol_buf: port %0d express end record before the end record of a preemptable frame that ended first",
                p
            );
          express_target[p].delete(express_ends[p]);
          express_ends[p]++;
        end

        // a mark lasts only until the preemptable frame's final cell is decided
        if (close) begin
          automatic int last = express_starts[p] - 1;
          if (express_target[p].exists(last) && express_target[p][last] > pre_closes[p]) begin
            a_mark_clears :
            assert (order_now - pre_end_at[p][pre_closes[p]] <= MARK_BOUND)
            else
              $error(
                  "ol_buf: port %0d preemptable frame closed %0d cycles after its end word, with an express frame behind it",
                  p,
                  order_now - pre_end_at[p][pre_closes[p]]
              );
          end
          pre_end_at[p].delete(pre_closes[p]);
        end

        if (pre_word && word[`OL_DW_END]) begin
          pre_end_at[p][pre_ends[p]] = order_now;
          pre_ends[p]++;
        end
        if (m_end_valid && m_end[`OL_END_CTX] == 2 * p + 1) pre_recs[p]++;
        if (close) pre_closes[p]++;

        // ended frames whose final cell is still staged, at most one a staging cell
        a_ended_staged :
        assert (pre_ends[p] - pre_closes[p] inside {[0 : 3]})
        else
          $error(
              "ol_buf: port %0d preemptable context holds %0d ended frames",
              p,
              pre_ends[p] - pre_closes[p]
          );

        close_hist[p][2] = close_hist[p][1];
        close_hist[p][1] = close_hist[p][0];
        close_hist[p][0] = pre_closes[p];
      end
    end
  end

  a_after_pre_express_only :
  assert property (@(posedge clk) disable iff (rst)
      m_head_valid && m_head[`OL_HEAD_AFTER_PRE] |->
      m_head[`OL_HEAD_CTX] < 2 * LINE && !m_head[0]);

  // a head record that comes with its own end record is never after_pre, so
  // queue management never has to move copies held at the head to that end
  a_after_pre_not_final :
  assert property (@(posedge clk) disable iff (rst)
      m_head_valid && m_end_valid |-> !m_head[`OL_HEAD_AFTER_PRE]);

  c_after_pre :
  cover property (@(posedge clk) disable iff (rst) m_head_valid && m_head[`OL_HEAD_AFTER_PRE]);

endmodule
