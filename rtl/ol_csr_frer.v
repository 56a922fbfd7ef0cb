`include "ol_defs.vh"

module ol_csr_frer (
    input                     clk,
    input                     rst,
    input                     wr_en,
    input  [             3:0] wr_offset,
    input  [`OL_STREAM_W-1:0] wr_data,
    input  [`OL_STREAM_W-1:0] wr_mask,
    input  [             3:0] rd_offset,
    input                     rd_sample,
    output [            31:0] rd_data,
    output                    m_cnt_valid,
    input                     m_cnt_ready,
    output [`OL_STREAM_W-1:0] m_cnt_stream,
    input                     s_cnt_valid,
    input  [ `OL_FRCNT_W-1:0] s_cnt_data
);

  localparam STREAM_W = `OL_STREAM_W;
  localparam CNT_W = `OL_FRCNT_W;

  // word offsets in the page at 0x0A00
  localparam [3:0] F_INDEX = 4'h0;
  localparam [3:0] F_CMD = 4'h1;
  localparam [3:0] F_PASSED = 4'h2;
  localparam [3:0] F_DISCARDED = 4'h3;
  localparam [3:0] F_OOO = 4'h4;
  localparam [3:0] F_ROGUE = 4'h5;
  localparam [3:0] F_LOST = 4'h6;
  localparam [3:0] F_TAGLESS = 4'h7;
  localparam [3:0] F_RESETS = 4'h8;

  reg [STREAM_W-1:0] index_reg;
  reg busy_reg;
  reg request_reg;
  reg [STREAM_W-1:0] request_stream_reg;
  reg [CNT_W-1:0] counts_reg;

  wire copy_start = wr_en && wr_offset == F_CMD && wr_mask[0] && wr_data[0] && !busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      index_reg   <= {STREAM_W{1'b0}};
      busy_reg    <= 1'b0;
      request_reg <= 1'b0;
      counts_reg  <= {CNT_W{1'b0}};
    end else begin
      if (wr_en && wr_offset == F_INDEX) begin
        index_reg <= (index_reg & ~wr_mask) | (wr_data & wr_mask);
      end
      if (copy_start) begin
        busy_reg    <= 1'b1;
        request_reg <= 1'b1;
      end else begin
        if (request_reg && m_cnt_ready) begin
          request_reg <= 1'b0;
        end
        if (s_cnt_valid) begin
          busy_reg <= 1'b0;
        end
      end
      if (s_cnt_valid) begin
        counts_reg <= s_cnt_data;
      end
    end
  end

  always @(posedge clk) begin
    if (copy_start) begin
      request_stream_reg <= index_reg;
    end
  end

  assign m_cnt_valid  = request_reg;
  assign m_cnt_stream = request_stream_reg;

  // read data, sampled with the other registers
  reg [31:0] read_word;
  reg [31:0] read_word_reg;

  always @(*) begin
    case (rd_offset)
      F_INDEX: read_word = {{(32 - STREAM_W) {1'b0}}, index_reg};
      F_CMD: read_word = {busy_reg, 31'd0};
      F_PASSED: read_word = counts_reg[`OL_FRCNT_PASSED];
      F_DISCARDED: read_word = counts_reg[`OL_FRCNT_DISCARDED];
      F_OOO: read_word = counts_reg[`OL_FRCNT_OOO];
      F_ROGUE: read_word = counts_reg[`OL_FRCNT_ROGUE];
      F_LOST: read_word = counts_reg[`OL_FRCNT_LOST];
      F_TAGLESS: read_word = counts_reg[`OL_FRCNT_TAGLESS];
      F_RESETS: read_word = counts_reg[`OL_FRCNT_RESETS];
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
