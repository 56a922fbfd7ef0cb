`include "ol_defs.vh"

module ol_buf_commit_chk (
    input                clk,
    input                rst,
    input                pick_valid,
    input                spare,
    input                own_any,
    input                express_close,
    input                preempt_close,
    input                express_any,
    input                pick_express,
    input                spare_preempt,
    input                spare_pick_express,
    input [`OL_CTXS-1:0] express_hot,
    input [`OL_CTXS-1:0] spare_express_hot,
    input [`OL_CTXS-1:0] cand_any,
    input [`OL_CTXS-1:0] cand_final,
    input [`OL_CTXS-1:0] cand_behind,
    input [`OL_CTXS-1:0] ack_valid
);

  wire own = pick_valid && !spare;

  // express before preemptable, and closeable cells of both before any open one
  a_express_close_first :
  assert property (@(posedge clk) disable iff (rst) own && express_close |-> pick_express);

  a_preempt_close_before_open :
  assert property (@(posedge clk) disable iff (rst)
      own && !express_close && preempt_close |-> !pick_express);

  a_express_open_before_preempt_open :
  assert property (@(posedge clk) disable iff (rst)
      own && !express_close && !preempt_close && express_any |-> pick_express);

  // A cell of an express frame that started after a preemptable frame of its
  // port had ended goes after that frame's closeable cells, at the port's own
  // slot and in a spare slot.
  wire express_yield = |(cand_any & cand_behind & express_hot);
  wire spare_yield = |(cand_any & cand_behind & spare_express_hot);

  a_behind_final_yields :
  assert property (@(posedge clk) disable iff (rst)
      own && express_yield && preempt_close |-> !pick_express);

  a_behind_final_yields_spare :
  assert property (@(posedge clk) disable iff (rst)
      spare && spare_yield && spare_preempt |-> !spare_pick_express);

  // only express contexts of line ports are ever behind
  a_behind_express_only :
  assert property (@(posedge clk) disable iff (rst)
      (cand_behind & ~{1'b0, {(`OL_CTXS - 1) / 2{2'b01}}}) == '0);

  c_behind_final_yields :
  cover property (@(posedge clk) disable iff (rst) own && express_yield && preempt_close);

  // a spare slot only when the slot's own port has nothing to commit
  a_spare_when_own_idle :
  assert property (@(posedge clk) disable iff (rst) spare |-> !own_any);

  a_one_context_acked :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ack_valid));

endmodule
