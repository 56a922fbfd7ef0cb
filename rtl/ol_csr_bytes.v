`include "ol_defs.vh"

module ol_csr_bytes (
    input                  clk,
    input                  rst,
    input                  add,
    input  [`OL_LEN_W-1:0] len,
    output [         31:0] lo,
    output [         31:0] hi_now
);

  reg  [31:0] lo_reg;
  reg         carry_reg;
  reg  [31:0] hi_reg;

  wire [32:0] lo_sum = {1'b0, lo_reg} + {{(33 - `OL_LEN_W) {1'b0}}, add ? len : {`OL_LEN_W{1'b0}}};
  wire [31:0] hi_sum = hi_reg + {31'd0, carry_reg};

  always @(posedge clk) begin
    if (rst) begin
      lo_reg    <= 32'd0;
      carry_reg <= 1'b0;
      hi_reg    <= 32'd0;
    end else begin
      lo_reg    <= lo_sum[31:0];
      carry_reg <= lo_sum[32];
      hi_reg    <= hi_sum;
    end
  end

  assign lo = lo_reg;
  assign hi_now = hi_sum;

endmodule
