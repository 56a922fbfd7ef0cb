`include "ol_defs.vh"

module ol_qm_port_chk #(
    parameter int DESCS = 2048,
    parameter int IDX_W = 11,
    parameter int CNT_W = 12,
    parameter int QUEUES = 40,
    parameter int QUEUE_W = 6,
    parameter int DESC_W = 66,
    parameter int ENQ_DEPTH = 8,
    parameter int CHG_W = 14,
    parameter int PCH_COUNT_MAX = 15
) (
    input logic               clk,
    input logic               rst,
    input logic               push_end_valid,
    input logic               push_req_valid,
    input logic [ DESC_W-1:0] push_end_desc,
    input logic [ DESC_W-1:0] push_req_desc,
    input logic [ DESC_W-1:0] enq_desc,
    input logic [        3:0] enq_level_reg,
    input logic               enq_go,
    input logic               direct_go,
    input logic [ QUEUES-1:0] enq_hot,
    input logic               busy_reg,
    input logic [QUEUE_W-1:0] enq_queue,
    input logic [  IDX_W-1:0] alloc_index,
    input logic               admit,
    input logic [  CNT_W-1:0] free_count_reg,
    input logic               cmd_en_reg,
    input logic               cmd_we_reg,
    input logic [  IDX_W-1:0] cmd_addr_reg,
    input logic               deq_want,
    input logic               deq_exp,
    input logic               deq_pre,
    input logic               deq_pch_reg,
    input logic [ QUEUES-1:0] exp_request,
    input logic [ QUEUES-1:0] exp_grant,
    input logic [ QUEUES-1:0] pre_request,
    input logic [ QUEUES-1:0] pre_grant,
    input logic [ QUEUES-1:0] pre_queue,
    input logic [ QUEUES-1:0] nonempty_reg,
    input logic [ QUEUES-1:0] deq_hot_reg,
    input logic [ QUEUES-1:0] queue_behind,
    input logic [ QUEUES-1:0] queue_sit_out,
    input logic               order_retry,
    input logic [2*CHG_W-1:0] charge,
    input logic [ QUEUES-1:0] shaper_ok,
    input logic [ QUEUES-1:0] shaper_wait,
    input logic [   32*3-1:0] sq_class_reg,
    input logic               mm_active,
    input logic [        7:0] pre_mask,
    input logic               m_desc_pch_reg,
    input logic               deq_issue_reg,
    input logic               deq_resp,
    input logic [  IDX_W-1:0] deq_addr_reg,
    input logic               cache_push,
    input logic               cache_ready,
    input logic [        3:0] cache_level,
    input logic [  CNT_W-1:0] list_count_reg,
    input logic [  CNT_W-1:0] watermark_reg,
    input logic               link_up,
    input logic               m_desc_valid,
    input logic               m_desc_pch,
    input logic [ DESC_W-1:0] m_desc,
    input logic [        1:0] m_desc_ready
);

  wire desc_accept = m_desc_valid && m_desc_ready[m_desc_pch];
  wire [QUEUE_W-1:0] desc_queue = m_desc[`OL_DESC_QUEUE];

  // Frames of each queue on the preemptable channel: good descriptors taken
  // by its read engine whose done the channel's charge report has not yet
  // given. A drained descriptor never reaches the transmitter.
  wire [CHG_W-1:0] pch_report = charge[CHG_W+:CHG_W];
  wire pch_done = pch_report[`OL_CHG_DONE];
  wire [QUEUE_W-1:0] pch_done_queue = pch_report[`OL_CHG_QUEUE];
  int pch_open[QUEUES];
  logic [QUEUES-1:0] pch_open_any;

  always @(posedge clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (rst) begin
        pch_open[q] <= 0;
      end else begin
        pch_open[q] <= pch_open[q] +
            int'(desc_accept && m_desc_pch && !m_desc[`OL_DESC_BAD] && desc_queue == q) -
            int'(pch_done && pch_done_queue == q);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) pch_open_any[q] = pch_open[q] != 0;
  end

  // A frame of a queue is handed to express only once every earlier frame of
  // that queue on the preemptable channel has ended, so the queue keeps its
  // order when its channel changes.
  a_express_after_pch :
  assert property (@(posedge clk) disable iff (rst)
      desc_accept && !m_desc_pch && !m_desc[`OL_DESC_BAD] |-> !pch_open_any[desc_queue]);

  a_pch_done_outstanding :
  assert property (@(posedge clk) disable iff (rst) pch_done |->
      pch_done_queue < QUEUES && pch_open_any[pch_done_queue]);

  a_pch_count_range :
  assert property (@(posedge clk) disable iff (rst)
      desc_accept && m_desc_pch && !m_desc[`OL_DESC_BAD] |-> pch_open[desc_queue] < PCH_COUNT_MAX);

  // the hold-back covers every outstanding frame, and a queue is held back
  // only for such a frame or a preemptable dequeue of it in flight
  logic [QUEUES-1:0] pch_in_flight;
  assign pch_in_flight = busy_reg && deq_pch_reg ? deq_hot_reg : '0;

  a_behind_covers :
  assert property (@(posedge clk) disable iff (rst) (pch_open_any & ~queue_behind) == '0);

  a_behind_needed :
  assert property (@(posedge clk) disable iff (rst) (queue_behind & ~pch_open_any & ~$past(
      pch_in_flight
  )) == '0);

  a_sit_out_needed :
  assert property (@(posedge clk) disable iff (rst) (queue_sit_out & ~pch_open_any) == '0);

  a_retry_behind :
  assert property (@(posedge clk) disable iff (rst) order_retry |->
      deq_pch_reg && (deq_hot_reg & pch_open_any) != '0);

  c_express_held_back :
  cover property (@(posedge clk) disable iff (rst) |(nonempty_reg & ~pre_queue & queue_behind));

  c_order_retry :
  cover property (@(posedge clk) disable iff (rst) order_retry);

  // descriptor handshake; a waiting descriptor may only move from the
  // preemptable channel to express, when mac merge goes inactive
  a_desc_holds :
  assert property (@(posedge clk) disable iff (rst) m_desc_valid && !m_desc_ready[m_desc_pch] |=>
      m_desc_valid && $stable(
      m_desc
  ) && ($stable(
      m_desc_pch
  ) || (!m_desc_pch && !mm_active)));

  // the preemptable channel gets stored copies only, and only while active
  // or behind an earlier frame of the same queue on that channel
  a_pch_stored :
  assert property (@(posedge clk) disable iff (rst) m_desc_valid && m_desc_pch |->
      !m_desc[`OL_DESC_CT] && (mm_active || pch_open_any[desc_queue]));

  a_pch_selected :
  assert property (@(posedge clk) disable iff (rst) m_desc_valid && m_desc_pch |-> m_desc_pch_reg);

  // channel of each queue follows its class
  logic [QUEUES-1:0] pre_expected;
  always_comb begin
    for (int q = 0; q < QUEUES; q++)
    pre_expected[q] = mm_active && pre_mask[q<8?q : int'(sq_class_reg[(q-8)*3+:3])];
  end

  a_pre_queue_map :
  assert property (@(posedge clk) disable iff (rst) pre_queue == pre_expected);

  // each channel selects among its own queues, express first
  a_exp_from_express :
  assert property (@(posedge clk) disable iff (rst) (exp_request & $past(pre_queue)) == '0);

  a_pre_from_preemptable :
  assert property (@(posedge clk) disable iff (rst) (pre_request & ~$past(pre_queue)) == '0);

  a_one_channel :
  assert property (@(posedge clk) disable iff (rst) !(deq_exp && deq_pre));

  a_express_first :
  assert property (@(posedge clk) disable iff (rst) deq_pre |-> !(m_desc_ready[0] && |exp_request));

  a_pre_ready :
  assert property (@(posedge clk) disable iff (rst) deq_pre |-> m_desc_ready[1] && $past(
      mm_active
  ));

  // strict priority per channel: no eligible or waiting queue of the
  // channel, one cycle earlier, is of a higher class than the granted one; a
  // shaped queue is eligible only while its shaper allows it, and a queue
  // held back behind the preemptable channel is not in the express pool
  logic [32*3-1:0] sq_class_last;

  function automatic int class_of(int q);
    return q < 8 ? q : int'(sq_class_last[(q-8)*3+:3]);
  endfunction

  logic [QUEUES-1:0] nonempty_last;
  logic [QUEUES-1:0] pre_queue_last;
  logic [QUEUES-1:0] behind_last;
  logic [QUEUES-1:0] sit_out_last;

  always @(posedge clk) begin
    nonempty_last  <= nonempty_reg & (shaper_ok | shaper_wait);
    pre_queue_last <= pre_queue;
    behind_last    <= queue_behind;
    sit_out_last   <= queue_sit_out;
    sq_class_last  <= sq_class_reg;
    if (!rst && deq_want) begin
      automatic logic [QUEUES-1:0] grant = deq_exp ? exp_grant : pre_grant;
      automatic
      logic [QUEUES-1:0]
      pool = nonempty_last & (deq_exp ? ~pre_queue_last & ~behind_last :
          pre_queue_last & ~sit_out_last);
      automatic int granted = -1;
      for (int g = 0; g < QUEUES; g++) if (grant[g]) granted = g;
      if (granted >= 0) begin
        for (int q = 0; q < QUEUES; q++) begin
          a_strict_priority :
          assert (!pool[q] || class_of(q) <= class_of(granted))
          else
            $error(
                "ol_qm_port: %s grant of queue %0d (class %0d) passes queue %0d (class %0d)",
                deq_exp ? "express" : "preemptable",
                granted,
                class_of(
                    granted
                ),
                q,
                class_of(
                    q
                )
            );
        end
      end
    end
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) rst |=> !m_desc_valid);

  // class queues are never shaped
  a_class_queues_unshaped :
  assert property (@(posedge clk) disable iff (rst) &shaper_ok[7:0]);

  // least recently served first, one order for both channels; at reset the
  // lower queue number counts as served earlier
  longint served_at [QUEUES];
  longint now_cycle;

  always @(posedge clk) begin
    if (rst) begin
      now_cycle <= 0;
      for (int q = 0; q < QUEUES; q++) served_at[q] = q - QUEUES;
    end else begin
      now_cycle <= now_cycle + 1;
      if (deq_want) begin
        automatic logic [QUEUES-1:0] grant = deq_exp ? exp_grant : pre_grant;
        automatic logic [QUEUES-1:0] asked = deq_exp ? exp_request : pre_request;
        automatic int granted = -1;
        for (int g = 0; g < QUEUES; g++) if (grant[g]) granted = g;
        if (granted >= 0) begin
          for (int q = 0; q < QUEUES; q++) begin
            a_least_recent :
            assert (q == granted || !asked[q] || served_at[q] > served_at[granted])
            else
              $error(
                  "ol_qm_port: queue %0d served at %0d passes queue %0d served at %0d",
                  granted,
                  served_at[granted],
                  q,
                  served_at[q]
              );
          end
          served_at[granted] = now_cycle;
        end
      end
      if (direct_go) begin
        for (int q = 0; q < QUEUES; q++) if (enq_hot[q]) served_at[q] = now_cycle;
      end
    end
  end

  // a direct dequeue takes a cut-through copy of a class queue, never beside
  // another dequeue, and only while every queue is empty
  a_direct_alone :
  assert property (@(posedge clk) disable iff (rst) direct_go |->
      !enq_go && !deq_want && !busy_reg && nonempty_reg == '0 && $onehot(
      enq_hot[7:0]
  ) && enq_hot[QUEUES-1:8] == '0);

  a_direct_express :
  assert property (@(posedge clk) disable iff (rst) direct_go |=>
      m_desc_valid && !m_desc_pch && m_desc[`OL_DESC_CT]);

  c_direct :
  cover property (@(posedge clk) disable iff (rst) direct_go);

  // one grant for any request
  a_exp_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) |exp_request |-> $onehot(exp_grant));

  a_exp_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (exp_grant & ~exp_request) == '0);

  a_pre_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) |pre_request |-> $onehot(pre_grant));

  a_pre_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (pre_grant & ~pre_request) == '0);

  a_no_dequeue_link_down :
  assert property (@(posedge clk) disable iff (rst) deq_want |-> link_up);

  // queue of the request side never overflows
  a_enq_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      enq_level_reg + push_end_valid + push_req_valid - enq_go - direct_go <= ENQ_DEPTH);

  // Copies leave the enqueue fifo, into a queue or by the direct dequeue, in
  // the order in which they came, a copy released by an end record ahead of
  // a request's copy of the same cycle. A copy released in one cycle thus
  // reaches its queue ahead of one released in a later cycle.
  logic [DESC_W-1:0] enq_model[$];

  always @(posedge clk) begin
    if (rst) begin
      enq_model.delete();
    end else begin
      if (enq_go || direct_go) begin
        a_enq_in_order :
        assert (enq_model.size() != 0 && enq_desc == enq_model[0])
        else
          $error(
              "ol_qm_port: copy of head cell %0d leaves the enqueue fifo out of order",
              enq_desc[`OL_DESC_HEAD]
          );
        if (enq_model.size() != 0) void'(enq_model.pop_front());
      end
      if (push_end_valid) enq_model.push_back(push_end_desc);
      if (push_req_valid) enq_model.push_back(push_req_desc);
    end
  end

  a_enq_queue_range :
  assert property (@(posedge clk) disable iff (rst) enq_go |-> enq_queue < QUEUES);

  a_cache_no_overflow :
  assert property (@(posedge clk) disable iff (rst) cache_push |-> cache_ready);

  // one ram access a cycle, dequeue first
  a_dequeue_issued :
  assert property (@(posedge clk) disable iff (rst) deq_issue_reg |=> cmd_en_reg && !cmd_we_reg);

  // conservation and single dequeue
  logic [DESCS-1:0] live;
  int queued;
  int reserved;
  logic enq_last;
  int pool;

  assign pool = int'(cache_level) + int'(list_count_reg) + DESCS - int'(watermark_reg);

  always @(posedge clk) begin
    if (rst) begin
      live <= '0;
      queued <= 0;
      reserved <= 0;
      enq_last <= 1'b0;
    end else begin
      enq_last <= enq_go;
      queued   <= queued + int'(enq_go) - int'(deq_resp);
      reserved <= reserved + int'(admit) - int'(enq_go) - int'(direct_go);
      if (enq_go) begin
        a_alloc_free :
        assert (!live[alloc_index])
        else $error("ol_qm_port: allocated descriptor %0d is queued", alloc_index);
      end
      if (enq_last) begin
        a_fill_once :
        assert (cmd_en_reg && cmd_we_reg && !live[cmd_addr_reg])
        else $error("ol_qm_port: descriptor %0d filled twice", cmd_addr_reg);
        live[cmd_addr_reg] <= 1'b1;
      end
      if (deq_resp) begin
        a_dequeue_once :
        assert (live[deq_addr_reg])
        else $error("ol_qm_port: descriptor %0d dequeued but not queued", deq_addr_reg);
        live[deq_addr_reg] <= 1'b0;
      end
    end
  end

  a_pool_conserved :
  assert property (@(posedge clk) disable iff (rst) pool + queued + QUEUES == DESCS);

  a_count_matches_pool :
  assert property (@(posedge clk) disable iff (rst) int'(free_count_reg) + reserved == pool);

  a_reserved_range :
  assert property (@(posedge clk) disable iff (rst) reserved >= 0 && queued >= 0);

  // Least recently served: a queue that asks on a channel is granted once
  // QUEUES-1 grants of that channel have gone to other queues.
  int exp_waited[QUEUES];
  int pre_waited[QUEUES];
  logic [QUEUES-1:0] exp_overdue;
  logic [QUEUES-1:0] pre_overdue;

  always @(posedge clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (rst || !exp_request[q] || (deq_exp && exp_grant[q])) exp_waited[q] <= 0;
      else if (deq_exp) exp_waited[q] <= exp_waited[q] + 1;
      if (rst || !pre_request[q] || (deq_pre && pre_grant[q])) pre_waited[q] <= 0;
      else if (deq_pre) pre_waited[q] <= pre_waited[q] + 1;
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      exp_overdue[q] = exp_request[q] && exp_waited[q] >= QUEUES - 1 && !exp_grant[q];
      pre_overdue[q] = pre_request[q] && pre_waited[q] >= QUEUES - 1 && !pre_grant[q];
    end
  end

  a_exp_served_bound :
  assert property (@(posedge clk) disable iff (rst) exp_overdue == '0);

  a_pre_served_bound :
  assert property (@(posedge clk) disable iff (rst) pre_overdue == '0);

  c_dequeue_while_enqueue :
  cover property (@(posedge clk) disable iff (rst) deq_resp && enq_go);

  c_refill :
  cover property (@(posedge clk) disable iff (rst) cache_push && !deq_resp);

  c_pch_taken :
  cover property (@(posedge clk) disable iff (rst) m_desc_valid && m_desc_pch && m_desc_ready[1]);

  c_pch_to_express :
  cover property (@(posedge clk) disable iff (rst) m_desc_valid && m_desc_pch_reg && !mm_active);

endmodule
