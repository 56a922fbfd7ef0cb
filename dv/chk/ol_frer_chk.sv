`include "ol_defs.vh"

module ol_frer_chk (
    input logic                           clk,
    input logic                           rst,
    input logic                           init_done,
    input logic                           s_cls_valid,
    input logic                           s_cls_ready,
    input logic [          `OL_CLS_W-1:0] s_cls,
    input logic [          `OL_PORTS-1:0] s_tag_valid,
    input logic [          `OL_PORTS-1:0] s_tag_ready,
    input logic [`OL_PORTS*`OL_TAG_W-1:0] s_tag,
    input logic                           m_fwd_valid,
    input logic                           m_fwd_ready,
    input logic [          `OL_FWD_W-1:0] m_fwd,
    input logic                           s_end_valid,
    input logic [          `OL_END_W-1:0] s_end,
    input logic                           s_cnt_valid,
    input logic                           s_cnt_ready,
    input logic [       `OL_STREAM_W-1:0] s_cnt_stream,
    input logic                           m_cnt_valid,
    input logic [                    3:0] out_level,
    input logic                           out_first_valid,
    input logic                           out_second_valid,
    input logic [                    4:0] event_level,
    input logic                           event_first_valid,
    input logic                           event_second_valid,
    input logic                           endq_push,
    input logic                           endq_ready,
    input logic                           d_valid,
    input logic [                    1:0] d_kind,
    input logic [       `OL_STREAM_W-1:0] d_stream,
    input logic [         `OL_FRST_W-1:0] d_row,
    input logic [         `OL_FRST_W-1:0] row_next,
    input logic                           arrive_valid,
    input logic                           arrive_known,
    input logic                           frame_record_taken,
    input logic                           end_op_open,
    input logic                           verdict,
    input logic                           verdict_linked,
    input logic                           forced,
    input logic                           release_take,
    input logic [           `OL_CTXS-1:0] parked
);

  localparam int PORTS = `OL_PORTS;
  localparam int CTXS = `OL_CTXS;
  localparam int STREAMS = `OL_STREAMS;
  localparam int HISTORY = 64;

  // handshakes
  a_cls_holds :
  assert property (@(posedge clk) disable iff (rst) s_cls_valid && !s_cls_ready |=>
      s_cls_valid && $stable(
      s_cls
  ));

  a_fwd_holds :
  assert property (@(posedge clk) disable iff (rst) m_fwd_valid && !m_fwd_ready |=>
      m_fwd_valid && $stable(
      m_fwd
  ));

  a_no_ready_before_init :
  assert property (@(posedge clk) !init_done |-> !s_cls_ready && s_tag_ready == 0);

  a_no_valid_in_reset :
  assert property (@(posedge clk) rst |=> !m_fwd_valid);

  a_cls_ctx_range :
  assert property (@(posedge clk) disable iff (rst) s_cls_valid |-> s_cls[`OL_CLS_CTX] < CTXS);

  // only recovery discards
  a_discard_only_recovery :
  assert property (@(posedge clk) disable iff (rst) m_fwd_valid && !m_fwd[`OL_FWD_PASS] |->
      m_fwd[`OL_CLS_RCV]);

  // queues behind the decide stage never overflow
  a_out_room :
  assert property (@(posedge clk) disable iff (rst)
      out_level + out_first_valid + out_second_valid <= 4'd8 + (m_fwd_valid && m_fwd_ready));

  a_event_room :
  assert property (@(posedge clk) disable iff (rst)
      event_level + event_first_valid + event_second_valid <= 5'd16);

  a_end_queue_room :
  assert property (@(posedge clk) disable iff (rst) endq_push |-> endq_ready);

  // frame records: an end record always finds its place, and a frame never
  // meets a record of another frame
  a_end_record_place :
  assert property (@(posedge clk) disable iff (rst) arrive_valid |-> arrive_known);

  a_frame_record_place :
  assert property (@(posedge clk) disable iff (rst) d_valid && d_kind == 2'd0 |->
      !frame_record_taken);

  a_end_op_open :
  assert property (@(posedge clk) disable iff (rst) d_valid && d_kind == 2'd1 |-> end_op_open);

  a_verdict_linked :
  assert property (@(posedge clk) disable iff (rst) verdict |-> verdict_linked);

  a_one_release :
  assert property (@(posedge clk) disable iff (rst) !(forced && release_take));

  // a port holds at most one frame
  for (genvar q = 0; q < `OL_HOST_PORT; q++) begin : g_park
    a_one_park_per_port :
    assert property (@(posedge clk) disable iff (rst) !(parked[2*q] && parked[2*q+1]));
  end

  // requests of one port leave in header order, whichever context they are of
  function automatic int port_of(int c);
    return c == `OL_HOST_CTX ? `OL_HOST_PORT : c / 2;
  endfunction

  int port_order[PORTS][$];

  always @(posedge clk) begin
    if (rst) begin
      for (int q = 0; q < PORTS; q++) port_order[q].delete();
    end else begin
      if (m_fwd_valid && m_fwd_ready) begin
        automatic int c = m_fwd[`OL_CLS_CTX];
        automatic int q = port_of(c);
        a_port_order :
        assert (port_order[q].size() != 0 && port_order[q][0] == c)
        else
          $error(
              "ol_frer: port %0d sent a request of context %0d out of header order, context %0d next",
              q,
              c,
              port_order[q].size() != 0 ? port_order[q][0] : -1
          );
        if (port_order[q].size() != 0) void'(port_order[q].pop_front());
      end
      if (s_cls_valid && s_cls_ready)
        port_order[port_of(s_cls[`OL_CLS_CTX])].push_back(s_cls[`OL_CLS_CTX]);
    end
  end

  a_no_op_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !d_valid);

  a_counter_read_at_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_cnt_ready);

  // the decide stage reads the row that a sequential update would hold
  logic [`OL_FRST_W-1:0] shadow[STREAMS];
  logic shadow_init;

  always @(posedge clk) begin
    if (rst) begin
      shadow_init <= 1'b0;
    end else begin
      if (!init_done) begin
        for (int s = 0; s < STREAMS; s++) shadow[s] <= '0;
        shadow_init <= 1'b1;
      end else if (d_valid) begin
        a_row_current :
        assert (!shadow_init || d_row == shadow[d_stream])
        else $error("ol_frer: decide stage read a stale row of stream %0d", d_stream);
        shadow[d_stream] <= row_next;
      end
    end
  end

  a_result_unchanged :
  assert property (@(posedge clk) disable iff (rst) m_fwd_valid |->
      !m_fwd[`OL_FWD_RTAG] || m_fwd[`OL_CLS_RCV]);

  genvar p;
  generate
    for (p = 0; p < PORTS; p++) begin : g_port
      wire [`OL_TAG_W-1:0] tag = s_tag[p*`OL_TAG_W+:`OL_TAG_W];

      a_tag_holds :
      assert property (@(posedge clk) disable iff (rst) s_tag_valid[p] && !s_tag_ready[p] |=>
          s_tag_valid[p] && $stable(
          tag
      ));

      if (p == `OL_HOST_PORT) begin : g_host
        a_tag_ctx :
        assert property (@(posedge clk) disable iff (rst) s_tag_valid[p] |->
            tag[`OL_TAG_CTX] == `OL_HOST_CTX);
      end else begin : g_line
        a_tag_ctx :
        assert property (@(posedge clk) disable iff (rst) s_tag_valid[p] |->
            tag[`OL_TAG_CTX] >> 1 == p);
      end

      // a tag waits at most a few cycles
      a_tag_progress :
      assert property (@(posedge clk) disable iff (rst) s_tag_valid[p] |-> ##[0:64] s_tag_ready[p]);
    end
  endgenerate

  // pairing by order and generated sequence numbers against a model
  // Numbers are given in join order, and a held frame can leave after a later
  // frame of its stream from another port, so they are matched per context.
  logic [`OL_SEQ_W-1:0] gen_count[STREAMS];
  logic [`OL_SEQ_W-1:0] gen_owed[CTXS][$];
  logic [`OL_SEQ_W:0] tag_seen[CTXS][HISTORY];
  int tags_in[CTXS];
  int results_out[CTXS];

  always @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < STREAMS; s++) gen_count[s] <= '0;
      for (int c = 0; c < CTXS; c++) begin
        gen_owed[c].delete();
        tags_in[c] <= 0;
        results_out[c] <= 0;
      end
    end else begin
      for (int q = 0; q < PORTS; q++) begin
        if (s_tag_valid[q] && s_tag_ready[q]) begin
          automatic logic [`OL_TAG_W-1:0] t = s_tag[q*`OL_TAG_W+:`OL_TAG_W];
          automatic int c = t[`OL_TAG_CTX];
          tag_seen[c][tags_in[c]%HISTORY] <= {t[`OL_TAG_RTAG] && !t[`OL_TAG_SHORT], t[`OL_TAG_SEQ]};
          tags_in[c] <= tags_in[c] + 1;
        end
      end
      if (m_fwd_valid && m_fwd_ready) begin
        automatic int c = m_fwd[`OL_CLS_CTX];
        automatic int h = m_fwd[`OL_CLS_HANDLE];
        results_out[c] <= results_out[c] + 1;
        if (m_fwd[`OL_CLS_GEN]) begin
          a_gen_sequence :
          assert (gen_owed[c].size() != 0 && m_fwd[`OL_FWD_SEQ] == gen_owed[c][0])
          else
            $error(
                "ol_frer: stream %0d got sequence %0d, expected %0d",
                h,
                m_fwd[`OL_FWD_SEQ],
                gen_owed[c].size() != 0 ? int'(gen_owed[c][0]) : -1
            );
          if (gen_owed[c].size() != 0) void'(gen_owed[c].pop_front());
        end
        if (m_fwd[`OL_CLS_RCV]) begin
          a_rcv_waits_for_tag :
          assert (tags_in[c] > results_out[c])
          else $error("ol_frer: recovery result of context %0d left before its tag", c);
          a_rcv_tag_paired :
          assert (m_fwd[`OL_FWD_RTAG] == tag_seen[c][results_out[c]%HISTORY][`OL_SEQ_W] &&
                  (m_fwd[`OL_CLS_GEN] ||
                   m_fwd[`OL_FWD_SEQ] == tag_seen[c][results_out[c]%HISTORY][`OL_SEQ_W-1:0]))
          else $error("ol_frer: recovery result of context %0d paired with the wrong tag", c);
        end
      end
      if (s_cls_valid && s_cls_ready && s_cls[`OL_CLS_GEN]) begin
        gen_owed[s_cls[`OL_CLS_CTX]].push_back(gen_count[s_cls[`OL_CLS_HANDLE]]);
        gen_count[s_cls[`OL_CLS_HANDLE]] <= gen_count[s_cls[`OL_CLS_HANDLE]] + 1'b1;
      end
    end
  end

  // the join never lets tags and results drift apart by more than its lists
  for (genvar c = 0; c < CTXS; c++) begin : g_ctx
    // compared without inside, whose negative bound Verilator misreads in a property
    a_drift :
    assert property (@(posedge clk) disable iff (rst)
        tags_in[c] - results_out[c] >= -8 && tags_in[c] - results_out[c] <= 8);
  end

  c_held :
  cover property (@(posedge clk) disable iff (rst) verdict);

  c_forced :
  cover property (@(posedge clk) disable iff (rst) forced);

  c_result_before_tag :
  cover property (@(posedge clk) disable iff (rst) s_cls_valid && s_cls_ready && s_cls[`OL_CLS_RCV]);

endmodule
