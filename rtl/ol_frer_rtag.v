`include "ol_defs.vh"

module ol_frer_rtag (
    input                  clk,
    input                  rst,
    input                  s_valid,
    input  [ `OL_DW_W-1:0] s_word,
    input                  s_cell,
    input  [          1:0] s_op,
    input  [`OL_SEQ_W-1:0] s_seq,
    input                  s_tagged,
    output                 s_ready,
    output                 m_valid,
    output [ `OL_DW_W-1:0] m_word,
    output [          1:0] m_cells,
    input                  m_ready
);

  // what the next input word of the frame gets, from its second word on
  localparam [2:0] MODE_PASS = 3'd0;
  localparam [2:0] MODE_INSERT = 3'd1;
  localparam [2:0] MODE_REMOVE = 3'd2;
  localparam [2:0] MODE_LAG = 3'd3;
  localparam [2:0] MODE_CHECK_TAGGED = 3'd4;
  localparam [2:0] MODE_SEQ_UNTAGGED = 3'd5;
  localparam [2:0] MODE_INSERT_UNTAGGED = 3'd6;
  localparam [2:0] MODE_REMOVE_UNTAGGED = 3'd7;

  localparam [1:0] CARRY_WORD = 2'd0;
  localparam [1:0] CARRY_DOWN2 = 2'd1;
  localparam [1:0] CARRY_DOWN6 = 2'd2;

  localparam [1:0] DRAIN_CARRY = 2'd0;
  localparam [1:0] DRAIN_TAG = 2'd1;
  localparam [1:0] DRAIN_SEQ_CARRY = 2'd2;

  localparam [1:0] INDEX_FIRST = 2'd0;
  localparam [1:0] INDEX_SECOND = 2'd1;
  localparam [1:0] INDEX_LATER = 2'd2;

  localparam [7:0] LANES_NONE = 8'h00;
  localparam [7:0] LANES_ALL = 8'hFF;
  localparam [7:0] LANES_LOW2 = 8'h03;
  localparam [7:0] LANES_LOW4 = 8'h0F;
  localparam [7:0] LANES_LOW6 = 8'h3F;
  localparam [7:0] LANES_HIGH2 = 8'hC0;
  localparam [7:0] LANES_HIGH4 = 8'hF0;
  localparam [7:0] LANES_HIGH6 = 8'hFC;
  localparam [7:0] LANES_MID2 = 8'h30;
  localparam [7:0] LANES_2TO5 = 8'h3C;

  localparam [3:0] FULL_WORD = 4'd8;
  localparam [15:0] RTAG_TYPE = `OL_ETYPE_RTAG;
  localparam [7:0] RTAG_HIGH = RTAG_TYPE[15:8];
  localparam [7:0] RTAG_LOW = RTAG_TYPE[7:0];

  reg [1:0] index_reg;
  reg [2:0] mode_reg;
  reg [1:0] op_reg;
  reg tagged_reg;
  reg [63:0] tag_word_reg;
  reg [63:0] carry_reg;
  reg drain_reg;
  reg [3:0] drain_count_reg;
  reg [1:0] drain_kind_reg;
  reg drain_bad_reg;

  // a frame whose end is learned late closes with an empty end word
  wire [63:0] in_data = s_word[`OL_DW_DATA];
  wire [3:0] in_count = s_word[`OL_DW_END] ? s_word[`OL_DW_CNT] : FULL_WORD;
  wire in_end = s_word[`OL_DW_END];

  // r-tag ethertype at lanes 0-1 (tagged, third word) or 4-5 (untagged, second word)
  wire rtag_low = (in_data[7:0] == RTAG_HIGH) && (in_data[15:8] == RTAG_LOW)
      && (!in_end || in_count >= 4'd2);
  wire rtag_mid = (in_data[39:32] == RTAG_HIGH) && (in_data[47:40] == RTAG_LOW)
      && (!in_end || in_count >= 4'd6);

  // step for the input word
  reg swallow;
  reg [7:0] from_tag;
  reg [7:0] from_carry;
  reg [7:0] from_up2;
  reg [7:0] from_up6;
  reg [3:0] out_count;
  reg out_end;
  reg [3:0] leftover;
  reg [1:0] leftover_kind;
  reg [1:0] carry_load;
  reg [2:0] mode_next;

  // bytes of the word beyond the r-tag's first two, for the untagged removal
  wire [3:0] after_two = (in_count > 4'd2) ? in_count - 4'd2 : 4'd0;

  always @(*) begin
    swallow       = 1'b0;
    from_tag      = LANES_NONE;
    from_carry    = LANES_NONE;
    from_up2      = LANES_NONE;
    from_up6      = LANES_NONE;
    out_count     = in_count;
    out_end       = in_end;
    leftover      = 4'd0;
    leftover_kind = DRAIN_CARRY;
    carry_load    = CARRY_WORD;
    mode_next     = mode_reg;

    if (index_reg == INDEX_FIRST) begin
      mode_next = MODE_PASS;
    end else if (index_reg == INDEX_SECOND) begin
      case (op_reg)
        `OL_RTAG_INSERT: begin
          if (tagged_reg) begin
            // tag goes in front of the third word, or alone after a 16-byte frame
            mode_next = MODE_CHECK_TAGGED;
            if (in_end) begin
              out_end       = 1'b0;
              leftover      = `OL_RTAG_BYTES;
              leftover_kind = DRAIN_TAG;
            end
          end else if (rtag_mid) begin
            mode_next = MODE_SEQ_UNTAGGED;
          end else begin
            from_tag      = LANES_HIGH4;
            out_count     = FULL_WORD;
            out_end       = 1'b0;
            carry_load    = CARRY_DOWN2;
            mode_next     = MODE_INSERT_UNTAGGED;
            leftover      = in_end ? in_count - 4'd2 : 4'd0;
            leftover_kind = DRAIN_SEQ_CARRY;
          end
        end
        `OL_RTAG_REMOVE: begin
          // the second word always waits, so the handshake never depends on the data
          swallow = 1'b1;
          out_end = 1'b0;
          if (tagged_reg) begin
            mode_next = MODE_CHECK_TAGGED;
            leftover  = in_end ? in_count : 4'd0;
          end else if (rtag_mid) begin
            mode_next = MODE_REMOVE_UNTAGGED;
            leftover  = in_end ? 4'd4 : 4'd0;
          end else begin
            mode_next = MODE_LAG;
            leftover  = in_end ? in_count : 4'd0;
          end
        end
        default: begin
          mode_next = MODE_PASS;
        end
      endcase
    end else begin
      case (mode_reg)
        MODE_INSERT, MODE_INSERT_UNTAGGED: begin
          from_tag   = (mode_reg == MODE_INSERT_UNTAGGED) ? LANES_LOW2 : LANES_NONE;
          from_carry = (mode_reg == MODE_INSERT_UNTAGGED) ? LANES_2TO5 : LANES_LOW6;
          from_up6   = LANES_HIGH2;
          carry_load = CARRY_DOWN2;
          mode_next  = MODE_INSERT;
          if (!in_end || in_count > 4'd2) begin
            out_count = FULL_WORD;
            out_end   = 1'b0;
            leftover  = in_end ? in_count - 4'd2 : 4'd0;
          end else begin
            out_count = in_count + 4'd6;
          end
        end
        MODE_REMOVE: begin
          from_carry = LANES_LOW2;
          from_up2   = LANES_HIGH6;
          carry_load = CARRY_DOWN6;
          if (!in_end || in_count > 4'd6) begin
            out_count = FULL_WORD;
            out_end   = 1'b0;
            leftover  = in_end ? in_count - 4'd6 : 4'd0;
          end else begin
            out_count = in_count + 4'd2;
          end
        end
        MODE_LAG: begin
          from_carry = LANES_ALL;
          out_count  = FULL_WORD;
          out_end    = in_end && (in_count == 4'd0);
          leftover   = in_end ? in_count : 4'd0;
        end
        MODE_SEQ_UNTAGGED: begin
          from_tag  = LANES_LOW2;
          mode_next = MODE_PASS;
        end
        MODE_REMOVE_UNTAGGED: begin
          from_carry = LANES_LOW4;
          from_up2   = LANES_HIGH4;
          carry_load = CARRY_DOWN6;
          mode_next  = MODE_REMOVE;
          if (!in_end || in_count > 4'd6) begin
            out_count = FULL_WORD;
            out_end   = 1'b0;
            leftover  = in_end ? in_count - 4'd6 : 4'd0;
          end else begin
            out_count = after_two + 4'd4;
          end
        end
        MODE_CHECK_TAGGED: begin
          if (op_reg == `OL_RTAG_INSERT && rtag_low) begin
            // sequence number replaced in place
            from_tag  = LANES_MID2;
            mode_next = MODE_PASS;
          end else if (op_reg == `OL_RTAG_INSERT) begin
            from_tag   = LANES_LOW6;
            from_up6   = LANES_HIGH2;
            carry_load = CARRY_DOWN2;
            mode_next  = MODE_INSERT;
            if (!in_end || in_count > 4'd2) begin
              out_count = FULL_WORD;
              out_end   = 1'b0;
              leftover  = in_end ? in_count - 4'd2 : 4'd0;
            end else begin
              out_count = in_count + 4'd6;
            end
          end else if (rtag_low) begin
            // the held second word goes out, and six bytes of this one are dropped
            from_carry = LANES_ALL;
            out_count  = FULL_WORD;
            out_end    = in_end && (in_count <= 4'd6);
            carry_load = CARRY_DOWN6;
            mode_next  = MODE_REMOVE;
            leftover   = (in_end && in_count > 4'd6) ? in_count - 4'd6 : 4'd0;
          end else begin
            from_carry = LANES_ALL;
            out_count  = FULL_WORD;
            out_end    = in_end && (in_count == 4'd0);
            mode_next  = MODE_LAG;
            leftover   = in_end ? in_count : 4'd0;
          end
        end
        default: begin
          mode_next = MODE_PASS;
        end
      endcase
    end
  end

  // drain word after the last input word
  reg [7:0] from_drain_tag;
  reg [63:0] out_data;
  reg [63:0] carry_next;
  integer lane;

  always @(*) begin
    if (drain_reg) begin
      from_drain_tag = (drain_kind_reg == DRAIN_TAG) ? LANES_ALL :
          (drain_kind_reg == DRAIN_SEQ_CARRY) ? LANES_LOW2 : LANES_NONE;
    end else begin
      from_drain_tag = from_tag;
    end
  end

  // fixed lane moves of two and six
  wire [63:0] in_up2 = {in_data[47:0], 16'h0000};
  wire [63:0] in_up6 = {in_data[15:0], 48'h0000_0000_0000};
  wire [63:0] in_down2 = {16'h0000, in_data[63:16]};
  wire [63:0] in_down6 = {48'h0000_0000_0000, in_data[63:48]};

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (from_drain_tag[lane]) begin
        out_data[8*lane+:8] = tag_word_reg[8*lane+:8];
      end else if (drain_reg || from_carry[lane]) begin
        out_data[8*lane+:8] = carry_reg[8*lane+:8];
      end else if (from_up2[lane]) begin
        out_data[8*lane+:8] = in_up2[8*lane+:8];
      end else if (from_up6[lane]) begin
        out_data[8*lane+:8] = in_up6[8*lane+:8];
      end else begin
        out_data[8*lane+:8] = in_data[8*lane+:8];
      end
    end
  end

  always @(*) begin
    case (carry_load)
      CARRY_DOWN2: carry_next = in_down2;
      CARRY_DOWN6: carry_next = in_down6;
      default:     carry_next = in_data;
    endcase
  end

  // handshakes
  wire out_valid = drain_reg || (s_valid && !swallow);
  wire take = s_valid && !drain_reg && (swallow || m_ready);

  always @(posedge clk) begin
    if (rst) begin
      index_reg  <= INDEX_FIRST;
      mode_reg   <= MODE_PASS;
      op_reg     <= `OL_RTAG_NONE;
      tagged_reg <= 1'b0;
      drain_reg  <= 1'b0;
    end else begin
      if (take) begin
        if (in_end) begin
          index_reg <= INDEX_FIRST;
        end else if (index_reg != INDEX_LATER) begin
          index_reg <= index_reg + 2'd1;
        end
        mode_reg <= mode_next;
        if (index_reg == INDEX_FIRST) begin
          op_reg     <= s_op;
          tagged_reg <= s_tagged;
        end
        drain_reg <= in_end && (leftover != 4'd0);
      end else if (drain_reg && m_ready) begin
        drain_reg <= 1'b0;
      end
    end
  end

  // r-tag bytes at their lanes: byte 16 is lane 0, byte 12 lane 4
  wire [47:0] rtag_bytes = {s_seq[7:0], s_seq[15:8], 16'h0000, RTAG_LOW, RTAG_HIGH};

  always @(posedge clk) begin
    if (take) begin
      carry_reg <= carry_next;
      if (index_reg == INDEX_FIRST) begin
        tag_word_reg <= s_tagged ? {16'h0000, rtag_bytes} : {rtag_bytes[31:0], 16'h0000,
                                                                 rtag_bytes[47:32]};
      end
      if (in_end) begin
        drain_count_reg <= leftover;
        drain_kind_reg  <= leftover_kind;
        drain_bad_reg   <= s_word[`OL_DW_BAD];
      end
    end
  end

  reg [`OL_DW_W-1:0] out_word;

  always @(*) begin
    out_word              = {`OL_DW_W{1'b0}};
    out_word[`OL_DW_DATA] = out_data;
    out_word[`OL_DW_PCTX] = s_word[`OL_DW_PCTX];
    if (drain_reg) begin
      out_word[`OL_DW_CNT] = drain_count_reg;
      out_word[`OL_DW_END] = 1'b1;
      out_word[`OL_DW_BAD] = drain_bad_reg;
    end else begin
      out_word[`OL_DW_CNT]   = out_count;
      out_word[`OL_DW_START] = s_word[`OL_DW_START];
      out_word[`OL_DW_END]   = out_end;
      out_word[`OL_DW_BAD]   = out_end && s_word[`OL_DW_BAD];
    end
  end

  // Cell marks. A marked word whose last byte goes on in the carry register
  // passes its mark to the next output word, which always takes the whole
  // carry: the next edited word, or the drain word after an end word. One
  // output word can end two cells when the editor shifts the bytes.
  reg carry_mark_reg;
  wire in_mark = s_valid && !drain_reg && s_cell;
  wire mark_defer = in_end ? (leftover != 4'd0) : swallow || (mode_next == MODE_INSERT) ||
      (mode_next == MODE_INSERT_UNTAGGED) || (mode_next == MODE_REMOVE) ||
      (mode_next == MODE_REMOVE_UNTAGGED) || (mode_next == MODE_LAG);

  always @(posedge clk) begin
    if (rst) begin
      carry_mark_reg <= 1'b0;
    end else if (take) begin
      carry_mark_reg <= in_mark && mark_defer;
    end else if (drain_reg && m_ready) begin
      carry_mark_reg <= 1'b0;
    end
  end

  assign m_cells = {1'b0, carry_mark_reg} + {1'b0, in_mark && !mark_defer};

  assign s_ready = take;
  assign m_valid = out_valid;
  assign m_word  = out_word;

endmodule
