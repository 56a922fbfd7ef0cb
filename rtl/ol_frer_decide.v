`include "ol_defs.vh"

module ol_frer_decide (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    end_valid,
    input  wire [   `OL_CTX_W-1:0] end_ctx,
    input  wire                    end_next_valid,
    input  wire [   `OL_CTX_W-1:0] end_next_ctx,
    input  wire                    end_bad,
    input  wire                    op_valid,
    input  wire [             1:0] op_kind,
    input  wire [`OL_STREAM_W-1:0] op_stream,
    input  wire [   `OL_CTX_W-1:0] op_ctx,
    input  wire [    `OL_CTXS-1:0] op_ctx_pick,
    input  wire [    `OL_CTXS-1:0] op_other_pick,
    input  wire [             1:0] op_slot,
    input  wire                    op_bad,
    input  wire                    op_rcv,
    input  wire                    op_tagged,
    input  wire                    op_short,
    input  wire [   `OL_SEQ_W-1:0] op_seq,
    input  wire [   `OL_FWD_W-1:0] op_request,
    input  wire [            21:0] op_cfg,
    input  wire [   `OL_SEQ_W-1:0] now,
    input  wire [  `OL_FRST_W-1:0] row,
    input  wire [  `OL_FRST_W-1:0] ram_row,
    input  wire [  `OL_FRST_W-1:0] bypass_row,
    input  wire                    bypass_hit,
    output wire [  `OL_FRST_W-1:0] row_next,
    output wire                    first_valid,
    output wire [   `OL_FWD_W-1:0] first_request,
    output wire                    second_valid,
    output wire [   `OL_FWD_W-1:0] second_request,
    output wire                    first_event_valid,
    output wire [  `OL_FREV_W-1:0] first_event,
    output wire                    second_event_valid,
    output wire [  `OL_FREV_W-1:0] second_event,
    input  wire                    release_room,
    output wire                    endq_valid,
    output wire [            15:0] endq,
    input  wire                    endq_pop,
    input  wire [   `OL_CTX_W-1:0] frame_ctx,
    input  wire [`OL_STREAM_W-1:0] frame_stream,
    input  wire [   `OL_SEQ_W-1:0] frame_seq,
    input  wire                    frame_after,
    output wire                    frame_room
);

  localparam integer CTXS = `OL_CTXS;
  localparam integer CTX_W = `OL_CTX_W;
  localparam integer SEQ_W = `OL_SEQ_W;
  localparam integer STREAM_W = `OL_STREAM_W;
  localparam integer FWD_W = `OL_FWD_W;
  localparam integer ROW_W = `OL_FRST_W;
  localparam integer EV_W = `OL_FREV_W;
  localparam integer SLOTS = 4;
  localparam integer RECORDS = CTXS * SLOTS;
  localparam integer INDEX_W = 7;
  localparam integer GEN_W = 8;
  localparam integer ENDQ_DEPTH = 8;
  localparam [CTX_W-1:0] HOST_CTX = `OL_HOST_CTX;

  localparam [1:0] OP_FRAME = 2'd0;
  localparam [1:0] OP_END = 2'd1;
  localparam [1:0] OP_SWEEP = 2'd2;
  localparam [1:0] OP_CONFIG = 2'd3;

  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_PASSED = 2'd1;
  localparam [1:0] KIND_HELD = 2'd2;

  integer i;

  // frame records, four per context
  reg rec_used[0:RECORDS-1];
  reg rec_lap[0:RECORDS-1];
  reg rec_decided[0:RECORDS-1];
  reg rec_bad[0:RECORDS-1];
  reg [1:0] rec_kind[0:RECORDS-1];
  reg [STREAM_W-1:0] rec_stream[0:RECORDS-1];
  reg [SEQ_W-1:0] rec_seq[0:RECORDS-1];
  reg rec_any[0:RECORDS-1];
  reg [GEN_W-1:0] rec_gen[0:RECORDS-1];
  reg [SEQ_W-1:0] rec_passes[0:RECORDS-1];
  reg rec_dup[0:RECORDS-1];

  reg [2:0] decide_pos_reg[0:CTXS-1];
  reg [2:0] end_pos_reg[0:CTXS-1];

  // records of the next operation, picked in the select cycle
  reg [2:0] next_pos_reg;
  reg [RECORDS-1:0] frame_pick_reg;
  reg [RECORDS-1:0] end_pick_reg;
  reg [2:0] arrive_pos_reg;
  reg [RECORDS-1:0] arrive_pick_reg;

  // held frames, one per context
  reg park_valid[0:CTXS-1];
  reg park_decided[0:CTXS-1];
  reg park_forward[0:CTXS-1];
  reg park_open[0:CTXS-1];
  reg [1:0] park_slot[0:CTXS-1];
  reg [INDEX_W-1:0] park_link[0:CTXS-1];
  reg [STREAM_W-1:0] park_stream[0:CTXS-1];
  reg [FWD_W-1:0] park_request[0:CTXS-1];
  reg [CTX_W-1:0] rec_dup_ctx[0:RECORDS-1];

  function [INDEX_W-1:0] index_of;
    input [CTX_W-1:0] ctx;
    input [1:0] slot;
    begin
      index_of = {ctx, slot};
    end
  endfunction

  function [RECORDS-1:0] pick_of;
    input [CTX_W-1:0] ctx;
    input [1:0] slot;
    reg [INDEX_W-1:0] index;
    integer record;
    begin
      index   = ctx[4] ? index_of(HOST_CTX, slot) : index_of({1'b0, ctx[3:0]}, slot);
      pick_of = {RECORDS{1'b0}};
      for (record = 0; record < RECORDS; record = record + 1) begin
        pick_of[record] = index == record[INDEX_W-1:0];
      end
    end
  endfunction

  // Every read of a per-context array picks the host entry on bit 4 of the
  // context and indexes the line ports with the bits below, so that no read
  // can pass the end of an array.

  // operation kinds
  wire frame_op = op_valid && op_kind == OP_FRAME;
  wire end_op = op_valid && op_kind == OP_END;
  wire sweep_op = op_valid && op_kind == OP_SWEEP;
  wire config_op = op_valid && op_kind == OP_CONFIG;

  // the frame's own record
  wire [2:0] frame_pos = next_pos_reg;
  wire [1:0] frame_slot = frame_pos[1:0];
  wire [INDEX_W-1:0] frame_index = index_of(op_ctx, frame_slot);

  // Both records are read through the one-hot picks, so the context and
  // slot decode stays in the select cycle.
  integer pick;
  reg frame_used;
  reg frame_decided;
  reg frame_bad;
  reg [1:0] end_kind;
  reg end_dup;
  reg [CTX_W-1:0] end_dup_ctx;
  reg [SEQ_W-1:0] end_seq;
  reg end_any;
  reg [GEN_W-1:0] end_generation;
  reg [SEQ_W-1:0] end_passes;

  always @(*) begin
    frame_used     = 1'b0;
    frame_decided  = 1'b0;
    frame_bad      = 1'b0;
    end_kind       = 2'd0;
    end_dup        = 1'b0;
    end_dup_ctx    = {CTX_W{1'b0}};
    end_seq        = {SEQ_W{1'b0}};
    end_any        = 1'b0;
    end_generation = {GEN_W{1'b0}};
    end_passes     = {SEQ_W{1'b0}};
    for (pick = 0; pick < RECORDS; pick = pick + 1) begin
      frame_used     = frame_used | (frame_pick_reg[pick] & rec_used[pick]);
      frame_decided  = frame_decided | (frame_pick_reg[pick] & rec_decided[pick]);
      frame_bad      = frame_bad | (frame_pick_reg[pick] & rec_bad[pick]);
      end_kind       = end_kind | ({2{end_pick_reg[pick]}} & rec_kind[pick]);
      end_dup        = end_dup | (end_pick_reg[pick] & rec_dup[pick]);
      end_dup_ctx    = end_dup_ctx | ({CTX_W{end_pick_reg[pick]}} & rec_dup_ctx[pick]);
      end_seq        = end_seq | ({SEQ_W{end_pick_reg[pick]}} & rec_seq[pick]);
      end_any        = end_any | (end_pick_reg[pick] & rec_any[pick]);
      end_generation = end_generation | ({GEN_W{end_pick_reg[pick]}} & rec_gen[pick]);
      end_passes     = end_passes | ({SEQ_W{end_pick_reg[pick]}} & rec_passes[pick]);
    end
  end

  wire ended_first = frame_used && !frame_decided;
  wire bad_first = ended_first && frame_bad;

  // the end operation's record
  wire [INDEX_W-1:0] end_index = index_of(op_ctx, op_slot);

  // recovery arithmetic
  wire vec_pass;
  wire vec_pass_any;
  wire vec_duplicate;
  wire vec_rogue;
  wire vec_out_of_order;
  wire [31:0] vec_lost;
  wire [ROW_W-1:0] pass_row;
  wire [ROW_W-1:0] rollback_row;
  wire vec_expired;
  wire [ROW_W-1:0] reset_row;

  // The recovery arithmetic runs on the RAM row and on the bypassed row at
  // once, and the bypass picks between the results, so that the wide row
  // select is not ahead of the arithmetic.
  localparam integer VEC_W = 5 + 32 + 1 + 3 * ROW_W;

  wire [VEC_W-1:0] vec_from_ram;
  wire [VEC_W-1:0] vec_from_bypass;

  ol_frer_vector u_vector_ram (
      .row            (ram_row),
      .seq            (op_seq),
      .now            (now),
      .back_seq       (end_seq),
      .back_any       (end_any),
      .back_generation(end_generation),
      .back_passes    (end_passes),
      .pass           (vec_from_ram[0]),
      .pass_any       (vec_from_ram[1]),
      .duplicate      (vec_from_ram[2]),
      .rogue          (vec_from_ram[3]),
      .out_of_order   (vec_from_ram[4]),
      .lost_mask      (vec_from_ram[36:5]),
      .expired        (vec_from_ram[37]),
      .pass_row       (vec_from_ram[38+:ROW_W]),
      .rollback_row   (vec_from_ram[38+ROW_W+:ROW_W]),
      .reset_row      (vec_from_ram[38+2*ROW_W+:ROW_W])
  );

  ol_frer_vector u_vector_bypass (
      .row            (bypass_row),
      .seq            (op_seq),
      .now            (now),
      .back_seq       (end_seq),
      .back_any       (end_any),
      .back_generation(end_generation),
      .back_passes    (end_passes),
      .pass           (vec_from_bypass[0]),
      .pass_any       (vec_from_bypass[1]),
      .duplicate      (vec_from_bypass[2]),
      .rogue          (vec_from_bypass[3]),
      .out_of_order   (vec_from_bypass[4]),
      .lost_mask      (vec_from_bypass[36:5]),
      .expired        (vec_from_bypass[37]),
      .pass_row       (vec_from_bypass[38+:ROW_W]),
      .rollback_row   (vec_from_bypass[38+ROW_W+:ROW_W]),
      .reset_row      (vec_from_bypass[38+2*ROW_W+:ROW_W])
  );

  wire [VEC_W-1:0] vec_out = bypass_hit ? vec_from_bypass : vec_from_ram;

  assign vec_pass         = vec_out[0];
  assign vec_pass_any     = vec_out[1];
  assign vec_duplicate    = vec_out[2];
  assign vec_rogue        = vec_out[3];
  assign vec_out_of_order = vec_out[4];
  assign vec_lost         = vec_out[36:5];
  assign vec_expired      = vec_out[37];
  assign pass_row         = vec_out[38+:ROW_W];
  assign rollback_row     = vec_out[38+ROW_W+:ROW_W];
  assign reset_row        = vec_out[38+2*ROW_W+:ROW_W];

  wire recover_frame = frame_op && op_rcv && !op_short && !bad_first;
  wire numbered = recover_frame && op_tagged;
  wire tagless = recover_frame && !op_tagged;
  wire frame_pass = numbered && vec_pass;

  // the passed copy of a duplicate, if it is still arriving
  // Stream and number are compared in the select cycle against the frame
  // in the join stage. The record that the decide stage writes in that
  // cycle is compared with the operation's own key instead.
  reg [RECORDS-1:0] cam_key_reg;
  wire frame_same_key = op_stream == frame_stream && op_seq == frame_seq;

  always @(posedge clk) begin
    for (i = 0; i < RECORDS; i = i + 1) begin
      cam_key_reg[i] <= (frame_op && frame_pick_reg[i]) ? frame_same_key :
          rec_stream[i] == frame_stream && rec_seq[i] == frame_seq;
    end
  end

  reg cam_found;
  reg [INDEX_W-1:0] cam_index;

  always @(*) begin
    cam_found = 1'b0;
    cam_index = {INDEX_W{1'b0}};
    for (i = RECORDS - 1; i >= 0; i = i - 1) begin
      if (rec_used[i] && rec_decided[i] && rec_kind[i] == KIND_PASSED && !rec_dup[i] &&
          cam_key_reg[i]) begin
        cam_found = 1'b1;
        cam_index = i[INDEX_W-1:0];
      end
    end
  end

  wire hold = numbered && vec_duplicate && cam_found;
  wire [1:0] frame_kind = hold ? KIND_HELD : frame_pass ? KIND_PASSED : KIND_NONE;

  // held frames by port
  // A frame operation takes the held frame of either context of its port
  // (op_other_pick names the other one), an end operation only that of its
  // own context. The picks are registers, and a port never holds two frames.
  integer member;
  reg [CTXS-1:0] parked;

  always @(*) begin
    for (member = 0; member < CTXS; member = member + 1) begin
      parked[member] = park_valid[member];
    end
  end

  wire [CTXS-1:0] op_port_pick = op_ctx_pick | op_other_pick;
  wire [CTXS-1:0] park_pick = parked & op_port_pick;

  // the held frame that the operation takes
  integer held;
  reg [CTX_W-1:0] op_park_ctx;
  reg op_park_valid;
  reg op_park_decided;
  reg op_park_forward;
  reg op_park_open;
  reg [1:0] op_park_slot;
  reg [INDEX_W-1:0] op_park_link;
  reg [STREAM_W-1:0] op_park_stream;
  reg [FWD_W-1:0] op_park_request;

  always @(*) begin
    op_park_ctx     = {CTX_W{1'b0}};
    op_park_valid   = 1'b0;
    op_park_decided = 1'b0;
    op_park_forward = 1'b0;
    op_park_open    = 1'b0;
    op_park_slot    = 2'd0;
    op_park_link    = {INDEX_W{1'b0}};
    op_park_stream  = {STREAM_W{1'b0}};
    op_park_request = {FWD_W{1'b0}};
    for (held = 0; held < CTXS; held = held + 1) begin
      op_park_ctx     = op_park_ctx | ({CTX_W{park_pick[held]}} & held[CTX_W-1:0]);
      op_park_valid   = op_park_valid | park_pick[held];
      op_park_decided = op_park_decided | (park_pick[held] & park_decided[held]);
      op_park_forward = op_park_forward | (park_pick[held] & park_forward[held]);
      op_park_open    = op_park_open | (park_pick[held] & park_open[held]);
      op_park_slot    = op_park_slot | ({2{park_pick[held]}} & park_slot[held]);
      op_park_link    = op_park_link | ({INDEX_W{park_pick[held]}} & park_link[held]);
      op_park_stream  = op_park_stream | ({STREAM_W{park_pick[held]}} & park_stream[held]);
      op_park_request = op_park_request | ({FWD_W{park_pick[held]}} & park_request[held]);
    end
  end

  wire forced = frame_op && op_park_valid;
  wire forced_drop = forced && !op_park_decided;

  // verdicts given by end operations
  wire verdict = end_op && end_kind == KIND_PASSED && end_dup;
  wire held_bad = end_op && end_kind == KIND_HELD && op_bad && op_park_valid && !op_park_decided;
  wire held_end = end_op && end_kind == KIND_HELD && op_park_valid && !op_park_decided;
  wire rollback = end_op && end_kind == KIND_PASSED && !end_dup && op_bad;

  // decided held frames leave when the first push is free
  reg release_found;
  reg [CTX_W-1:0] release_ctx;

  always @(*) begin
    release_found = 1'b0;
    release_ctx   = {CTX_W{1'b0}};
    for (i = CTXS - 1; i >= 0; i = i - 1) begin
      if (park_valid[i] && park_decided[i] && !(frame_op && op_port_pick[i])) begin
        release_found = 1'b1;
        release_ctx   = i[CTX_W-1:0];
      end
    end
  end

  wire release_take = !forced && release_found && release_room;

  // pushes into the output queue
  wire release_forward = release_ctx[4] ? park_forward[HOST_CTX] :
      park_forward[{1'b0, release_ctx[3:0]}];
  wire [FWD_W-1:0] release_request = release_ctx[4] ? park_request[HOST_CTX] :
      park_request[{1'b0, release_ctx[3:0]}];
  reg [FWD_W-1:0] parked_out;
  reg [FWD_W-1:0] frame_out;

  always @(*) begin
    parked_out = forced ? op_park_request : release_request;
    parked_out[`OL_FWD_PASS] = forced ? op_park_decided && op_park_forward : release_forward;
    frame_out = op_request;
    frame_out[`OL_FWD_PASS] = !op_rcv || frame_pass;
  end

  assign first_valid = forced || release_take;
  assign first_request = parked_out;
  assign second_valid = frame_op && !hold;
  assign second_request = frame_out;

  // counter events
  wire [STREAM_W-1:0] dup_park_stream = end_dup_ctx[4] ? park_stream[HOST_CTX] :
      park_stream[{1'b0, end_dup_ctx[3:0]}];
  reg [EV_W-1:0] first_event_reg_next;
  reg [EV_W-1:0] second_event_next;

  always @(*) begin
    first_event_reg_next = {EV_W{1'b0}};
    if (forced_drop) begin
      first_event_reg_next[`OL_FREV_STREAM] = op_park_stream;
      first_event_reg_next[`OL_FREV_DISCARDED] = 1'b1;
    end else if (verdict) begin
      first_event_reg_next[`OL_FREV_STREAM] = dup_park_stream;
      first_event_reg_next[`OL_FREV_PASSED] = op_bad;
      first_event_reg_next[`OL_FREV_DISCARDED] = !op_bad;
    end else if (held_bad) begin
      first_event_reg_next[`OL_FREV_STREAM] = op_park_stream;
      first_event_reg_next[`OL_FREV_DISCARDED] = 1'b1;
    end
    second_event_next = {EV_W{1'b0}};
    second_event_next[`OL_FREV_STREAM] = op_stream;
    if (numbered) begin
      second_event_next[`OL_FREV_PASSED] = vec_pass;
      second_event_next[`OL_FREV_OOO] = vec_out_of_order;
      second_event_next[`OL_FREV_ROGUE] = vec_rogue;
      second_event_next[`OL_FREV_DISCARDED] = vec_duplicate && !hold;
      second_event_next[`OL_FREV_LOST] = vec_lost;
    end
    second_event_next[`OL_FREV_TAGLESS] = tagless;
    second_event_next[`OL_FREV_RESET]   = sweep_op && vec_expired;
  end

  assign first_event_valid = forced_drop || verdict || held_bad;
  assign first_event = first_event_reg_next;
  assign second_event_valid = numbered || tagless || (sweep_op && vec_expired);
  assign second_event = second_event_next;

  // new state row
  wire [ROW_W-1:0] config_row = {
    row[`OL_FRST_PASSES],
    row[`OL_FRST_GEN] + 1'b1,
    row[`OL_FRST_LAST],
    32'd0,
    row[`OL_FRST_SEQ],
    1'b1,
    op_cfg[21:6],
    op_cfg[5:1],
    op_cfg[0]
  };

  assign row_next = frame_pass ? pass_row :
      rollback ? rollback_row :
      (sweep_op && vec_expired) ? reset_row :
      config_op ? config_row : row;

  // end records
  wire [2:0] arrive_pos = arrive_pos_reg;
  wire [1:0] arrive_slot = arrive_pos[1:0];
  wire [INDEX_W-1:0] arrive_index = index_of(end_ctx, arrive_slot);

  // the end record's position is taken as it is registered
  wire [2:0] next_arrive_pos = (end_valid && end_ctx == end_next_ctx) ? arrive_pos + 3'd1 :
      end_next_ctx[4] ? end_pos_reg[HOST_CTX] : end_pos_reg[{1'b0, end_next_ctx[3:0]}];

  always @(posedge clk) begin
    if (rst) begin
      arrive_pos_reg  <= 3'd0;
      arrive_pick_reg <= {RECORDS{1'b0}};
    end else if (end_next_valid) begin
      arrive_pos_reg  <= next_arrive_pos;
      arrive_pick_reg <= pick_of(end_next_ctx, next_arrive_pos[1:0]);
    end
  end

  integer arrival;
  reg arrive_record_used;
  reg arrive_record_decided;
  reg [1:0] arrive_record_kind;
  reg [STREAM_W-1:0] arrive_record_stream;

  always @(*) begin
    arrive_record_used    = 1'b0;
    arrive_record_decided = 1'b0;
    arrive_record_kind    = 2'd0;
    arrive_record_stream  = {STREAM_W{1'b0}};
    for (arrival = 0; arrival < RECORDS; arrival = arrival + 1) begin
      arrive_record_used = arrive_record_used | (arrive_pick_reg[arrival] & rec_used[arrival]);
      arrive_record_decided = arrive_record_decided |
          (arrive_pick_reg[arrival] & rec_decided[arrival]);
      arrive_record_kind = arrive_record_kind | ({2{arrive_pick_reg[arrival]}} & rec_kind[arrival]);
      arrive_record_stream = arrive_record_stream |
          ({STREAM_W{arrive_pick_reg[arrival]}} & rec_stream[arrival]);
    end
  end

  wire arrive_now = end_valid && frame_op && op_ctx == end_ctx && frame_slot == arrive_slot;
  wire arrive_decided = end_valid && !arrive_now && arrive_record_used && arrive_record_decided;
  wire arrive_first = end_valid && !arrive_now && !arrive_record_used;
  wire arrive_open = (arrive_now && frame_kind != KIND_NONE && !ended_first) ||
      (arrive_decided && arrive_record_kind != KIND_NONE);
  wire arrive_free = (arrive_now && (frame_kind == KIND_NONE || ended_first)) ||
      (arrive_decided && arrive_record_kind == KIND_NONE);
  wire [STREAM_W-1:0] arrive_stream = arrive_now ? op_stream : arrive_record_stream;

  wire endq_ready;

  ol_fifo #(
      .WIDTH(16),
      .DEPTH(ENDQ_DEPTH)
  ) u_endq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(arrive_open),
      .s_ready(endq_ready),
      .s_data ({end_bad, arrive_stream, arrive_slot, end_ctx}),
      .m_valid(endq_valid),
      .m_ready(endq_pop),
      .m_data (endq),
      .level  ()
  );

  // room for the frame waiting in the join stage
  // The frame's position is one past its context's decide position when a
  // frame of that context is in the decide stage (frame_after). Both
  // candidates are judged from registers and frame_after picks one.
  wire [2:0] room_start = frame_ctx[4] ? decide_pos_reg[HOST_CTX] :
      decide_pos_reg[{1'b0, frame_ctx[3:0]}];
  wire [2:0] room_after = room_start + 3'd1;
  wire [2:0] room_pos = frame_after ? room_after : room_start;

  reg [SLOTS-1:0] room_used;
  reg [SLOTS-1:0] room_decided;
  reg [SLOTS-1:0] room_lap;
  integer room_slot;

  always @(*) begin
    for (room_slot = 0; room_slot < SLOTS; room_slot = room_slot + 1) begin
      if (frame_ctx[4]) begin
        room_used[room_slot]    = rec_used[index_of(HOST_CTX, room_slot[1:0])];
        room_decided[room_slot] = rec_decided[index_of(HOST_CTX, room_slot[1:0])];
        room_lap[room_slot]     = rec_lap[index_of(HOST_CTX, room_slot[1:0])];
      end else begin
        room_used[room_slot]    = rec_used[{1'b0, frame_ctx[3:0], room_slot[1:0]}];
        room_decided[room_slot] = rec_decided[{1'b0, frame_ctx[3:0], room_slot[1:0]}];
        room_lap[room_slot]     = rec_lap[{1'b0, frame_ctx[3:0], room_slot[1:0]}];
      end
    end
  end

  wire room_at_start = !room_used[room_start[1:0]] ||
      (!room_decided[room_start[1:0]] && room_lap[room_start[1:0]] == room_start[2]);
  wire room_at_after = !room_used[room_after[1:0]] ||
      (!room_decided[room_after[1:0]] && room_lap[room_after[1:0]] == room_after[2]);

  assign frame_room = frame_after ? room_at_after : room_at_start;

  // The frame in the join stage and the head of the end queue are the only
  // candidates for the next frame or end operation.
  always @(posedge clk) begin
    if (rst) begin
      next_pos_reg   <= 3'd0;
      frame_pick_reg <= {RECORDS{1'b0}};
      end_pick_reg   <= {RECORDS{1'b0}};
    end else begin
      next_pos_reg   <= room_pos;
      frame_pick_reg <= pick_of(frame_ctx, room_pos[1:0]);
      end_pick_reg   <= pick_of(endq[4:0], endq[6:5]);
    end
  end

  // record updates
  wire [1:0] dup_park_slot = end_dup_ctx[4] ? park_slot[HOST_CTX] :
      park_slot[{1'b0, end_dup_ctx[3:0]}];
  wire dup_park_open = end_dup_ctx[4] ? park_open[HOST_CTX] : park_open[{1'b0, end_dup_ctx[3:0]}];
  wire [INDEX_W-1:0] held_index = index_of(op_park_ctx, op_park_slot);
  wire [INDEX_W-1:0] verdict_index = index_of(end_dup_ctx, dup_park_slot);

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < RECORDS; i = i + 1) begin
        rec_used[i] <= 1'b0;
      end
      for (i = 0; i < CTXS; i = i + 1) begin
        decide_pos_reg[i] <= 3'd0;
        end_pos_reg[i] <= 3'd0;
        park_valid[i] <= 1'b0;
      end
    end else begin
      // links cleared when a held frame goes without a verdict
      if (forced_drop) begin
        rec_dup[op_park_link] <= 1'b0;
        if (op_park_open) begin
          rec_kind[held_index] <= KIND_NONE;
        end
      end
      if (held_bad) begin
        rec_dup[op_park_link] <= 1'b0;
      end

      // verdict on a held frame
      if (verdict && dup_park_open) begin
        rec_kind[verdict_index] <= op_bad ? KIND_PASSED : KIND_NONE;
        rec_any[verdict_index] <= end_any;
        rec_gen[verdict_index] <= end_generation;
        rec_passes[verdict_index] <= end_passes;
      end

      // decided end operation
      if (end_op) begin
        rec_used[end_index] <= 1'b0;
      end

      // decided frame
      if (frame_op) begin
        decide_pos_reg[op_ctx] <= frame_pos + 3'd1;
        if (ended_first) begin
          rec_used[frame_index] <= 1'b0;
        end else begin
          rec_used[frame_index] <= !(arrive_now && frame_kind == KIND_NONE);
          rec_lap[frame_index] <= frame_pos[2];
          rec_decided[frame_index] <= 1'b1;
          rec_kind[frame_index] <= frame_kind;
          rec_stream[frame_index] <= op_stream;
          rec_seq[frame_index] <= op_seq;
          rec_any[frame_index] <= vec_pass_any;
          rec_gen[frame_index] <= pass_row[`OL_FRST_GEN];
          rec_passes[frame_index] <= pass_row[`OL_FRST_PASSES];
          rec_dup[frame_index] <= 1'b0;
        end
        if (hold) begin
          rec_dup[cam_index] <= 1'b1;
          rec_dup_ctx[cam_index] <= op_ctx;
        end
      end

      // end record
      if (end_valid) begin
        end_pos_reg[end_ctx] <= arrive_pos + 3'd1;
        if (arrive_first) begin
          rec_used[arrive_index] <= 1'b1;
          rec_lap[arrive_index] <= arrive_pos[2];
          rec_decided[arrive_index] <= 1'b0;
          rec_bad[arrive_index] <= end_bad;
          rec_kind[arrive_index] <= KIND_NONE;
          rec_dup[arrive_index] <= 1'b0;
        end else if (arrive_decided) begin
          if (arrive_free) begin
            rec_used[arrive_index] <= 1'b0;
          end else begin
          end
        end
      end

      // held frames
      if (forced || release_take) begin
        park_valid[forced?op_park_ctx : release_ctx] <= 1'b0;
      end
      if (verdict) begin
        park_decided[end_dup_ctx] <= 1'b1;
        park_forward[end_dup_ctx] <= op_bad;
      end
      if (held_end) begin
        park_open[op_ctx] <= 1'b0;
        if (op_bad) begin
          park_decided[op_ctx] <= 1'b1;
          park_forward[op_ctx] <= 1'b0;
        end
      end
      if (hold) begin
        park_valid[op_ctx] <= 1'b1;
        park_decided[op_ctx] <= 1'b0;
        park_forward[op_ctx] <= 1'b0;
        park_open[op_ctx] <= !ended_first;
        park_slot[op_ctx] <= frame_slot;
        park_link[op_ctx] <= cam_index;
        park_stream[op_ctx] <= op_stream;
        park_request[op_ctx] <= op_request;
      end
    end
  end

endmodule
