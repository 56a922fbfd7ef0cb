`include "ol_defs.vh"

module ol_rx_join #(
    parameter PORT = 0
) (
    input                       clk,
    input                       rst,
    input  [     `OL_LEN_W-1:0] cfg_max_len,
    input                       mm_rx_en,
    input                       w_valid,
    input                       w_end,
    input                       w_preempt,
    input                       w_cont,
    input  [      `OL_DW_W-1:0] w_word,
    input                       e_valid,
    input                       e_keep,
    input                       e_preempt,
    input                       e_cont,
    input                       e_check,
    input                       e_respond,
    input                       e_cut,
    input                       e_code,
    input                       e_mcrc_ok,
    input  [              31:0] e_check_bytes,
    input  [     `OL_LEN_W-1:0] e_len,
    input  [    `OL_WORD_W-1:0] e_data,
    input  [`OL_BYTE_CNT_W-1:0] e_count,
    input                       close,
    input  [     `OL_MAC_W-1:0] frame_sa,
    input  [     `OL_VID_W-1:0] frame_vid,
    output                      m_valid,
    output                      m_free,
    output [      `OL_DW_W-1:0] m_word,
    output                      frag_done,
    output                      frag_final,
    output                      lrn_valid,
    output [     `OL_LRN_W-1:0] lrn,
    output [    `OL_RXEV_W-1:0] rx_event,
    output                      verify_rx,
    output                      respond_rx
);

  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [`OL_LEN_W-1:0] FCS_BYTES = 4;
  localparam [`OL_LEN_W-1:0] MIN_FRAME = `OL_MIN_FRAME;
  localparam [`OL_LEN_W-1:0] VERIFY_BYTES = 64;
  localparam [`OL_BYTE_CNT_W-1:0] FULL_COUNT = 4'd8;
  localparam [`OL_LEN_W-1:0] WORD_BYTES = 8;
  localparam [`OL_PORT_W-1:0] PORT_ID = PORT;

  // reassembly of the preemptable context
  reg [`OL_WORD_W-1:0] rest_reg;
  reg [2:0] rest_count_reg;
  reg [31:0] crc_reg;
  reg [`OL_LEN_W-1:0] len_reg;
  reg started_reg;
  reg open_reg;
  reg multi_reg;
  reg tail_valid_reg;
  reg [`OL_WORD_W-1:0] tail_data_reg;
  reg [`OL_BYTE_CNT_W-1:0] tail_count_reg;
  reg [31:0] tail_check_reg;
  reg tail_cut_reg;
  reg tail_code_reg;
  reg close_pend_reg;

  reg [`OL_LEN_W-1:0] max_len_reg;
  reg [`OL_LEN_W-1:0] limit_reg;
  reg [`OL_LEN_W-1:0] full_limit_reg;
  reg limit_small_reg;
  reg trunc_reg;

  wire [31:0] crc_word;
  wire [31:0] crc_status;
  wire [`OL_RXEV_W:0] final_status;
  wire [`OL_RXEV_W:0] tail_status;
  wire [`OL_RXEV_W-1:0] final_event = final_status[`OL_RXEV_W-1:0];
  wire final_bad = final_status[`OL_RXEV_W];
  wire [`OL_RXEV_W-1:0] tail_event = tail_status[`OL_RXEV_W-1:0];
  wire tail_bad = tail_status[`OL_RXEV_W];
  always @(posedge clk) begin
    if (rst) begin
      max_len_reg     <= `OL_DEF_MAX_FRAME;
      limit_reg       <= `OL_DEF_MAX_FRAME - FCS_BYTES;
      full_limit_reg  <= `OL_DEF_MAX_FRAME - FCS_BYTES - WORD_BYTES;
      limit_small_reg <= 1'b0;
    end else begin
      max_len_reg     <= cfg_max_len;
      limit_reg       <= (max_len_reg > FCS_BYTES) ? max_len_reg - FCS_BYTES : {`OL_LEN_W{1'b0}};
      full_limit_reg  <= (limit_reg > WORD_BYTES) ? limit_reg - WORD_BYTES : {`OL_LEN_W{1'b0}};
      limit_small_reg <= limit_reg < WORD_BYTES;
    end
  end

  // input bytes ahead of the carried rest
  wire [`OL_BYTE_CNT_W-1:0] in_count = w_word[`OL_DW_CNT];
  reg [`OL_WORD_W-1:0] in_mask;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      in_mask[8*lane+:8] = (lane < in_count) ? 8'hFF : 8'h00;
    end
  end

  wire [`OL_WORD_W-1:0] in_data = w_word[`OL_DW_DATA] & in_mask;
  reg  [`OL_WORD_W-1:0] rest_mask;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      rest_mask[8*lane+:8] = (lane < rest_count_reg) ? 8'hFF : 8'h00;
    end
  end

  wire [2*`OL_WORD_W-1:0] joined = ({{`OL_WORD_W{1'b0}}, in_data} << (8 * rest_count_reg)) |
      {{`OL_WORD_W{1'b0}}, rest_reg & rest_mask};
  wire [`OL_BYTE_CNT_W:0] total = {2'b00, rest_count_reg} + {1'b0, in_count};

  // a preemptable mPacket ending here
  wire p_end = e_valid && e_preempt && !e_check;
  wire p_cont_ok = e_mcrc_ok && !e_code && !e_cut;
  wire p_final = p_end && !p_cont_ok;
  wire p_mid = w_valid && w_preempt && !w_end;
  wire p_last = w_end && e_preempt;
  wire p_word = p_mid || p_last;
  wire p_final_word = p_last && p_final;
  // A frame is cut at the last word that stays within the longest frame, and
  // its end word then holds no bytes.
  wire over = limit_small_reg || (len_reg > full_limit_reg);
  wire cut_now = trunc_reg || over;
  wire p_two = p_final_word && (total > {1'b0, FULL_COUNT}) && !cut_now;
  wire p_trunc = p_word && cut_now && (p_mid || total >= {1'b0, FULL_COUNT});

  // words out of the preemptable context, one a cycle
  reg out_valid;
  reg out_free;
  reg [`OL_DW_W-1:0] out_word;
  reg [`OL_BYTE_CNT_W-1:0] crc_count;
  reg [`OL_WORD_W-1:0] crc_data;

  wire close_now = (close || close_pend_reg) && !w_valid && !tail_valid_reg && open_reg;

  always @(*) begin
    out_valid = w_valid;
    out_free  = w_cont;
    out_word  = w_word;
    crc_count = {`OL_BYTE_CNT_W{1'b0}};
    crc_data  = joined[`OL_WORD_W-1:0];
    if (tail_valid_reg) begin
      out_valid             = 1'b1;
      out_free              = 1'b1;
      out_word              = {`OL_DW_W{1'b0}};
      out_word[`OL_DW_DATA] = tail_data_reg;
      out_word[`OL_DW_CNT]  = tail_count_reg;
      out_word[`OL_DW_END]  = 1'b1;
      out_word[`OL_DW_BAD]  = tail_bad;
      out_word[`OL_DW_PCTX] = 1'b1;
    end else if (close_now) begin
      out_valid              = 1'b1;
      out_free               = 1'b1;
      out_word               = {`OL_DW_W{1'b0}};
      out_word[`OL_DW_DATA]  = rest_reg & rest_mask;
      out_word[`OL_DW_CNT]   = {1'b0, rest_count_reg};
      out_word[`OL_DW_START] = !started_reg;
      out_word[`OL_DW_END]   = 1'b1;
      out_word[`OL_DW_BAD]   = 1'b1;
      out_word[`OL_DW_PCTX]  = 1'b1;
    end else if (p_word) begin
      out_word[`OL_DW_DATA]  = joined[`OL_WORD_W-1:0];
      out_word[`OL_DW_BAD]   = 1'b0;
      out_word[`OL_DW_START] = !started_reg;
      out_word[`OL_DW_PCTX]  = 1'b1;
      out_free               = w_cont;
      if (p_mid) begin
        out_valid            = !cut_now;
        out_word[`OL_DW_CNT] = FULL_COUNT;
        out_word[`OL_DW_END] = 1'b0;
        crc_count            = cut_now ? {`OL_BYTE_CNT_W{1'b0}} : FULL_COUNT;
      end else if (!p_final) begin
        out_valid            = total >= {1'b0, FULL_COUNT} && !cut_now;
        out_word[`OL_DW_CNT] = FULL_COUNT;
        out_word[`OL_DW_END] = 1'b0;
        crc_count            = out_valid ? FULL_COUNT : {`OL_BYTE_CNT_W{1'b0}};
      end else if (p_trunc) begin
        out_word[`OL_DW_CNT] = {`OL_BYTE_CNT_W{1'b0}};
        out_word[`OL_DW_END] = 1'b1;
        out_word[`OL_DW_BAD] = 1'b1;
      end else if (p_two) begin
        out_word[`OL_DW_CNT] = FULL_COUNT;
        out_word[`OL_DW_END] = 1'b0;
        crc_count            = FULL_COUNT;
      end else begin
        out_word[`OL_DW_CNT] = total[`OL_BYTE_CNT_W-1:0];
        out_word[`OL_DW_END] = 1'b1;
        out_word[`OL_DW_BAD] = final_bad;
        crc_count            = total[`OL_BYTE_CNT_W-1:0];
      end
    end
  end

  // crc over the stored bytes of the frame, and its check at the end

  ol_crc32_64 u_crc_word (
      .crc_in (crc_reg),
      .data   (crc_data),
      .count  (crc_count),
      .crc_out(crc_word)
  );

  // end status, from the end registers of the packer
  // It is worked out apart from the word path, so that no middle-word
  // decision lies ahead of the crc check. A first fragment dropped whole adds
  // no bytes.
  reg [`OL_WORD_W-1:0] end_mask;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      end_mask[8*lane+:8] = (lane < e_count) ? 8'hFF : 8'h00;
    end
  end

  wire [`OL_WORD_W-1:0] end_joined = ((e_data & end_mask) << (8 * rest_count_reg)) |
      (rest_reg & rest_mask);
  wire [`OL_BYTE_CNT_W:0] end_total = {2'b00, rest_count_reg} + {1'b0, e_count};
  wire end_trunc = e_keep && cut_now && (end_total >= {1'b0, FULL_COUNT});
  wire end_none = !e_keep || end_trunc;

  // the tail word of a two-word end shares the checker a cycle later
  wire [`OL_WORD_W-1:0] status_data = tail_valid_reg ? tail_data_reg : end_joined;
  wire [`OL_BYTE_CNT_W-1:0] status_count = tail_valid_reg ? tail_count_reg :
      end_total[`OL_BYTE_CNT_W-1:0];

  ol_crc32_64 u_crc_status (
      .crc_in (crc_reg),
      .data   (status_data),
      .count  (status_count),
      .crc_out(crc_status)
  );

  // an end that adds no bytes keeps the running crc and length
  wire [31:0] crc_end = end_none ? crc_reg : crc_status;
  wire [`OL_LEN_W-1:0] len_word = len_reg + {{(`OL_LEN_W - `OL_BYTE_CNT_W) {1'b0}}, crc_count};
  wire [`OL_LEN_W-1:0] len_all = len_reg + {{(`OL_LEN_W - `OL_BYTE_CNT_W) {1'b0}},
      end_total[`OL_BYTE_CNT_W-1:0]};
  wire [`OL_LEN_W-1:0] len_end = end_none ? len_reg : len_all;
  wire [`OL_LEN_W-1:0] len_tail = len_reg + {{(`OL_LEN_W - `OL_BYTE_CNT_W) {1'b0}}, tail_count_reg};

  // end status of a reassembled frame, first applicable cause
  function [`OL_RXEV_W:0] frame_status;
    input code;
    input cut;
    input [31:0] crc_value;
    input [31:0] check_value;
    input [`OL_LEN_W-1:0] stored;
    input [`OL_LEN_W-1:0] max_len;
    input trunc;
    input multi;
    reg [`OL_RXEV_W-1:0] status;
    begin
      status = {`OL_RXEV_W{1'b0}};
      if (cut) begin
        status[`OL_RXEV_MM_DROP] = 1'b1;
      end else if (code) begin
        status[`OL_RXEV_CODE] = 1'b1;
      end else if (stored + FCS_BYTES < MIN_FRAME) begin
        status[`OL_RXEV_RUNT] = 1'b1;
      end else if (trunc || stored + FCS_BYTES > max_len) begin
        status[`OL_RXEV_OVERSIZE] = 1'b1;
      end else if (~crc_value != check_value) begin
        status[`OL_RXEV_FCS] = 1'b1;
      end else begin
        status[`OL_RXEV_GOOD] = 1'b1;
        status[`OL_RXEV_ASSY_OK] = multi;
      end
      frame_status = {!status[`OL_RXEV_GOOD], status};
    end
  endfunction

  assign final_status = frame_status(
      e_code,
      e_cut,
      crc_end,
      e_check_bytes,
      len_end,
      max_len_reg,
      trunc_reg || end_trunc,
      multi_reg || e_cont
  );
  assign tail_status = frame_status(
      tail_code_reg,
      tail_cut_reg,
      crc_status,
      tail_check_reg,
      len_tail,
      max_len_reg,
      1'b0,
      multi_reg
  );
  // A first fragment that ends before its records are sent leaves no words.
  // A non-final one is an assembly error, a final one is counted like an
  // express frame.
  wire dropped_first = p_end && !e_keep;

  reg [`OL_RXEV_W-1:0] event_next;
  reg learn_next;

  always @(*) begin
    event_next = {`OL_RXEV_W{1'b0}};
    learn_next = 1'b0;
    if (tail_valid_reg) begin
      event_next = tail_event;
      learn_next = !tail_bad;
    end else if (dropped_first) begin
      if (p_cont_ok) begin
        event_next[`OL_RXEV_ASSY_ERR] = 1'b1;
      end else begin
        event_next = final_event;
        event_next[`OL_RXEV_GOOD] = 1'b0;
      end
    end else if (p_final_word && !p_two) begin
      event_next = final_event;
      learn_next = !final_bad;
    end
  end

  // reassembly state
  wire [`OL_WORD_W-1:0] rest_next = joined[2*`OL_WORD_W-1:`OL_WORD_W];

  always @(posedge clk) begin
    if (rst) begin
      rest_count_reg <= 3'd0;
      crc_reg        <= CRC_INIT;
      len_reg        <= {`OL_LEN_W{1'b0}};
      started_reg    <= 1'b0;
      open_reg       <= 1'b0;
      multi_reg      <= 1'b0;
      tail_valid_reg <= 1'b0;
      close_pend_reg <= 1'b0;
      trunc_reg      <= 1'b0;
    end else begin
      close_pend_reg <= (close || close_pend_reg) && !close_now && open_reg;
      if (tail_valid_reg || close_now || dropped_first || p_final_word) begin
        trunc_reg <= 1'b0;
      end else if (p_trunc) begin
        trunc_reg <= 1'b1;
      end
      tail_valid_reg <= p_two;
      if (tail_valid_reg || close_now) begin
        rest_count_reg <= 3'd0;
        crc_reg        <= CRC_INIT;
        len_reg        <= {`OL_LEN_W{1'b0}};
        started_reg    <= 1'b0;
        open_reg       <= 1'b0;
        multi_reg      <= 1'b0;
      end else if (p_word) begin
        open_reg <= !p_final_word || p_two;
        if (p_final_word && !p_two) begin
          rest_count_reg <= 3'd0;
          crc_reg        <= CRC_INIT;
          len_reg        <= {`OL_LEN_W{1'b0}};
          started_reg    <= 1'b0;
          multi_reg      <= 1'b0;
        end else begin
          if (out_valid) begin
            crc_reg     <= crc_word;
            len_reg     <= len_word;
            started_reg <= 1'b1;
          end
          if (p_last && !p_final) begin
            rest_count_reg <= total[2:0];
            multi_reg      <= 1'b1;
          end
        end
      end else if (dropped_first) begin
        rest_count_reg <= 3'd0;
        crc_reg        <= CRC_INIT;
        len_reg        <= {`OL_LEN_W{1'b0}};
        started_reg    <= 1'b0;
        open_reg       <= 1'b0;
        multi_reg      <= 1'b0;
      end
    end
  end

  wire rest_short = p_last && !p_final && (total < {1'b0, FULL_COUNT});

  always @(posedge clk) begin
    if (p_word) begin
      rest_reg <= rest_short ? joined[`OL_WORD_W-1:0] : rest_next;
    end
    if (p_two) begin
      tail_data_reg  <= rest_next;
      tail_count_reg <= total[`OL_BYTE_CNT_W-1:0] - FULL_COUNT;
      tail_check_reg <= e_check_bytes;
      tail_code_reg  <= e_code;
      tail_cut_reg   <= e_cut;
    end
  end

  // verify and respond, 60 bytes and a good mCRC
  reg verify_reg;
  reg respond_reg;
  wire check_good = e_valid && e_check && e_mcrc_ok && !e_code && e_len == VERIFY_BYTES && mm_rx_en;

  always @(posedge clk) begin
    if (rst) begin
      verify_reg  <= 1'b0;
      respond_reg <= 1'b0;
    end else begin
      verify_reg  <= check_good && !e_respond;
      respond_reg <= check_good && e_respond;
    end
  end

  // outputs
  reg lrn_valid_reg;
  reg [`OL_LRN_W-1:0] lrn_reg;
  reg [`OL_RXEV_W-1:0] event_reg;

  always @(posedge clk) begin
    if (rst) begin
      lrn_valid_reg <= 1'b0;
      event_reg     <= {`OL_RXEV_W{1'b0}};
    end else begin
      lrn_valid_reg <= learn_next && !frame_sa[`OL_MAC_W-8];
      event_reg     <= event_next;
    end
    lrn_reg[`OL_LRN_SA]   <= frame_sa;
    lrn_reg[`OL_LRN_VID]  <= frame_vid;
    lrn_reg[`OL_LRN_PORT] <= PORT_ID;
  end

  assign m_valid    = out_valid;
  assign m_free     = out_free;
  assign m_word     = out_word;
  assign frag_done  = p_end;
  assign frag_final = p_final;
  assign lrn_valid  = lrn_valid_reg;
  assign lrn        = lrn_reg;
  assign rx_event   = event_reg;
  assign verify_rx  = verify_reg;
  assign respond_rx = respond_reg;

endmodule
