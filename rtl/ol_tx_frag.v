`include "ol_defs.vh"

module ol_tx_frag (
    input                       clk,
    input                       rst,
    input                       head_valid,
    input  [              63:0] head_data,
    input  [               3:0] head_count,
    input                       head_last,
    input  [     `OL_LEN_W-1:0] head_offset,
    input                       head_pop,
    input                       split,
    input  [     `OL_LEN_W-1:0] known,
    input                       read_taken,
    input  [      `OL_DW_W-1:0] read_word,
    input  [               1:0] read_op,
    input                       read_vlan,
    input  [     `OL_LEN_W-1:0] read_len,
    input  [`OL_ADD_FRAG_W-1:0] add_frag,
    output                      legal,
    output [              31:0] mcrc
);

  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  // data bytes that must follow a split, the fcs making up the 64
  localparam [`OL_LEN_W-1:0] REST_BYTES = 60;
  localparam [`OL_LEN_W-1:0] FCS_BYTES = 4;
  localparam [`OL_LEN_W-1:0] PAD_BYTES = `OL_MIN_FRAME - 4;
  localparam [`OL_LEN_W-1:0] RTAG_BYTES = `OL_RTAG_BYTES;
  localparam [`OL_LEN_W-1:0] GROW_MIN = PAD_BYTES - RTAG_BYTES;
  localparam [`OL_LEN_W-1:0] SHRINK_MIN = PAD_BYTES + RTAG_BYTES;
  localparam [15:0] RTAG_TYPE = `OL_ETYPE_RTAG;
  localparam [15:0] RTAG_LANES = {RTAG_TYPE[7:0], RTAG_TYPE[15:8]};
  localparam LENS_DEPTH = 4;

  reg  [         31:0] base_reg;
  reg  [         31:0] crc_head_reg;
  reg  [`OL_LEN_W-1:0] frag_start_reg;
  reg                  legal_reg;
  wire [         31:0] crc_out;

  wire [`OL_LEN_W-1:0] frag_bytes = head_offset - frag_start_reg;
  wire [          2:0] frag_units = {1'b0, add_frag} + 3'd1;
  wire [`OL_LEN_W-1:0] min_frag = {{(`OL_LEN_W - 9) {1'b0}}, frag_units, 6'd0} - FCS_BYTES;

  // Length of each frame as sent, pushed once the R-TAG editor has decided, which it does at
  // the second word of an untagged frame and the third of a VLAN-tagged one. A frame that ends
  // by then is padded to 60 bytes whichever way the editor goes, so the R-TAG is looked for
  // without regard to where the frame ends.
  reg                  open_reg;
  reg                  second_reg;
  reg                  vlan_reg;
  reg                  insert_reg;
  reg  [`OL_LEN_W-1:0] len_kept_reg;
  reg  [`OL_LEN_W-1:0] len_edited_reg;

  wire                 read_start = read_word[`OL_DW_START];
  wire                 read_end = read_word[`OL_DW_END];
  wire                 read_insert = read_op == `OL_RTAG_INSERT;
  wire                 read_remove = read_op == `OL_RTAG_REMOVE;
  wire                 read_known = read_len != {`OL_LEN_W{1'b0}};

  // padded lengths, left at zero for a cut-through copy
  wire [`OL_LEN_W-1:0] len_kept = (read_known && read_len < PAD_BYTES) ? PAD_BYTES : read_len;
  wire [`OL_LEN_W-1:0] len_grown = (read_len < GROW_MIN) ? PAD_BYTES : read_len + RTAG_BYTES;
  wire [`OL_LEN_W-1:0] len_shrunk = (read_len < SHRINK_MIN) ? PAD_BYTES : read_len - RTAG_BYTES;

  // r-tag at its place, lanes 4-5 of the second word or lanes 0-1 of the third
  wire rtag_found = vlan_reg ? (read_word[15:0] == RTAG_LANES) : (read_word[47:32] == RTAG_LANES);

  wire start_push = read_taken && read_start &&
      (!read_known || read_end || !(read_insert || read_remove));
  wire decide = read_taken && !read_start && open_reg && (read_end || !vlan_reg || !second_reg);
  wire lens_push = start_push || decide;
  wire [`OL_LEN_W-1:0] lens_value = start_push ? len_kept :
      (insert_reg ^ rtag_found) ? len_edited_reg : len_kept_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_reg   <= 1'b0;
      second_reg <= 1'b0;
      vlan_reg   <= 1'b0;
      insert_reg <= 1'b0;
    end else if (read_taken) begin
      open_reg   <= read_start ? !start_push : (open_reg && !decide);
      second_reg <= read_start;
      if (read_start) begin
        vlan_reg   <= read_vlan;
        insert_reg <= read_insert;
      end
    end
  end

  always @(posedge clk) begin
    if (read_taken && read_start) begin
      len_kept_reg   <= len_kept;
      len_edited_reg <= read_insert ? len_grown : len_shrunk;
    end
  end

  wire lens_valid;
  wire [`OL_LEN_W-1:0] lens_head;

  ol_fifo #(
      .WIDTH(`OL_LEN_W),
      .DEPTH(LENS_DEPTH)
  ) u_lens (
      .clk    (clk),
      .rst    (rst),
      .s_valid(lens_push),
      .s_ready(),
      .s_data (lens_value),
      .m_valid(lens_valid),
      .m_ready(head_pop && head_last),
      .m_data (lens_head),
      .level  ()
  );

  // rest known from the stored length or from the words in the feed
  wire [`OL_LEN_W:0] rest_end = {1'b0, head_offset} + {1'b0, REST_BYTES};
  wire stored_rest = lens_valid && ({1'b0, lens_head} >= rest_end);

  // fragment crc including the slice word
  ol_crc32_64 u_crc (
      .crc_in (base_reg),
      .data   (head_data),
      .count  (head_count),
      .crc_out(crc_out)
  );

  always @(posedge clk) begin
    crc_head_reg <= crc_out;
  end

  // fragment start at each pop
  always @(posedge clk) begin
    if (rst) begin
      base_reg       <= CRC_INIT;
      frag_start_reg <= {`OL_LEN_W{1'b0}};
    end else if (head_pop) begin
      base_reg       <= (head_last || split) ? CRC_INIT : crc_head_reg;
      frag_start_reg <= head_last ? {`OL_LEN_W{1'b0}} : (split ? head_offset : frag_start_reg);
    end
  end

  // legal point after the slice word
  always @(posedge clk) begin
    if (rst) begin
      legal_reg <= 1'b0;
    end else begin
      legal_reg <= head_valid && !head_last && (frag_bytes >= min_frag) &&
          ((known >= REST_BYTES) || stored_rest);
    end
  end

  assign legal = legal_reg;
  assign mcrc  = ~crc_head_reg ^ `OL_MCRC_XOR;

endmodule
