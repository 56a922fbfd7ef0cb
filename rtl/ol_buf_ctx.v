`include "ol_defs.vh"

module ol_buf_ctx #(
    parameter CTX = 0
) (
    input                          clk,
    input                          rst,
    input                          s_valid,
    input      [     `OL_DW_W-1:0] s_dw,
    input                          s_ans_valid,
    input                          s_ans_zero,
    input      [    `OL_PORTS-1:0] s_ans_map,
    input                          pre_end,
    input                          pre_close,
    output reg                     cand_any,
    output reg                     cand_close,
    output reg                     cand_first,
    output reg                     cand_behind,
    output reg                     cand_complete,
    output reg                     cand_final,
    output reg                     cand_need_head,
    output reg                     cand_drop,
    output reg                     cand_trunc,
    output reg                     cand_ok,
    output reg [              6:0] cand_fill,
    output reg                     cand_bad,
    output reg [   `OL_CELL_W-1:0] cand_cell,
    output reg [   `OL_CELL_W-1:0] cand_head,
    output reg [    `OL_LEN_W-1:0] cand_len,
    output reg [    `OL_PORTS-1:0] cand_map,
    input                          ack_valid,
    input                          ack_write,
    input                          ack_head,
    input                          ack_next,
    input                          ack_pop,
    input                          ack_trunc,
    input      [   `OL_CELL_W-1:0] ack_cell0,
    input      [   `OL_CELL_W-1:0] ack_cell1,
    output     [`OL_CELL_BITS-1:0] row_out,
    input                          bus_valid,
    input      [    `OL_CTX_W-1:0] bus_ctx,
    input      [   `OL_CELL_W-1:0] bus_cell,
    input      [   `OL_CELL_W-1:0] bus_head,
    input      [              6:0] bus_fill,
    input                          bus_final,
    input                          bus_bad,
    input                          bus_complete,
    input      [   `OL_CELL_W-1:0] bus_next,
    output     [    `OL_PROG_W-1:0] progress,
    output                         early_hold,
    output                         drain_req,
    input                          drain_grant,
    output     [   `OL_CELL_W-1:0] drain_cell,
    output     [   `OL_COUNT_W-1:0] drain_count,
    output                         drain_zero,
    output     [    `OL_PORTS-1:0] drain_map
);

  localparam STAGES = `OL_STAGE_CELLS;
  localparam PEND_DEPTH = 4;
  localparam ANS_DEPTH = 4;
  localparam COUNT_W = `OL_COUNT_W;
  localparam [6:0] CELL_FULL = 7'd64;
  localparam EXPRESS_LINE = (CTX % 2 == 0) && (CTX != `OL_HOST_CTX);

  // A cut-through reader presents the start word of the frame in reception
  // no earlier than START_AGE cycles after it arrived, which covers the
  // latest commit of any later word of the frame.
  localparam [5:0] START_AGE = 6'd42;

  // A start promised ahead of its first word waits only EARLY_AGE cycles, for
  // a transmitter whose word time is 34 cycles or more.
  localparam [5:0] EARLY_AGE = 6'd17;

  // staging cells
  reg [`OL_CELL_BITS-1:0] data_reg          [    0:STAGES-1];
  reg [              6:0] fill_reg          [    0:STAGES-1];
  reg [              6:0] comm_reg          [    0:STAGES-1];
  reg [       STAGES-1:0] first_reg;
  reg [       STAGES-1:0] final_reg;
  reg [       STAGES-1:0] bad_reg;
  reg [       STAGES-1:0] alloc_reg;
  reg [   `OL_CELL_W-1:0] cell_reg          [    0:STAGES-1];
  reg [              1:0] head_idx_reg;
  reg [              1:0] count_reg;
  reg [              1:0] ack_idx_reg;

  // ingress frame state
  reg                     in_frame_reg;
  reg                     in_drop_reg;

  // write-side frame state
  reg [   `OL_CELL_W-1:0] frame_head_reg;
  reg [    `OL_LEN_W-1:0] len_closed_reg;
  reg                     trunc_reg;
  reg [      COUNT_W-1:0] early_cells_reg;

  // answers, oldest frame first
  reg                     ans_zero_reg      [ 0:ANS_DEPTH-1];
  reg [    `OL_PORTS-1:0] ans_map_reg       [ 0:ANS_DEPTH-1];
  reg [              1:0] ans_rd_reg;
  reg [              1:0] ans_wr_reg;
  reg [              2:0] ans_count_reg;

  // closed frames waiting for their answer
  reg [   `OL_CELL_W-1:0] pend_head_reg     [0:PEND_DEPTH-1];
  reg [      COUNT_W-1:0] pend_cells_reg    [0:PEND_DEPTH-1];
  reg [              1:0] pend_rd_reg;
  reg [              1:0] pend_wr_reg;
  reg [              2:0] pend_count_reg;

  // progress
  reg [   `OL_CELL_W-1:0] prog_head_reg;
  reg [   `OL_CELL_W-1:0] prog_cell_reg;
  reg [              6:0] prog_fill_reg;
  reg                     prog_complete_reg;
  reg [   `OL_CELL_W-1:0] prog_next_reg;
  reg                     prog_final_reg;
  reg                     prog_bad_reg;

  // staging index, for indices that never pass 2
  function [1:0] stage_of;
    input [1:0] idx;
    begin
      stage_of = idx[1] ? 2'd2 : {1'b0, idx[0]};
    end
  endfunction

  function [1:0] idx_inc;
    input [1:0] idx;
    begin
      idx_inc = (idx == 2'd2) ? 2'd0 : idx + 2'd1;
    end
  endfunction

  function [1:0] idx_add;
    input [1:0] idx;
    input [1:0] offset;
    reg [2:0] sum;
    begin
      sum = {1'b0, idx} + {1'b0, offset};
      idx_add = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  // ingress word fields
  wire [`OL_WORD_W-1:0] word_data = s_dw[`OL_DW_DATA];
  wire [3:0] word_count = s_dw[`OL_DW_CNT];
  wire word_start = s_dw[`OL_DW_START];
  wire word_end = s_dw[`OL_DW_END];
  wire word_bad = s_dw[`OL_DW_BAD];
  wire word_valid = s_valid && ((CTX == `OL_HOST_CTX) || (s_dw[`OL_DW_PCTX] == CTX[0]));

  // candidate
  wire [1:0] head_idx = head_idx_reg;
  wire [1:0] second_idx = idx_inc(head_idx_reg);
  wire [1:0] tail_idx = idx_add(head_idx_reg, count_reg - 2'd1);
  wire [1:0] open_idx = idx_add(head_idx_reg, count_reg);
  wire has_cell = count_reg != 2'd0;
  wire head_full = fill_reg[stage_of(head_idx)] == CELL_FULL;
  wire next_same = (count_reg >= 2'd2) && !first_reg[stage_of(second_idx)];
  wire is_final = has_cell && final_reg[stage_of(head_idx)];
  wire is_complete = has_cell && head_full && next_same && !final_reg[stage_of(head_idx)];
  wire need_head = has_cell && first_reg[stage_of(head_idx)] && !alloc_reg[stage_of(head_idx)];
  wire has_new = has_cell && (fill_reg[stage_of(head_idx)] != comm_reg[stage_of(head_idx)]);
  // The answer of the frame being written follows those of the closed frames.
  wire [1:0] ans_cur_idx = ans_rd_reg + pend_count_reg[1:0];
  wire ans_here = ans_count_reg > pend_count_reg;
  wire ans_zero = ans_here && ans_zero_reg[ans_cur_idx];
  wire drop = ans_zero || trunc_reg;
  wire closeable = is_final || is_complete;

  // An express frame that starts while a preemptable frame of its port has
  // ended and not had its final cell decided is behind that frame, and its
  // cells yield to the preemptable closeable cells. Each staged cell
  // keeps the preemptable end count at its frame's start as its target.
  reg [2:0] pre_ended_reg;
  reg [2:0] pre_closed_reg;
  reg [STAGES-1:0] behind_reg;
  reg [2:0] target_reg[0:STAGES-1];

  reg [STAGES-1:0] behind_live;
  integer b;

  always @(*) begin
    for (b = 0; b < STAGES; b = b + 1) begin
      behind_live[b] = behind_reg[b] && (target_reg[b] != pre_closed_reg);
    end
  end

  wire start_behind = EXPRESS_LINE && (pre_ended_reg != pre_closed_reg);
  wire head_behind = has_cell && behind_live[stage_of(head_idx)];
  wire tail_behind = behind_live[stage_of(tail_idx)];

  always @(posedge clk) begin
    if (rst) begin
      cand_any <= 1'b0;
      cand_close <= 1'b0;
      cand_first <= 1'b0;
      cand_behind <= 1'b0;
      cand_complete <= 1'b0;
      cand_final <= 1'b0;
      cand_need_head <= 1'b0;
      cand_drop <= 1'b0;
      cand_trunc <= 1'b0;
      cand_ok <= 1'b0;
    end else begin
      cand_close <= closeable;
      cand_first <= closeable && !head_behind;
      cand_behind <= head_behind;
      cand_complete <= is_complete;
      cand_final <= is_final;
      cand_need_head <= need_head && !trunc_reg;
      cand_drop <= drop;
      cand_trunc <= trunc_reg;
      cand_ok <= ans_here && !ans_zero_reg[ans_cur_idx];
      if (drop) begin
        cand_any <= closeable || (need_head && !trunc_reg);
      end else begin
        cand_any <= closeable || need_head || has_new;
      end
    end
    cand_fill <= fill_reg[stage_of(head_idx)];
    cand_bad  <= bad_reg[stage_of(head_idx)];
    cand_cell <= cell_reg[stage_of(head_idx)];
    cand_head <= frame_head_reg;
    cand_len  <= len_closed_reg + {{(`OL_LEN_W - 7) {1'b0}}, fill_reg[stage_of(head_idx)]};
    cand_map  <= ans_map_reg[ans_cur_idx];
  end

  // staging update
  wire    [1:0] pop_count = (ack_valid && ack_pop) ? 2'd1 : 2'd0;
  reg           open_cell;
  reg           append_word;
  reg           mark_final;
  reg           overflow;
  integer       i;

  always @(*) begin
    open_cell   = 1'b0;
    append_word = 1'b0;
    mark_final  = 1'b0;
    overflow    = 1'b0;
    if (word_valid) begin
      if (word_start) begin
        if (count_reg == 2'd3) begin
          overflow = 1'b1;
        end else begin
          open_cell = 1'b1;
        end
      end else if (in_frame_reg && !in_drop_reg) begin
        if (fill_reg[stage_of(tail_idx)] == CELL_FULL) begin
          if (word_end && word_count == 4'd0) begin
            mark_final = 1'b1;
          end else if (count_reg == 2'd3) begin
            overflow   = 1'b1;
            mark_final = word_end;
          end else begin
            open_cell = 1'b1;
          end
        end else begin
          append_word = 1'b1;
          mark_final  = word_end;
        end
      end else if (in_frame_reg && word_end) begin
        mark_final = 1'b1;
      end
    end
  end

  // staging data
  // A new cell is opened at open_idx and a word is appended at tail_idx, so
  // the word slot comes from the tail's fill in parallel with the decision.
  wire [2:0] tail_slot = fill_reg[stage_of(tail_idx)][5:3];

  always @(posedge clk) begin
    if (open_cell) begin
      data_reg[open_idx][`OL_WORD_W-1:0] <= word_data;
    end else if (append_word) begin
      data_reg[tail_idx][tail_slot*`OL_WORD_W+:`OL_WORD_W] <= word_data;
    end
  end

  // staging control
  always @(posedge clk) begin
    if (rst) begin
      head_idx_reg <= 2'd0;
      count_reg <= 2'd0;
      first_reg <= {STAGES{1'b0}};
      final_reg <= {STAGES{1'b0}};
      bad_reg <= {STAGES{1'b0}};
      alloc_reg <= {STAGES{1'b0}};
      in_frame_reg <= 1'b0;
      in_drop_reg <= 1'b0;
      ack_idx_reg <= 2'd0;
      for (i = 0; i < STAGES; i = i + 1) begin
        fill_reg[i] <= 7'd0;
        comm_reg[i] <= 7'd0;
      end
    end else begin
      // ingress frame state
      if (word_valid) begin
        if (word_start) begin
          in_frame_reg <= !word_end && !overflow;
          in_drop_reg  <= 1'b0;
        end else if (in_frame_reg) begin
          if (word_end) begin
            in_frame_reg <= 1'b0;
          end
          if (overflow) begin
            in_drop_reg <= 1'b1;
          end
        end
      end

      // commit acknowledge
      if (ack_valid) begin
        ack_idx_reg <= head_idx;
        if (ack_write) begin
          comm_reg[head_idx] <= cand_fill;
        end
        if (ack_head) begin
          alloc_reg[head_idx] <= 1'b1;
          cell_reg[head_idx]  <= ack_cell0;
        end
        if (ack_next) begin
          alloc_reg[second_idx] <= 1'b1;
          cell_reg[second_idx]  <= ack_head ? ack_cell1 : ack_cell0;
        end
      end

      // new cell or word
      if (open_cell) begin
        fill_reg[open_idx]  <= {3'd0, word_count};
        comm_reg[open_idx]  <= 7'd0;
        first_reg[open_idx] <= word_start;
        final_reg[open_idx] <= word_end;
        bad_reg[open_idx]   <= word_end && word_bad;
        alloc_reg[open_idx] <= 1'b0;
      end else if (append_word) begin
        fill_reg[tail_idx] <= fill_reg[stage_of(tail_idx)] + {3'd0, word_count};
        if (word_end) begin
          final_reg[tail_idx] <= 1'b1;
          bad_reg[tail_idx]   <= word_bad;
        end
      end else if (mark_final) begin
        final_reg[tail_idx] <= 1'b1;
        bad_reg[tail_idx]   <= word_bad || in_drop_reg || overflow;
      end

      head_idx_reg <= (pop_count != 2'd0) ? second_idx : head_idx_reg;
      count_reg <= count_reg + (open_cell ? 2'd1 : 2'd0) - pop_count;
    end
  end

  // order behind the preemptable context
  always @(posedge clk) begin
    if (rst) begin
      pre_ended_reg <= 3'd0;
      pre_closed_reg <= 3'd0;
      behind_reg <= {STAGES{1'b0}};
    end else begin
      pre_ended_reg <= pre_ended_reg + {2'd0, pre_end};
      pre_closed_reg <= pre_closed_reg + {2'd0, pre_close};
      behind_reg <= behind_live;
      if (open_cell) begin
        behind_reg[open_idx] <= word_start ? start_behind : tail_behind;
      end
    end
  end

  always @(posedge clk) begin
    if (open_cell) begin
      target_reg[open_idx] <= word_start ? pre_ended_reg : target_reg[stage_of(tail_idx)];
    end
  end

  // an acknowledged row is read out in the cycle after the acknowledge
  assign row_out = data_reg[stage_of(ack_idx_reg)];

  // Cells taken while the frame had no usable answer are counted here and
  // handed on with the frame once its answer is known.
  wire [1:0] ack_takes = {1'b0, ack_head} + {1'b0, ack_next};
  wire [COUNT_W-1:0] early_cells_next = early_cells_reg +
      ((ack_valid && !cand_ok) ? {{(COUNT_W - 2) {1'b0}}, ack_takes} : {COUNT_W{1'b0}});
  wire frame_close = ack_valid && ack_pop && cand_final;

  // oldest closed frame with its answer
  wire pend_answered = (pend_count_reg != 3'd0) && (ans_count_reg != 3'd0);
  wire pend_empty_frame = pend_cells_reg[pend_rd_reg] == {COUNT_W{1'b0}};

  // Early cells of the frame being written are counted on their ports as soon
  // as its answer is a fanout, because its readers may already be at work.
  wire early_flush = cand_ok && (early_cells_reg != {COUNT_W{1'b0}}) && !pend_answered;
  wire early_taken = early_flush && drain_grant;

  // write-side frame state
  always @(posedge clk) begin
    if (rst) begin
      frame_head_reg <= {`OL_CELL_W{1'b0}};
      len_closed_reg <= {`OL_LEN_W{1'b0}};
      trunc_reg <= 1'b0;
      early_cells_reg <= {COUNT_W{1'b0}};
    end else begin
      if (frame_close || early_taken) begin
        early_cells_reg <= {COUNT_W{1'b0}};
      end else if (ack_valid) begin
        early_cells_reg <= early_cells_next;
      end
      if (ack_valid) begin
        if (ack_head) begin
          frame_head_reg <= ack_cell0;
        end
        if (ack_pop) begin
          if (cand_final) begin
            len_closed_reg <= {`OL_LEN_W{1'b0}};
            trunc_reg <= 1'b0;
          end else begin
            len_closed_reg <= len_closed_reg + `OL_CELL_BYTES;
            if (ack_trunc) begin
              trunc_reg <= 1'b1;
            end
          end
        end
      end
    end
  end

  wire retire = pend_answered && (pend_empty_frame || drain_grant);

  // closed frames
  always @(posedge clk) begin
    if (rst) begin
      pend_rd_reg <= 2'd0;
      pend_wr_reg <= 2'd0;
      pend_count_reg <= 3'd0;
    end else begin
      if (frame_close) begin
        pend_wr_reg <= pend_wr_reg + 2'd1;
      end
      if (retire) begin
        pend_rd_reg <= pend_rd_reg + 2'd1;
      end
      pend_count_reg <= pend_count_reg + (frame_close ? 3'd1 : 3'd0) - (retire ? 3'd1 : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (frame_close) begin
      pend_head_reg[pend_wr_reg]  <= ack_head ? ack_cell0 : frame_head_reg;
      pend_cells_reg[pend_wr_reg] <= early_taken ? {COUNT_W{1'b0}} : early_cells_next;
    end
  end

  // answers
  always @(posedge clk) begin
    if (rst) begin
      ans_rd_reg <= 2'd0;
      ans_wr_reg <= 2'd0;
      ans_count_reg <= 3'd0;
    end else begin
      if (s_ans_valid) begin
        ans_wr_reg <= ans_wr_reg + 2'd1;
      end
      if (retire) begin
        ans_rd_reg <= ans_rd_reg + 2'd1;
      end
      ans_count_reg <= ans_count_reg + (s_ans_valid ? 3'd1 : 3'd0) - (retire ? 3'd1 : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (s_ans_valid) begin
      ans_zero_reg[ans_wr_reg] <= s_ans_zero;
      ans_map_reg[ans_wr_reg]  <= s_ans_map;
    end
  end

  // early cells of an answered frame: freed for fanout zero, else counted
  assign drain_req   = (pend_answered && !pend_empty_frame) || early_flush;
  assign drain_cell  = pend_head_reg[pend_rd_reg];
  assign drain_count = early_flush ? early_cells_reg : pend_cells_reg[pend_rd_reg];
  assign drain_zero  = !early_flush && ans_zero_reg[ans_rd_reg];
  assign drain_map   = early_flush ? cand_map : ans_map_reg[ans_rd_reg];

  // progress register, loaded from the write bus
  // A head cell taken ahead of the first commit shows as an empty cell, so a reader that
  // gets the frame before the commit waits for it on the write bus.
  wire head_ahead = ack_valid && ack_head && !ack_write && !ack_pop;

  wire bus_mine = bus_valid && (bus_ctx == CTX);

  always @(posedge clk) begin
    if (rst) begin
      prog_head_reg <= {`OL_CELL_W{1'b0}};
      prog_cell_reg <= {`OL_CELL_W{1'b0}};
      prog_fill_reg <= 7'd0;
      prog_complete_reg <= 1'b0;
      prog_next_reg <= {`OL_CELL_W{1'b0}};
      prog_final_reg <= 1'b1;
      prog_bad_reg <= 1'b0;
    end else if (bus_mine) begin
      prog_head_reg <= bus_head;
      prog_cell_reg <= bus_cell;
      prog_fill_reg <= bus_fill;
      prog_complete_reg <= bus_complete;
      prog_next_reg <= bus_next;
      prog_final_reg <= bus_final;
      prog_bad_reg <= bus_bad;
    end else if (head_ahead) begin
      prog_head_reg <= ack_cell0;
      prog_cell_reg <= ack_cell0;
      prog_fill_reg <= 7'd0;
      prog_complete_reg <= 1'b0;
      prog_next_reg <= {`OL_CELL_W{1'b0}};
      prog_final_reg <= 1'b0;
      prog_bad_reg <= 1'b0;
    end
  end

  // start gate of the frame in reception
  reg  [           5:0] age_reg;
  reg  [           1:0] heads_owed_reg;
  reg                   gate_known_reg;
  reg  [`OL_CELL_W-1:0] gate_head_reg;

  wire                  recv_start = word_valid && word_start && !overflow;
  wire                  head_acked = ack_valid && ack_head;

  always @(posedge clk) begin
    if (rst) begin
      age_reg <= START_AGE;
      heads_owed_reg <= 2'd0;
      gate_known_reg <= 1'b0;
      gate_head_reg <= {`OL_CELL_W{1'b0}};
    end else begin
      heads_owed_reg <= heads_owed_reg + (recv_start ? 2'd1 : 2'd0) - (head_acked ? 2'd1 : 2'd0);
      if (recv_start) begin
        age_reg <= 6'd0;
        gate_known_reg <= 1'b0;
      end else begin
        if (age_reg != START_AGE) begin
          age_reg <= age_reg + 6'd1;
        end
        if (head_acked && heads_owed_reg == 2'd1) begin
          gate_known_reg <= 1'b1;
          gate_head_reg  <= ack_cell0;
        end
      end
    end
  end

  wire gate_hold = gate_known_reg && (age_reg != START_AGE);

  assign early_hold = gate_known_reg && (age_reg < EARLY_AGE);

  assign progress = {
    gate_head_reg,
    gate_hold,
    prog_bad_reg,
    prog_final_reg,
    prog_next_reg,
    prog_complete_reg,
    prog_fill_reg,
    prog_cell_reg,
    prog_head_reg
  };

endmodule
