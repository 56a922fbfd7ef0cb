`include "ol_defs.vh"

module ol_tx_cells_chk #(
    parameter EXPRESS_DEPTH = 4,
    parameter PREEMPT_DEPTH = 8
) (
    input                       clk,
    input                       rst,
    input                       m_tx_ready,
    input [                1:0] rd_take,
    input [                1:0] s_rd_cell,
    input [   2*`OL_DONE_W-1:0] cell_done,
    input [                1:0] carry_mark,
    input [                1:0] stage_valid,
    input [                3:0] stage_cells,
    input [                1:0] slice_valid,
    input [                3:0] slice_cells,
    input [                2:0] e_fifo_level,
    input [                1:0] e_fifo_read,
    input [2*EXPRESS_DEPTH-1:0] e_fifo_cells,
    input [                3:0] p_fifo_level,
    input [                2:0] p_fifo_read,
    input [2*PREEMPT_DEPTH-1:0] p_fifo_cells,
    input [     `OL_DONE_W-1:0] e_now,
    input [     `OL_DONE_W-1:0] p_now,
    input [                1:0] e_later,
    input [                1:0] p_later,
    input [                1:0] e_drop,
    input [                1:0] p_drop
);

  localparam DONE_W = `OL_DONE_W;
  localparam int DONE_MAX = (1 << DONE_W) - 1;

  // marks taken from the read channels and not yet reported finished
  int held;

  always @(posedge clk) begin
    if (rst) held <= 0;
    else
      held <= held + int'(rd_take[0] && s_rd_cell[0]) + int'(rd_take[1] && s_rd_cell[1]) -
        int'(cell_done[0+:DONE_W]) - int'(cell_done[DONE_W+:DONE_W]);
  end

  // marks that the transmitter holds: the editors' carry, the feeds' stage,
  // fifo and slice, the words on their way out and the report register
  int present;

  always_comb begin
    present = int'(carry_mark[0]) + int'(carry_mark[1]) + int'(e_now) + int'(p_now) + int'(e_later) +
        int'(p_later) + int'(cell_done[0+:DONE_W]) + int'(cell_done[DONE_W+:DONE_W]);
    for (int ch = 0; ch < 2; ch++) begin
      if (stage_valid[ch]) present += int'(stage_cells[2*ch+:2]);
      if (slice_valid[ch]) present += int'(slice_cells[2*ch+:2]);
    end
    for (int i = 0; i < int'(e_fifo_level); i++) begin
      present += int'(e_fifo_cells[2*((int'(e_fifo_read)+i)%EXPRESS_DEPTH)+:2]);
    end
    for (int i = 0; i < int'(p_fifo_level); i++) begin
      present += int'(p_fifo_cells[2*((int'(p_fifo_read)+i)%PREEMPT_DEPTH)+:2]);
    end
  end

  // no mark is lost or counted twice on its way through
  a_marks_conserved :
  assert property (@(posedge clk) disable iff (rst) held == present);

  // the words on their way out end at most three cells, and a report fits its field
  a_now_bound :
  assert property (@(posedge clk) disable iff (rst) e_now <= 3 && p_now <= 3);

  a_later_bound :
  assert property (@(posedge clk) disable iff (rst) e_later <= 2 && p_later <= 2);

  a_report_fits :
  assert property (@(posedge clk) disable iff (rst)
      int'(m_tx_ready ? e_now : 0) + int'(e_drop) <= DONE_MAX &&
      int'(m_tx_ready ? p_now : 0) + int'(p_drop) <= DONE_MAX);

endmodule
