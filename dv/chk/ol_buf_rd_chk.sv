`include "ol_defs.vh"

module ol_buf_rd_chk (
    input                  clk,
    input                  rst,
    input                  busy_reg,
    input                  ct_reg,
    input                  drain_reg,
    input                  wait_link_reg,
    input [`OL_CELL_W-1:0] cell_reg,
    input [           3:0] word_reg,
    input                  late_take_reg,
    input                  wbus_valid,
    input                  bus_valid,
    input [`OL_CELL_W-1:0] bus_cell,
    input                  bus_any,
    input                  done_room,
    input                  capture_fit,
    input                  capture,
    input                  read_issue,
    input                  start_hold_reg,
    input                  start_gated,
    input [           2:0] desc_count_reg,
    input [           3:0] done_count_reg,
    input                  m_rd_valid,
    input [  `OL_DW_W-1:0] m_rd,
    input [  `OL_DW_W-1:0] fifo_head,
    input [`OL_DESC_W-1:0] m_rd_desc,
    input [           4:0] m_rd_level,
    input                  cell_ended,
    input                  cell_drained,
    input                  m_rd_cell,
    input [          15:0] cell_mark,
    input                  returns_busy,
    input [           3:0] rd_ptr,
    input [           4:0] level,
    input                  pop,
    input                  on_line
);

  localparam DESC_DEPTH = 4;
  localparam DONE_DEPTH = 8;

  // captures only for a cut-through reader on the committed cell
  a_capture_own_cell :
  assert property (@(posedge clk) disable iff (rst)
      capture |-> busy_reg && ct_reg && !wait_link_reg && bus_valid && bus_cell == cell_reg);

  // the late copy of the bus never meets a commit
  a_late_not_with_commit :
  assert property (@(posedge clk) disable iff (rst) late_take_reg |-> !wbus_valid);

  a_capture_not_with_read :
  assert property (@(posedge clk) disable iff (rst) !(capture && read_issue));

  // a caught-up reader with room takes every commit of its cell that brings
  // words or ends or completes it
  a_capture_when_caught_up :
  assert property (@(posedge clk) disable iff (rst)
      busy_reg && ct_reg && !wait_link_reg && bus_valid && bus_cell == cell_reg && bus_any &&
      done_room && capture_fit |-> capture);

  a_word_in_cell :
  assert property (@(posedge clk) disable iff (rst) word_reg <= 4'd8);

  // the start gate holds only a cut-through start word of the newest frame
  a_gate_only_start :
  assert property (@(posedge clk) disable iff (rst)
      start_gated |-> start_hold_reg && desc_count_reg == 3'd1 && m_rd[`OL_DW_START]);

  a_gated_not_offered :
  assert property (@(posedge clk) disable iff (rst) start_gated |-> !m_rd_valid && m_rd_level == 5'd0);

  // an end word of no bytes after the first word only on a cut-through copy
  a_empty_end_only_ct :
  assert property (@(posedge clk) disable iff (rst)
      m_rd_valid && m_rd[`OL_DW_END] && !m_rd[`OL_DW_START] && m_rd[`OL_DW_CNT] == 4'd0 |->
      m_rd_desc[`OL_DESC_CT]);

  // the registered read word is the entry at the read pointer
  a_head_word :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> m_rd == fifo_head);

  a_desc_count :
  assert property (@(posedge clk) disable iff (rst) desc_count_reg <= DESC_DEPTH);

  // Every cell the engine ends gives exactly one mark on the read channel, or
  // leaves at once when its frame is drained. The eighth word of a cell can
  // leave with its mark before a cut-through engine learns that the cell is
  // complete, so the count of ended cells not yet marked may be one short.
  integer ended;
  wire mark_pop = pop && m_rd_cell;

  always @(posedge clk) begin
    if (rst) ended <= 0;
    else ended <= ended + int'(cell_ended) - int'(cell_drained) - int'(mark_pop);
  end

  a_mark_after_end :
  assert property (@(posedge clk) disable iff (rst) ended >= -1);

  a_ended_bound :
  assert property (@(posedge clk) disable iff (rst) ended <= 16 + 4 + 2);

  a_marks_conserved :
  assert property (@(posedge clk) disable iff (rst)
      !busy_reg && level == 5'd0 && !returns_busy && !cell_drained |-> ended == 0);

  // cells whose last word waits in the fifo, which the port must still count
  int waiting;

  always_comb begin
    waiting = 0;
    for (int i = 0; i < 16; i++) begin
      if (i < level && cell_mark[4'(rd_ptr + i)]) waiting++;
    end
  end

  a_waiting_ended :
  assert property (@(posedge clk) disable iff (rst) waiting <= ended + 1);

  a_head_mark :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> m_rd_cell == cell_mark[rd_ptr]);

  // The mark sits on the eighth word of each cell of 64 bytes and on the
  // frame's end word, apart from an empty end word that follows a full cell.
  int word_index;

  always @(posedge clk) begin
    if (rst) word_index <= 0;
    else if (pop) word_index <= m_rd[`OL_DW_END] ? 0 : word_index + 1;
  end

  wire [31:0] index_now = m_rd[`OL_DW_START] ? 0 : word_index;
  wire late_empty = m_rd[`OL_DW_CNT] == 4'd0 && index_now % 8 == 0 && index_now != 0;
  wire mark_expected = (index_now % 8 == 7) || (m_rd[`OL_DW_END] && !late_empty);

  a_mark_rule :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> m_rd_cell == mark_expected);

  // An express frame counts as on the line only once it has given more words
  // than the transmitter holds ahead of the line, one more after an r-tag
  // removal.
  localparam TX_AHEAD = 6;
  int given;
  bit in_frame;

  always @(posedge clk) begin
    if (rst) begin
      given <= 0;
      in_frame <= 0;
    end else if (pop) begin
      given <= m_rd[`OL_DW_START] ? 1 : given + 1;
      in_frame <= !m_rd[`OL_DW_END];
    end
  end

  a_on_line_after_ahead :
  assert property (@(posedge clk) disable iff (rst) on_line == (in_frame && given > TX_AHEAD +
      int'(m_rd_desc[`OL_DESC_RTAG_OP] == `OL_RTAG_REMOVE)));

  a_done_count :
  assert property (@(posedge clk) disable iff (rst) done_count_reg <= DONE_DEPTH);

endmodule
