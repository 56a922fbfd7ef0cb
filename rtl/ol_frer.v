`include "ol_defs.vh"

module ol_frer (
    input  wire                           clk,
    input  wire                           rst,
    output wire                           init_done,
    input  wire                           s_cls_valid,
    output wire                           s_cls_ready,
    input  wire [          `OL_CLS_W-1:0] s_cls,
    input  wire [          `OL_PORTS-1:0] s_tag_valid,
    output wire [          `OL_PORTS-1:0] s_tag_ready,
    input  wire [`OL_PORTS*`OL_TAG_W-1:0] s_tag,
    input  wire                           s_end_valid,
    input  wire [          `OL_END_W-1:0] s_end,
    output wire                           m_fwd_valid,
    input  wire                           m_fwd_ready,
    output wire [          `OL_FWD_W-1:0] m_fwd,
    input  wire                           st_cmd_valid,
    input  wire                           st_cmd_ready,
    input  wire                           st_cmd_write,
    input  wire [       `OL_STREAM_W-1:0] st_cmd_index,
    input  wire [         `OL_SCFG_W-1:0] st_cmd_cfg,
    input  wire                           s_cnt_valid,
    output wire                           s_cnt_ready,
    input  wire [       `OL_STREAM_W-1:0] s_cnt_stream,
    output wire                           m_cnt_valid,
    output wire [        `OL_FRCNT_W-1:0] m_cnt_data,
    output wire [                    1:0] frer_irq_event
);

  localparam integer PORTS = `OL_PORTS;
  localparam integer CTXS = `OL_CTXS;
  localparam integer CTX_W = `OL_CTX_W;
  localparam integer SEQ_W = `OL_SEQ_W;
  localparam integer STREAMS = `OL_STREAMS;
  localparam integer STREAM_W = `OL_STREAM_W;
  localparam integer TAG_DEPTH = 4;
  localparam integer TAG_LEVEL_W = 3;
  localparam [TAG_LEVEL_W-1:0] TAG_FULL = TAG_DEPTH[TAG_LEVEL_W-1:0];
  localparam integer SKIP_W = 3;
  localparam integer TAG_INFO_W = SEQ_W + 1;

  genvar c;
  genvar p;
  integer i;

  localparam integer ROW_W = `OL_FRST_W;
  localparam integer RAM_W = ROW_W + SEQ_W;
  localparam integer EV_W = `OL_FREV_W;
  localparam integer FWD_W = `OL_FWD_W;
  localparam integer OUT_DEPTH = 8;
  localparam integer EVENT_DEPTH = 16;
  localparam [1:0] OP_FRAME = 2'd0;
  localparam [1:0] OP_END = 2'd1;
  localparam [1:0] OP_SWEEP = 2'd2;
  localparam [1:0] OP_CONFIG = 2'd3;
  localparam [3:0] SWEEP_FORCE = 4'd15;
  localparam [STREAM_W:0] LAST_STREAM = STREAMS[STREAM_W:0] - 1'b1;
  localparam [5:0] OUT_LIMIT = OUT_DEPTH[5:0];
  localparam [5:0] EVENT_LIMIT = EVENT_DEPTH[5:0];

  // context numbers past the host map to the host
  function [CTX_W-1:0] context_of;
    input [CTX_W-1:0] ctx;
    begin
      context_of = ctx[4] ? `OL_HOST_CTX : {1'b0, ctx[3:0]};
    end
  endfunction

  // initialization, one stream a cycle
  reg init_done_reg;
  reg [STREAM_W:0] clear_index_reg;
  wire clearing = !init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg   <= 1'b0;
      clear_index_reg <= {(STREAM_W + 1) {1'b0}};
    end else if (clearing) begin
      clear_index_reg <= clear_index_reg + 1'b1;
      if (clear_index_reg == LAST_STREAM) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // end records, kept for rollback
  reg end_valid_reg;
  reg [`OL_END_W-1:0] end_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_valid_reg <= 1'b0;
    end else begin
      end_valid_reg <= s_end_valid;
    end
    if (s_end_valid) begin
      end_reg <= s_end;
    end
  end

  // join stage
  reg a_valid_reg;
  reg [`OL_CLS_W-1:0] a_cls_reg;
  wire [CTX_W-1:0] a_ctx = a_cls_reg[`OL_CLS_CTX];
  wire a_rcv = a_cls_reg[`OL_CLS_RCV];
  wire a_gen = a_cls_reg[`OL_CLS_GEN];
  wire [STREAM_W-1:0] a_handle = a_cls_reg[`OL_CLS_HANDLE];

  // per-context tag lists
  wire [CTXS-1:0] tag_have;
  wire [CTXS-1:0] tag_accept_ok;
  wire [CTXS-1:0] tag_arrive;
  wire [CTXS*TAG_INFO_W-1:0] tag_head;

  wire a_tag_have = tag_have[context_of(a_ctx)];
  wire [TAG_INFO_W-1:0] a_tag = tag_head[context_of(a_ctx)*TAG_INFO_W+:TAG_INFO_W];

  // select stage
  wire a_join;
  reg [CTXS-1:0] a_ctx_pick_reg;

  assign s_cls_ready = init_done_reg && (!a_valid_reg || a_join);

  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      localparam integer SRC = (c == `OL_HOST_CTX) ? `OL_HOST_PORT : c / 2;
      localparam [CTX_W-1:0] CTX_ID = c;

      reg [TAG_INFO_W-1:0] info_mem[0:TAG_DEPTH-1];
      reg [TAG_LEVEL_W-2:0] write_ptr_reg;
      reg [TAG_LEVEL_W-2:0] read_ptr_reg;
      reg [TAG_LEVEL_W-1:0] level_reg;
      reg [SKIP_W-1:0] skip_reg;

      wire [`OL_TAG_W-1:0] tag = s_tag[SRC*`OL_TAG_W+:`OL_TAG_W];
      wire arrive = s_tag_valid[SRC] && tag[`OL_TAG_CTX] == CTX_ID && tag_accept_ok[c];
      wire joined = a_join && a_ctx_pick_reg[c];
      wire pop = joined && level_reg != 0;
      wire miss = joined && level_reg == 0;

      // A tag whose result has already gone on is dropped, so that the
      // next result still meets its own tag.
      wire discard = arrive && (skip_reg != 0 || miss);
      wire push = arrive && !discard;

      assign tag_have[c] = level_reg != 0;
      assign tag_accept_ok[c] = skip_reg != 0 || level_reg != TAG_FULL;
      assign tag_arrive[c] = arrive;
      assign tag_head[c*TAG_INFO_W+:TAG_INFO_W] = info_mem[read_ptr_reg];

      always @(posedge clk) begin
        if (push) begin
          info_mem[write_ptr_reg] <= {tag[`OL_TAG_RTAG] && !tag[`OL_TAG_SHORT], tag[`OL_TAG_SEQ]};
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          write_ptr_reg <= {(TAG_LEVEL_W - 1) {1'b0}};
          read_ptr_reg <= {(TAG_LEVEL_W - 1) {1'b0}};
          level_reg <= {TAG_LEVEL_W{1'b0}};
          skip_reg <= {SKIP_W{1'b0}};
        end else begin
          if (push) begin
            write_ptr_reg <= write_ptr_reg + 1'b1;
          end
          if (pop) begin
            read_ptr_reg <= read_ptr_reg + 1'b1;
          end
          if (push && !pop) begin
            level_reg <= level_reg + 1'b1;
          end else if (pop && !push) begin
            level_reg <= level_reg - 1'b1;
          end
          if (miss && !arrive) begin
            skip_reg <= skip_reg + 1'b1;
          end else if (arrive && !miss && skip_reg != 0) begin
            skip_reg <= skip_reg - 1'b1;
          end
        end
      end
    end
  endgenerate

  // tag ready per port
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      if (p == `OL_HOST_PORT) begin : g_host
        assign s_tag_ready[p] = tag_arrive[`OL_HOST_CTX];
      end else begin : g_line
        assign s_tag_ready[p] = tag_arrive[2*p] || tag_arrive[2*p+1];
      end
    end
  endgenerate

  // forwarding request as joined, the generated number filled in later
  wire a_rtag = a_rcv && a_tag[SEQ_W];
  wire [SEQ_W-1:0] a_seq = (a_rcv && !a_gen) ? a_tag[SEQ_W-1:0] : {SEQ_W{1'b0}};
  wire [FWD_W-1:0] a_request = {a_seq, a_rtag, 1'b1, a_cls_reg};

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
    end else begin
      if (s_cls_valid && s_cls_ready) begin
        a_valid_reg <= 1'b1;
      end else if (a_join) begin
        a_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_cls_valid && s_cls_ready) begin
      a_cls_reg <= s_cls;
      for (i = 0; i < CTXS; i = i + 1) begin
        a_ctx_pick_reg[i] <= s_cls[`OL_CLS_CTX] == i[CTX_W-1:0];
      end
    end
  end

  // shared tick
  reg [`OL_FRER_TICK_W-1:0] prescale_reg;
  reg [SEQ_W-1:0] now_reg;

  always @(posedge clk) begin
    if (rst) begin
      prescale_reg <= {`OL_FRER_TICK_W{1'b0}};
      now_reg <= {SEQ_W{1'b0}};
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
      if (&prescale_reg) begin
        now_reg <= now_reg + 1'b1;
      end
    end
  end

  // stream table commits
  reg cfg_pending_reg;
  reg [STREAM_W-1:0] cfg_stream_reg;
  reg [21:0] cfg_reg;
  wire cfg_commit = st_cmd_valid && st_cmd_ready && st_cmd_write;
  wire sel_config;

  always @(posedge clk) begin
    if (rst) begin
      cfg_pending_reg <= 1'b0;
    end else if (cfg_commit) begin
      cfg_pending_reg <= 1'b1;
    end else if (sel_config) begin
      cfg_pending_reg <= 1'b0;
    end
    if (cfg_commit) begin
      cfg_stream_reg <= st_cmd_index;
      cfg_reg <= {st_cmd_cfg[`OL_SCFG_RESET], st_cmd_cfg[`OL_SCFG_HIST], st_cmd_cfg[`OL_SCFG_RCV]};
    end
  end

  // decide stage registers
  reg d_valid_reg;
  reg [1:0] d_kind_reg;
  reg [STREAM_W-1:0] d_stream_reg;
  reg [CTX_W-1:0] d_ctx_reg;
  reg [CTXS-1:0] d_ctx_pick_reg;
  reg [CTXS-1:0] d_other_pick_reg;
  reg [1:0] d_slot_reg;
  reg d_bad_reg;
  reg d_rcv_reg;
  reg d_tagged_reg;
  reg d_short_reg;
  reg [SEQ_W-1:0] d_seq_reg;
  reg [FWD_W-1:0] d_request_reg;
  reg [21:0] d_cfg_reg;
  reg d_frame_after_reg;

  // queues behind the decide stage
  wire out_first_valid;
  wire [FWD_W-1:0] out_first;
  wire out_second_valid;
  wire [FWD_W-1:0] out_second;
  wire [3:0] out_level;
  wire event_first_valid;
  wire [EV_W-1:0] event_first;
  wire event_second_valid;
  wire [EV_W-1:0] event_second;
  wire [4:0] event_level;
  wire event_valid;
  wire event_ready;
  wire [EV_W-1:0] event_head;

  wire [5:0] d_pushes = d_valid_reg ? 6'd2 : 6'd0;
  wire out_room = {2'b0, out_level} + d_pushes + 6'd2 <= OUT_LIMIT;
  wire release_room = {2'b0, out_level} + 6'd3 <= OUT_LIMIT;
  wire event_room = {1'b0, event_level} + d_pushes + 6'd2 <= EVENT_LIMIT;

  // operation select
  wire endq_valid;
  wire [15:0] endq;
  wire frame_room;
  reg [STREAM_W-1:0] sweep_stream_reg;
  reg [3:0] sweep_wait_reg;

  wire sweep_forced = sweep_wait_reg == SWEEP_FORCE;
  wire frame_ready = a_valid_reg && (a_tag_have || !a_rcv) && out_room && frame_room;
  wire free_slot = init_done_reg && event_room && !endq_valid && !cfg_pending_reg;
  wire sel_end = init_done_reg && event_room && endq_valid;
  assign sel_config = init_done_reg && event_room && !endq_valid && cfg_pending_reg;
  wire sel_frame = free_slot && !sweep_forced && frame_ready;
  wire sel_sweep = free_slot && !sel_frame;
  wire sel_any = sel_end || sel_config || sel_frame || sel_sweep;

  assign a_join = sel_frame;

  reg [STREAM_W-1:0] sel_stream;

  always @(*) begin
    if (sel_end) begin
      sel_stream = endq[14:7];
    end else if (sel_config) begin
      sel_stream = cfg_stream_reg;
    end else if (sel_frame) begin
      sel_stream = a_handle;
    end else begin
      sel_stream = sweep_stream_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sweep_stream_reg <= {STREAM_W{1'b0}};
      sweep_wait_reg   <= 4'd0;
    end else if (sel_sweep) begin
      sweep_stream_reg <= sweep_stream_reg + 1'b1;
      sweep_wait_reg   <= 4'd0;
    end else if (!sweep_forced) begin
      sweep_wait_reg <= sweep_wait_reg + 1'b1;
    end
  end

  wire [CTX_W-1:0] sel_ctx = context_of(sel_end ? endq[4:0] : a_ctx);

  // the other context of the joined frame's port, none for the host
  wire [CTX_W-1:0] a_port_ctx = context_of(a_ctx);
  wire [CTX_W-1:0] a_other_ctx = {a_port_ctx[CTX_W-1:1], !a_port_ctx[0]};

  // The next join-stage frame follows the selected frame in its context.
  // Taken here, so that its record position is known without the decide
  // stage's context compare.
  always @(posedge clk) begin
    if (rst) begin
      d_frame_after_reg <= 1'b0;
    end else begin
      d_frame_after_reg <= sel_frame && s_cls_valid && s_cls[`OL_CLS_CTX] == a_ctx;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= sel_any;
    end
    if (sel_any) begin
      d_kind_reg <= sel_end ? OP_END : sel_config ? OP_CONFIG : sel_frame ? OP_FRAME : OP_SWEEP;
      d_stream_reg <= sel_stream;
      d_ctx_reg <= sel_end ? endq[4:0] : a_ctx;
      for (i = 0; i < CTXS; i = i + 1) begin
        d_ctx_pick_reg[i]   <= sel_ctx == i[CTX_W-1:0];
        d_other_pick_reg[i] <= sel_frame && a_other_ctx == i[CTX_W-1:0];
      end
      d_slot_reg <= endq[6:5];
      d_bad_reg <= endq[15];
      d_rcv_reg <= a_rcv;
      d_tagged_reg <= a_tag[SEQ_W];
      d_short_reg <= a_cls_reg[`OL_CLS_SHORT];
      d_seq_reg <= a_tag[SEQ_W-1:0];
      d_request_reg <= a_request;
      d_cfg_reg <= cfg_reg;
    end
  end

  // state RAM with its one bypass, the generation counter above the
  // recovery row
  wire [RAM_W-1:0] ram_line;
  wire [ROW_W-1:0] ram_row = ram_line[ROW_W-1:0];
  wire [SEQ_W-1:0] ram_count = ram_line[RAM_W-1:ROW_W];
  wire [ROW_W-1:0] row_next;
  reg bypass_hit_reg;
  reg [ROW_W-1:0] bypass_row_reg;
  reg [SEQ_W-1:0] bypass_count_reg;

  wire [ROW_W-1:0] d_row = bypass_hit_reg ? bypass_row_reg : ram_row;

  // sequence generation
  wire d_gen = d_request_reg[`OL_CLS_GEN];
  wire [SEQ_W-1:0] d_count = bypass_hit_reg ? bypass_count_reg : ram_count;
  wire [SEQ_W-1:0] count_next = (d_kind_reg == OP_FRAME && d_gen) ? d_count + 1'b1 : d_count;
  wire [FWD_W-1:0] d_request = d_gen ? {d_count, d_request_reg[FWD_W-SEQ_W-1:0]} : d_request_reg;

  ol_ram_1r1w #(
      .DEPTH(STREAMS),
      .WIDTH(RAM_W)
  ) u_state (
      .clk  (clk),
      .we   (clearing || d_valid_reg),
      .waddr(clearing ? clear_index_reg[STREAM_W-1:0] : d_stream_reg),
      .wdata(clearing ? {RAM_W{1'b0}} : {count_next, row_next}),
      .re   (sel_any),
      .raddr(sel_stream),
      .rdata(ram_line)
  );

  // the bypass match is taken against the stream being selected
  always @(posedge clk) begin
    if (rst) begin
      bypass_hit_reg <= 1'b0;
    end else begin
      bypass_hit_reg <= d_valid_reg && d_stream_reg == sel_stream;
    end
    if (d_valid_reg) begin
      bypass_row_reg   <= row_next;
      bypass_count_reg <= count_next;
    end
  end

  ol_frer_decide u_decide (
      .clk               (clk),
      .rst               (rst),
      .end_valid         (end_valid_reg),
      .end_ctx           (end_reg[`OL_END_CTX]),
      .end_next_valid    (s_end_valid),
      .end_next_ctx      (s_end[`OL_END_CTX]),
      .end_bad           (end_reg[`OL_END_BAD]),
      .op_valid          (d_valid_reg),
      .op_kind           (d_kind_reg),
      .op_stream         (d_stream_reg),
      .op_ctx            (d_ctx_reg),
      .op_ctx_pick       (d_ctx_pick_reg),
      .op_other_pick     (d_other_pick_reg),
      .op_slot           (d_slot_reg),
      .op_bad            (d_bad_reg),
      .op_rcv            (d_rcv_reg),
      .op_tagged         (d_tagged_reg),
      .op_short          (d_short_reg),
      .op_seq            (d_seq_reg),
      .op_request        (d_request),
      .op_cfg            (d_cfg_reg),
      .now               (now_reg),
      .row               (d_row),
      .ram_row           (ram_row),
      .bypass_row        (bypass_row_reg),
      .bypass_hit        (bypass_hit_reg),
      .row_next          (row_next),
      .first_valid       (out_first_valid),
      .first_request     (out_first),
      .second_valid      (out_second_valid),
      .second_request    (out_second),
      .first_event_valid (event_first_valid),
      .first_event       (event_first),
      .second_event_valid(event_second_valid),
      .second_event      (event_second),
      .release_room      (release_room),
      .endq_valid        (endq_valid),
      .endq              (endq),
      .endq_pop          (sel_end),
      .frame_ctx         (a_ctx),
      .frame_stream      (a_handle),
      .frame_seq         (a_tag[SEQ_W-1:0]),
      .frame_after       (d_frame_after_reg),
      .frame_room        (frame_room)
  );

  ol_frer_queue #(
      .WIDTH(FWD_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk         (clk),
      .rst         (rst),
      .first_valid (out_first_valid),
      .first_data  (out_first),
      .second_valid(out_second_valid),
      .second_data (out_second),
      .m_valid     (m_fwd_valid),
      .m_ready     (m_fwd_ready),
      .m_data      (m_fwd),
      .level       (out_level)
  );

  ol_frer_queue #(
      .WIDTH(EV_W),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk         (clk),
      .rst         (rst),
      .first_valid (event_first_valid),
      .first_data  (event_first),
      .second_valid(event_second_valid),
      .second_data (event_second),
      .m_valid     (event_valid),
      .m_ready     (event_ready),
      .m_data      (event_head),
      .level       (event_level)
  );

  // interrupt causes: rogue frame, recovery reset
  reg [1:0] irq_event_reg;

  always @(posedge clk) begin
    if (rst) begin
      irq_event_reg <= 2'b00;
    end else begin
      irq_event_reg <= {
        event_second_valid && event_second[`OL_FREV_RESET],
        event_second_valid && event_second[`OL_FREV_ROGUE]
      };
    end
  end

  assign frer_irq_event = irq_event_reg;

  ol_frer_count u_count (
      .clk          (clk),
      .rst          (rst),
      .clear_valid  (clearing),
      .clear_stream (clear_index_reg[STREAM_W-1:0]),
      .s_event_valid(event_valid),
      .s_event_ready(event_ready),
      .s_event      (event_head),
      .s_cnt_valid  (s_cnt_valid),
      .s_cnt_ready  (s_cnt_ready),
      .s_cnt_stream (s_cnt_stream),
      .m_cnt_valid  (m_cnt_valid),
      .m_cnt_data   (m_cnt_data)
  );

endmodule
