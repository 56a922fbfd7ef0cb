`include "ol_defs.vh"

module ol_tx_charge_chk (
    input                     clk,
    input                     rst,
    input [2*`OL_CHG_W-1:0] tx_charge,
    input [            1:0] done,
    input [            1:0] queue_valid,
    input [            1:0] first_read,
    input [            1:0] queue_room,
    input [            1:0] owed
);

  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_channel
      wire [`OL_CHG_W-1:0] charge = tx_charge[`OL_CHG_W*ch+:`OL_CHG_W];

      // a frame charged before it was read is the only one, and only on the express channel
      a_done_after_read :
      assert property (@(posedge clk) disable iff (rst)
          done[ch] && !queue_valid[ch] |-> !owed[ch] && ch == 0);

      a_read_with_room :
      assert property (@(posedge clk) disable iff (rst) first_read[ch] |-> queue_room[ch]);

      a_done_busy :
      assert property (@(posedge clk) disable iff (rst) charge[`OL_CHG_DONE] |-> charge[`OL_CHG_BUSY]);

      a_bytes_busy :
      assert property (@(posedge clk) disable iff (rst)
          charge[`OL_CHG_BYTES] != 0 |-> charge[`OL_CHG_BUSY]);

      a_held_busy :
      assert property (@(posedge clk) disable iff (rst)
          charge[`OL_CHG_HELD] |-> charge[`OL_CHG_BUSY] && ch == 1);

      // one word and its fcs, or the overhead, in a cycle
      a_bytes_bound :
      assert property (@(posedge clk) disable iff (rst)
          charge[`OL_CHG_BYTES] <= (charge[`OL_CHG_DONE] ? `OL_CHG_OVERHEAD : 12));

      // done is a single cycle
      a_done_single :
      assert property (@(posedge clk) disable iff (rst) charge[`OL_CHG_DONE] |=> !charge[`OL_CHG_DONE]);
    end
  endgenerate

endmodule
