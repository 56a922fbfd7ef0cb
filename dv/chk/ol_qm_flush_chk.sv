`include "ol_defs.vh"

module ol_qm_flush_chk (
    input logic                      clk,
    input logic                      rst,
    input logic                      flush,
    input logic                      flush_active,
    input logic                      flush_event,
    input logic                      flush_done,
    input logic                      flush_mark,
    input logic                      flush_retry,
    input logic                      deq_flush,
    input logic                      deq_want,
    input logic                      deq_resp,
    input logic                      deq_pop,
    input logic                      busy_reg,
    input logic [    `OL_QUEUES-1:0] nonempty_reg,
    input logic [    `OL_QUEUES-1:0] deq_hot_reg,
    input logic [               3:0] enq_level_reg,
    input logic [`OL_DESC_CNT_W-1:0] free_count_reg,
    input logic [    `OL_DESC_W-1:0] resp_desc,
    input logic [    `OL_DESC_W-1:0] resp_out,
    input logic                      m_desc_valid,
    input logic                      m_desc_pch,
    input logic [    `OL_DESC_W-1:0] m_desc,
    input logic [               1:0] m_desc_ready
);

  localparam int FREE_AT_RESET = `OL_DESCS - `OL_QUEUES;

  // the strobe comes while the command is held, once, with the port empty
  a_done_in_flush :
  assert property (@(posedge clk) disable iff (rst) flush_done |-> flush && $past(flush));
  a_done_once :
  assert property (@(posedge clk) disable iff (rst) flush_done |=> !flush_done);
  a_done_empty :
  assert property (@(posedge clk) disable iff (rst) flush_done |-> $past(
      nonempty_reg
  ) == '0 && $past(
      enq_level_reg
  ) == '0 && !$past(
      busy_reg
  ) && $past(
      int'(free_count_reg)
  ) == FREE_AT_RESET);

  // only flush dequeues while it runs, each marked bad
  a_only_flush :
  assert property (@(posedge clk) disable iff (rst) flush_active && deq_want |-> deq_flush);
  a_flush_needs_active :
  assert property (@(posedge clk) disable iff (rst) deq_flush |-> flush_active && !busy_reg);
  a_flush_from_queue :
  assert property (@(posedge clk) disable iff (rst) deq_flush |=> $onehot(
      deq_hot_reg
  ) && (deq_hot_reg & $past(
      nonempty_reg
  )) != '0);
  a_flushed_bad :
  assert property (@(posedge clk) disable iff (rst) deq_resp && flush_mark |-> resp_out[`OL_DESC_BAD]);

  // a copy read before its frame ended stays at the head of its queue
  a_retry_cut_through :
  assert property (@(posedge clk) disable iff (rst) flush_retry |-> resp_desc[`OL_DESC_CT]);
  a_retry_keeps_queue :
  assert property (@(posedge clk) disable iff (rst) flush_retry |=> (nonempty_reg & $past(
      deq_hot_reg
  )) != '0 && !busy_reg && !m_desc_valid);

  // one event for every flushed copy handed to the read engine to be drained
  a_event_with_copy :
  assert property (@(posedge clk) disable iff (rst)
      flush_event |-> m_desc_valid && m_desc[`OL_DESC_BAD]);
  a_flushed_engine_kept :
  assert property (@(posedge clk) disable iff (rst)
      m_desc_valid && flush_mark && !m_desc_ready[m_desc_pch] |=> $stable(
      m_desc_pch
  ));
  a_event_from_pop :
  assert property (@(posedge clk) disable iff (rst) flush_event |-> $past(
      deq_pop
  ) && $past(
      flush_mark
  ));
  a_event_in_flush :
  assert property (@(posedge clk) disable iff (rst) flush_event |-> flush);

  c_flush_done :
  cover property (@(posedge clk) disable iff (rst) flush_done);
  c_flush_retry :
  cover property (@(posedge clk) disable iff (rst) flush_retry);

endmodule
