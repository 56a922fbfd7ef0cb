`include "ol_defs.vh"

module ol_buf_commit (
    input                                     clk,
    input                                     rst,
    input                                     phase,
    input      [               `OL_PORTS-1:0] half_hot,
    input      [               `OL_PORTS-1:0] next_hot,
    input      [                `OL_CTXS-1:0] cand_any,
    input      [                `OL_CTXS-1:0] cand_close,
    input      [                `OL_CTXS-1:0] cand_first,
    input      [                `OL_CTXS-1:0] cand_behind,
    input      [                `OL_CTXS-1:0] cand_complete,
    input      [                `OL_CTXS-1:0] cand_final,
    input      [                `OL_CTXS-1:0] cand_need_head,
    input      [                `OL_CTXS-1:0] cand_drop,
    input      [                `OL_CTXS-1:0] cand_trunc,
    input      [                `OL_CTXS-1:0] cand_ok,
    input      [              `OL_CTXS*7-1:0] cand_fill,
    input      [                `OL_CTXS-1:0] cand_bad,
    input      [     `OL_CTXS*`OL_CELL_W-1:0] cand_cell,
    input      [     `OL_CTXS*`OL_CELL_W-1:0] cand_head,
    input      [      `OL_CTXS*`OL_LEN_W-1:0] cand_len,
    input      [      `OL_CTXS*`OL_PORTS-1:0] cand_map,
    input      [  `OL_CTXS*`OL_CELL_BITS-1:0] row_out,
    input      [                         1:0] avail,
    input      [              `OL_CELL_W-1:0] avail_cell0,
    input      [              `OL_CELL_W-1:0] avail_cell1,
    input                                     avail_spare,
    input      [          `OL_CELL_CNT_W-1:0] free_cells,
    output reg [                `OL_CTXS-1:0] ack_valid,
    output reg                                ack_write,
    output reg                                ack_head,
    output reg                                ack_next,
    output reg                                ack_pop,
    output reg                                ack_trunc,
    output     [                         1:0] take_now,
    output reg                                wr_valid,
    output reg [              `OL_CELL_W-1:0] wr_cell,
    output reg [           `OL_CELL_BITS-1:0] wr_row,
    output     [     `OL_LINK_W-1:0]          wr_link,
    output reg                                bus_valid,
    output reg [               `OL_CTX_W-1:0] bus_ctx,
    output reg [              `OL_CELL_W-1:0] bus_cell,
    output reg [              `OL_CELL_W-1:0] bus_head,
    output reg [                         6:0] bus_fill,
    output reg                                bus_final,
    output reg                                bus_bad,
    output reg                                bus_complete,
    output reg [              `OL_CELL_W-1:0] bus_next,
    output reg [               `OL_PORTS-1:0] inc_map,
    output reg [                         1:0] inc_cells,
    output reg                                m_head_valid,
    output reg [              `OL_HEAD_W-1:0] m_head,
    output reg                                m_end_valid,
    output reg [               `OL_END_W-1:0] m_end
);

  localparam PORTS = `OL_PORTS;
  localparam CTXS = `OL_CTXS;
  localparam CELL_W = `OL_CELL_W;

  // write port of the next write slot
  reg [3:0] next_index;
  integer s;

  always @(*) begin
    next_index = 4'd0;
    for (s = 0; s < PORTS; s = s + 1) begin
      if (next_hot[s]) begin
        next_index = s[3:0];
      end
    end
  end

  // the decision is made two cycles ahead of the write slot
  wire decide_write = !phase;
  wire [`OL_CTX_W-1:0] express_ctx = (next_index == `OL_HOST_PORT) ? `OL_HOST_CTX :
      {next_index, 1'b0};
  wire [`OL_CTX_W-1:0] preempt_ctx = {next_index, 1'b1};

  // contexts of the write slot, one-hot
  wire [CTXS-1:0] express_hot;
  wire [CTXS-1:0] preempt_hot;

  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_slot
      localparam integer PORT = (c == `OL_HOST_CTX) ? `OL_HOST_PORT : c / 2;
      assign express_hot[c] = (c % 2 == 0) && next_hot[PORT];
      assign preempt_hot[c] = (c % 2 == 1) && next_hot[PORT];
    end
  endgenerate

  // A write slot whose own port has nothing to commit takes a closeable cell
  // of another port. Frames shorter than a wheel turn (runts) need one commit
  // each and would otherwise overflow staging. The port is chosen in the read
  // cycle before, starting from the one whose own slot passed last, and a
  // context acknowledged in that cycle is skipped because its candidate is old.
  reg  [ CTXS-1:0] acked_reg;
  wire [ CTXS-1:0] spare_ctx = cand_any & cand_close & ~acked_reg;
  wire [PORTS-1:0] spare_port;
  wire [PORTS-1:0] spare_first = half_hot | (half_hot - 1'b1);
  wire [PORTS-1:0] spare_low = spare_port & spare_first;
  wire [PORTS-1:0] spare_req = (|spare_low) ? spare_low : spare_port;
  reg  [PORTS-1:0] spare_hot_next;
  reg  [      3:0] spare_index_next;
  reg              spare_valid_reg;
  reg  [PORTS-1:0] spare_hot_reg;
  reg  [      3:0] spare_index_reg;

  generate
    for (c = 0; c < PORTS; c = c + 1) begin : g_spare
      if (c == `OL_HOST_PORT) begin : g_host
        assign spare_port[c] = spare_ctx[`OL_HOST_CTX];
      end else begin : g_line
        assign spare_port[c] = |spare_ctx[2*c+:2];
      end
    end
  endgenerate

  always @(*) begin
    spare_hot_next   = {PORTS{1'b0}};
    spare_index_next = 4'd0;
    for (s = 0; s < PORTS; s = s + 1) begin
      if (spare_req[s]) begin
        spare_hot_next = {PORTS{1'b0}};
        spare_hot_next[s] = 1'b1;
        spare_index_next = s[3:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      acked_reg <= {CTXS{1'b0}};
      spare_valid_reg <= 1'b0;
    end else begin
      acked_reg <= ack_valid;
      spare_valid_reg <= phase && (|spare_port);
    end
    spare_hot_reg   <= spare_hot_next;
    spare_index_reg <= spare_index_next;
  end

  wire [`OL_CTX_W-1:0] spare_express_ctx = (spare_index_reg == `OL_HOST_PORT) ? `OL_HOST_CTX :
      {spare_index_reg, 1'b0};
  wire [`OL_CTX_W-1:0] spare_preempt_ctx = {spare_index_reg, 1'b1};
  wire [CTXS-1:0] spare_express_hot;
  wire [CTXS-1:0] spare_preempt_hot;

  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_spare_slot
      localparam integer PORT = (c == `OL_HOST_CTX) ? `OL_HOST_PORT : c / 2;
      assign spare_express_hot[c] = (c % 2 == 0) && spare_hot_reg[PORT];
      assign spare_preempt_hot[c] = (c % 2 == 1) && spare_hot_reg[PORT];
    end
  endgenerate

  // order at a write slot: closeable express, closeable preemptable, open
  // express, open preemptable; a cell of an express frame behind an ended
  // preemptable frame counts as open
  wire express_close = |(cand_any & cand_first & express_hot);
  wire preempt_close = |(cand_any & cand_close & preempt_hot);
  wire express_any = |(cand_any & express_hot);
  wire preempt_any = |(cand_any & preempt_hot);
  wire spare_express = |(cand_any & cand_close & spare_express_hot);
  wire spare_express_first = |(cand_any & cand_first & spare_express_hot);
  wire spare_preempt = |(cand_any & cand_close & spare_preempt_hot);
  wire own_any = express_any || preempt_any;
  wire spare = spare_valid_reg && !own_any && (spare_express || spare_preempt);
  wire pick_valid = decide_write && (own_any || spare);
  wire pick_express = express_close || (express_any && !preempt_close);
  wire spare_pick_express = spare_express_first || !spare_preempt;
  wire [`OL_CTX_W-1:0] own_pick = pick_express ? express_ctx : preempt_ctx;
  wire [CTXS-1:0] own_hot = pick_express ? express_hot : preempt_hot;
  wire [`OL_CTX_W-1:0] spare_pick = spare_pick_express ? spare_express_ctx : spare_preempt_ctx;
  wire [CTXS-1:0] spare_pick_hot = spare_pick_express ? spare_express_hot : spare_preempt_hot;
  wire [`OL_CTX_W-1:0] pick = spare ? spare_pick : own_pick;
  wire [CTXS-1:0] pick_hot = spare ? spare_pick_hot : own_hot;

  // candidate of the picked context
  reg [6:0] x_fill;
  reg [CELL_W-1:0] x_cell;
  reg [CELL_W-1:0] x_head;
  reg [`OL_LEN_W-1:0] x_len;
  reg [PORTS-1:0] x_map;
  integer n;

  always @(*) begin
    x_fill = 7'd0;
    x_cell = {CELL_W{1'b0}};
    x_head = {CELL_W{1'b0}};
    x_len  = {`OL_LEN_W{1'b0}};
    x_map  = {PORTS{1'b0}};
    for (n = 0; n < CTXS; n = n + 1) begin
      x_fill = x_fill | (cand_fill[n*7+:7] & {7{pick_hot[n]}});
      x_cell = x_cell | (cand_cell[n*CELL_W+:CELL_W] & {CELL_W{pick_hot[n]}});
      x_head = x_head | (cand_head[n*CELL_W+:CELL_W] & {CELL_W{pick_hot[n]}});
      x_len  = x_len | (cand_len[n*`OL_LEN_W+:`OL_LEN_W] & {`OL_LEN_W{pick_hot[n]}});
      x_map  = x_map | (cand_map[n*PORTS+:PORTS] & {PORTS{pick_hot[n]}});
    end
  end

  wire x_need_head = |(cand_need_head & pick_hot);
  wire x_drop = |(cand_drop & pick_hot);
  wire x_close = |(cand_close & pick_hot);
  wire x_final = |(cand_final & pick_hot);
  wire x_complete = |(cand_complete & pick_hot);
  wire x_ok = |(cand_ok & pick_hot);
  wire x_trunc = |(cand_trunc & pick_hot);
  wire x_bad = |(cand_bad & pick_hot);
  wire x_behind = |(cand_behind & pick_hot);

  // Head cells ahead of the first commit. In the cycles between write decisions, one frame
  // whose first cell is open and unanswered gets its head cell and head record, so that queue
  // management can hand out a cut-through copy before the ingress port's write slot comes.
  // Contexts acknowledged in the cycle before are skipped because their candidate is old, and
  // so are those of the port decided in the next cycle, which would see an old candidate.
  wire [PORTS-1:0] after_hot = {next_hot[PORTS-2:0], next_hot[PORTS-1]};
  wire [ CTXS-1:0] after_ctx;

  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_after
      localparam integer PORT = (c == `OL_HOST_CTX) ? `OL_HOST_PORT : c / 2;
      assign after_ctx[c] = after_hot[PORT];
    end
  endgenerate

  wire [CTXS-1:0] alloc_req = cand_need_head & ~cand_close & ~cand_drop & ~cand_ok &
      ~acked_reg & ~after_ctx;
  wire alloc_act = phase && avail_spare && (|alloc_req);
  wire [CTXS-1:0] alloc_hot = alloc_req & ~(alloc_req - 1'b1);
  wire alloc_behind = |(alloc_hot & cand_behind);
  reg [`OL_CTX_W-1:0] alloc_ctx;

  always @(*) begin
    alloc_ctx = {`OL_CTX_W{1'b0}};
    for (n = 0; n < CTXS; n = n + 1) begin
      if (alloc_hot[n]) begin
        alloc_ctx = n[`OL_CTX_W-1:0];
      end
    end
  end

  reg act;
  reg do_write;
  reg do_head_rec;
  reg do_end_rec;
  reg do_final;
  reg do_bad;
  reg [1:0] take;
  reg [CELL_W-1:0] do_cell;
  reg [CELL_W-1:0] do_next;
  reg [CELL_W-1:0] do_head;

  always @(*) begin
    act = 1'b0;
    do_write = 1'b0;
    do_head_rec = 1'b0;
    do_end_rec = 1'b0;
    do_final = 1'b0;
    do_bad = 1'b0;
    ack_write = 1'b0;
    ack_head = 1'b0;
    ack_next = 1'b0;
    ack_pop = 1'b0;
    ack_trunc = 1'b0;
    take = 2'd0;
    do_cell = x_need_head ? avail_cell0 : x_cell;
    do_next = x_need_head ? avail_cell1 : avail_cell0;
    do_head = x_need_head ? avail_cell0 : x_head;
    if (alloc_act) begin
      ack_head = 1'b1;
    end
    if (pick_valid) begin
      if (x_drop) begin
        // released or truncated frame: records only, no write
        if (x_need_head) begin
          if (avail != 2'd0) begin
            act = 1'b1;
            ack_head = 1'b1;
            do_head_rec = 1'b1;
            take = 2'd1;
            if (x_close) begin
              ack_pop = 1'b1;
              do_end_rec = x_final;
            end
          end
        end else if (x_close) begin
          act = 1'b1;
          ack_pop = 1'b1;
          do_end_rec = x_final && !x_trunc;
        end
        do_final = x_final;
        do_bad   = x_bad;
      end else if (!x_need_head || avail != 2'd0) begin
        act = 1'b1;
        do_write = 1'b1;
        ack_write = 1'b1;
        ack_head = x_need_head;
        do_head_rec = x_need_head;
        ack_pop = x_close;
        // A full cell without a next cell ready stays staged, written partly,
        // and the frame is cut only when no free cell is left at all.
        if (x_complete) begin
          if (x_need_head ? avail == 2'd2 : avail != 2'd0) begin
            ack_next = 1'b1;
          end else if (free_cells <= {{(`OL_CELL_CNT_W - 1) {1'b0}}, x_need_head}) begin
            ack_trunc = 1'b1;
          end else begin
            ack_pop = 1'b0;
          end
        end
        take = {1'b0, ack_head} + {1'b0, ack_next};
        do_final = x_final || ack_trunc;
        do_bad = (x_final && x_bad) || ack_trunc;
        do_end_rec = do_final;
      end
    end
  end

  always @(*) begin
    ack_valid = ({CTXS{act}} & pick_hot) | ({CTXS{alloc_act}} & alloc_hot);
  end

  assign take_now = act ? take : {1'b0, alloc_act};

  // stage m: row read from staging
  reg                 m_write_reg;
  reg [     CTXS-1:0] m_hot_reg;
  reg [`OL_CTX_W-1:0] m_ctx_reg;
  reg [   CELL_W-1:0] m_cell_reg;
  reg [   CELL_W-1:0] m_head_reg;
  reg [          6:0] m_fill_reg;
  reg                 m_final_reg;
  reg                 m_bad_reg;
  reg                 m_complete_reg;
  reg [   CELL_W-1:0] m_next_reg;
  reg                 m_head_rec_reg;
  reg                 m_end_rec_reg;
  reg [`OL_LEN_W-1:0] m_len_reg;
  reg                 m_behind_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_write_reg <= 1'b0;
      m_head_rec_reg <= 1'b0;
      m_end_rec_reg <= 1'b0;
      inc_cells <= 2'd0;
    end else begin
      m_write_reg <= act && do_write;
      m_head_rec_reg <= act && do_head_rec;
      m_end_rec_reg <= act && do_end_rec;
      inc_cells <= (act && x_ok) ? {1'b0, ack_next} : 2'd0;
    end
    m_hot_reg <= pick_hot;
    m_ctx_reg <= pick;
    m_cell_reg <= do_cell;
    m_head_reg <= do_head;
    m_fill_reg <= x_fill;
    m_final_reg <= do_final;
    m_bad_reg <= do_bad;
    m_complete_reg <= ack_next;
    m_next_reg <= ack_next ? do_next : {CELL_W{1'b0}};
    m_len_reg <= x_len;
    m_behind_reg <= x_behind;
    inc_map <= x_map;
  end

  // staging row of the committed context
  integer r;

  always @(*) begin
    wr_row = {`OL_CELL_BITS{1'b0}};
    for (r = 0; r < CTXS; r = r + 1) begin
      wr_row = wr_row | (row_out[r*`OL_CELL_BITS+:`OL_CELL_BITS] & {`OL_CELL_BITS{m_hot_reg[r]}});
    end
  end

  always @(*) begin
    wr_valid = m_write_reg;
    wr_cell  = m_cell_reg;
  end

  assign wr_link = {m_bad_reg, m_final_reg ? m_fill_reg : 7'd0, m_final_reg, m_next_reg};

  // write bus, valid in the write access cycle
  always @(posedge clk) begin
    if (rst) begin
      bus_valid <= 1'b0;
    end else begin
      bus_valid <= phase && m_write_reg;
    end
    if (phase) begin
      bus_ctx <= m_ctx_reg;
      bus_cell <= m_cell_reg;
      bus_head <= m_head_reg;
      bus_fill <= m_fill_reg;
      bus_final <= m_final_reg;
      bus_bad <= m_bad_reg;
      bus_complete <= m_complete_reg;
      bus_next <= m_next_reg;
    end
  end

  // head and end records, after the write
  reg                 w_head_rec_reg;
  reg                 w_end_rec_reg;
  reg [`OL_CTX_W-1:0] w_ctx_reg;
  reg [   CELL_W-1:0] w_cell_reg;
  reg [   CELL_W-1:0] w_head_reg;
  reg                 w_bad_reg;
  reg [`OL_LEN_W-1:0] w_len_reg;
  reg                 w_behind_reg;

  always @(posedge clk) begin
    if (rst) begin
      w_head_rec_reg <= 1'b0;
      w_end_rec_reg <= 1'b0;
      m_head_valid <= 1'b0;
      m_end_valid <= 1'b0;
    end else begin
      w_head_rec_reg <= phase && m_head_rec_reg;
      w_end_rec_reg <= phase && m_end_rec_reg;
      m_head_valid <= w_head_rec_reg || alloc_act;
      m_end_valid <= w_end_rec_reg;
    end
    if (phase) begin
      w_ctx_reg <= m_ctx_reg;
      w_cell_reg <= m_cell_reg;
      w_head_reg <= m_head_reg;
      w_bad_reg <= m_bad_reg;
      w_len_reg <= m_len_reg;
      w_behind_reg <= m_behind_reg;
    end
    m_head <= alloc_act ? {alloc_behind, avail_cell0, alloc_ctx} :
        {w_behind_reg, w_cell_reg, w_ctx_reg};
    m_end <= {w_len_reg, w_bad_reg, w_head_reg, w_ctx_reg};
  end

endmodule
