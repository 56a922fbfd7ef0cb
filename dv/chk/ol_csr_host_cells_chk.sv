`include "ol_defs.vh"

module ol_csr_host_cells_chk (
    input                  clk,
    input                  rst,
    input                  take,
    input                  in_mark,
    input [`OL_DONE_W-1:0] cell_done,
    input                  hold_mark,
    input [           1:0] out_level,
    input                  out_read,
    input [           3:0] out_marks
);

  // marks taken from the read channel and not yet reported finished
  int held;

  always @(posedge clk) begin
    if (rst) held <= 0;
    else held <= held + int'(take && in_mark) - int'(cell_done);
  end

  int present;

  always_comb begin
    present = int'(hold_mark) + int'(cell_done);
    for (int i = 0; i < int'(out_level); i++) begin
      present += int'(out_marks[2*((int'(out_read)+i)%2)+:2]);
    end
  end

  // no mark is lost or counted twice between the read channel and m_axis
  a_marks_conserved :
  assert property (@(posedge clk) disable iff (rst) held == present);

endmodule
