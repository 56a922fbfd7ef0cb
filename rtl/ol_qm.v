`include "ol_defs.vh"

module ol_qm (
    input  wire                                  clk,
    input  wire                                  rst,
    output wire                                  init_done,
    input  wire                                  s_fwd_valid,
    output wire                                  s_fwd_ready,
    input  wire [                 `OL_FWD_W-1:0] s_fwd,
    input  wire                                  s_head_valid,
    input  wire [                `OL_HEAD_W-1:0] s_head,
    input  wire                                  s_end_valid,
    input  wire [                 `OL_END_W-1:0] s_end,
    output wire                                  m_ans_valid,
    output wire [                 `OL_ANS_W-1:0] m_ans,
    output wire [                 `OL_PORTS-1:0] m_desc_valid,
    output wire [                 `OL_PORTS-1:0] m_desc_pch,
    output wire [      `OL_PORTS*`OL_DESC_W-1:0] m_desc,
    input  wire [               2*`OL_PORTS-1:0] m_desc_ready,
    input  wire [                 `OL_PORTS-1:0] link_map,
    input  wire [            `OL_CELL_CNT_W-1:0] free_cells,
    input  wire [  `OL_PORTS*`OL_CELL_CNT_W-1:0] port_cells,
    input  wire [            `OL_CELL_CNT_W-1:0] cfg_cell_reserve,
    input  wire [            `OL_DESC_IDX_W-1:0] cfg_desc_reserve,
    input  wire [  `OL_PORTS*`OL_CELL_CNT_W-1:0] cfg_be_limit,
    output wire [                 `OL_PORTS-1:0] adm_drop_event,
    output wire [      `OL_PORTS*`OL_ADMK_W-1:0] adm_drop_kind,
    input  wire [                 `OL_PORTS-1:0] cfg_flush,
    output wire [                 `OL_PORTS-1:0] flush_event,
    output wire [                 `OL_PORTS-1:0] flush_done,
    output wire [                 `OL_PORTS-1:0] adm_prot_event,
    input  wire [            `OL_LINE_PORTS-1:0] mm_active,
    input  wire [`OL_LINE_PORTS*`OL_CLASSES-1:0] cfg_pre_mask,
    input  wire [     2*`OL_PORTS*`OL_CHG_W-1:0] tx_charge,
    input  wire                                  shp_cmd_valid,
    input  wire                                  shp_cmd_write,
    input  wire [                `OL_PORT_W-1:0] shp_cmd_port,
    input  wire [                  `OL_SQ_W-1:0] shp_cmd_sq,
    input  wire [                 `OL_SHP_W-1:0] shp_cmd_cfg,
    output wire                                  shp_rsp_valid,
    output wire [                 `OL_SHP_W-1:0] shp_rsp_cfg,
    output wire [              `OL_CREDIT_W-1:0] shp_rsp_credit
);

  localparam integer PORTS = `OL_PORTS;
  localparam integer CTXS = `OL_CTXS;
  localparam integer CTX_W = `OL_CTX_W;
  localparam integer CELLS = `OL_CELLS;
  localparam integer CELL_W = `OL_CELL_W;
  localparam integer CELL_CNT_W = `OL_CELL_CNT_W;
  localparam integer LEN_W = `OL_LEN_W;
  localparam integer SEQ_W = `OL_SEQ_W;
  localparam integer FANOUT_W = `OL_FANOUT_W;
  localparam integer CLASS_W = `OL_CLASS_W;
  localparam integer QUEUE_W = `OL_QUEUE_W;
  localparam integer CNT_W = `OL_DESC_CNT_W;
  localparam integer DESC_W = `OL_DESC_W;
  localparam integer ENQ_W = DESC_W + CLASS_W;
  localparam integer HEAD_DEPTH = 4;
  localparam integer END_DEPTH = 4;
  localparam integer LIST_DEPTH = 4;
  localparam integer LIST_PTR_W = 2;
  localparam [LIST_PTR_W:0] LIST_FULL = LIST_DEPTH[LIST_PTR_W:0];
  localparam [3:0] ENQ_ROOM_LEVEL = 4'd3;
  localparam [QUEUE_W-1:0] SQ_BASE = `OL_CLASSES;
  localparam [`OL_PORT_W-1:0] HOST_PORT_ID = `OL_HOST_PORT;
  localparam [CTX_W-1:0] HOST_CTX_ID = `OL_HOST_CTX;
  localparam integer PORT_W = `OL_PORT_W;
  localparam integer CHG_W = `OL_CHG_W;
  localparam integer SQ_W = `OL_SQ_W;
  localparam integer SHP_W = `OL_SHP_W;
  localparam integer CREDIT_W = `OL_CREDIT_W;

  // end record as kept until its request: head cell, bad, length
  localparam integer END_INFO_W = CELL_W + 1 + LEN_W;

  // head record as kept until its request: head cell, after a preemptable frame
  localparam integer HEAD_INFO_W = CELL_W + 1;
  localparam integer LINE = `OL_LINE_PORTS;

  // list entry, one decided frame whose end record has not come
  localparam integer LIST_CT_LSB = 0;
  localparam integer LIST_SF_LSB = LIST_CT_LSB + PORTS;
  localparam integer LIST_FANOUT_LSB = LIST_SF_LSB + PORTS;
  localparam integer LIST_GEN = LIST_FANOUT_LSB + FANOUT_W;
  localparam integer LIST_RTAG = LIST_GEN + 1;
  localparam integer LIST_RM_LSB = LIST_RTAG + 1;
  localparam integer LIST_SEQ_LSB = LIST_RM_LSB + PORTS;
  localparam integer LIST_TAGGED = LIST_SEQ_LSB + SEQ_W;
  localparam integer LIST_QUEUE_LSB = LIST_TAGGED + 1;
  localparam integer LIST_CLASS_LSB = LIST_QUEUE_LSB + QUEUE_W;
  localparam integer LIST_W = LIST_CLASS_LSB + CLASS_W;

  genvar c;
  genvar e;
  genvar k;
  integer ctx_index;
  integer bit_index;

  // initialization
  reg init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // link state and charge reports, registered where they enter
  reg [PORTS-1:0] link_reg;
  reg [2*PORTS*CHG_W-1:0] charge_reg;

  always @(posedge clk) begin
    if (rst) begin
      link_reg   <= {PORTS{1'b0}};
      charge_reg <= {(2 * PORTS * CHG_W) {1'b0}};
    end else begin
      link_reg   <= link_map;
      charge_reg <= tx_charge;
    end
  end

  // shaper commands, registered where they enter
  reg cmd_valid_reg;
  reg cmd_write_reg;
  reg [PORT_W-1:0] cmd_port_reg;
  reg [SQ_W-1:0] cmd_sq_reg;
  reg [SHP_W-1:0] cmd_cfg_reg;

  always @(posedge clk) begin
    if (rst) begin
      cmd_valid_reg <= 1'b0;
    end else begin
      cmd_valid_reg <= shp_cmd_valid;
    end
    if (shp_cmd_valid) begin
      cmd_write_reg <= shp_cmd_write;
      cmd_port_reg  <= shp_cmd_port;
      cmd_sq_reg    <= shp_cmd_sq;
      cmd_cfg_reg   <= shp_cmd_cfg;
    end
  end

  // head and end record stages, equal in latency so that the records of one
  // commit are seen together and a head never passes an earlier end
  reg head_valid_reg;
  reg [`OL_HEAD_W-1:0] head_reg;
  reg end_valid_reg;
  reg [`OL_END_W-1:0] end_reg;
  wire [CTX_W-1:0] head_ctx = head_reg[`OL_HEAD_CTX];
  wire [CELL_W-1:0] head_cell = head_reg[`OL_HEAD_CELL];
  wire head_after = head_reg[`OL_HEAD_AFTER_PRE];
  wire [CTX_W-1:0] end_ctx = end_reg[`OL_END_CTX];
  wire [END_INFO_W-1:0] end_info = {
    end_reg[`OL_END_LEN], end_reg[`OL_END_BAD], end_reg[`OL_END_CELL]
  };

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
      end_valid_reg  <= 1'b0;
    end else begin
      head_valid_reg <= s_head_valid;
      end_valid_reg  <= s_end_valid;
    end
    if (s_head_valid) begin
      head_reg <= s_head;
    end
    if (s_end_valid) begin
      end_reg <= s_end;
    end
  end

  // request stage
  reg q_valid_reg;
  reg [`OL_FWD_W-1:0] q_fwd_reg;
  wire [CTX_W-1:0] q_ctx = q_fwd_reg[`OL_CLS_CTX];
  wire q_go;

  assign s_fwd_ready = init_done_reg && (!q_valid_reg || q_go);

  always @(posedge clk) begin
    if (rst) begin
      q_valid_reg <= 1'b0;
    end else if (s_fwd_valid && s_fwd_ready) begin
      q_valid_reg <= 1'b1;
    end else if (q_go) begin
      q_valid_reg <= 1'b0;
    end
    if (s_fwd_valid && s_fwd_ready) begin
      q_fwd_reg <= s_fwd;
    end
  end

  // context decode
  wire [CTXS-1:0] q_hot;
  wire [CTXS-1:0] head_hot;
  wire [CTXS-1:0] end_hot;

  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_hot
      localparam [CTX_W-1:0] CTX_ID = c;
      assign q_hot[c] = q_ctx == CTX_ID;
      assign head_hot[c] = head_ctx == CTX_ID;
      assign end_hot[c] = end_ctx == CTX_ID;
    end
  endgenerate

  // per-context state, matched by order
  wire [CTXS-1:0] head_have;
  wire [CTXS-1:0] head_ready;
  wire [CTXS*HEAD_INFO_W-1:0] head_infos;
  wire [CTXS-1:0] endq_have;
  wire [CTXS-1:0] end_ready;
  wire [CTXS*END_INFO_W-1:0] endq_infos;
  wire [CTXS-1:0] list_have;
  wire [CTXS-1:0] list_room;
  wire [CTXS-1:0] list_wait;
  wire [CTXS*LIST_W-1:0] list_oldest;
  wire [CTXS*LIST_W-1:0] list_waiting;

  // list entries of the preemptable context of each line port
  wire [LINE*LIST_DEPTH-1:0] pend_valid;
  wire [LINE*LIST_DEPTH-1:0] pend_pop;
  wire [LINE*LIST_DEPTH*QUEUE_W-1:0] pend_queue;
  wire [LINE*LIST_DEPTH*PORTS-1:0] pend_map;

  // store-and-forward copies of the request's port and queue waiting in that list
  reg [PORTS-1:0] q_hold_reg;

  // context selects
  reg q_head_have;
  reg [HEAD_INFO_W-1:0] q_fifo_info;
  reg q_endq_have;
  reg [END_INFO_W-1:0] q_endq_info;
  reg q_list_have;
  reg q_list_room;
  reg q_list_wait;
  reg h_list_wait;
  reg [LIST_W-1:0] h_entry;
  reg e_list_have;
  reg [LIST_W-1:0] e_entry;

  always @(*) begin
    q_head_have = 1'b0;
    q_fifo_info = {HEAD_INFO_W{1'b0}};
    q_endq_have = 1'b0;
    q_endq_info = {END_INFO_W{1'b0}};
    q_list_have = 1'b0;
    q_list_room = 1'b0;
    q_list_wait = 1'b0;
    h_list_wait = 1'b0;
    h_entry = {LIST_W{1'b0}};
    e_list_have = 1'b0;
    e_entry = {LIST_W{1'b0}};
    for (ctx_index = 0; ctx_index < CTXS; ctx_index = ctx_index + 1) begin
      q_head_have = q_head_have | (q_hot[ctx_index] & head_have[ctx_index]);
      q_fifo_info = q_fifo_info |
          (head_infos[ctx_index*HEAD_INFO_W+:HEAD_INFO_W] & {HEAD_INFO_W{q_hot[ctx_index]}});
      q_endq_have = q_endq_have | (q_hot[ctx_index] & endq_have[ctx_index]);
      q_endq_info = q_endq_info |
          (endq_infos[ctx_index*END_INFO_W+:END_INFO_W] & {END_INFO_W{q_hot[ctx_index]}});
      q_list_have = q_list_have | (q_hot[ctx_index] & list_have[ctx_index]);
      q_list_room = q_list_room | (q_hot[ctx_index] & list_room[ctx_index]);
      q_list_wait = q_list_wait | (q_hot[ctx_index] & list_wait[ctx_index]);
      h_list_wait = h_list_wait | (head_hot[ctx_index] & list_wait[ctx_index]);
      h_entry = h_entry | (list_waiting[ctx_index*LIST_W+:LIST_W] & {LIST_W{head_hot[ctx_index]}});
      e_list_have = e_list_have | (end_hot[ctx_index] & list_have[ctx_index]);
      e_entry = e_entry | (list_oldest[ctx_index*LIST_W+:LIST_W] & {LIST_W{end_hot[ctx_index]}});
    end
  end

  // A head or end record that arrives in the cycle its request is decided,
  // with nothing older outstanding on the context, is taken by the request.
  wire head_meets_request = head_valid_reg && q_valid_reg && head_ctx == q_ctx &&
      !q_list_wait && !q_head_have;
  wire end_meets_request = end_valid_reg && q_valid_reg && end_ctx == q_ctx &&
      !q_list_have && !q_endq_have;
  wire q_head_known = q_head_have || head_meets_request;
  wire [CELL_W-1:0] q_head_cell = q_head_have ? q_fifo_info[CELL_W-1:0] : head_cell;
  wire q_head_after = q_head_have ? q_fifo_info[CELL_W] : head_meets_request && head_after;
  wire q_end_known = q_endq_have || end_meets_request;
  wire [END_INFO_W-1:0] q_end_info = q_endq_have ? q_endq_info : end_info;

  wire head_takes_list = head_valid_reg && h_list_wait;
  wire head_waits = head_valid_reg && !h_list_wait && !(q_go && head_meets_request);
  wire end_takes_list = end_valid_reg && e_list_have;
  wire end_waits = end_valid_reg && !e_list_have && !(q_go && end_meets_request);
  wire q_to_list = q_go && !q_end_known;

  // admission inputs, registered
  reg cells_ok_reg;
  reg be_cells_ok_reg;
  reg [PORTS-1:0] be_port_ok_reg;
  wire [PORTS*CNT_W-1:0] desc_free;
  wire [PORTS*4-1:0] enq_levels;
  wire [PORTS-1:0] enq_room;
  wire [PORTS-1:0] desc_ok;
  wire [PORTS-1:0] desc_be_ok;
  wire [PORTS-1:0] be_port_ok_next;

  // The buffer counts a copy's head cell on its port from the answer, which
  // reaches the port count two cycles after the decision, so the copies
  // admitted in this cycle and the one before are added here.
  reg [PORTS-1:0] admit_last_reg;
  wire [PORTS-1:0] admit_now;

  always @(posedge clk) begin
    if (rst) begin
      cells_ok_reg <= 1'b0;
      be_cells_ok_reg <= 1'b0;
      be_port_ok_reg <= {PORTS{1'b0}};
      admit_last_reg <= {PORTS{1'b0}};
    end else begin
      cells_ok_reg <= free_cells != {CELL_CNT_W{1'b0}};
      be_cells_ok_reg <= free_cells >= cfg_cell_reserve;
      be_port_ok_reg <= be_port_ok_next;
      admit_last_reg <= admit_now;
    end
  end

  generate
    for (e = 0; e < PORTS; e = e + 1) begin : g_limit
      wire [CNT_W-1:0] free_here = desc_free[e*CNT_W+:CNT_W];
      wire [CELL_CNT_W:0] counted = {1'b0, port_cells[e*CELL_CNT_W+:CELL_CNT_W]} +
          {{CELL_CNT_W{1'b0}}, admit_last_reg[e]};
      wire [CELL_CNT_W:0] limit = {1'b0, cfg_be_limit[e*CELL_CNT_W+:CELL_CNT_W]};
      wire under_without = counted < limit;
      wire under_with = counted + 1'b1 < limit;
      assign be_port_ok_next[e] = admit_now[e] ? under_with : under_without;
      assign desc_ok[e] = free_here != {CNT_W{1'b0}};
      assign desc_be_ok[e] = free_here >= {1'b0, cfg_desc_reserve};
      assign enq_room[e] = enq_levels[e*4+:4] <= ENQ_ROOM_LEVEL;
    end
  endgenerate

  // decision
  wire q_pass = q_fwd_reg[`OL_FWD_PASS];
  wire q_hit = q_fwd_reg[`OL_CLS_HIT];
  wire [PORTS-1:0] q_map = q_fwd_reg[`OL_CLS_MAP] & {PORTS{q_pass}};
  wire [PORTS-1:0] q_ct_map;
  wire [PORTS-1:0] q_rm_map = q_fwd_reg[`OL_CLS_RM_MAP];
  wire q_gen = q_fwd_reg[`OL_CLS_GEN];
  wire q_rtag = q_fwd_reg[`OL_FWD_RTAG];
  wire [CLASS_W-1:0] q_class = q_fwd_reg[`OL_CLS_CLASS];
  wire [QUEUE_W-1:0] q_queue = q_fwd_reg[`OL_CLS_SQ_VALID] ?
      {1'b0, q_fwd_reg[`OL_CLS_SQ]} + SQ_BASE : {{(QUEUE_W - CLASS_W) {1'b0}}, q_class};
  wire [`OL_PORT_W-1:0] q_src = q_ctx == HOST_CTX_ID ? HOST_PORT_ID : q_ctx[`OL_PORT_W:1];

  wire [PORTS-1:0] q_accept = q_map & link_reg & desc_ok & {PORTS{cells_ok_reg}} &
      ({PORTS{q_hit}} | ({PORTS{be_cells_ok_reg}} & be_port_ok_reg & desc_be_ok));
  wire [PORTS-1:0] q_refuse = q_map & ~q_accept;

  assign admit_now = q_accept & {PORTS{q_go}};

  wire [PORTS-1:0] q_pre;
  wire [PORTS-1:0] q_ct_accept = q_accept & q_ct_map;
  wire [PORTS-1:0] q_sf_accept = q_accept & ~q_ct_map;
  wire [PORTS-1:0] q_hold = q_hold_reg & {PORTS{q_head_after}};
  wire [PORTS-1:0] q_now = q_end_known ? q_accept :
      (q_head_known ? q_ct_accept & ~q_hold : {PORTS{1'b0}});
  wire [PORTS-1:0] q_ct_later = q_head_known ? {PORTS{1'b0}} : q_ct_accept;
  wire [PORTS-1:0] q_sf_later = q_sf_accept | (q_ct_accept & q_hold);

  // A copy of a class sent preemptable on an active port is never cut
  // through, so it waits for its end record like any stored copy.
  generate
    for (e = 0; e < PORTS; e = e + 1) begin : g_pre
      if (e < `OL_LINE_PORTS) begin : g_line
        assign q_pre[e] = mm_active[e] && cfg_pre_mask[`OL_CLASSES*e+q_class];
      end else begin : g_host
        assign q_pre[e] = 1'b0;
      end
    end
  endgenerate

  assign q_ct_map = q_fwd_reg[`OL_CLS_CT_MAP] & ~q_pre;

  reg [FANOUT_W-1:0] q_fanout;

  always @(*) begin
    q_fanout = {FANOUT_W{1'b0}};
    for (bit_index = 0; bit_index < PORTS; bit_index = bit_index + 1) begin
      q_fanout = q_fanout + {{(FANOUT_W - 1) {1'b0}}, q_accept[bit_index]};
    end
  end

  assign q_go = q_valid_reg && ~|(q_map & ~enq_room) && (q_end_known || q_list_room);

  wire [LIST_W-1:0] q_entry = {
    q_class,
    q_queue,
    q_fwd_reg[`OL_CLS_TAGGED],
    q_fwd_reg[`OL_FWD_SEQ],
    q_rm_map,
    q_rtag,
    q_gen,
    q_fanout,
    q_sf_later,
    q_ct_later
  };

  // An express frame whose head record came while a preemptable frame of its port still
  // waited for its end record (after_pre) has its cut-through copies held back on the egress
  // ports where that frame's context has a store-and-forward copy of the same queue waiting.
  // They stay in the frame's list entry and its end record releases them as stored copies.
  function [PORTS-1:0] queue_copies;
    input [LIST_DEPTH-1:0] valid;
    input [LIST_DEPTH*QUEUE_W-1:0] queues;
    input [LIST_DEPTH*PORTS-1:0] maps;
    input [QUEUE_W-1:0] queue;
    integer slot;
    begin
      queue_copies = {PORTS{1'b0}};
      for (slot = 0; slot < LIST_DEPTH; slot = slot + 1) begin
        if (valid[slot] && queues[slot*QUEUE_W+:QUEUE_W] == queue) begin
          queue_copies = queue_copies | maps[slot*PORTS+:PORTS];
        end
      end
    end
  endfunction

  // next request, as taken into the request stage
  wire [CTX_W-1:0] n_ctx = s_fwd[`OL_CLS_CTX];
  wire [CLASS_W-1:0] n_class = s_fwd[`OL_CLS_CLASS];
  wire [QUEUE_W-1:0] n_queue = s_fwd[`OL_CLS_SQ_VALID] ?
      {1'b0, s_fwd[`OL_CLS_SQ]} + SQ_BASE : {{(QUEUE_W - CLASS_W) {1'b0}}, n_class};

  wire [LINE-1:0] n_line_hot;

  generate
    for (e = 0; e < LINE; e = e + 1) begin : g_next_hot
      localparam [CTX_W-1:0] EXPRESS_ID = 2 * e;
      assign n_line_hot[e] = n_ctx == EXPRESS_ID;
    end
  endgenerate

  // entries of the express port of the next request, the current request and the head record
  reg [LIST_DEPTH-1:0] n_valid;
  reg [LIST_DEPTH-1:0] s_valid;
  reg [LIST_DEPTH-1:0] h_valid;
  reg [LIST_DEPTH*QUEUE_W-1:0] n_queues;
  reg [LIST_DEPTH*QUEUE_W-1:0] s_queues;
  reg [LIST_DEPTH*QUEUE_W-1:0] h_queues;
  reg [LIST_DEPTH*PORTS-1:0] n_maps;
  reg [LIST_DEPTH*PORTS-1:0] s_maps;
  reg [LIST_DEPTH*PORTS-1:0] h_maps;
  reg n_behind_push;
  integer line_index;

  always @(*) begin
    n_valid = {LIST_DEPTH{1'b0}};
    s_valid = {LIST_DEPTH{1'b0}};
    h_valid = {LIST_DEPTH{1'b0}};
    n_queues = {(LIST_DEPTH * QUEUE_W) {1'b0}};
    s_queues = {(LIST_DEPTH * QUEUE_W) {1'b0}};
    h_queues = {(LIST_DEPTH * QUEUE_W) {1'b0}};
    n_maps = {(LIST_DEPTH * PORTS) {1'b0}};
    s_maps = {(LIST_DEPTH * PORTS) {1'b0}};
    h_maps = {(LIST_DEPTH * PORTS) {1'b0}};
    n_behind_push = 1'b0;
    for (line_index = 0; line_index < LINE; line_index = line_index + 1) begin
      n_valid = n_valid | (pend_valid[line_index*LIST_DEPTH+:LIST_DEPTH] &
          ~pend_pop[line_index*LIST_DEPTH+:LIST_DEPTH] & {LIST_DEPTH{n_line_hot[line_index]}});
      n_queues = n_queues | (pend_queue[line_index*LIST_DEPTH*QUEUE_W+:LIST_DEPTH*QUEUE_W] &
          {(LIST_DEPTH * QUEUE_W) {n_line_hot[line_index]}});
      n_maps = n_maps | (pend_map[line_index*LIST_DEPTH*PORTS+:LIST_DEPTH*PORTS] &
          {(LIST_DEPTH * PORTS) {n_line_hot[line_index]}});
      n_behind_push = n_behind_push | (n_line_hot[line_index] & q_hot[2*line_index+1]);
      s_valid = s_valid | (pend_valid[line_index*LIST_DEPTH+:LIST_DEPTH] &
          ~pend_pop[line_index*LIST_DEPTH+:LIST_DEPTH] & {LIST_DEPTH{q_hot[2*line_index]}});
      s_queues = s_queues | (pend_queue[line_index*LIST_DEPTH*QUEUE_W+:LIST_DEPTH*QUEUE_W] &
          {(LIST_DEPTH * QUEUE_W) {q_hot[2*line_index]}});
      s_maps = s_maps | (pend_map[line_index*LIST_DEPTH*PORTS+:LIST_DEPTH*PORTS] &
          {(LIST_DEPTH * PORTS) {q_hot[2*line_index]}});
      h_valid = h_valid | (pend_valid[line_index*LIST_DEPTH+:LIST_DEPTH] &
          {LIST_DEPTH{head_hot[2*line_index]}});
      h_queues = h_queues | (pend_queue[line_index*LIST_DEPTH*QUEUE_W+:LIST_DEPTH*QUEUE_W] &
          {(LIST_DEPTH * QUEUE_W) {head_hot[2*line_index]}});
      h_maps = h_maps | (pend_map[line_index*LIST_DEPTH*PORTS+:LIST_DEPTH*PORTS] &
          {(LIST_DEPTH * PORTS) {head_hot[2*line_index]}});
    end
  end

  // The map of the request is registered a cycle ahead, from the list as it will be, so a
  // preemptable frame decided in this cycle is seen by the express request decided in the next.
  wire n_push = q_valid_reg && !q_end_known && n_behind_push && q_queue == n_queue;
  wire [PORTS-1:0] n_waiting = queue_copies(n_valid, n_queues, n_maps, n_queue);
  wire [PORTS-1:0] n_hold = n_waiting | (q_sf_accept & {PORTS{n_push}});
  wire [PORTS-1:0] s_hold = queue_copies(s_valid, s_queues, s_maps, q_queue);

  always @(posedge clk) begin
    if (rst) begin
      q_hold_reg <= {PORTS{1'b0}};
    end else begin
      q_hold_reg <= (s_fwd_valid && s_fwd_ready) ? n_hold : s_hold;
    end
  end

  // copies held back at a head record that releases a decided frame
  wire [QUEUE_W-1:0] h_queue = h_entry[LIST_QUEUE_LSB+:QUEUE_W];
  wire [  PORTS-1:0] h_waiting = queue_copies(h_valid, h_queues, h_maps, h_queue);
  wire [  PORTS-1:0] h_hold = h_waiting & {PORTS{head_after}};
  wire [  PORTS-1:0] h_held = h_entry[LIST_CT_LSB+:PORTS] & h_hold;

  // per-context records and lists
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      reg [LIST_W-1:0] list_mem[0:LIST_DEPTH-1];
      reg [LIST_PTR_W:0] list_write_reg;
      reg [LIST_PTR_W:0] list_wait_reg;
      reg [LIST_PTR_W:0] list_read_reg;

      wire q_here = q_go && q_hot[c];
      wire list_push = q_to_list && q_hot[c];
      wire list_hold = (c % 2 == 0) && (c < 2 * LINE) && head_takes_list && head_hot[c] &&
          head_after;
      wire list_step = (list_push && q_head_known) || (head_takes_list && head_hot[c]);
      wire list_pop = end_takes_list && end_hot[c];
      wire [LIST_PTR_W:0] list_level = list_write_reg - list_read_reg;

      ol_fifo #(
          .WIDTH(HEAD_INFO_W),
          .DEPTH(HEAD_DEPTH)
      ) u_head (
          .clk    (clk),
          .rst    (rst),
          .s_valid(head_waits && head_hot[c]),
          .s_ready(head_ready[c]),
          .s_data ({head_after, head_cell}),
          .m_valid(head_have[c]),
          .m_ready(q_here),
          .m_data (head_infos[c*HEAD_INFO_W+:HEAD_INFO_W]),
          .level  ()
      );

      ol_fifo #(
          .WIDTH(END_INFO_W),
          .DEPTH(END_DEPTH)
      ) u_end (
          .clk    (clk),
          .rst    (rst),
          .s_valid(end_waits && end_hot[c]),
          .s_ready(end_ready[c]),
          .s_data (end_info),
          .m_valid(endq_have[c]),
          .m_ready(q_here),
          .m_data (endq_infos[c*END_INFO_W+:END_INFO_W]),
          .level  ()
      );

      always @(posedge clk) begin
        if (list_push) begin
          list_mem[list_write_reg[LIST_PTR_W-1:0]] <= q_entry;
        end
        if (list_hold) begin
          list_mem[list_wait_reg[LIST_PTR_W-1:0]][LIST_SF_LSB+:PORTS] <=
              list_waiting[c*LIST_W+LIST_SF_LSB+:PORTS] | h_held;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          list_write_reg <= {(LIST_PTR_W + 1) {1'b0}};
          list_wait_reg  <= {(LIST_PTR_W + 1) {1'b0}};
          list_read_reg  <= {(LIST_PTR_W + 1) {1'b0}};
        end else begin
          if (list_push) begin
            list_write_reg <= list_write_reg + 1'b1;
          end
          if (list_step) begin
            list_wait_reg <= list_wait_reg + 1'b1;
          end
          if (list_pop) begin
            list_read_reg <= list_read_reg + 1'b1;
          end
        end
      end

      assign list_have[c] = list_write_reg != list_read_reg;
      assign list_room[c] = list_level != LIST_FULL;
      assign list_wait[c] = list_write_reg != list_wait_reg;
      assign list_oldest[c*LIST_W+:LIST_W] = list_mem[list_read_reg[LIST_PTR_W-1:0]];
      assign list_waiting[c*LIST_W+:LIST_W] = list_mem[list_wait_reg[LIST_PTR_W-1:0]];

      if (c % 2 == 1 && c < 2 * LINE) begin : g_pending
        for (k = 0; k < LIST_DEPTH; k = k + 1) begin : g_entry
          localparam [LIST_PTR_W-1:0] SLOT = k;
          localparam integer INDEX = (c / 2) * LIST_DEPTH + k;
          wire [LIST_PTR_W-1:0] offset = SLOT - list_read_reg[LIST_PTR_W-1:0];

          assign pend_valid[INDEX] = {1'b0, offset} < list_level;
          assign pend_pop[INDEX] = list_pop && list_read_reg[LIST_PTR_W-1:0] == SLOT;
          assign pend_queue[INDEX*QUEUE_W+:QUEUE_W] = list_mem[k][LIST_QUEUE_LSB+:QUEUE_W];
          assign pend_map[INDEX*PORTS+:PORTS] = list_mem[k][LIST_SF_LSB+:PORTS];
        end
      end
    end
  endgenerate

  // answer
  reg ans_valid_reg;
  reg [`OL_ANS_W-1:0] ans_reg;
  reg [PORTS-1:0] drop_reg;
  reg [PORTS-1:0] prot_reg;

  always @(posedge clk) begin
    if (rst) begin
      ans_valid_reg <= 1'b0;
      drop_reg <= {PORTS{1'b0}};
      prot_reg <= {PORTS{1'b0}};
    end else begin
      ans_valid_reg <= q_go;
      drop_reg <= q_go ? q_refuse : {PORTS{1'b0}};
      prot_reg <= q_go && q_hit ? q_refuse : {PORTS{1'b0}};
    end
    if (q_go) begin
      ans_reg <= {q_accept, q_fanout, q_ctx};
    end
  end

  assign m_ans_valid = ans_valid_reg;
  assign m_ans = ans_reg;
  assign adm_drop_event = drop_reg;
  assign adm_prot_event = prot_reg;

  // refusal kind per port, the first cause in counter order
  generate
    for (e = 0; e < PORTS; e = e + 1) begin : g_kind
      reg [`OL_ADMK_W-1:0] kind_reg;

      always @(posedge clk) begin
        if (rst || !link_reg[e]) begin
          kind_reg <= `OL_ADMK_LINK;
        end else if (!desc_ok[e]) begin
          kind_reg <= `OL_ADMK_DESC;
        end else if (!cells_ok_reg) begin
          kind_reg <= `OL_ADMK_CELL;
        end else begin
          kind_reg <= `OL_ADMK_LIMIT;
        end
      end

      assign adm_drop_kind[e*`OL_ADMK_W+:`OL_ADMK_W] = kind_reg;
    end
  endgenerate

  // copies released by a head or an end record
  wire [PORTS-1:0] h_ct_map = h_entry[LIST_CT_LSB+:PORTS];
  wire [PORTS-1:0] e_sf_map = e_entry[LIST_SF_LSB+:PORTS];
  wire [`OL_PORT_W-1:0] h_src = head_ctx == HOST_CTX_ID ? HOST_PORT_ID : head_ctx[`OL_PORT_W:1];
  wire [`OL_PORT_W-1:0] e_src = end_ctx == HOST_CTX_ID ? HOST_PORT_ID : end_ctx[`OL_PORT_W:1];
  wire q_bad = q_end_known && q_end_info[CELL_W];
  wire [LEN_W-1:0] q_len = q_end_known ? q_end_info[END_INFO_W-1:CELL_W+1] : {LEN_W{1'b0}};

  // Bad status by head cell of every frame that has ended, cleared at its
  // head record. A head cell stays allocated while any copy of its frame is
  // queued, so the entry of a queued copy always belongs to its own frame.
  reg [CELLS-1:0] ended_bad_reg;

  always @(posedge clk) begin
    if (rst) begin
      ended_bad_reg <= {CELLS{1'b0}};
    end else begin
      if (head_valid_reg) begin
        ended_bad_reg[head_cell] <= 1'b0;
      end
      if (end_valid_reg) begin
        ended_bad_reg[end_reg[`OL_END_CELL]] <= end_reg[`OL_END_BAD];
      end
    end
  end

  // Head cell of the frame still arriving on each context, from its head
  // record to its end record. A head and an end record of one cycle and
  // context belong to one frame, which has then ended.
  wire [CTXS-1:0] ctx_open;
  wire [CTXS*CELL_W-1:0] ctx_open_cell;

  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_open
      reg open_reg;
      reg [CELL_W-1:0] open_cell_reg;

      always @(posedge clk) begin
        if (rst) begin
          open_reg <= 1'b0;
        end else if (end_valid_reg && end_hot[c]) begin
          open_reg <= 1'b0;
        end else if (head_valid_reg && head_hot[c]) begin
          open_reg <= 1'b1;
        end
        if (head_valid_reg && head_hot[c]) begin
          open_cell_reg <= head_cell;
        end
      end

      assign ctx_open[c] = open_reg;
      assign ctx_open_cell[c*CELL_W+:CELL_W] = open_cell_reg;
    end
  endgenerate

  // bad end records of this cycle and the one before, for direct dequeues
  wire bad_end_now = end_valid_reg && end_reg[`OL_END_BAD];
  reg bad_end_last_reg;
  reg [CELL_W-1:0] bad_end_last_cell_reg;

  always @(posedge clk) begin
    if (rst) begin
      bad_end_last_reg <= 1'b0;
    end else begin
      bad_end_last_reg <= bad_end_now;
    end
    bad_end_last_cell_reg <= end_reg[`OL_END_CELL];
  end

  wire [PORTS*CELL_W-1:0] resp_heads;
  wire [PORTS-1:0] resp_head_bad;
  wire [PORTS-1:0] resp_head_open;

  wire [PORTS-1:0] push_record_valid;
  wire [PORTS*ENQ_W-1:0] push_record;
  wire [PORTS-1:0] push_request_valid;
  wire [PORTS*ENQ_W-1:0] push_request;
  wire [PORTS*SHP_W-1:0] port_rsp_cfg;
  wire [PORTS*CREDIT_W-1:0] port_rsp_credit;

  generate
    for (e = 0; e < PORTS; e = e + 1) begin : g_port
      // a head and an end record of one cycle come from one commit, so
      // they never release copies for the same port
      wire from_head = head_takes_list && h_ct_map[e];
      wire by_head = from_head && !h_hold[e];
      wire by_end = end_takes_list && e_sf_map[e];
      wire [LIST_W-1:0] r_entry = from_head ? h_entry : e_entry;
      // the egress editor looks for the r-tag itself
      wire [1:0] r_op = r_entry[LIST_RM_LSB+e] ? `OL_RTAG_REMOVE :
          (r_entry[LIST_GEN] ? `OL_RTAG_INSERT : `OL_RTAG_NONE);
      wire [1:0] q_op = q_rm_map[e] ? `OL_RTAG_REMOVE :
          (q_gen ? `OL_RTAG_INSERT : `OL_RTAG_NONE);

      wire [DESC_W-1:0] r_desc = {
        from_head ? h_src : e_src,
        r_entry[LIST_QUEUE_LSB+:QUEUE_W],
        r_entry[LIST_TAGGED],
        r_entry[LIST_SEQ_LSB+:SEQ_W],
        r_op,
        from_head ? {LEN_W{1'b0}} : end_reg[`OL_END_LEN],
        !from_head && end_reg[`OL_END_BAD],
        from_head,
        r_entry[LIST_FANOUT_LSB+:FANOUT_W],
        from_head ? head_ctx : end_ctx,
        from_head ? head_cell : end_reg[`OL_END_CELL]
      };

      wire [DESC_W-1:0] q_desc = {
        q_src,
        q_queue,
        q_fwd_reg[`OL_CLS_TAGGED],
        q_fwd_reg[`OL_FWD_SEQ],
        q_op,
        q_len,
        q_bad,
        !q_end_known,
        q_fanout,
        q_ctx,
        q_head_cell
      };

      wire port_mm_active;
      wire [`OL_CLASSES-1:0] port_pre_mask;
      wire port_link;

      if (e < `OL_LINE_PORTS) begin : g_mm
        // While the link is down the port keeps the mac merge state it had, and a link coming
        // up reaches the port's dequeue two cycles late, once its selection has seen the state
        // that follows the link. A link going down reaches it at once.
        reg [1:0] link_age_reg;
        reg mm_kept_reg;

        always @(posedge clk) begin
          if (rst) begin
            link_age_reg <= 2'b00;
            mm_kept_reg  <= 1'b0;
          end else begin
            link_age_reg <= {link_age_reg[0] && link_map[e], link_reg[e] && link_map[e]};
            mm_kept_reg  <= port_mm_active;
          end
        end

        assign port_mm_active = link_age_reg[0] ? mm_active[e] : mm_kept_reg;
        assign port_pre_mask  = cfg_pre_mask[`OL_CLASSES*e+:`OL_CLASSES];
        assign port_link      = link_age_reg[1];
      end else begin : g_no_mm
        assign port_mm_active = 1'b0;
        assign port_pre_mask  = {`OL_CLASSES{1'b0}};
        assign port_link      = link_reg[e];
      end

      wire [CELL_W-1:0] resp_head = resp_heads[e*CELL_W+:CELL_W];
      localparam [PORT_W-1:0] PORT_ID = e;

      assign resp_head_bad[e] = ended_bad_reg[resp_head] ||
          (end_valid_reg && end_reg[`OL_END_BAD] && end_reg[`OL_END_CELL] == resp_head);

      wire [CTXS-1:0] open_match;
      for (c = 0; c < CTXS; c = c + 1) begin : g_open_match
        assign open_match[c] = ctx_open[c] && ctx_open_cell[c*CELL_W+:CELL_W] == resp_head;
      end
      assign resp_head_open[e] = |open_match &&
          !(end_valid_reg && end_reg[`OL_END_CELL] == resp_head);

      assign push_record_valid[e] = by_head || by_end;
      assign push_record[e*ENQ_W+:ENQ_W] = {r_entry[LIST_CLASS_LSB+:CLASS_W], r_desc};
      assign push_request_valid[e] = q_go && q_now[e];
      assign push_request[e*ENQ_W+:ENQ_W] = {q_class, q_desc};

      ol_qm_port u_port (
          .clk              (clk),
          .rst              (rst),
          .push_end_valid   (push_record_valid[e]),
          .push_end         (push_record[e*ENQ_W+:ENQ_W]),
          .push_req_valid   (push_request_valid[e]),
          .push_req         (push_request[e*ENQ_W+:ENQ_W]),
          .enq_level        (enq_levels[e*4+:4]),
          .resp_head        (resp_heads[e*CELL_W+:CELL_W]),
          .resp_head_bad    (resp_head_bad[e]),
          .admit            (q_go && q_accept[e]),
          .free_count       (desc_free[e*CNT_W+:CNT_W]),
          .link_up          (port_link),
          .charge           (charge_reg[2*e*CHG_W+:2*CHG_W]),
          .shp_cmd_valid    (cmd_valid_reg && cmd_port_reg == PORT_ID),
          .shp_cmd_write    (cmd_write_reg),
          .shp_cmd_sq       (cmd_sq_reg),
          .shp_cmd_cfg      (cmd_cfg_reg),
          .shp_rsp_cfg      (port_rsp_cfg[e*SHP_W+:SHP_W]),
          .shp_rsp_credit   (port_rsp_credit[e*CREDIT_W+:CREDIT_W]),
          .mm_active        (port_mm_active),
          .pre_mask         (port_pre_mask),
          .m_desc_valid     (m_desc_valid[e]),
          .m_desc_pch       (m_desc_pch[e]),
          .m_desc           (m_desc[e*DESC_W+:DESC_W]),
          .m_desc_ready     (m_desc_ready[2*e+:2]),
          .flush            (cfg_flush[e]),
          .resp_head_open   (resp_head_open[e]),
          .frame_end        (end_valid_reg),
          .flush_event      (flush_event[e]),
          .flush_done       (flush_done[e]),
          .bad_end_now      (bad_end_now),
          .bad_end_now_cell (end_reg[`OL_END_CELL]),
          .bad_end_last     (bad_end_last_reg),
          .bad_end_last_cell(bad_end_last_cell_reg)
      );
    end
  endgenerate

  // shaper response, four cycles after its command
  reg [2:0] rsp_pipe_reg;
  reg [PORT_W-1:0] rsp_port_1_reg;
  reg [PORT_W-1:0] rsp_port_2_reg;
  reg [SHP_W-1:0] rsp_cfg_reg;
  reg [CREDIT_W-1:0] rsp_credit_reg;
  reg [SHP_W-1:0] rsp_cfg_pick;
  reg [CREDIT_W-1:0] rsp_credit_pick;
  integer port_index;

  always @(*) begin
    rsp_cfg_pick = {SHP_W{1'b0}};
    rsp_credit_pick = {CREDIT_W{1'b0}};
    for (port_index = 0; port_index < PORTS; port_index = port_index + 1) begin
      if (rsp_port_2_reg == port_index[PORT_W-1:0]) begin
        rsp_cfg_pick = port_rsp_cfg[port_index*SHP_W+:SHP_W];
        rsp_credit_pick = port_rsp_credit[port_index*CREDIT_W+:CREDIT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rsp_pipe_reg <= 3'b000;
    end else begin
      rsp_pipe_reg <= {rsp_pipe_reg[1:0], cmd_valid_reg};
    end
    rsp_port_1_reg <= cmd_port_reg;
    rsp_port_2_reg <= rsp_port_1_reg;
    if (rsp_pipe_reg[1]) begin
      rsp_cfg_reg <= rsp_cfg_pick;
      rsp_credit_reg <= rsp_credit_pick;
    end
  end

  assign shp_rsp_valid = rsp_pipe_reg[2];
  assign shp_rsp_cfg = rsp_cfg_reg;
  assign shp_rsp_credit = rsp_credit_reg;

endmodule
