`include "ol_defs.vh"

module ol_frer_rtag_chk (
    input                 clk,
    input                 rst,
    input                 s_valid,
    input [`OL_DW_W-1:0] s_word,
    input [          1:0] s_op,
    input                 s_ready,
    input                 m_valid,
    input [`OL_DW_W-1:0] m_word,
    input                 m_ready,
    input [          1:0] index,
    input                 drain
);

  wire [3:0] in_count = s_word[`OL_DW_END] ? s_word[`OL_DW_CNT] : 4'd8;
  wire [3:0] out_count = m_word[`OL_DW_CNT];

  // handshakes
  a_take_with_valid :
  assert property (@(posedge clk) disable iff (rst) s_ready |-> s_valid);

  a_out_take_with_valid :
  assert property (@(posedge clk) disable iff (rst) m_ready |-> m_valid);

  a_no_take_while_draining :
  assert property (@(posedge clk) disable iff (rst) drain |-> !s_ready);

  // an end word held back always leaves a drain word, which also carries its cell mark
  a_held_end_drains :
  assert property (@(posedge clk) disable iff (rst)
      s_ready && !m_valid && s_word[`OL_DW_END] |=> drain);

  // frames start at the first word only
  a_start_first :
  assert property (@(posedge clk) disable iff (rst)
      s_valid && !drain |-> s_word[`OL_DW_START] == (index == 2'd0));

  // an end word may be empty, every other word is full
  a_out_count :
  assert property (@(posedge clk) disable iff (rst)
      m_valid |-> m_word[`OL_DW_END] ? out_count <= 4'd8 : out_count == 4'd8);

  // length of each frame after editing: six more, six fewer or the same
  integer in_bytes_reg;
  integer out_bytes_reg;
  reg [1:0] op_reg;
  integer in_total;
  integer out_total;
  integer change;

  always @(*) begin
    in_total  = (s_word[`OL_DW_START] ? 0 : in_bytes_reg) + in_count;
    out_total = (m_word[`OL_DW_START] ? 0 : out_bytes_reg) + out_count;
    change    = out_total - in_total;
  end

  always @(posedge clk) begin
    if (rst) begin
      in_bytes_reg  <= 0;
      out_bytes_reg <= 0;
      op_reg        <= `OL_RTAG_NONE;
    end else begin
      if (s_ready) begin
        in_bytes_reg <= s_word[`OL_DW_END] ? 0 : in_total;
        if (s_word[`OL_DW_START]) op_reg <= s_op;
      end
      if (m_ready) begin
        out_bytes_reg <= m_word[`OL_DW_END] ? 0 : out_total;
      end
    end
  end

  // the output end is checked against the input end, taken in the same cycle or before
  integer in_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_done_reg <= -1;
    end else if (s_ready && s_word[`OL_DW_END]) begin
      in_done_reg <= in_total;
    end
  end

  integer in_length;

  always @(*) begin
    in_length = (s_ready && s_word[`OL_DW_END]) ? in_total : in_done_reg;
  end

  a_length_change :
  assert property (@(posedge clk) disable iff (rst)
      m_ready && m_word[`OL_DW_END] |-> (op_reg == `OL_RTAG_INSERT
          && (out_total == in_length || out_total == in_length + 6))
      || (op_reg == `OL_RTAG_REMOVE && out_total <= in_length && out_total >= in_length - 6)
      || (op_reg != `OL_RTAG_INSERT && op_reg != `OL_RTAG_REMOVE && out_total == in_length));

endmodule
