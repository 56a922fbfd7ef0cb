`include "ol_defs.vh"

module ol_qm_admk_chk (
    input logic                                clk,
    input logic                                rst,
    input logic [               `OL_PORTS-1:0] adm_drop_event,
    input logic [    `OL_PORTS*`OL_ADMK_W-1:0] adm_drop_kind,
    input logic [               `OL_PORTS-1:0] link_reg,
    input logic [`OL_PORTS*`OL_DESC_CNT_W-1:0] desc_free,
    input logic [          `OL_CELL_CNT_W-1:0] free_cells,
    input logic                                q_hit
);

  // The kind of each refusal is the first cause that held when it was decided.
  // The cell count is seen through the registered cell check, two cycles back.
  genvar e;
  generate
    for (e = 0; e < `OL_PORTS; e = e + 1) begin : g_port
      wire [`OL_ADMK_W-1:0] kind = adm_drop_kind[e*`OL_ADMK_W+:`OL_ADMK_W];
      wire desc_none = desc_free[e*`OL_DESC_CNT_W+:`OL_DESC_CNT_W] == '0;

      a_kind_link :
      assert property (@(posedge clk) disable iff (rst)
          adm_drop_event[e] |-> (kind == `OL_ADMK_LINK) == !$past(
          link_reg[e]
      ));
      a_kind_desc :
      assert property (@(posedge clk) disable iff (rst)
          adm_drop_event[e] && kind == `OL_ADMK_DESC |-> $past(
          desc_none
      ));
      a_kind_cell :
      assert property (@(posedge clk) disable iff (rst)
          adm_drop_event[e] && kind == `OL_ADMK_CELL |-> !$past(
          desc_none
      ) && $past(
          free_cells, 2
      ) == '0);
      a_kind_limit :
      assert property (@(posedge clk) disable iff (rst)
          adm_drop_event[e] && kind == `OL_ADMK_LIMIT |-> !$past(
          desc_none
      ) && !$past(
          q_hit
      ) && $past(
          free_cells, 2
      ) != '0);

      c_kind_limit :
      cover property (@(posedge clk) disable iff (rst) adm_drop_event[e] && kind == `OL_ADMK_LIMIT);
    end
  endgenerate

endmodule
