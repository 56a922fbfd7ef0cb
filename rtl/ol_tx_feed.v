`include "ol_defs.vh"

module ol_tx_feed #(
    parameter LEVEL_W = 5,
    parameter DEPTH   = 4
) (
    input                  clk,
    input                  rst,
    input                  s_rd_valid,
    input  [ `OL_DW_W-1:0] s_rd,
    input  [          1:0] s_rd_cells,
    input                  s_rd_ct,
    input  [  LEVEL_W-1:0] s_rd_level,
    input                  s_rd_soon,
    output                 s_rd_ready,
    input  [          3:0] start_words,
    output                 ct_ok,
    output [`OL_LEN_W-1:0] known,
    output                 m_valid,
    input                  m_ready,
    output [`OL_TXE_W-1:0] m_entry
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam ENDS_DEPTH = 4;
  localparam ENDS_ADDR_W = 2;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [3:0] FULL_WORD = 4'd8;
  localparam [3:0] MIN_LAST_BYTES = 4'd4;
  localparam [3:0] LAST_MIN_WORD = 4'd7;
  localparam [3:0] WORD_INDEX_MAX = 4'd8;

  // word stage
  reg stage_valid_reg;
  reg [63:0] stage_data_reg;
  reg [3:0] stage_count_reg;
  reg stage_first_reg;
  reg stage_last_reg;
  reg stage_bad_reg;
  reg stage_ct_reg;
  reg [1:0] stage_cells_reg;
  reg [`OL_LEN_W-1:0] stage_base_reg;

  // padding state
  reg [3:0] word_index_reg;
  reg pad_reg;
  reg pad_bad_reg;

  reg [31:0] crc_reg;
  reg [2:0] lasts_reg;
  reg ct_ok_reg;

  // output slice
  reg out_valid_reg;
  reg [`OL_TXE_W-1:0] out_entry_reg;

  wire fifo_s_ready;
  wire fifo_m_valid;
  wire [`OL_TXE_W-1:0] fifo_m_data;
  wire [ADDR_W:0] fifo_level;
  wire [31:0] crc_out;
  wire ends_valid;
  wire [`OL_LEN_W-1:0] ends_offset;
  wire [ENDS_ADDR_W:0] ends_level;

  // an empty fifo is passed by, so a word reaches the slice a cycle after the stage
  wire bypass = stage_valid_reg && (fifo_level == {(ADDR_W + 1) {1'b0}}) && !out_valid_reg;
  wire stage_move = bypass || (stage_valid_reg && fifo_s_ready);
  wire stage_free = !stage_valid_reg || stage_move;
  wire take_pad = stage_free && pad_reg;
  wire take_word = stage_free && !pad_reg && s_rd_valid;
  wire out_pop = out_valid_reg && m_ready;
  wire out_load = bypass || (fifo_m_valid && !out_valid_reg);
  wire out_last = out_entry_reg[`OL_TXE_LAST];

  // incoming word
  wire [63:0] in_data = s_rd[`OL_DW_DATA];
  wire [3:0] in_count = s_rd[`OL_DW_CNT];
  wire in_start = s_rd[`OL_DW_START];
  wire in_end = s_rd[`OL_DW_END];
  wire in_bad = s_rd[`OL_DW_BAD];
  wire [3:0] in_index = in_start ? 4'd0 : word_index_reg;
  wire [3:0] next_index = (in_index == WORD_INDEX_MAX) ? WORD_INDEX_MAX : in_index + 4'd1;
  wire in_short = in_end && (in_index < LAST_MIN_WORD);
  wire [3:0] pad_count = (word_index_reg == LAST_MIN_WORD) ? MIN_LAST_BYTES : FULL_WORD;
  // frame bytes up to the end of the staged word
  wire [`OL_LEN_W-1:0] stage_offset = stage_base_reg + {{(`OL_LEN_W - 4) {1'b0}}, stage_count_reg};
  reg [63:0] in_masked;
  reg [3:0] in_stage_count;
  integer lane;

  // bytes past the end are zero, so padding needs no second mask
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      in_masked[8*lane+:8] = (in_end && (lane >= in_count)) ? 8'h00 : in_data[8*lane+:8];
    end
    if (!in_end || in_short) begin
      in_stage_count = FULL_WORD;
    end else if (in_index == LAST_MIN_WORD && in_count < MIN_LAST_BYTES) begin
      in_stage_count = MIN_LAST_BYTES;
    end else begin
      in_stage_count = in_count;
    end
  end

  // word stage load
  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
      word_index_reg  <= 4'd0;
      pad_reg         <= 1'b0;
      pad_bad_reg     <= 1'b0;
    end else begin
      if (take_pad) begin
        stage_valid_reg <= 1'b1;
        word_index_reg  <= word_index_reg + 4'd1;
        pad_reg         <= (word_index_reg != LAST_MIN_WORD);
      end else if (take_word) begin
        stage_valid_reg <= 1'b1;
        word_index_reg  <= next_index;
        pad_reg         <= in_short;
        pad_bad_reg     <= in_bad;
      end else if (stage_move) begin
        stage_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take_pad) begin
      stage_data_reg  <= 64'd0;
      stage_count_reg <= pad_count;
      stage_first_reg <= 1'b0;
      stage_last_reg  <= (word_index_reg == LAST_MIN_WORD);
      stage_bad_reg   <= pad_bad_reg;
      stage_ct_reg    <= 1'b0;
      stage_cells_reg <= 2'd0;
      stage_base_reg  <= stage_offset;
    end else if (take_word) begin
      stage_data_reg  <= in_masked;
      stage_count_reg <= in_stage_count;
      stage_first_reg <= in_start;
      stage_last_reg  <= in_end && !in_short;
      stage_bad_reg   <= in_bad && !in_short;
      stage_ct_reg    <= s_rd_ct;
      stage_cells_reg <= s_rd_cells;
      stage_base_reg  <= in_start ? {`OL_LEN_W{1'b0}} : stage_offset;
    end
  end

  // running fcs
  ol_crc32_64 u_crc (
      .crc_in (crc_reg),
      .data   (stage_data_reg),
      .count  (stage_count_reg),
      .crc_out(crc_out)
  );

  always @(posedge clk) begin
    if (rst) begin
      crc_reg <= CRC_INIT;
    end else if (stage_move) begin
      crc_reg <= stage_last_reg ? CRC_INIT : crc_out;
    end
  end

  // prepared words
  reg [`OL_TXE_W-1:0] stage_entry;

  always @(*) begin
    stage_entry                = {`OL_TXE_W{1'b0}};
    stage_entry[`OL_TXE_DATA]  = stage_data_reg;
    stage_entry[`OL_TXE_CNT]   = stage_count_reg;
    stage_entry[`OL_TXE_FIRST] = stage_first_reg;
    stage_entry[`OL_TXE_LAST]  = stage_last_reg;
    stage_entry[`OL_TXE_BAD]   = stage_bad_reg;
    stage_entry[`OL_TXE_CT]    = stage_ct_reg;
    stage_entry[`OL_TXE_CRC]   = crc_out;
    stage_entry[`OL_TXE_OFF]   = stage_offset;
    stage_entry[`OL_TXE_CELLS] = stage_cells_reg;
  end

  ol_fifo #(
      .WIDTH(`OL_TXE_W),
      .DEPTH(DEPTH)
  ) u_words (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stage_valid_reg && !bypass),
      .s_ready(fifo_s_ready),
      .s_data (stage_entry),
      .m_valid(fifo_m_valid),
      .m_ready(out_load && !bypass),
      .m_data (fifo_m_data),
      .level  (fifo_level)
  );

  // The slice keeps the fifo read mux out of the emitter's paths. It refills only when empty, a
  // cycle after a pop, so the pop never reaches the wide load enable; the pcs takes a word at
  // most every third cycle.
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (out_pop) begin
      out_valid_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_entry_reg <= bypass ? stage_entry : fifo_m_data;
    end
  end

  // frame ends held in the fifo and the slice
  always @(posedge clk) begin
    if (rst) begin
      lasts_reg <= 3'd0;
    end else begin
      lasts_reg <= lasts_reg + {2'd0, stage_move && stage_last_reg} - {2'd0, out_pop && out_last};
    end
  end

  // end offsets of the frames held, oldest first
  ol_fifo #(
      .WIDTH(`OL_LEN_W),
      .DEPTH(ENDS_DEPTH)
  ) u_ends (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stage_move && stage_last_reg),
      .s_ready(),
      .s_data (stage_offset),
      .m_valid(ends_valid),
      .m_ready(out_pop && out_last),
      .m_data (ends_offset),
      .level  (ends_level)
  );

  // cut-through start: words on hand, or the end already here
  wire [LEVEL_W:0] words_held = {1'b0, s_rd_level} + {{(LEVEL_W - ADDR_W) {1'b0}}, fifo_level}
      + {{LEVEL_W{1'b0}}, stage_valid_reg} + {{LEVEL_W{1'b0}}, out_valid_reg};

  // A threshold of zero lets a cut-through frame start on the buffer's promise of its start
  // word, before the word is here. The promise stands only while nothing else is held.
  reg early_reg;
  wire feed_empty = !stage_valid_reg && (fifo_level == {(ADDR_W + 1) {1'b0}}) && !out_valid_reg
      && !pad_reg;

  always @(posedge clk) begin
    if (rst) begin
      ct_ok_reg <= 1'b0;
      early_reg <= 1'b0;
    end else begin
      ct_ok_reg <= (words_held >= {{(LEVEL_W - 3) {1'b0}}, start_words}) || (lasts_reg != 3'd0)
          || (stage_valid_reg && stage_last_reg) || pad_reg;
      early_reg <= (start_words == 4'd0) && s_rd_soon && !s_rd_valid && feed_empty;
    end
  end

  // Frame bytes known to follow the slice word, counting only words held here. The end is
  // registered: a late value is smaller or the same, and a pop of an end reaches it before the
  // next frame's word reaches the slice.
  reg [`OL_LEN_W-1:0] known_end_reg;

  always @(posedge clk) begin
    if (rst) begin
      known_end_reg <= {`OL_LEN_W{1'b0}};
    end else begin
      known_end_reg <= ends_valid ? ends_offset : stage_offset;
    end
  end

  assign s_rd_ready = take_word;
  // with the slice empty, ct_ok is the promise
  assign ct_ok = out_valid_reg ? ct_ok_reg : early_reg;
  assign known = known_end_reg - out_entry_reg[`OL_TXE_OFF];
  assign m_valid = out_valid_reg;
  assign m_entry = out_entry_reg;

endmodule
