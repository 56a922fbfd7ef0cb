`include "ol_defs.vh"

module ol_tx_emit (
    input                   clk,
    input                   rst,
    input                   e_valid,
    input  [ `OL_TXE_W-1:0] e_entry,
    output                  e_pop,
    input                   ct_ok,
    input                   p_valid,
    input  [ `OL_TXE_W-1:0] p_entry,
    output                  p_pop,
    output                  p_split,
    input                   p_legal,
    input  [          31:0] p_mcrc,
    input                   mm_active,
    input                   mm_hold,
    input                   verify_req,
    input                   respond_req,
    output                  verify_sent,
    output                  respond_sent,
    input                   link,
    input                   tx_en,
    output [          63:0] m_tx_data,
    output [           7:0] m_tx_ctrl,
    input                   m_tx_ready,
    output                  frame_event,
    output                  underrun_event,
    output                  frag_event,
    output                  drop_event,
    output                  e_sent,
    output                  p_sent,
    output                  e_cut,
    output                  p_cut,
    output                  p_held,
    output [`OL_DONE_W-1:0] e_cells_done,
    output [`OL_DONE_W-1:0] p_cells_done
);

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_START = 3'd1;
  localparam [2:0] PH_DATA = 3'd2;
  localparam [2:0] PH_SPILL = 3'd3;
  localparam [2:0] PH_ABORT = 3'd4;
  localparam [2:0] PH_WAIT = 3'd5;

  localparam [1:0] SRC_EXPRESS = 2'd0;
  localparam [1:0] SRC_PREEMPT = 2'd1;
  localparam [1:0] SRC_VERIFY = 2'd2;

  localparam [63:0] WORD_IDLE = {8{`OL_XG_IDLE}};
  localparam [39:0] START_LOW_HEAD = {{4{`OL_XG_PREAMBLE}}, `OL_XG_START};
  localparam [63:0] WORD_START_HIGH = {{3{`OL_XG_PREAMBLE}}, `OL_XG_START, {4{`OL_XG_IDLE}}};
  localparam [63:0] WORD_ERROR = {{7{`OL_XG_IDLE}}, `OL_XG_ERROR};
  localparam [31:0] HALF_ERROR = {{3{`OL_XG_IDLE}}, `OL_XG_ERROR};
  localparam [7:0] CTRL_ALL = 8'hFF;
  localparam [7:0] CTRL_LANE0 = 8'h01;
  localparam [7:0] CTRL_START_HIGH = 8'h1F;
  localparam [7:0] CTRL_HIGH_HALF = 8'hF0;

  localparam [4:0] GAP_MAX = 5'd31;
  localparam [4:0] GAP_MIN = 5'd9;
  localparam [5:0] GAP_TARGET = 6'd12;
  localparam [4:0] WORD_BYTES = 5'd8;
  localparam [4:0] HALF_BYTES = 5'd4;
  localparam [4:0] FCS_BYTES = 5'd4;
  localparam [3:0] TAIL_FULL = 4'd8;

  // verify and respond mpackets: 60 zero bytes, and a crc field whose complement is their mcrc
  localparam [2:0] VERIFY_LAST_WORD = 3'd7;
  localparam [3:0] VERIFY_LAST_BYTES = 4'd4;
  localparam [31:0] ZEROS_FCS = 32'h04128908;
  localparam [31:0] VERIFY_CRC = ~(ZEROS_FCS ^ `OL_MCRC_XOR);
  localparam [1:0] FRAME_COUNT_INIT = 2'd3;

  reg [2:0] phase_reg;
  reg [2:0] phase_next;
  reg [63:0] out_data_reg;
  reg [63:0] out_data_next;
  reg [7:0] out_ctrl_reg;
  reg [7:0] out_ctrl_next;
  reg out_idle_reg;
  reg out_idle_next;
  reg [4:0] gap_reg;
  reg [4:0] gap_next;
  reg [1:0] deficit_reg;
  reg [1:0] deficit_next;
  reg high_reg;
  reg high_next;
  reg [31:0] carry_reg;
  reg [31:0] carry_next;
  reg [63:0] tail_bytes_reg;
  reg [63:0] tail_bytes_next;
  reg [3:0] tail_count_reg;
  reg [3:0] tail_count_next;
  reg tail_done_reg;
  reg tail_done_next;
  reg e_drain_reg;
  reg e_drain_next;
  reg p_drain_reg;
  reg p_drain_next;
  reg [1:0] src_reg;
  reg [1:0] src_next;
  reg [2:0] verify_word_reg;
  reg [2:0] verify_word_next;
  reg p_held_reg;
  reg p_held_next;
  reg p_mode_reg;
  reg p_mode_next;
  reg [1:0] frame_count_reg;
  reg [1:0] frame_count_next;
  reg [1:0] frag_count_reg;
  reg [1:0] frag_count_next;
  reg preempt_reg;
  reg frame_event_reg;
  reg underrun_event_reg;
  reg frag_event_reg;
  reg drop_event_reg;
  reg verify_sent_reg;
  reg respond_sent_reg;
  reg emit_pop;
  reg frame_done;
  reg underrun;
  reg frag_sent;
  reg dropped;
  reg start_taken;
  reg load_word;

  // smd and fragment count codes
  function [7:0] smd_start;
    input [1:0] count;
    begin
      case (count)
        2'd0: smd_start = `OL_SMD_S0;
        2'd1: smd_start = `OL_SMD_S1;
        2'd2: smd_start = `OL_SMD_S2;
        default: smd_start = `OL_SMD_S3;
      endcase
    end
  endfunction

  function [7:0] smd_cont;
    input [1:0] count;
    begin
      case (count)
        2'd0: smd_cont = `OL_SMD_C0;
        2'd1: smd_cont = `OL_SMD_C1;
        2'd2: smd_cont = `OL_SMD_C2;
        default: smd_cont = `OL_SMD_C3;
      endcase
    end
  endfunction

  function [7:0] frag_code;
    input [1:0] count;
    begin
      case (count)
        2'd0: frag_code = `OL_FRAG_C0;
        2'd1: frag_code = `OL_FRAG_C1;
        2'd2: frag_code = `OL_FRAG_C2;
        default: frag_code = `OL_FRAG_C3;
      endcase
    end
  endfunction

  // deficit left by a gap of the given length
  function [1:0] deficit_after;
    input [5:0] gap;
    input [1:0] deficit;
    reg [5:0] limit;
    begin
      limit = GAP_TARGET + {4'd0, deficit};
      deficit_after = (gap >= limit) ? 2'd0 : limit[1:0] - gap[1:0];
    end
  endfunction

  // verify and respond words
  reg [`OL_TXE_W-1:0] v_entry;

  always @(*) begin
    v_entry                = {`OL_TXE_W{1'b0}};
    v_entry[`OL_TXE_CNT]   = (verify_word_reg == VERIFY_LAST_WORD) ? VERIFY_LAST_BYTES : TAIL_FULL;
    v_entry[`OL_TXE_FIRST] = (verify_word_reg == 3'd0);
    v_entry[`OL_TXE_LAST]  = (verify_word_reg == VERIFY_LAST_WORD);
    v_entry[`OL_TXE_CRC]   = VERIFY_CRC;
  end

  // start candidates in order: express, respond, verify, held continuation, new preemptable frame
  // Only a held continuation starts while tx_en is clear, so the frame is finished whole.
  wire       e_first = e_entry[`OL_TXE_FIRST];
  wire       e_ct = e_entry[`OL_TXE_CT];
  wire       p_first = p_entry[`OL_TXE_FIRST];
  // With no express word at hand, ct_ok is the buffer's promise of a cut-through start word
  // before the next strobe but one, so the start character can go out first.
  wire       e_ready = (e_valid ? e_first && (!e_ct || ct_ok) : ct_ok) && !e_drain_reg && tx_en;
  wire       r_ready = respond_req && tx_en;
  wire       v_ready = verify_req && tx_en;
  wire       c_ready = p_held_reg && mm_active && !mm_hold && p_valid && !p_drain_reg;
  wire       s_ready = !p_held_reg && p_valid && p_first && !p_drain_reg && !mm_hold && tx_en;
  wire [1:0] next_frame_count = frame_count_reg + 2'd1;

  reg        any_ready;
  reg  [1:0] start_src;
  reg  [7:0] smd_byte;
  reg  [7:0] preamble_byte;

  always @(*) begin
    any_ready     = 1'b1;
    start_src     = SRC_EXPRESS;
    smd_byte      = `OL_SMD_E;
    preamble_byte = `OL_XG_PREAMBLE;
    if (e_ready) begin
      start_src = SRC_EXPRESS;
    end else if (r_ready) begin
      start_src = SRC_VERIFY;
      smd_byte  = `OL_SMD_R;
    end else if (v_ready) begin
      start_src = SRC_VERIFY;
      smd_byte  = `OL_SMD_V;
    end else if (c_ready) begin
      start_src     = SRC_PREEMPT;
      smd_byte      = frag_code(frag_count_reg);
      preamble_byte = smd_cont(frame_count_reg);
    end else if (s_ready) begin
      start_src = SRC_PREEMPT;
      smd_byte  = mm_active ? smd_start(next_frame_count) : `OL_SMD_E;
    end else begin
      any_ready = 1'b0;
    end
  end

  // Preemptable and verify words reach the byte stream through a registered copy, so their mux
  // stays out of it. The copy lags its channel by a cycle and is void in the cycle after a pop;
  // the channel refills a cycle after the pop, so a word is ready by the next strobe. Between
  // mpackets it follows the source that would start, because a start word that replaces an
  // idle can be taken in the next cycle. Express words skip the copy, which keeps a cut-through
  // word within two cycles of the read channel.
  reg  [`OL_TXE_W-1:0] head_reg;
  reg                  head_valid_reg;
  reg  [`OL_TXE_W-1:0] source_entry;
  reg                  source_valid;
  wire [          1:0] source = (phase_reg == PH_IDLE) ? start_src : src_reg;

  always @(*) begin
    case (source)
      SRC_EXPRESS: begin
        source_entry = e_entry;
        source_valid = e_valid && !e_pop;
      end
      SRC_PREEMPT: begin
        source_entry = p_entry;
        source_valid = p_valid && !p_pop;
      end
      default: begin
        source_entry = v_entry;
        source_valid = !emit_pop;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= source_valid;
    end
  end

  always @(posedge clk) begin
    head_reg <= source_entry;
  end

  // The source of the word on its way out is kept one-hot, and the express and
  // held words are each laid out in full, so the source selects only the
  // finished bytes.
  reg src_express_reg;
  reg src_preempt_reg;
  reg src_verify_reg;
  wire from_express = src_express_reg;
  wire from_preempt = src_preempt_reg;
  wire from_verify = src_verify_reg;
  wire head_valid = from_express ? e_valid : head_valid_reg;

  wire [63:0] e_data = e_entry[`OL_TXE_DATA];
  wire [3:0] e_count = e_entry[`OL_TXE_CNT];
  wire e_last = e_entry[`OL_TXE_LAST];
  wire e_bad = e_entry[`OL_TXE_BAD];
  wire [31:0] e_fcs = e_bad ? e_entry[`OL_TXE_CRC] : ~e_entry[`OL_TXE_CRC];
  wire [63:0] h_data = head_reg[`OL_TXE_DATA];
  wire [3:0] h_count = head_reg[`OL_TXE_CNT];
  wire h_last = head_reg[`OL_TXE_LAST];
  wire h_bad = head_reg[`OL_TXE_BAD];
  wire [31:0] h_fcs = h_bad ? head_reg[`OL_TXE_CRC] : ~head_reg[`OL_TXE_CRC];

  wire [31:0] head_high = from_express ? e_data[63:32] : h_data[63:32];
  wire head_last = from_express ? e_last : h_last;
  wire head_bad = from_express ? e_bad : h_bad;

  // a preemptable word ends its fragment when the point after it is legal and express or hold waits
  wire split = from_preempt && p_mode_reg && preempt_reg && p_legal;
  wire h_word_last = h_last || split;
  wire [31:0] h_check = split ? p_mcrc : h_fcs;
  wire word_last = from_express ? e_last : h_word_last;
  wire word_done = head_last && !head_bad && !from_verify;

  wire [63:0] word_start_low = {smd_byte, preamble_byte, {1{`OL_XG_PREAMBLE}}, START_LOW_HEAD};
  wire [31:0] preamble_carry = {smd_byte, preamble_byte, {2{`OL_XG_PREAMBLE}}};

  // start lane: lane 0 when the gap allows, else lane 4
  wire [4:0] gap_need = GAP_MIN + {3'd0, deficit_reg};
  wire [4:0] gap_plus_word = (gap_reg > GAP_MAX - WORD_BYTES) ? GAP_MAX : gap_reg + WORD_BYTES;
  wire start_ok = link && any_ready;
  wire start_low = start_ok && (gap_reg >= gap_need);
  wire start_high = start_ok && (gap_reg >= gap_need - HALF_BYTES);
  wire early_low = start_ok && out_idle_reg && (gap_reg >= gap_need + WORD_BYTES);
  wire early_high = start_ok && out_idle_reg && (gap_reg >= gap_need + HALF_BYTES);

  // byte stream of a word behind the carry, with the check and terminate after the last byte
  // The byte count is taken as a thermometer (more[i] is set while more than
  // i bytes are in), so every lane is picked without an add or subtract.
  function [135:0] line_of;
    input [63:0] data;
    input [3:0] count;
    input last;
    input [31:0] check;
    input high;
    input [31:0] carry;
    reg [15:0] count_more;
    reg [15:0] more;
    reg [15:0] at;
    reg [95:0] body;
    integer pos;
    reg [135:0] result;
    integer k;
    begin
      for (pos = 0; pos < 16; pos = pos + 1) begin
        count_more[pos] = {1'b0, count} > pos[4:0];
      end
      more = high ? {count_more[11:0], 4'hF} : count_more;
      at = more ^ {more[14:0], 1'b1};
      body = high ? {data, carry} : {32'd0, data};
      for (pos = 0; pos < 16; pos = pos + 1) begin
        result[8*pos+:8] = `OL_XG_IDLE;
      end
      for (pos = 4; pos < 16; pos = pos + 1) begin
        if (at[pos-4]) begin
          result[8*pos+:8] = `OL_XG_TERM;
        end
      end
      for (k = 0; k < 4; k = k + 1) begin
        for (pos = k; pos < 16; pos = pos + 1) begin
          if (at[pos-k]) begin
            result[8*pos+:8] = check[8*k+:8];
          end
        end
      end
      for (pos = 0; pos < 12; pos = pos + 1) begin
        if (!last || more[pos]) begin
          result[8*pos+:8] = body[8*pos+:8];
        end
      end
      for (pos = 0; pos < 8; pos = pos + 1) begin
        result[128+pos] = 1'b0;
      end
      for (pos = 4; pos < 8; pos = pos + 1) begin
        result[128+pos] = last && !more[pos-4];
      end
      line_of = result;
    end
  endfunction

  // Both lines are kept as nets, because synthesis would otherwise move the
  // source select in front of the shared line logic.
  (* keep *) wire [135:0] e_line = line_of(e_data, e_count, e_last, e_fcs, high_reg, carry_reg);
  (* keep *) wire [135:0] h_line = line_of(h_data, h_count, h_word_last, h_check, high_reg, carry_reg);
  wire [4:0] e_end_bytes = {1'b0, e_count} + (high_reg ? HALF_BYTES : 5'd0) + FCS_BYTES;
  wire [4:0] h_end_bytes = {1'b0, h_count} + (high_reg ? HALF_BYTES : 5'd0) + FCS_BYTES;
  wire [135:0] line = from_express ? e_line : h_line;
  wire [127:0] stream = line[127:0];
  wire [7:0] stream_ctrl = line[135:128];
  wire [4:0] end_bytes = from_express ? e_end_bytes : h_end_bytes;
  integer lane;

  // tail word
  reg [63:0] tail_word;
  reg [ 7:0] tail_ctrl;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (lane[3:0] < tail_count_reg) begin
        tail_word[8*lane+:8] = tail_bytes_reg[8*lane+:8];
        tail_ctrl[lane] = 1'b0;
      end else if (lane[3:0] == tail_count_reg) begin
        tail_word[8*lane+:8] = `OL_XG_TERM;
        tail_ctrl[lane] = 1'b1;
      end else begin
        tail_word[8*lane+:8] = `OL_XG_IDLE;
        tail_ctrl[lane] = 1'b1;
      end
    end
  end

  // next word
  always @(*) begin
    phase_next       = phase_reg;
    out_data_next    = out_data_reg;
    out_ctrl_next    = out_ctrl_reg;
    out_idle_next    = out_idle_reg;
    gap_next         = gap_reg;
    deficit_next     = deficit_reg;
    high_next        = high_reg;
    carry_next       = carry_reg;
    tail_bytes_next  = tail_bytes_reg;
    tail_count_next  = tail_count_reg;
    tail_done_next   = tail_done_reg;
    e_drain_next     = e_drain_reg;
    p_drain_next     = p_drain_reg;
    src_next         = src_reg;
    verify_word_next = (phase_reg == PH_IDLE) ? 3'd0 : verify_word_reg;
    p_held_next      = p_held_reg;
    p_mode_next      = p_mode_reg;
    frame_count_next = frame_count_reg;
    frag_count_next  = frag_count_reg;
    emit_pop         = 1'b0;
    frame_done       = 1'b0;
    underrun         = 1'b0;
    frag_sent        = 1'b0;
    dropped          = 1'b0;
    start_taken      = 1'b0;
    load_word        = 1'b0;

    if (e_drain_reg && e_valid && e_entry[`OL_TXE_LAST]) begin
      e_drain_next = 1'b0;
    end
    if (p_drain_reg && p_valid && p_entry[`OL_TXE_LAST]) begin
      p_drain_next = 1'b0;
    end

    // a held frame cannot finish once mac merge is no longer active
    if (p_held_reg && !mm_active) begin
      p_held_next  = 1'b0;
      p_drain_next = 1'b1;
      dropped      = 1'b1;
    end

    if (m_tx_ready) begin
      out_idle_next = 1'b0;
      case (phase_reg)
        PH_IDLE: begin
          if (start_low) begin
            out_data_next = word_start_low;
            out_ctrl_next = CTRL_LANE0;
            high_next     = 1'b0;
            deficit_next  = deficit_after({1'b0, gap_reg}, deficit_reg);
            phase_next    = PH_START;
            start_taken   = 1'b1;
          end else if (start_high) begin
            out_data_next = WORD_START_HIGH;
            out_ctrl_next = CTRL_START_HIGH;
            high_next     = 1'b1;
            carry_next    = preamble_carry;
            deficit_next  = deficit_after({1'b0, gap_reg} + {1'b0, HALF_BYTES}, deficit_reg);
            phase_next    = PH_START;
            start_taken   = 1'b1;
          end else begin
            out_data_next = WORD_IDLE;
            out_ctrl_next = CTRL_ALL;
            out_idle_next = 1'b1;
            gap_next      = gap_plus_word;
          end
        end
        PH_START, PH_DATA: begin
          if (link && !head_valid && from_express) begin
            // An express word due now may still come before the next strobe. An error word
            // stands in for it and goes out only if the word does not come.
            out_data_next = high_reg ? {HALF_ERROR, carry_reg} : WORD_ERROR;
            out_ctrl_next = high_reg ? CTRL_HIGH_HALF : CTRL_ALL;
            phase_next    = PH_WAIT;
          end else if (!link || !head_valid) begin
            // bytes already carried go out ahead of the error character
            out_data_next = high_reg ? {HALF_ERROR, carry_reg} : WORD_ERROR;
            out_ctrl_next = high_reg ? CTRL_HIGH_HALF : CTRL_ALL;
            gap_next      = high_reg ? HALF_BYTES : WORD_BYTES;
            phase_next    = PH_IDLE;
            underrun      = link && !from_verify;
            if (from_express) begin
              e_drain_next = 1'b1;
            end else if (from_preempt) begin
              p_drain_next = 1'b1;
              dropped      = p_mode_reg && !link;
            end
          end else begin
            load_word = 1'b1;
          end
        end
        PH_WAIT: begin
          // the stand-in error word is taken
          out_data_next = WORD_IDLE;
          out_ctrl_next = CTRL_ALL;
          out_idle_next = 1'b1;
          gap_next      = (high_reg ? HALF_BYTES : WORD_BYTES) + WORD_BYTES;
          phase_next    = PH_IDLE;
          underrun      = link;
          e_drain_next  = 1'b1;
        end
        PH_SPILL: begin
          if (!link) begin
            out_data_next = WORD_ERROR;
            out_ctrl_next = CTRL_ALL;
            gap_next      = WORD_BYTES;
            phase_next    = PH_IDLE;
          end else if (tail_count_reg == TAIL_FULL) begin
            // a full tail puts the terminate alone in lane 0 of the next word
            out_data_next   = tail_word;
            out_ctrl_next   = tail_ctrl;
            tail_count_next = 4'd0;
          end else begin
            out_data_next = tail_word;
            out_ctrl_next = tail_ctrl;
            gap_next      = WORD_BYTES - {1'b0, tail_count_reg};
            frame_done    = tail_done_reg;
            phase_next    = PH_IDLE;
          end
        end
        default: begin
          // bytes already carried go out ahead of the error character
          out_data_next = high_reg ? {HALF_ERROR, carry_reg} : WORD_ERROR;
          out_ctrl_next = high_reg ? CTRL_HIGH_HALF : CTRL_ALL;
          gap_next      = high_reg ? HALF_BYTES : WORD_BYTES;
          phase_next    = PH_IDLE;
        end
      endcase
    end else if (phase_reg == PH_WAIT) begin
      load_word = link && head_valid;
    end else if (phase_reg == PH_IDLE) begin
      // an idle not yet taken gives way to a start
      if (early_low) begin
        out_data_next = word_start_low;
        out_ctrl_next = CTRL_LANE0;
        out_idle_next = 1'b0;
        high_next     = 1'b0;
        deficit_next  = deficit_after({1'b0, gap_reg - WORD_BYTES}, deficit_reg);
        phase_next    = PH_START;
        start_taken   = 1'b1;
      end else if (early_high) begin
        out_data_next = WORD_START_HIGH;
        out_ctrl_next = CTRL_START_HIGH;
        out_idle_next = 1'b0;
        high_next     = 1'b1;
        carry_next    = preamble_carry;
        deficit_next  = deficit_after({1'b0, gap_reg - HALF_BYTES}, deficit_reg);
        phase_next    = PH_START;
        start_taken   = 1'b1;
      end
    end else if (!link && phase_reg != PH_ABORT) begin
      // link lost between strobes: drain now, error at the next strobe
      phase_next = PH_ABORT;
      high_next  = high_reg && (phase_reg != PH_SPILL);
      if (phase_reg != PH_SPILL && from_express) begin
        e_drain_next = 1'b1;
      end
      if (phase_reg != PH_SPILL && from_preempt) begin
        p_drain_next = 1'b1;
        dropped      = p_mode_reg;
      end
    end

    // data word, at its strobe or late into the stand-in
    if (load_word) begin
      out_data_next    = stream[63:0];
      out_ctrl_next    = stream_ctrl;
      carry_next       = head_high;
      emit_pop         = 1'b1;
      verify_word_next = verify_word_reg + {2'd0, from_verify};
      if (split) begin
        p_held_next = 1'b1;
      end
      if (!word_last) begin
        phase_next = PH_DATA;
      end else if (end_bytes < WORD_BYTES) begin
        gap_next   = WORD_BYTES - end_bytes;
        phase_next = PH_IDLE;
        frame_done = word_done;
      end else begin
        tail_bytes_next = stream[127:64];
        // four bits wrap, so sixteen bytes leave a full tail of eight
        tail_count_next = end_bytes[3:0] - TAIL_FULL;
        tail_done_next  = word_done;
        phase_next      = PH_SPILL;
      end
    end

    // source of the new mpacket
    if (start_taken) begin
      src_next = start_src;
      if (start_src == SRC_PREEMPT && p_held_reg) begin
        p_held_next     = 1'b0;
        frag_count_next = frag_count_reg + 2'd1;
        frag_sent       = 1'b1;
      end else if (start_src == SRC_PREEMPT) begin
        p_mode_next     = mm_active;
        frag_count_next = 2'd0;
        if (mm_active) begin
          frame_count_next = next_frame_count;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg          <= PH_IDLE;
      out_data_reg       <= WORD_IDLE;
      out_ctrl_reg       <= CTRL_ALL;
      out_idle_reg       <= 1'b1;
      gap_reg            <= GAP_MAX;
      deficit_reg        <= 2'd0;
      high_reg           <= 1'b0;
      tail_count_reg     <= 4'd0;
      tail_done_reg      <= 1'b0;
      e_drain_reg        <= 1'b0;
      p_drain_reg        <= 1'b0;
      src_reg            <= SRC_EXPRESS;
      src_express_reg    <= 1'b1;
      src_preempt_reg    <= 1'b0;
      src_verify_reg     <= 1'b0;
      verify_word_reg    <= 3'd0;
      p_held_reg         <= 1'b0;
      p_mode_reg         <= 1'b0;
      frame_count_reg    <= FRAME_COUNT_INIT;
      frag_count_reg     <= 2'd0;
      preempt_reg        <= 1'b0;
      frame_event_reg    <= 1'b0;
      underrun_event_reg <= 1'b0;
      frag_event_reg     <= 1'b0;
      drop_event_reg     <= 1'b0;
      verify_sent_reg    <= 1'b0;
      respond_sent_reg   <= 1'b0;
    end else begin
      phase_reg          <= phase_next;
      out_data_reg       <= out_data_next;
      out_ctrl_reg       <= out_ctrl_next;
      out_idle_reg       <= out_idle_next;
      gap_reg            <= gap_next;
      deficit_reg        <= deficit_next;
      high_reg           <= high_next;
      tail_count_reg     <= tail_count_next;
      tail_done_reg      <= tail_done_next;
      e_drain_reg        <= e_drain_next;
      p_drain_reg        <= p_drain_next;
      src_reg            <= src_next;
      src_express_reg    <= src_next == SRC_EXPRESS;
      src_preempt_reg    <= src_next == SRC_PREEMPT;
      src_verify_reg     <= src_next == SRC_VERIFY;
      verify_word_reg    <= verify_word_next;
      p_held_reg         <= p_held_next;
      p_mode_reg         <= p_mode_next;
      frame_count_reg    <= frame_count_next;
      frag_count_reg     <= frag_count_next;
      preempt_reg        <= mm_active && (mm_hold || e_ready);
      frame_event_reg    <= frame_done;
      underrun_event_reg <= underrun;
      frag_event_reg     <= frag_sent;
      drop_event_reg     <= dropped;
      verify_sent_reg    <= start_taken && start_src == SRC_VERIFY && !respond_req;
      respond_sent_reg   <= start_taken && start_src == SRC_VERIFY && respond_req;
    end
  end

  always @(posedge clk) begin
    carry_reg      <= carry_next;
    tail_bytes_reg <= tail_bytes_next;
  end

  // Cells finished. A word's cell marks are released when the pcs takes the
  // word that carries its last byte: the loaded word at the next strobe, or,
  // after a lane 4 start, the next word at the strobe after, because its upper
  // half goes on in the carry register. Whatever word then stands at the
  // output holds the carried bytes (data, tail, or error word). A word
  // drained from a feed is finished at once.
  localparam DONE_W = `OL_DONE_W;

  wire [1:0] e_cells = e_entry[`OL_TXE_CELLS];
  wire [1:0] p_cells = p_entry[`OL_TXE_CELLS];
  wire load_late = high_reg && ((from_express ? e_count : h_count) > 4'd4);
  wire e_load = load_word && from_express;
  wire p_load = load_word && from_preempt;
  wire [1:0] e_load_now = (e_load && !load_late) ? e_cells : 2'd0;
  wire [1:0] e_load_late = (e_load && load_late) ? e_cells : 2'd0;
  wire [1:0] p_load_now = (p_load && !load_late) ? p_cells : 2'd0;
  wire [1:0] p_load_late = (p_load && load_late) ? p_cells : 2'd0;
  wire [1:0] e_drop = (e_drain_reg && e_valid) ? e_cells : 2'd0;
  wire [1:0] p_drop = (p_drain_reg && p_valid) ? p_cells : 2'd0;

  reg [DONE_W-1:0] e_now_reg;
  reg [DONE_W-1:0] p_now_reg;
  reg [1:0] e_later_reg;
  reg [1:0] p_later_reg;

  always @(posedge clk) begin
    if (rst) begin
      e_now_reg   <= {DONE_W{1'b0}};
      p_now_reg   <= {DONE_W{1'b0}};
      e_later_reg <= 2'd0;
      p_later_reg <= 2'd0;
    end else if (m_tx_ready) begin
      e_now_reg   <= {{(DONE_W - 2) {1'b0}}, e_later_reg} + {{(DONE_W - 2) {1'b0}}, e_load_now};
      p_now_reg   <= {{(DONE_W - 2) {1'b0}}, p_later_reg} + {{(DONE_W - 2) {1'b0}}, p_load_now};
      e_later_reg <= e_load_late;
      p_later_reg <= p_load_late;
    end else begin
      e_now_reg   <= e_now_reg + {{(DONE_W - 2) {1'b0}}, e_load_now};
      p_now_reg   <= p_now_reg + {{(DONE_W - 2) {1'b0}}, p_load_now};
      e_later_reg <= e_later_reg + e_load_late;
      p_later_reg <= p_later_reg + p_load_late;
    end
  end

  assign e_cells_done = (m_tx_ready ? e_now_reg : {DONE_W{1'b0}}) + {{(DONE_W - 2) {1'b0}}, e_drop};
  assign p_cells_done = (m_tx_ready ? p_now_reg : {DONE_W{1'b0}}) + {{(DONE_W - 2) {1'b0}}, p_drop};

  assign e_pop = (emit_pop && from_express) || (e_drain_reg && e_valid);
  assign p_pop = (emit_pop && from_preempt) || (p_drain_reg && p_valid);
  assign p_split = split;
  assign m_tx_data = out_data_reg;
  assign m_tx_ctrl = out_ctrl_reg;
  assign frame_event = frame_event_reg;
  assign underrun_event = underrun_event_reg;
  assign frag_event = frag_event_reg;
  assign drop_event = drop_event_reg;
  assign verify_sent = verify_sent_reg;
  assign respond_sent = respond_sent_reg;

  // words taken for the line, and frames ended before their last word
  assign e_sent = emit_pop && from_express;
  assign p_sent = emit_pop && from_preempt;
  assign e_cut = e_drain_next && !e_drain_reg;
  assign p_cut = p_drain_next && !p_drain_reg;
  assign p_held = p_held_reg;

endmodule
