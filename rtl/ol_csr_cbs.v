`include "ol_defs.vh"

module ol_csr_cbs (
    input                     clk,
    input                     rst,
    input                     wr_en,
    input  [             3:0] wr_offset,
    input  [            31:0] wr_data,
    input  [            31:0] wr_mask,
    input  [             3:0] rd_offset,
    input                     rd_sample,
    output [            31:0] rd_data,
    output                    shp_cmd_valid,
    output                    shp_cmd_write,
    output [  `OL_PORT_W-1:0] shp_cmd_port,
    output [    `OL_SQ_W-1:0] shp_cmd_sq,
    output [   `OL_SHP_W-1:0] shp_cmd_cfg,
    input                     shp_rsp_valid,
    input  [   `OL_SHP_W-1:0] shp_rsp_cfg,
    input  [`OL_CREDIT_W-1:0] shp_rsp_credit
);

  localparam PORT_W = `OL_PORT_W;
  localparam SQ_W = `OL_SQ_W;
  localparam SHP_W = `OL_SHP_W;
  localparam CREDIT_W = `OL_CREDIT_W;

  // word offsets in the page at 0x0C00
  localparam [3:0] C_INDEX = 4'h0;
  localparam [3:0] C_SLOPE = 4'h1;
  localparam [3:0] C_HI = 4'h2;
  localparam [3:0] C_LO = 4'h3;
  localparam [3:0] C_CTRL = 4'h4;
  localparam [3:0] C_CMD = 4'h5;
  localparam [3:0] C_CREDIT = 4'h6;

  // CBS_INDEX field positions
  localparam PORT_LSB = 8;

  reg  [    SQ_W-1:0] sq_reg;
  reg  [  PORT_W-1:0] port_reg;
  reg  [        31:0] slope_reg;
  reg  [        31:0] hi_reg;
  reg  [        31:0] lo_reg;
  reg                 en_reg;
  reg  [CREDIT_W-1:0] credit_reg;
  reg                 busy_reg;
  reg                 read_pending_reg;
  reg                 cmd_valid_reg;
  reg                 cmd_write_reg;
  reg  [  PORT_W-1:0] cmd_port_reg;
  reg  [    SQ_W-1:0] cmd_sq_reg;
  reg  [   SHP_W-1:0] cmd_cfg_reg;

  wire                wr_cmd = wr_en && wr_offset == C_CMD && wr_mask[0] && (wr_data[1:0] != 2'd0);
  wire                cmd_start = wr_cmd && !busy_reg;

  // the read answer loads the staging registers
  wire                load = shp_rsp_valid && read_pending_reg;
  wire                wr_slope = wr_en && wr_offset == C_SLOPE;
  wire                wr_hi = wr_en && wr_offset == C_HI;
  wire                wr_lo = wr_en && wr_offset == C_LO;
  wire                wr_ctrl = wr_en && wr_offset == C_CTRL && wr_mask[0];

  always @(posedge clk) begin
    if (rst) begin
      sq_reg           <= {SQ_W{1'b0}};
      port_reg         <= {PORT_W{1'b0}};
      slope_reg        <= 32'd0;
      hi_reg           <= 32'd0;
      lo_reg           <= 32'd0;
      en_reg           <= 1'b0;
      credit_reg       <= {CREDIT_W{1'b0}};
      busy_reg         <= 1'b0;
      read_pending_reg <= 1'b0;
      cmd_valid_reg    <= 1'b0;
    end else begin
      if (wr_en && wr_offset == C_INDEX) begin
        sq_reg <= (sq_reg & ~wr_mask[SQ_W-1:0]) | (wr_data[SQ_W-1:0] & wr_mask[SQ_W-1:0]);
        port_reg <= (port_reg & ~wr_mask[PORT_LSB+:PORT_W]) | (wr_data[PORT_LSB+:PORT_W] & wr_mask[PORT_LSB+:PORT_W]);
      end

      // a host write in the cycle of a read answer wins for its own register
      if (wr_slope) begin
        slope_reg <= (slope_reg & ~wr_mask) | (wr_data & wr_mask);
      end else if (load) begin
        slope_reg <= shp_rsp_cfg[`OL_SHP_SLOPE];
      end
      if (wr_hi) begin
        hi_reg <= (hi_reg & ~wr_mask) | (wr_data & wr_mask);
      end else if (load) begin
        hi_reg <= shp_rsp_cfg[`OL_SHP_HI];
      end
      if (wr_lo) begin
        lo_reg <= (lo_reg & ~wr_mask) | (wr_data & wr_mask);
      end else if (load) begin
        lo_reg <= shp_rsp_cfg[`OL_SHP_LO];
      end
      if (wr_ctrl) begin
        en_reg <= wr_data[0];
      end else if (load) begin
        en_reg <= shp_rsp_cfg[`OL_SHP_EN];
      end
      if (load) begin
        credit_reg <= shp_rsp_credit;
      end

      cmd_valid_reg <= cmd_start;
      if (cmd_start) begin
        busy_reg         <= 1'b1;
        read_pending_reg <= !wr_data[0];
      end else if (shp_rsp_valid) begin
        busy_reg         <= 1'b0;
        read_pending_reg <= 1'b0;
      end
    end
  end

  // both bits set runs the commit only
  always @(posedge clk) begin
    if (cmd_start) begin
      cmd_write_reg <= wr_data[0];
      cmd_port_reg  <= port_reg;
      cmd_sq_reg    <= sq_reg;
      cmd_cfg_reg   <= {en_reg, lo_reg, hi_reg, slope_reg};
    end
  end

  assign shp_cmd_valid = cmd_valid_reg;
  assign shp_cmd_write = cmd_write_reg;
  assign shp_cmd_port  = cmd_port_reg;
  assign shp_cmd_sq    = cmd_sq_reg;
  assign shp_cmd_cfg   = cmd_cfg_reg;

  // read data, sampled with the other registers
  reg [31:0] read_word;
  reg [31:0] read_word_reg;

  always @(*) begin
    case (rd_offset)
      C_INDEX:
      read_word = {{(32 - PORT_LSB - PORT_W) {1'b0}}, port_reg, {(PORT_LSB - SQ_W) {1'b0}}, sq_reg};
      C_SLOPE: read_word = slope_reg;
      C_HI: read_word = hi_reg;
      C_LO: read_word = lo_reg;
      C_CTRL: read_word = {31'd0, en_reg};
      C_CMD: read_word = {busy_reg, 31'd0};
      C_CREDIT: read_word = credit_reg;
      default: read_word = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (rd_sample) begin
      read_word_reg <= read_word;
    end
  end

  assign rd_data = read_word_reg;

endmodule
