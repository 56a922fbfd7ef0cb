`include "ol_defs.vh"

module ol_qm_chk (
    input logic                                          clk,
    input logic                                          rst,
    input logic                                          init_done,
    input logic                                          s_fwd_valid,
    input logic                                          s_fwd_ready,
    input logic [                         `OL_FWD_W-1:0] s_fwd,
    input logic                                          s_head_valid,
    input logic [                        `OL_HEAD_W-1:0] s_head,
    input logic                                          s_end_valid,
    input logic [                         `OL_END_W-1:0] s_end,
    input logic                                          m_ans_valid,
    input logic [                         `OL_ANS_W-1:0] m_ans,
    input logic [                         `OL_PORTS-1:0] adm_drop_event,
    input logic [                         `OL_PORTS-1:0] adm_prot_event,
    input logic [                         `OL_PORTS-1:0] m_desc_valid,
    input logic [                         `OL_PORTS-1:0] m_desc_pch,
    input logic [              `OL_PORTS*`OL_DESC_W-1:0] m_desc,
    input logic [                       2*`OL_PORTS-1:0] m_desc_ready,
    input logic                                          q_valid_reg,
    input logic                                          q_go,
    input logic [                         `OL_FWD_W-1:0] q_fwd_reg,
    input logic                                          q_head_known,
    input logic                                          q_end_known,
    input logic                                          q_list_room,
    input logic [                         `OL_PORTS-1:0] q_accept,
    input logic [                       `OL_PORTS*4-1:0] enq_levels,
    input logic                                          head_valid_reg,
    input logic [                        `OL_HEAD_W-1:0] head_reg,
    input logic                                          end_valid_reg,
    input logic [                         `OL_END_W-1:0] end_reg,
    input logic                                          head_meets_request,
    input logic                                          end_meets_request,
    input logic                                          head_takes_list,
    input logic                                          head_waits,
    input logic                                          end_takes_list,
    input logic                                          end_waits,
    input logic [                          `OL_CTXS-1:0] head_ready,
    input logic [                          `OL_CTXS-1:0] end_ready,
    input logic [                         `OL_PORTS-1:0] push_record_valid,
    input logic [`OL_PORTS*(`OL_DESC_W+`OL_CLASS_W)-1:0] push_record,
    input logic [                         `OL_PORTS-1:0] push_request_valid,
    input logic [`OL_PORTS*(`OL_DESC_W+`OL_CLASS_W)-1:0] push_request,
    input logic [                    `OL_LINE_PORTS-1:0] mm_active,
    input logic [        `OL_LINE_PORTS*`OL_CLASSES-1:0] cfg_pre_mask,
    input logic [                         `OL_PORTS-1:0] cfg_flush,
    input logic [                         `OL_PORTS-1:0] h_held,
    input logic [                         `OL_PORTS-1:0] q_hold
);

  localparam int CTXS = `OL_CTXS;
  localparam int PORTS = `OL_PORTS;
  localparam int ENQ_W = `OL_DESC_W + `OL_CLASS_W;
  localparam int ENQ_ROOM_LEVEL = 3;
  // a wheel turn plus the receive hold-back at the lowest rate
  localparam int CT_HEAD_WAIT = 64;
  // request decided at most this many cycles after it is taken
  localparam int DECIDE_WAIT = 6;

  wire [`OL_CTX_W-1:0] q_ctx = q_fwd_reg[`OL_CLS_CTX];
  wire [`OL_CTX_W-1:0] head_ctx = head_reg[`OL_HEAD_CTX];
  wire [`OL_CTX_W-1:0] end_ctx = end_reg[`OL_END_CTX];
  wire [PORTS-1:0] q_map = q_fwd_reg[`OL_CLS_MAP] & {PORTS{q_fwd_reg[`OL_FWD_PASS]}};

  // copies sent preemptable on an active port are never cut through
  logic [PORTS-1:0] q_pre;
  always_comb begin
    q_pre = '0;
    for (int e = 0; e < `OL_LINE_PORTS; e++)
    q_pre[e] = mm_active[e] && cfg_pre_mask[`OL_CLASSES*e+q_fwd_reg[`OL_CLS_CLASS]];
  end

  logic [PORTS-1:0] enq_full;
  always_comb begin
    for (int e = 0; e < PORTS; e++) enq_full[e] = enq_levels[e*4+:4] > ENQ_ROOM_LEVEL;
  end

  // request handshake
  a_fwd_holds :
  assert property (@(posedge clk) disable iff (rst) s_fwd_valid && !s_fwd_ready |=>
      s_fwd_valid && $stable(
      s_fwd
  ));

  a_no_ready_before_init :
  assert property (@(posedge clk) !init_done |-> !s_fwd_ready);

  a_head_ctx_range :
  assert property (@(posedge clk) disable iff (rst) s_head_valid |-> s_head[`OL_HEAD_CTX] < CTXS);

  a_end_ctx_range :
  assert property (@(posedge clk) disable iff (rst) s_end_valid |-> s_end[`OL_END_CTX] < CTXS);

  a_fwd_ctx_range :
  assert property (@(posedge clk) disable iff (rst) s_fwd_valid |-> s_fwd[`OL_CLS_CTX] < CTXS);

  // records of one cycle come from one commit
  a_records_one_commit :
  assert property (@(posedge clk) disable iff (rst) s_head_valid && s_end_valid |->
      s_head[`OL_HEAD_CTX] == s_end[`OL_END_CTX] &&
      s_head[`OL_HEAD_CELL] == s_end[`OL_END_CELL]);

  // after_pre comes only on a head record of a line port's express context,
  // never with its own end record, which could not release held copies
  a_after_pre_express :
  assert property (@(posedge clk) disable iff (rst) s_head_valid && s_head[`OL_HEAD_AFTER_PRE] |->
      s_head[`OL_HEAD_CTX] < 2 * `OL_LINE_PORTS && !s_head[0] && !s_end_valid);

  // one answer per request, in the cycle after its decision
  a_answer_follows_decision :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> m_ans_valid == $past(q_go));

  a_answer_ctx :
  assert property (@(posedge clk) disable iff (rst) $past(
      q_go
  ) |-> m_ans[`OL_ANS_CTX] == $past(
      q_ctx
  ) && m_ans[`OL_ANS_MAP] == $past(
      q_accept
  ));

  a_fanout_popcount :
  assert property (@(posedge clk) disable iff (rst) m_ans_valid |->
      m_ans[`OL_ANS_FANOUT] == $countones(
      m_ans[`OL_ANS_MAP]
  ));

  a_accept_within_map :
  assert property (@(posedge clk) disable iff (rst) q_go |->
      (q_accept & ~q_fwd_reg[`OL_CLS_MAP]) == 0 &&
      (q_fwd_reg[`OL_FWD_PASS] || q_accept == 0));

  a_drop_only_refused :
  assert property (@(posedge clk) disable iff (rst) $past(
      q_go
  ) |-> (adm_drop_event & (m_ans[`OL_ANS_MAP] | ~$past(
      q_fwd_reg[`OL_CLS_MAP]
  ))) == 0);

  // protected drops are the refused copies of stream table hits
  a_prot_drops :
  assert property (@(posedge clk) disable iff (rst) $past(
      q_go
  ) |-> adm_prot_event == (adm_drop_event & {`OL_PORTS{$past(
      q_fwd_reg[`OL_CLS_HIT]
  )}}));

  a_no_prot_without_answer :
  assert property (@(posedge clk) disable iff (rst) !m_ans_valid |-> adm_prot_event == 0);

  a_no_drop_without_answer :
  assert property (@(posedge clk) disable iff (rst) !m_ans_valid |-> adm_drop_event == 0);

  int requests;
  int answers;

  always @(posedge clk) begin
    if (rst) begin
      requests <= 0;
      answers  <= 0;
    end else begin
      requests <= requests + int'(s_fwd_valid && s_fwd_ready);
      answers  <= answers + int'(m_ans_valid);
    end
  end

  a_answers_behind_requests :
  assert property (@(posedge clk) disable iff (rst) requests - answers inside {[0 : 2]});

  // the request path waits only for enqueue room or a full list, never for
  // a head record, and it is decided promptly
  a_no_head_stall :
  assert property (@(posedge clk) disable iff (rst) q_valid_reg && (q_map & enq_full) == 0 &&
      (q_end_known || q_list_room) |-> q_go);

  a_decided_promptly :
  assert property (@(posedge clk) disable iff (rst) q_valid_reg |-> ##[0:DECIDE_WAIT] q_go);

  // records are never lost
  a_head_kept :
  assert property (@(posedge clk) disable iff (rst) head_waits |-> head_ready[head_ctx]);

  a_end_kept :
  assert property (@(posedge clk) disable iff (rst) end_waits |-> end_ready[end_ctx]);

  a_head_one_use :
  assert property (@(posedge clk) disable iff (rst) head_valid_reg |-> $onehot(
      {head_takes_list, head_waits, q_go && head_meets_request}
  ));

  a_end_one_use :
  assert property (@(posedge clk) disable iff (rst) end_valid_reg |-> $onehot(
      {end_takes_list, end_waits, q_go && end_meets_request}
  ));

  // frame model, matched by order per context at the record stage
  typedef struct {
    bit                      head_seen;
    bit                      end_seen;
    bit                      decided;
    longint                  t_head;
    longint                  t_end;
    longint                  t_dec;
    logic [`OL_CELL_W-1:0]   head_cell;
    logic [`OL_CELL_W-1:0]   end_cell;
    bit                      bad;
    logic [`OL_LEN_W-1:0]    len;
    bit                      end_at_dec;
    logic [PORTS-1:0]        ct_map;
    logic [PORTS-1:0]        accept;
    bit                      after;
    logic [PORTS-1:0]        held;
    logic [`OL_FWD_W-1:0]    fwd;
    logic [`OL_FANOUT_W-1:0] fanout;
    int                      left;
  } frame_t;

  frame_t book[longint];
  int heads_in[CTXS];
  int ends_in[CTXS];
  int heads[CTXS];
  int ends[CTXS];
  int decided[CTXS];
  int expect_copy[CTXS][PORTS][$];
  longint now;

  function automatic longint key(int ctx, int frame);
    return longint'(frame) * 32 + ctx;
  endfunction

  function automatic logic [`OL_QUEUE_W-1:0] queue_of(logic [`OL_FWD_W-1:0] r);
    return r[`OL_CLS_SQ_VALID] ? `OL_QUEUE_W'(r[`OL_CLS_SQ]) + `OL_CLASSES :
        `OL_QUEUE_W'(r[`OL_CLS_CLASS]);
  endfunction

  // Store-and-forward copies of one queue that wait in the list of the
  // preemptable context of a line port at the start of the cycle: frames
  // decided before it whose end record had not come before it.
  int ends_start[CTXS];
  int decided_start[CTXS];

  function automatic logic [PORTS-1:0] waiting_copies(int port, logic [`OL_QUEUE_W-1:0] queue);
    int c = 2 * port + 1;
    logic [PORTS-1:0] map = '0;
    for (int n = ends_start[c]; n < decided_start[c]; n++) begin
      automatic longint k = key(c, n);
      if (book.exists(k) && queue_of(book[k].fwd) == queue) map |= book[k].accept & ~book[k].ct_map;
    end
    return map;
  endfunction

  function automatic void retire(int ctx, int frame);
    longint k = key(ctx, frame);
    if (book.exists(k) && book[k].decided && book[k].end_seen && book[k].left == 0) book.delete(k);
  endfunction

  task automatic check_push(int e, logic [ENQ_W-1:0] word, string source);
    logic [`OL_DESC_W-1:0] d = word[`OL_DESC_W-1:0];
    int ctx = int'(d[`OL_DESC_CTX]);
    int frame;
    longint k;
    frame_t f;
    logic [`OL_FWD_W-1:0] r;
    logic [PORTS-1:0] rm;
    logic [1:0] op;
    logic [`OL_QUEUE_W-1:0] queue;
    longint due;
    bit ct;
    if (ctx >= CTXS || expect_copy[ctx][e].size() == 0) begin
      a_copy_expected :
      assert (0)
      else $error("ol_qm: port %0d got an unexpected %s copy of context %0d", e, source, ctx);
      return;
    end
    frame = expect_copy[ctx][e].pop_front();
    k = key(ctx, frame);
    f = book[k];
    r = f.fwd;
    rm = r[`OL_CLS_RM_MAP];
    op = rm[e] ? `OL_RTAG_REMOVE : (r[`OL_CLS_GEN] ? `OL_RTAG_INSERT : `OL_RTAG_NONE);
    queue = queue_of(r);
    ct = f.ct_map[e] && !f.end_at_dec && !f.held[e];
    due = ct ? (f.t_head > f.t_dec ? f.t_head : f.t_dec) : (f.t_end > f.t_dec ? f.t_end : f.t_dec);
    a_copy_head_known :
    assert (f.head_seen && d[`OL_DESC_HEAD] == f.head_cell)
    else
      $error(
          "ol_qm: port %0d context %0d frame %0d head cell %0d, head record %0d",
          e,
          ctx,
          frame,
          d[`OL_DESC_HEAD],
          f.head_cell
      );
    a_copy_kind :
    assert (d[`OL_DESC_CT] == ct)
    else
      $error(
          "ol_qm: port %0d context %0d frame %0d cut-through bit %0d", e, ctx, frame, d[`OL_DESC_CT]
      );
    if (!ct) begin
      a_stored_copy_complete :
      assert (f.end_seen && d[`OL_DESC_LEN] == f.len && d[`OL_DESC_BAD] == f.bad)
      else
        $error("ol_qm: port %0d context %0d frame %0d stored copy without its end", e, ctx, frame);
      a_end_matches_head :
      assert (f.end_cell == f.head_cell)
      else
        $error(
            "ol_qm: context %0d frame %0d end cell %0d, head cell %0d",
            ctx,
            frame,
            f.end_cell,
            f.head_cell
        );
    end
    a_copy_fields :
    assert (d[`OL_DESC_QUEUE] == queue && d[`OL_DESC_TAGGED] == r[`OL_CLS_TAGGED] &&
            d[`OL_DESC_SEQ] == r[`OL_FWD_SEQ] && d[`OL_DESC_RTAG_OP] == op &&
            d[`OL_DESC_FANOUT] == f.fanout &&
            d[`OL_DESC_SRC] == (ctx == `OL_HOST_CTX ? `OL_HOST_PORT : ctx / 2) &&
            word[ENQ_W-1:`OL_DESC_W] == r[`OL_CLS_CLASS])
    else $error("ol_qm: port %0d context %0d frame %0d descriptor fields %h", e, ctx, frame, word);
    a_copy_on_time :
    assert (now == due)
    else
      $error(
          "ol_qm: port %0d context %0d frame %0d enqueued at %0d, due at %0d",
          e,
          ctx,
          frame,
          now,
          due
      );
    book[k].left--;
    retire(ctx, frame);
  endtask

  always @(posedge clk) begin
    if (rst) begin
      book.delete();
      now <= 0;
      for (int c = 0; c < CTXS; c++) begin
        heads_in[c] = 0;
        ends_in[c] = 0;
        heads[c] = 0;
        ends[c] = 0;
        decided[c] = 0;
        for (int e = 0; e < PORTS; e++) expect_copy[c][e].delete();
      end
    end else begin
      now <= now + 1;
      for (int c = 0; c < CTXS; c++) begin
        ends_start[c] = ends[c];
        decided_start[c] = decided[c];
      end

      // record order from the buffer: a head follows the end of the frame
      // before, and an end follows its own head
      if (s_head_valid) begin
        a_head_after_previous_end :
        assert (heads_in[s_head[`OL_HEAD_CTX]] == ends_in[s_head[`OL_HEAD_CTX]])
        else
          $error(
              "ol_qm: head record of context %0d before the end of its previous frame",
              s_head[`OL_HEAD_CTX]
          );
        heads_in[s_head[`OL_HEAD_CTX]]++;
      end
      if (s_end_valid) begin
        a_end_after_head :
        assert (ends_in[s_end[`OL_END_CTX]] < heads_in[s_end[`OL_END_CTX]])
        else $error("ol_qm: end record of context %0d before its head", s_end[`OL_END_CTX]);
        ends_in[s_end[`OL_END_CTX]]++;
      end

      // records at the stage where they are used
      if (head_valid_reg) begin
        automatic longint k = key(head_ctx, heads[head_ctx]);
        book[k].head_seen = 1;
        book[k].t_head = now;
        book[k].head_cell = head_reg[`OL_HEAD_CELL];
        book[k].after = head_reg[`OL_HEAD_AFTER_PRE];
        // a head record that releases a decided frame holds back its copies
        // behind the waiting preemptable copies of the same queue
        if (book[k].decided && book[k].after)
          book[k].held = book[k].ct_map & waiting_copies(head_ctx / 2, queue_of(book[k].fwd));
        heads[head_ctx]++;
      end
      if (end_valid_reg) begin
        automatic longint k = key(end_ctx, ends[end_ctx]);
        book[k].end_seen = 1;
        book[k].t_end = now;
        book[k].end_cell = end_reg[`OL_END_CELL];
        book[k].bad = end_reg[`OL_END_BAD];
        book[k].len = end_reg[`OL_END_LEN];
        ends[end_ctx]++;
        retire(end_ctx, ends[end_ctx] - 1);
      end

      // decision
      if (q_go) begin
        automatic int n = decided[q_ctx];
        automatic longint k = key(q_ctx, n);
        a_head_known_matches :
        assert (q_head_known == (heads[q_ctx] > n))
        else
          $error(
              "ol_qm: context %0d frame %0d head known %0d, model %0d",
              q_ctx,
              n,
              q_head_known,
              heads[q_ctx] > n
          );
        a_end_known_matches :
        assert (q_end_known == (ends[q_ctx] > n))
        else
          $error(
              "ol_qm: context %0d frame %0d end known %0d, model %0d",
              q_ctx,
              n,
              q_end_known,
              ends[q_ctx] > n
          );
        book[k].decided = 1;
        book[k].t_dec = now;
        book[k].end_at_dec = ends[q_ctx] > n;
        book[k].ct_map = q_accept & q_fwd_reg[`OL_CLS_CT_MAP] & ~q_pre;
        book[k].accept = q_accept;
        book[k].fwd = q_fwd_reg;
        book[k].fanout = `OL_FANOUT_W'($countones(q_accept));
        book[k].left = $countones(q_accept);
        book[k].held = '0;
        if (book[k].head_seen && book[k].after && !book[k].end_at_dec)
          book[k].held = book[k].ct_map & waiting_copies(q_ctx / 2, queue_of(q_fwd_reg));
        for (int e = 0; e < PORTS; e++) if (q_accept[e]) expect_copy[q_ctx][e].push_back(n);
        decided[q_ctx]++;
      end

      // copies into the port queues, record copies ahead of request copies
      for (int e = 0; e < PORTS; e++) begin
        if (push_record_valid[e]) check_push(e, push_record[e*ENQ_W+:ENQ_W], "record");
        if (push_request_valid[e]) check_push(e, push_request[e*ENQ_W+:ENQ_W], "request");
      end

      // copies still waiting: none overdue, cut-through heads in bound
      for (int c = 0; c < CTXS; c++) begin
        for (int n = heads[c]; n < decided[c]; n++) begin
          automatic longint k = key(c, n);
          a_ct_head_wait :
          assert (book[k].ct_map == 0 || now - book[k].t_dec < CT_HEAD_WAIT)
          else
            $error(
                "ol_qm: context %0d frame %0d cut-through copies wait %0d cycles for the head",
                c,
                n,
                now - book[k].t_dec
            );
        end
        for (int e = 0; e < PORTS; e++) begin
          if (expect_copy[c][e].size() != 0) begin
            automatic longint k = key(c, expect_copy[c][e][0]);
            automatic bit ct = book[k].ct_map[e] && !book[k].end_at_dec && !book[k].held[e];
            automatic bit known = ct ? book[k].head_seen : book[k].end_seen;
            automatic longint due = ct ? book[k].t_head : book[k].t_end;
            a_copy_overdue :
            assert (!(known && now >= (due > book[k].t_dec ? due : book[k].t_dec)))
            else
              $error(
                  "ol_qm: port %0d context %0d frame %0d copy overdue", e, c, expect_copy[c][e][0]
              );
          end
        end
      end
    end
  end

  // A cut-through copy dequeued two or more cycles after its frame's end
  // record came in bad is marked bad, and only such a copy is.
  bit ended[`OL_CELLS];
  bit ended_bad[`OL_CELLS];
  longint ended_at[`OL_CELLS];
  logic [PORTS-1:0] desc_held;

  always @(posedge clk) begin
    if (rst) begin
      desc_held <= '0;
      for (int i = 0; i < `OL_CELLS; i++) begin
        ended[i] = 0;
        ended_bad[i] = 0;
        ended_at[i] = 0;
      end
    end else begin
      for (int e = 0; e < PORTS; e++) begin
        automatic logic [`OL_DESC_W-1:0] d = m_desc[e*`OL_DESC_W+:`OL_DESC_W];
        automatic int head = int'(d[`OL_DESC_HEAD]);
        if (m_desc_valid[e] && !desc_held[e] && d[`OL_DESC_CT]) begin
          a_ct_ended_bad_drained :
          assert (!(ended[head] && ended_bad[head] && now - ended_at[head] >= 2) || d[`OL_DESC_BAD])
          else
            $error(
                "ol_qm: port %0d cut-through copy of head cell %0d dequeued after its frame ended bad, not marked bad",
                e,
                head
            );
          a_ct_bad_ended_bad :
          assert (!d[`OL_DESC_BAD] || (ended[head] && (ended_bad[head] || cfg_flush[e])))
          else
            $error(
                "ol_qm: port %0d cut-through copy of head cell %0d marked bad before its frame ended bad",
                e,
                head
            );
        end
        desc_held[e] <= m_desc_valid[e] && !m_desc_ready[2*e+int'(m_desc_pch[e])];
      end
      if (s_head_valid) begin
        ended[s_head[`OL_HEAD_CELL]] = 0;
        ended_bad[s_head[`OL_HEAD_CELL]] = 0;
      end
      if (s_end_valid) begin
        ended[s_end[`OL_END_CELL]] = 1;
        ended_bad[s_end[`OL_END_CELL]] = s_end[`OL_END_BAD];
        ended_at[s_end[`OL_END_CELL]] = now;
      end
    end
  end

  logic ct_drained;
  always_comb begin
    ct_drained = 0;
    for (int e = 0; e < PORTS; e++)
    ct_drained |= m_desc_valid[e] && m_desc[e*`OL_DESC_W+`OL_DESC_CT] &&
        m_desc[e*`OL_DESC_W+`OL_DESC_BAD];
  end

  c_ct_copy_drained :
  cover property (@(posedge clk) disable iff (rst) ct_drained);

  c_request_before_head :
  cover property (@(posedge clk) disable iff (rst) q_go && !q_head_known &&
      (q_accept & q_fwd_reg[`OL_CLS_CT_MAP]) != 0);

  c_head_releases_copies :
  cover property (@(posedge clk) disable iff (rst) head_takes_list && push_record_valid != 0);

  c_head_and_end_release :
  cover property (@(posedge clk) disable iff (rst) head_takes_list && end_takes_list);

  c_end_before_request :
  cover property (@(posedge clk) disable iff (rst) q_go && q_end_known && !end_valid_reg);

  c_head_meets_request :
  cover property (@(posedge clk) disable iff (rst) q_go && head_meets_request);

  c_end_meets_request :
  cover property (@(posedge clk) disable iff (rst) q_go && end_meets_request);

  c_list_full :
  cover property (@(posedge clk) disable iff (rst) q_valid_reg && !q_end_known && !q_list_room);

  c_refused :
  cover property (@(posedge clk) disable iff (rst) adm_drop_event != 0);

  c_head_holds_copies :
  cover property (@(posedge clk) disable iff (rst) head_takes_list && h_held != 0);

  c_decision_holds_copies :
  cover property (@(posedge clk) disable iff (rst) q_go && q_head_known && !q_end_known &&
      (q_accept & q_fwd_reg[`OL_CLS_CT_MAP] & ~q_pre & q_hold) != 0);

  c_preemptable_stored :
  cover property (@(posedge clk) disable iff (rst) q_go &&
      (q_accept & q_fwd_reg[`OL_CLS_CT_MAP] & q_pre) != 0);

endmodule
