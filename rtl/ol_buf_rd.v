`include "ol_defs.vh"

module ol_buf_rd #(
    parameter PCH = 0
) (
    input                        clk,
    input                        rst,
    input                        decide,
    input                        wbus_valid,
    input  [     `OL_CELL_W-1:0] wbus_cell,
    input  [                6:0] wbus_fill,
    input                        wbus_final,
    input                        wbus_bad,
    input                        wbus_complete,
    input  [     `OL_CELL_W-1:0] wbus_next,
    input  [     `OL_CELL_W-1:0] late_cell,
    input  [                6:0] late_fill,
    input                        late_final,
    input                        late_bad,
    input                        late_complete,
    input  [     `OL_CELL_W-1:0] late_next,
    input  [`OL_CTXS*`OL_PROG_W-1:0] progress_all,
    input  [           `OL_CTXS-1:0] early_all,
    input                        s_desc_valid,
    input  [     `OL_DESC_W-1:0] s_desc,
    output                       s_desc_ready,
    output                       rd_req,
    output [     `OL_CELL_W-1:0] rd_cell,
    output [                5:0] occupancy,
    output                       sending,
    output                       on_line,
    input                        rd_grant,
    input  [  `OL_CELL_BITS-1:0] ret_row,
    input  [               12:0] link_early,
    input  [              20:12] link_late,
    output                       m_rd_valid,
    output [       `OL_DW_W-1:0] m_rd,
    output [     `OL_DESC_W-1:0] m_rd_desc,
    output [                4:0] m_rd_level,
    input                        m_rd_ready,
    output                       m_rd_soon,
    output                       done_valid,
    output [     `OL_CELL_W-1:0] done_cell,
    output [   `OL_FANOUT_W-1:0] done_fanout,
    input                        done_grant,
    output                       m_rd_cell,
    output                       cell_drained
);

  localparam FIFO_DEPTH = 16;
  localparam [5:0] FIFO_WORDS = FIFO_DEPTH;
  localparam DONE_DEPTH = 8;
  localparam DESC_DEPTH = 4;
  localparam [5:0] DRAIN_CYCLES = 6'd40;
  // words of an express frame that the transmitter holds before the frame
  // starts: its feed of six, and one more that an r-tag removal keeps
  localparam [2:0] TX_AHEAD = 3'd6;
  localparam REC_W = 24;
  localparam PROG_W = `OL_PROG_W;

  // record fields
  localparam R_VALID = 0;
  localparam R_LINK = 1;
  localparam R_PUSH = 2;
  localparam R_S_LO = 3;
  localparam R_N_LO = 7;
  localparam R_START = 11;
  localparam R_END = 12;
  localparam R_LAST_LO = 13;
  localparam R_BAD = 17;
  localparam R_RESV_LO = 18;
  localparam R_CELL_END = 23;

  // Every committed word is passed on at once. A frame that ends with an
  // empty end word after its last data word gets an end word of no bytes,
  // which only a cut-through reader can meet.
  function [3:0] word_limit;
    input [6:0] fill;
    input final_cell;
    input complete;
    begin
      if (final_cell) begin
        word_limit = fill[6:3] + {3'd0, fill[2:0] != 3'd0};
      end else if (complete) begin
        word_limit = 4'd8;
      end else begin
        word_limit = fill[6:3];
      end
    end
  endfunction

  function [3:0] words_new;
    input [3:0] limit;
    input [3:0] done_words;
    input final_cell;
    begin
      if (limit > done_words) begin
        words_new = limit - done_words;
      end else if (final_cell) begin
        words_new = 4'd1;
      end else begin
        words_new = 4'd0;
      end
    end
  endfunction

  // room for the new words, without forming the count first
  function words_fit;
    input [5:0] used_words;
    input [3:0] limit;
    input [3:0] done_words;
    input final_cell;
    begin
      if (limit > done_words) begin
        words_fit = {2'd0, limit} + used_words <= {2'd0, done_words} + FIFO_WORDS;
      end else if (final_cell) begin
        words_fit = used_words < FIFO_WORDS;
      end else begin
        words_fit = 1'b1;
      end
    end
  endfunction

  function [3:0] last_count;
    input [6:0] fill;
    input [3:0] limit;
    input [3:0] done_words;
    begin
      if (fill == 7'd0 || limit <= done_words) begin
        last_count = 4'd0;
      end else if (fill[2:0] == 3'd0) begin
        last_count = 4'd8;
      end else begin
        last_count = {1'b0, fill[2:0]};
      end
    end
  endfunction

  // current frame
  reg                     busy_reg;
  reg  [  `OL_CELL_W-1:0] head_reg;
  reg  [   `OL_CTX_W-1:0] ctx_reg;
  reg  [`OL_FANOUT_W-1:0] fanout_reg;
  reg                     ct_reg;
  reg                     drain_reg;
  reg  [  `OL_CELL_W-1:0] cell_reg;
  reg  [             3:0] word_reg;
  reg                     first_reg;
  reg                     wait_link_reg;

  // prefetch fifo
  reg  [    `OL_DW_W-1:0] fifo_reg                                              [0:FIFO_DEPTH-1];
  reg  [             3:0] wr_ptr_reg;
  reg  [             3:0] rd_ptr_reg;
  reg  [             4:0] level_reg;
  reg  [             5:0] used_reg;
  reg  [             4:0] take_reg;

  // read applied to the frame state a cycle late
  reg                     read_fin_reg;
  reg  [  `OL_CELL_W-1:0] read_cell_reg;
  reg  [             3:0] read_word_reg;

  // returns in flight, stage 1 is written this cycle
  reg  [       REC_W-1:0] stage1_reg;
  reg  [       REC_W-1:0] stage2_reg;
  reg  [       REC_W-1:0] stage3_reg;
  reg  [       REC_W-1:0] stage4_reg;

  // done cells
  reg  [  `OL_CELL_W-1:0] done_cell_reg                                         [0:DONE_DEPTH-1];
  reg  [`OL_FANOUT_W-1:0] done_fanout_reg                                       [0:DONE_DEPTH-1];
  reg  [             2:0] done_rd_reg;
  reg  [             2:0] done_wr_reg;
  reg  [             3:0] done_count_reg;

  // done pushes, written to the list a cycle later
  reg                     pend_cell_valid_reg;
  reg                     pend_head_valid_reg;
  reg  [  `OL_CELL_W-1:0] pend_cell_reg;
  reg  [  `OL_CELL_W-1:0] pend_head_reg;
  reg  [`OL_FANOUT_W-1:0] pend_fanout_reg;

  wire                    take_desc = s_desc_valid && s_desc_ready;
  wire [   `OL_CTX_W-1:0] ctx_next = take_desc ? s_desc[`OL_DESC_CTX] : ctx_reg;

  // context of a descriptor, for context numbers that never pass 16
  function [`OL_CTX_W-1:0] context_of;
    input [`OL_CTX_W-1:0] ctx;
    begin
      context_of = ctx[4] ? `OL_HOST_CTX : {1'b0, ctx[3:0]};
    end
  endfunction

  // progress of the frame's context, stable in even cycles
  reg  [      PROG_W-1:0] prog_reg;
  always @(posedge clk) begin
    prog_reg <= progress_all[context_of(ctx_next)*PROG_W+:PROG_W];
  end

  wire [`OL_CELL_W-1:0] prog_head = prog_reg[`OL_PROG_HEAD];
  wire [`OL_CELL_W-1:0] prog_cell = prog_reg[`OL_PROG_CELL];
  wire [           6:0] prog_fill = prog_reg[`OL_PROG_FILL];
  wire                  prog_complete = prog_reg[`OL_PROG_COMPLETE];
  wire [`OL_CELL_W-1:0] prog_next = prog_reg[`OL_PROG_NEXT];
  wire                  prog_final = prog_reg[`OL_PROG_FINAL];
  wire                  prog_bad = prog_reg[`OL_PROG_BAD];
  wire                  prog_hold = prog_reg[`OL_PROG_HOLD] && (prog_reg[`OL_PROG_GATE] == head_reg);

  // Words in the fifo and reserved for returns. A reservation is added a
  // cycle after it is taken, which keeps the adder off the read decision.
  // Captures and reads happen only in the wheel's even cycles, so the count
  // is exact in every cycle that can take one.
  wire [           5:0] used = used_reg;
  wire [           3:0] done_pend = {3'd0, pend_cell_valid_reg} + {3'd0, pend_head_valid_reg};
  wire                  done_room = done_count_reg + done_pend <= DONE_DEPTH - 4;

  assign occupancy = used;

  // capture from the write bus
  // A commit in the cycle a descriptor is taken is captured a cycle late from the copy of the
  // bus, which saves a frame that is already committed a wait for the read slot. Commits come
  // every other cycle, so the copy never meets a commit of its own.
  reg late_take_reg;

  always @(posedge clk) begin
    if (rst) begin
      late_take_reg <= 1'b0;
    end else begin
      late_take_reg <= take_desc && wbus_valid;
    end
  end

  // A capture from the late copy is decided apart from one from the bus, with
  // its word limit registered from the bus a cycle earlier, so the late flag
  // only picks between two finished decisions.
  reg [3:0] late_limit_reg;

  always @(posedge clk) begin
    late_limit_reg <= word_limit(wbus_fill, wbus_final, wbus_complete);
  end

  wire bus_final = late_take_reg ? late_final : wbus_final;
  wire bus_bad = late_take_reg ? late_bad : wbus_bad;
  wire bus_complete = late_take_reg ? late_complete : wbus_complete;
  wire [`OL_CELL_W-1:0] bus_next = late_take_reg ? late_next : wbus_next;
  wire [6:0] bus_fill = late_take_reg ? late_fill : wbus_fill;

  wire frame_open_ct = busy_reg && ct_reg && !wait_link_reg;

  wire [3:0] now_limit = word_limit(wbus_fill, wbus_final, wbus_complete);
  wire now_hit = frame_open_ct && wbus_valid && (wbus_cell == cell_reg);
  wire now_any = (now_limit > word_reg) || wbus_final || wbus_complete;
  wire now_fit = drain_reg || words_fit(used, now_limit, word_reg, wbus_final);

  wire late_hit = frame_open_ct && (late_cell == cell_reg);
  wire late_any = (late_limit_reg > word_reg) || late_final || late_complete;
  wire late_fit = drain_reg || words_fit(used, late_limit_reg, word_reg, late_final);

  // the bus as either decision sees it
  wire bus_hit = late_take_reg ? late_hit : now_hit;
  wire bus_any = late_take_reg ? late_any : now_any;
  wire capture_fit = late_take_reg ? late_fit : now_fit;
  wire capture = bus_hit && bus_any && done_room && capture_fit;

  wire [3:0] bus_limit = late_take_reg ? late_limit_reg : now_limit;
  wire [3:0] bus_words = words_new(bus_limit, word_reg, bus_final);

  // read in the port's read slot
  wire [3:0] prog_limit = word_limit(prog_fill, prog_final, prog_complete);
  wire [3:0] prog_words = words_new(prog_limit, word_reg, prog_final);
  wire frame_match = ct_reg && (prog_head == head_reg);
  wire prog_here = frame_match && (prog_cell == cell_reg);
  wire prog_ahead = frame_match && !prog_here && prog_complete && (prog_next == cell_reg);
  wire link_mode = !prog_here && !prog_ahead;
  wire [3:0] read_words = link_mode ? 4'd8 - word_reg : prog_here ? prog_words : 4'd0;
  wire read_any = link_mode || (prog_here && ((prog_limit > word_reg) || prog_final || prog_complete));
  wire read_fit = link_mode ? used + 6'd8 <= {2'd0, word_reg} + FIFO_WORDS : words_fit(
      used, prog_limit, word_reg, prog_final
  );

  assign rd_req = decide && busy_reg && !wait_link_reg && !capture && read_any && done_room &&
      (drain_reg || read_fit);
  assign rd_cell = cell_reg;

  wire read_issue = rd_req && rd_grant;

  // link entry of a cell read in link mode
  wire link_update = stage2_reg[R_VALID] && stage2_reg[R_LINK];
  wire [`OL_CELL_W-1:0] link_next = link_early[11:0];
  wire link_last = link_early[12];

  // Cell finished this cycle. A capture or a link return never meets a read
  // issue, so the two are kept apart.
  wire read_fin = read_issue && !link_mode;
  wire other_valid = capture || link_update;
  wire other_final = capture ? bus_final : link_last;
  wire other_advance = capture ? !bus_final && bus_complete : !link_last;
  wire [`OL_CELL_W-1:0] other_next = capture ? bus_next : link_next;
  wire [3:0] other_limit = capture ? bus_limit : 4'd8;
  wire read_advance = !prog_final && prog_complete;

  wire fin_valid = read_fin || other_valid;
  wire fin_final = read_fin ? prog_final : other_final;
  wire fin_advance = read_fin ? read_advance : other_advance;

  // frame state after this cycle, without a read and with one
  wire [`OL_CELL_W-1:0] other_cell = (other_valid && !other_final && other_advance) ? other_next :
      take_desc ? s_desc[`OL_DESC_HEAD] : cell_reg;
  wire [3:0] other_word = (other_valid && !other_final) ? (other_advance ? 4'd0 : other_limit) :
      take_desc ? 4'd0 : word_reg;
  wire [`OL_CELL_W-1:0] read_cell = read_advance ? prog_next : cell_reg;
  wire [3:0] read_word = prog_final ? word_reg : read_advance ? 4'd0 : prog_limit;

  // The head cell is counted only at the frame's end. It stays allocated while
  // any reader is on the frame, so the progress register's head identifies it.
  wire done_push_cell = fin_valid && (fin_final || fin_advance) && (cell_reg != head_reg);
  wire done_push_head = fin_valid && fin_final;

  // A read is applied to the cell and word in the odd cycle after it, in which
  // no capture, read, link return or new descriptor can meet it.
  always @(posedge clk) begin
    if (rst) begin
      read_fin_reg <= 1'b0;
    end else begin
      read_fin_reg <= read_fin && !prog_final;
    end
    read_cell_reg <= read_cell;
    read_word_reg <= read_word;
  end

  // frame state
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      wait_link_reg <= 1'b0;
      first_reg <= 1'b0;
      word_reg <= 4'd0;
      ctx_reg <= {`OL_CTX_W{1'b0}};
    end else begin
      if (take_desc) begin
        busy_reg <= 1'b1;
        head_reg <= s_desc[`OL_DESC_HEAD];
        ctx_reg <= s_desc[`OL_DESC_CTX];
        fanout_reg <= s_desc[`OL_DESC_FANOUT];
        ct_reg <= s_desc[`OL_DESC_CT];
        drain_reg <= s_desc[`OL_DESC_BAD];
        first_reg <= 1'b1;
      end
      cell_reg <= read_fin_reg ? read_cell_reg : other_cell;
      word_reg <= read_fin_reg ? read_word_reg : other_word;
      if (capture || read_issue) begin
        first_reg <= 1'b0;
      end
      if (read_issue && link_mode) begin
        wait_link_reg <= 1'b1;
      end
      if (link_update) begin
        wait_link_reg <= 1'b0;
      end
      if (fin_valid && fin_final) begin
        busy_reg <= 1'b0;
      end
    end
  end

  // return records
  wire [REC_W-1:0] capture_rec = {
    bus_final || bus_complete,
    {1'b0, bus_words} & {5{!drain_reg}},
    bus_bad && bus_final,
    last_count(bus_fill, bus_limit, word_reg),
    bus_final,
    first_reg,
    bus_words,
    word_reg,
    !drain_reg,
    1'b0,
    1'b1
  };

  wire [REC_W-1:0] read_rec = {
    link_mode || prog_final || prog_complete,
    {1'b0, read_words} & {5{!drain_reg}},
    prog_bad && prog_final,
    last_count(prog_fill, prog_limit, word_reg),
    prog_final,
    first_reg,
    read_words,
    word_reg,
    !drain_reg,
    link_mode,
    1'b1
  };

  always @(posedge clk) begin
    if (rst) begin
      stage1_reg <= {REC_W{1'b0}};
      stage2_reg <= {REC_W{1'b0}};
      stage3_reg <= {REC_W{1'b0}};
      stage4_reg <= {REC_W{1'b0}};
    end else begin
      stage1_reg <= stage2_reg;
      // a late capture joins a stage further on, in step with the row it takes
      stage2_reg <= (capture && late_take_reg) ? capture_rec : stage3_reg;
      stage3_reg <= (capture && !late_take_reg) ? capture_rec : stage4_reg;
      stage4_reg <= read_issue ? read_rec : {REC_W{1'b0}};
    end
  end

  // words pushed by the record in stage 1
  wire [3:0] push_start = stage1_reg[R_S_LO+:4];
  wire link_rec = stage1_reg[R_LINK];
  wire late_last = link_late[12];
  wire [6:0] late_count = link_late[19:13];
  wire [3:0] late_limit = word_limit(late_count, late_last, !late_last);
  wire [3:0] push_words = link_rec ? words_new(
      late_limit, push_start, late_last
  ) : stage1_reg[R_N_LO+:4];
  wire push_end = link_rec ? late_last : stage1_reg[R_END];
  wire [3:0] push_last = link_rec ? last_count(
      late_count, late_limit, push_start
  ) : stage1_reg[R_LAST_LO+:4];
  wire push_bad = link_rec ? late_last && link_late[20] : stage1_reg[R_BAD];
  wire push = stage1_reg[R_VALID] && stage1_reg[R_PUSH];
  wire rec_end = stage1_reg[R_VALID] && stage1_reg[R_CELL_END];
  wire [4:0] push_count = push ? {1'b0, push_words} : 5'd0;
  wire [4:0] resv_free = stage1_reg[R_VALID] ? stage1_reg[R_RESV_LO+:5] : 5'd0;
  wire [4:0] resv_take = capture ? capture_rec[R_RESV_LO+:5] :
      read_issue ? read_rec[R_RESV_LO+:5] : 5'd0;

  // fifo line j takes row word j + shift
  wire [2:0] shift = push_start[2:0] - wr_ptr_reg[2:0];
  wire pop = m_rd_valid && m_rd_ready;
  wire [5:0] used_base = used_reg + {1'b0, push_count} - {1'b0, resv_free} - (pop ? 6'd1 : 6'd0);

  wire [FIFO_DEPTH-1:0] entry_write;
  wire [FIFO_DEPTH-1:0] entry_mark;
  wire [`OL_DW_W-1:0] entry_word[0:FIFO_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin : g_entry
      localparam [3:0] INDEX = entry;
      localparam integer LINE_INDEX = entry % 8;
      localparam [2:0] LINE = LINE_INDEX[2:0];
      wire [3:0] offset = INDEX - wr_ptr_reg;
      wire [2:0] source = LINE + shift;
      wire last = (offset == push_words - 4'd1) && push_end;
      wire [3:0] position = push_start + offset;
      reg [`OL_DW_W-1:0] word;

      always @(*) begin
        word               = {`OL_DW_W{1'b0}};
        word[`OL_DW_DATA]  = ret_row[source*`OL_WORD_W+:`OL_WORD_W];
        word[`OL_DW_CNT]   = last ? push_last : 4'd8;
        word[`OL_DW_START] = (offset == 4'd0) && stage1_reg[R_START];
        word[`OL_DW_END]   = last;
        word[`OL_DW_BAD]   = last && push_bad;
        word[`OL_DW_PCTX]  = PCH[0];
      end

      // The eighth word of a cell ends it, whether or not the cell is known
      // complete yet, and so does the frame's end word. An empty end word in
      // position 8 follows a cell already ended by its eighth word.
      assign entry_write[entry] = push && (offset < push_words);
      assign entry_mark[entry]  = (position == 4'd7) || (last && !position[3]);
      assign entry_word[entry]  = word;

      always @(posedge clk) begin
        if (entry_write[entry]) begin
          fifo_reg[entry] <= word;
        end
      end
    end
  endgenerate

  // The word at the read pointer is kept in a register of its own, so the
  // read channel leaves from a register and not from the entry select. Both
  // candidates are formed ahead and the pop picks one.
  reg [`OL_DW_W-1:0] head_word_reg;
  wire [3:0] head_ptr = rd_ptr_reg;
  wire [3:0] after_ptr = rd_ptr_reg + 4'd1;
  wire [`OL_DW_W-1:0] head_stay = entry_write[head_ptr] ? entry_word[head_ptr] : head_word_reg;
  wire [`OL_DW_W-1:0] head_after = entry_write[after_ptr] ? entry_word[after_ptr] :
      fifo_reg[after_ptr];

  always @(posedge clk) begin
    head_word_reg <= pop ? head_after : head_stay;
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= 4'd0;
      rd_ptr_reg <= 4'd0;
      level_reg  <= 5'd0;
      used_reg   <= 6'd0;
      take_reg   <= 5'd0;
    end else begin
      wr_ptr_reg <= wr_ptr_reg + push_count[3:0];
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 4'd1;
      end
      level_reg <= level_reg + push_count - (pop ? 5'd1 : 5'd0);
      take_reg  <= resv_take;
      used_reg  <= used_base + {1'b0, take_reg};
    end
  end

  // Cell marks, one per fifo entry and one beside the registered read word.
  // The port counts a cell until the transmitter has finished with the word
  // that carries its mark. A drained frame pushes no words, so each of its
  // cells leaves the count when the engine ends it.
  reg [FIFO_DEPTH-1:0] mark_reg;
  reg                  head_mark_reg;
  reg                  drained_reg;

  wire head_mark_stay = entry_write[head_ptr] ? entry_mark[head_ptr] : head_mark_reg;
  wire head_mark_after = entry_write[after_ptr] ? entry_mark[after_ptr] : mark_reg[after_ptr];

  integer index;

  always @(posedge clk) begin
    if (rst) begin
      mark_reg      <= {FIFO_DEPTH{1'b0}};
      head_mark_reg <= 1'b0;
    end else begin
      for (index = 0; index < FIFO_DEPTH; index = index + 1) begin
        if (entry_write[index]) begin
          mark_reg[index] <= entry_mark[index];
        end
      end
      head_mark_reg <= pop ? head_mark_after : head_mark_stay;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      drained_reg <= 1'b0;
    end else begin
      drained_reg <= rec_end && !stage1_reg[R_PUSH];
    end
  end

  assign m_rd_cell = head_mark_reg;
  assign cell_drained = drained_reg;

  // The start word of a cut-through frame still arriving waits for the
  // context's start gate, so that no later word can come too late for it.
  reg  start_hold_reg;
  wire start_gated;

  always @(posedge clk) begin
    if (rst) begin
      start_hold_reg <= 1'b0;
    end else if (take_desc) begin
      start_hold_reg <= s_desc[`OL_DESC_CT];
    end else if (!prog_hold) begin
      start_hold_reg <= 1'b0;
    end
  end

  assign m_rd_valid = (level_reg != 5'd0) && !start_gated;

  // A channel that took a word within a word time at 1 Gb/s is being sent
  // and can run dry. One that is held or idle cannot.
  reg [5:0] since_pop_reg;

  always @(posedge clk) begin
    if (rst) begin
      since_pop_reg <= DRAIN_CYCLES;
    end else if (pop) begin
      since_pop_reg <= 6'd0;
    end else if (since_pop_reg != DRAIN_CYCLES) begin
      since_pop_reg <= since_pop_reg + 6'd1;
    end
  end

  assign m_rd = head_word_reg;
  assign m_rd_level = start_gated ? 5'd0 : level_reg;

  // descriptors of frames in the fifo
  wire end_pop = pop && m_rd[`OL_DW_END];

  reg [`OL_DESC_W-1:0] desc_fifo_reg[0:DESC_DEPTH-1];
  reg [1:0] desc_rd_reg;
  reg [1:0] desc_wr_reg;
  reg [2:0] desc_count_reg;
  wire desc_push = take_desc && !s_desc[`OL_DESC_BAD];

  always @(posedge clk) begin
    if (desc_push) begin
      desc_fifo_reg[desc_wr_reg] <= s_desc;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      desc_rd_reg <= 2'd0;
      desc_wr_reg <= 2'd0;
      desc_count_reg <= 3'd0;
    end else begin
      if (desc_push) begin
        desc_wr_reg <= desc_wr_reg + 2'd1;
      end
      if (end_pop) begin
        desc_rd_reg <= desc_rd_reg + 2'd1;
      end
      desc_count_reg <= desc_count_reg + (desc_push ? 3'd1 : 3'd0) - (end_pop ? 3'd1 : 3'd0);
    end
  end

  assign m_rd_desc = desc_fifo_reg[desc_rd_reg];
  assign start_gated = start_hold_reg && (desc_count_reg == 3'd1) && m_rd[`OL_DW_START];
  wire desc_fifo_ready = desc_count_reg != DESC_DEPTH;

  // Early start promise. The start word of a cut-through frame is offered
  // within 27 cycles of it: the next read slot and the read latency take up to
  // 23, and the context's early hold leaves at most 27 of the start gate. The
  // promise is shown from the cycle the descriptor is taken. A frame whose
  // r-tag is removed needs its later words sooner and never gets it.
  reg  fresh_reg;
  reg  remove_reg;
  reg  early_sel_reg;
  reg  soon_reg;

  wire start_pop = pop && m_rd[`OL_DW_START];
  wire desc_remove = s_desc[`OL_DESC_RTAG_OP] == `OL_RTAG_REMOVE;
  wire desc_open = !early_all[context_of(s_desc[`OL_DESC_CTX])];
  wire frame_open = !(early_sel_reg && (prog_reg[`OL_PROG_GATE] == head_reg));
  wire soon_new = take_desc && s_desc[`OL_DESC_CT] && !s_desc[`OL_DESC_BAD] && !desc_remove &&
      (desc_count_reg == 3'd0) && desc_open && done_room;
  wire soon_late = busy_reg && ct_reg && !drain_reg && !remove_reg && fresh_reg &&
      (desc_count_reg == 3'd1) && frame_open && done_room;

  always @(posedge clk) begin
    early_sel_reg <= early_all[context_of(ctx_next)];
  end

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg  <= 1'b0;
      remove_reg <= 1'b0;
      soon_reg   <= 1'b0;
    end else begin
      if (take_desc) begin
        fresh_reg  <= 1'b1;
        remove_reg <= desc_remove;
      end else if (start_pop) begin
        fresh_reg <= 1'b0;
      end
      soon_reg <= !start_pop && (soon_new || (!take_desc && (soon_reg || soon_late)));
    end
  end

  assign m_rd_soon = soon_reg || soon_new;

  // A channel sends when it has given a word, within a word time at 1 Gb/s,
  // of a frame it still reads. It is then on the line or about to be, and
  // can run dry. An express frame that has given more words than the
  // transmitter holds ahead has started, so the preemptable channel of its
  // port is held or waits.
  reg  frame_open_reg;
  reg  [2:0] given_reg;
  reg  on_line_reg;
  reg  sending_reg;

  wire [2:0] ahead = TX_AHEAD + {2'd0, m_rd_desc[`OL_DESC_RTAG_OP] == `OL_RTAG_REMOVE};

  always @(posedge clk) begin
    if (rst) begin
      frame_open_reg <= 1'b0;
      given_reg <= 3'd0;
      on_line_reg <= 1'b0;
      sending_reg <= 1'b0;
    end else begin
      if (end_pop) begin
        frame_open_reg <= 1'b0;
        on_line_reg <= 1'b0;
      end else if (start_pop) begin
        frame_open_reg <= 1'b1;
        given_reg <= 3'd1;
        on_line_reg <= 1'b0;
      end else if (pop) begin
        if (given_reg != ahead) begin
          given_reg <= given_reg + 3'd1;
        end else begin
          on_line_reg <= frame_open_reg;
        end
      end
      sending_reg <= frame_open_reg && busy_reg && !drain_reg && (desc_count_reg == 3'd1) &&
          (since_pop_reg != DRAIN_CYCLES);
    end
  end

  assign sending = sending_reg;
  assign on_line = on_line_reg;

  // no descriptor is taken while in reset
  reg  run_reg;
  always @(posedge clk) begin
    if (rst) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  assign s_desc_ready = run_reg && !busy_reg && desc_fifo_ready;

  // done cells, up to two pushes a cycle
  always @(posedge clk) begin
    if (rst) begin
      pend_cell_valid_reg <= 1'b0;
      pend_head_valid_reg <= 1'b0;
    end else begin
      pend_cell_valid_reg <= done_push_cell;
      pend_head_valid_reg <= done_push_head;
    end
    pend_cell_reg   <= cell_reg;
    pend_head_reg   <= head_reg;
    pend_fanout_reg <= fanout_reg;
  end

  always @(posedge clk) begin
    if (pend_cell_valid_reg) begin
      done_cell_reg[done_wr_reg]   <= pend_cell_reg;
      done_fanout_reg[done_wr_reg] <= pend_fanout_reg;
    end
    if (pend_head_valid_reg) begin
      done_cell_reg[done_wr_reg+{2'd0, pend_cell_valid_reg}]   <= pend_head_reg;
      done_fanout_reg[done_wr_reg+{2'd0, pend_cell_valid_reg}] <= pend_fanout_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      done_rd_reg <= 3'd0;
      done_wr_reg <= 3'd0;
      done_count_reg <= 4'd0;
    end else begin
      done_wr_reg <= done_wr_reg + done_pend[2:0];
      if (done_grant) begin
        done_rd_reg <= done_rd_reg + 3'd1;
      end
      done_count_reg <= done_count_reg + done_pend - (done_grant ? 4'd1 : 4'd0);
    end
  end

  assign done_valid  = done_count_reg != 4'd0;
  assign done_cell   = done_cell_reg[done_rd_reg];
  assign done_fanout = done_fanout_reg[done_rd_reg];

endmodule
