`include "ol_defs.vh"

module ol_buf (
    input                                     clk,
    input                                     rst,
    output reg                                init_done,
    input      [               `OL_PORTS-1:0] s_dw_valid,
    input      [      `OL_PORTS*`OL_DW_W-1:0] s_dw,
    output reg                                room,
    output                                    m_head_valid,
    output     [              `OL_HEAD_W-1:0] m_head,
    output                                    m_end_valid,
    output     [               `OL_END_W-1:0] m_end,
    input                                     s_ans_valid,
    input      [               `OL_ANS_W-1:0] s_ans,
    input      [               `OL_PORTS-1:0] s_desc_valid,
    input      [               `OL_PORTS-1:0] s_desc_pch,
    input      [    `OL_PORTS*`OL_DESC_W-1:0] s_desc,
    output     [             2*`OL_PORTS-1:0] s_desc_ready,
    output     [             2*`OL_PORTS-1:0] m_rd_valid,
    output     [    2*`OL_PORTS*`OL_DW_W-1:0] m_rd,
    output     [  2*`OL_PORTS*`OL_DESC_W-1:0] m_rd_desc,
    output     [           2*`OL_PORTS*5-1:0] m_rd_level,
    input      [             2*`OL_PORTS-1:0] m_rd_ready,
    output     [             2*`OL_PORTS-1:0] m_rd_soon,
    output     [             2*`OL_PORTS-1:0] m_rd_cell,
    input      [  2*`OL_PORTS*`OL_DONE_W-1:0] cell_done,
    output     [          `OL_CELL_CNT_W-1:0] free_cells,
    output reg [`OL_PORTS*`OL_CELL_CNT_W-1:0] port_cells
);

  localparam PORTS = `OL_PORTS;
  localparam CTXS = `OL_CTXS;
  localparam CHANNELS = 2 * `OL_PORTS;
  localparam CELL_W = `OL_CELL_W;
  localparam PROG_W = `OL_PROG_W;
  localparam LINK_W = `OL_LINK_W;
  localparam COUNT_W = `OL_COUNT_W;
  localparam ROOM_CELLS = 32;
  localparam [3:0] LAST_PORT = `OL_PORTS - 1;

  // channel of a done-list grant index, for indices that never pass 17
  function [4:0] channel_of;
    input [4:0] index;
    begin
      channel_of = index[4] ? {4'b1000, index[0]} : {1'b0, index[3:0]};
    end
  endfunction

  // wheel: slot 2p writes for port p, slot 2p+1 reads for port p
  reg  [      3:0] half_reg;
  reg              phase_reg;
  wire [      3:0] next_half = (half_reg == LAST_PORT) ? 4'd0 : half_reg + 4'd1;

  // The slot is also kept one-hot, so that the contexts and read engines are
  // selected by a register bit rather than by a compare of half_reg.
  reg  [PORTS-1:0] half_hot_reg;
  wire [PORTS-1:0] next_hot = {half_hot_reg[PORTS-2:0], half_hot_reg[PORTS-1]};

  always @(posedge clk) begin
    if (rst) begin
      half_reg     <= 4'd0;
      half_hot_reg <= {{(PORTS - 1) {1'b0}}, 1'b1};
      phase_reg    <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
      if (phase_reg) begin
        half_reg     <= next_half;
        half_hot_reg <= next_hot;
      end
    end
  end

  // context wiring
  wire [              CTXS-1:0] ctx_valid;
  wire [              CTXS-1:0] ctx_ans;
  wire [              CTXS-1:0] cand_any;
  wire [              CTXS-1:0] cand_close;
  wire [              CTXS-1:0] cand_first;
  wire [              CTXS-1:0] cand_behind;
  wire [              CTXS-1:0] cand_complete;
  wire [              CTXS-1:0] cand_final;
  wire [              CTXS-1:0] cand_need_head;
  wire [              CTXS-1:0] cand_drop;
  wire [              CTXS-1:0] cand_trunc;
  wire [              CTXS-1:0] cand_ok;
  wire [            CTXS*7-1:0] cand_fill;
  wire [              CTXS-1:0] cand_bad;
  wire [       CTXS*CELL_W-1:0] cand_cell;
  wire [       CTXS*CELL_W-1:0] cand_head;
  wire [    CTXS*`OL_LEN_W-1:0] cand_len;
  wire [        CTXS*PORTS-1:0] cand_map;
  wire [CTXS*`OL_CELL_BITS-1:0] row_out;
  wire [       CTXS*PROG_W-1:0] progress_all;
  wire [              CTXS-1:0] early_all;
  wire [              CTXS-1:0] drain_req;
  wire [              CTXS-1:0] drain_grant;
  wire [       CTXS*CELL_W-1:0] drain_cell;
  wire [      CTXS*COUNT_W-1:0] drain_count;
  wire [              CTXS-1:0] drain_zero;
  wire [        CTXS*PORTS-1:0] drain_map;

  // commit acknowledge
  wire [              CTXS-1:0] ack_valid;
  wire                          ack_write;
  wire                          ack_head;
  wire                          ack_next;
  wire                          ack_pop;
  wire                          ack_trunc;

  // free cells
  wire [                   1:0] avail;
  wire [            CELL_W-1:0] avail_cell0;
  wire [            CELL_W-1:0] avail_cell1;
  wire                          avail_spare;
  wire [                   1:0] take_now;

  // write bus, valid in the write access cycle
  wire                          bus_valid;
  wire [         `OL_CTX_W-1:0] bus_ctx;
  wire [            CELL_W-1:0] bus_cell;
  wire [            CELL_W-1:0] bus_head;
  wire [                   6:0] bus_fill;
  wire                          bus_final;
  wire                          bus_bad;
  wire                          bus_complete;
  wire [            CELL_W-1:0] bus_next;

  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      localparam integer PORT = (c == `OL_HOST_CTX) ? `OL_HOST_PORT : c / 2;
      wire [`OL_DW_W-1:0] word = s_dw[PORT*`OL_DW_W+:`OL_DW_W];

      assign ctx_valid[c] = s_dw_valid[PORT];

      assign ctx_ans[c]   = s_ans_valid && (s_ans[`OL_ANS_CTX] == c);

      // an express context follows the ends and closes of its port's preemptable one
      wire pre_end;
      wire pre_close;

      if (c % 2 == 0 && c != `OL_HOST_CTX) begin : g_express
        assign pre_end   = s_dw_valid[PORT] && word[`OL_DW_PCTX] && word[`OL_DW_END];
        assign pre_close = ack_valid[c+1] && ack_pop && cand_final[c+1];
      end else begin : g_other
        assign pre_end   = 1'b0;
        assign pre_close = 1'b0;
      end

      ol_buf_ctx #(
          .CTX(c)
      ) u_ctx (
          .clk           (clk),
          .rst           (rst),
          .s_valid       (ctx_valid[c]),
          .s_dw          (word),
          .s_ans_valid   (ctx_ans[c]),
          .s_ans_zero    (s_ans[`OL_ANS_FANOUT] == {`OL_FANOUT_W{1'b0}}),
          .s_ans_map     (s_ans[`OL_ANS_MAP]),
          .pre_end       (pre_end),
          .pre_close     (pre_close),
          .cand_any      (cand_any[c]),
          .cand_close    (cand_close[c]),
          .cand_first    (cand_first[c]),
          .cand_behind   (cand_behind[c]),
          .cand_complete (cand_complete[c]),
          .cand_final    (cand_final[c]),
          .cand_need_head(cand_need_head[c]),
          .cand_drop     (cand_drop[c]),
          .cand_trunc    (cand_trunc[c]),
          .cand_ok       (cand_ok[c]),
          .cand_fill     (cand_fill[c*7+:7]),
          .cand_bad      (cand_bad[c]),
          .cand_cell     (cand_cell[c*CELL_W+:CELL_W]),
          .cand_head     (cand_head[c*CELL_W+:CELL_W]),
          .cand_len      (cand_len[c*`OL_LEN_W+:`OL_LEN_W]),
          .cand_map      (cand_map[c*PORTS+:PORTS]),
          .ack_valid     (ack_valid[c]),
          .ack_write     (ack_write),
          .ack_head      (ack_head),
          .ack_next      (ack_next),
          .ack_pop       (ack_pop),
          .ack_trunc     (ack_trunc),
          .ack_cell0     (avail_cell0),
          .ack_cell1     (avail_cell1),
          .row_out       (row_out[c*`OL_CELL_BITS+:`OL_CELL_BITS]),
          .bus_valid     (bus_valid),
          .bus_ctx       (bus_ctx),
          .bus_cell      (bus_cell),
          .bus_head      (bus_head),
          .bus_fill      (bus_fill),
          .bus_final     (bus_final),
          .bus_bad       (bus_bad),
          .bus_complete  (bus_complete),
          .bus_next      (bus_next),
          .progress      (progress_all[c*PROG_W+:PROG_W]),
          .early_hold    (early_all[c]),
          .drain_req     (drain_req[c]),
          .drain_grant   (drain_grant[c]),
          .drain_cell    (drain_cell[c*CELL_W+:CELL_W]),
          .drain_count   (drain_count[c*COUNT_W+:COUNT_W]),
          .drain_zero    (drain_zero[c]),
          .drain_map     (drain_map[c*PORTS+:PORTS])
      );
    end
  endgenerate

  // commit decision and write engine
  wire                     wr_valid;
  wire [       CELL_W-1:0] wr_cell;
  wire [`OL_CELL_BITS-1:0] wr_row;
  wire [       LINK_W-1:0] wr_link;
  wire [        PORTS-1:0] inc_map;
  wire [              1:0] inc_cells;

  ol_buf_commit u_commit (
      .clk           (clk),
      .rst           (rst),
      .phase         (phase_reg),
      .half_hot      (half_hot_reg),
      .next_hot      (next_hot),
      .cand_any      (cand_any),
      .cand_close    (cand_close),
      .cand_first    (cand_first),
      .cand_behind   (cand_behind),
      .cand_complete (cand_complete),
      .cand_final    (cand_final),
      .cand_need_head(cand_need_head),
      .cand_drop     (cand_drop),
      .cand_trunc    (cand_trunc),
      .cand_ok       (cand_ok),
      .cand_fill     (cand_fill),
      .cand_bad      (cand_bad),
      .cand_cell     (cand_cell),
      .cand_head     (cand_head),
      .cand_len      (cand_len),
      .cand_map      (cand_map),
      .row_out       (row_out),
      .avail         (avail),
      .avail_cell0   (avail_cell0),
      .avail_cell1   (avail_cell1),
      .avail_spare   (avail_spare),
      .free_cells    (free_cells),
      .ack_valid     (ack_valid),
      .ack_write     (ack_write),
      .ack_head      (ack_head),
      .ack_next      (ack_next),
      .ack_pop       (ack_pop),
      .ack_trunc     (ack_trunc),
      .take_now      (take_now),
      .wr_valid      (wr_valid),
      .wr_cell       (wr_cell),
      .wr_row        (wr_row),
      .wr_link       (wr_link),
      .bus_valid     (bus_valid),
      .bus_ctx       (bus_ctx),
      .bus_cell      (bus_cell),
      .bus_head      (bus_head),
      .bus_fill      (bus_fill),
      .bus_final     (bus_final),
      .bus_bad       (bus_bad),
      .bus_complete  (bus_complete),
      .bus_next      (bus_next),
      .inc_map       (inc_map),
      .inc_cells     (inc_cells),
      .m_head_valid  (m_head_valid),
      .m_head        (m_head),
      .m_end_valid   (m_end_valid),
      .m_end         (m_end)
  );

  // free list
  wire              release_valid;
  wire [CELL_W-1:0] release_cell;
  wire              count_free_valid;
  wire [CELL_W-1:0] count_free_cell;

  ol_buf_free u_free (
      .clk        (clk),
      .rst        (rst),
      .free0_valid(count_free_valid),
      .free0_cell (count_free_cell),
      .free1_valid(release_valid),
      .free1_cell (release_cell),
      .avail      (avail),
      .avail_cell0(avail_cell0),
      .avail_cell1(avail_cell1),
      .avail_spare(avail_spare),
      .take       (take_now),
      .free_cells (free_cells)
  );

  // read slot
  wire [       CHANNELS-1:0] rd_req;
  wire [       CHANNELS-1:0] rd_grant;
  wire [CHANNELS*CELL_W-1:0] rd_cell;
  wire [     CHANNELS*6-1:0] occupancy;
  wire [       CHANNELS-1:0] sending;
  wire [       CHANNELS-1:0] on_line;
  wire                       read_valid;
  wire [         CELL_W-1:0] read_cell;

  ol_buf_rslot u_rslot (
      .half_hot  (half_hot_reg),
      .rd_req    (rd_req),
      .rd_cell   (rd_cell),
      .occupancy (occupancy),
      .sending   (sending),
      .on_line   (on_line),
      .rd_grant  (rd_grant),
      .read_valid(read_valid),
      .read_cell (read_cell)
  );

  // ram inputs, loaded one cycle ahead of the access
  reg                     ram_en_reg;
  reg                     ram_we_reg;
  reg [       CELL_W-1:0] ram_addr_reg;
  reg [`OL_CELL_BITS-1:0] ram_wdata_reg;
  reg [       LINK_W-1:0] link_wdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      ram_en_reg <= 1'b0;
      ram_we_reg <= 1'b0;
    end else if (phase_reg) begin
      ram_en_reg <= wr_valid;
      ram_we_reg <= 1'b1;
    end else begin
      ram_en_reg <= read_valid;
      ram_we_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (phase_reg) begin
      ram_addr_reg   <= wr_cell;
      ram_wdata_reg  <= wr_row;
      link_wdata_reg <= wr_link;
    end else begin
      ram_addr_reg <= read_cell;
    end
  end

  // cell and link rams
  wire [`OL_CELL_BITS-1:0] ram_rdata;
  wire [       LINK_W-1:0] link_rdata;

  ol_ram_sp #(
      .DEPTH  (`OL_CELLS),
      .WIDTH  (`OL_CELL_BITS),
      .OUT_REG(1)
  ) u_cells (
      .clk  (clk),
      .en   (ram_en_reg),
      .we   (ram_we_reg),
      .addr (ram_addr_reg),
      .wdata(ram_wdata_reg),
      .rdata(ram_rdata)
  );

  ol_ram_sp #(
      .DEPTH  (`OL_CELLS),
      .WIDTH  (LINK_W),
      .OUT_REG(0)
  ) u_links (
      .clk  (clk),
      .en   (ram_en_reg),
      .we   (ram_we_reg),
      .addr (ram_addr_reg),
      .wdata(link_wdata_reg),
      .rdata(link_rdata)
  );

  // returns: a row is seen by the read engines three cycles after its access
  reg                     access_read1_reg;
  reg                     access_read2_reg;
  reg [`OL_CELL_BITS-1:0] written1_reg;
  reg [`OL_CELL_BITS-1:0] written2_reg;
  reg [`OL_CELL_BITS-1:0] ret_row_reg;
  reg [       LINK_W-1:0] link_early_reg;
  reg [      LINK_W-1:12] link_late_reg;

  always @(posedge clk) begin
    access_read1_reg <= ram_en_reg && !ram_we_reg;
    access_read2_reg <= access_read1_reg;
    written1_reg <= ram_wdata_reg;
    written2_reg <= written1_reg;
    ret_row_reg <= access_read2_reg ? ram_rdata : written2_reg;
    link_early_reg <= link_rdata;
    link_late_reg <= link_early_reg[LINK_W-1:12];
  end

  // write bus a cycle late, for readers that take their descriptor in a commit cycle
  reg [  CELL_W-1:0] late_cell_reg;
  reg [         6:0] late_fill_reg;
  reg                late_final_reg;
  reg                late_bad_reg;
  reg                late_complete_reg;
  reg [  CELL_W-1:0] late_next_reg;

  always @(posedge clk) begin
    late_cell_reg     <= bus_cell;
    late_fill_reg     <= bus_fill;
    late_final_reg    <= bus_final;
    late_bad_reg      <= bus_bad;
    late_complete_reg <= bus_complete;
    late_next_reg     <= bus_next;
  end

  // read engines
  wire [             CHANNELS-1:0] done_valid;
  wire [             CHANNELS-1:0] done_grant;
  wire [             CHANNELS-1:0] cell_drained;
  wire [      CHANNELS*CELL_W-1:0] done_cell;
  wire [CHANNELS*`OL_FANOUT_W-1:0] done_fanout;

  genvar ch;
  generate
    for (ch = 0; ch < CHANNELS; ch = ch + 1) begin : g_rd
      ol_buf_rd #(
          .PCH(ch % 2)
      ) u_rd (
          .clk         (clk),
          .rst         (rst),
          .decide      (!phase_reg && half_hot_reg[ch/2]),
          .wbus_valid   (bus_valid),
          .wbus_cell    (bus_cell),
          .wbus_fill    (bus_fill),
          .wbus_final   (bus_final),
          .wbus_bad     (bus_bad),
          .wbus_complete(bus_complete),
          .wbus_next    (bus_next),
          .late_cell    (late_cell_reg),
          .late_fill    (late_fill_reg),
          .late_final   (late_final_reg),
          .late_bad     (late_bad_reg),
          .late_complete(late_complete_reg),
          .late_next    (late_next_reg),
          .progress_all(progress_all),
          .early_all   (early_all),
          .s_desc_valid(s_desc_valid[ch/2] && (s_desc_pch[ch/2] == ch[0])),
          .s_desc      (s_desc[(ch/2)*`OL_DESC_W+:`OL_DESC_W]),
          .s_desc_ready(s_desc_ready[ch]),
          .rd_req      (rd_req[ch]),
          .rd_cell     (rd_cell[ch*CELL_W+:CELL_W]),
          .occupancy   (occupancy[ch*6+:6]),
          .sending     (sending[ch]),
          .on_line     (on_line[ch]),
          .rd_grant    (rd_grant[ch]),
          .ret_row     (ret_row_reg),
          .link_early  (link_early_reg[12:0]),
          .link_late   (link_late_reg),
          .m_rd_valid  (m_rd_valid[ch]),
          .m_rd        (m_rd[ch*`OL_DW_W+:`OL_DW_W]),
          .m_rd_desc   (m_rd_desc[ch*`OL_DESC_W+:`OL_DESC_W]),
          .m_rd_level  (m_rd_level[ch*5+:5]),
          .m_rd_ready  (m_rd_ready[ch]),
          .m_rd_soon   (m_rd_soon[ch]),
          .done_valid  (done_valid[ch]),
          .done_cell   (done_cell[ch*CELL_W+:CELL_W]),
          .done_fanout (done_fanout[ch*`OL_FANOUT_W+:`OL_FANOUT_W]),
          .done_grant  (done_grant[ch]),
          .m_rd_cell   (m_rd_cell[ch]),
          .cell_drained(cell_drained[ch])
      );
    end
  endgenerate

  // done cells to the read counts, one a cycle
  wire [4:0] done_index;

  ol_rr_arb #(
      .N(CHANNELS)
  ) u_done_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (done_valid),
      .accept     (|done_valid),
      .grant      (done_grant),
      .grant_index(done_index)
  );

  reg                     count_valid_reg;
  reg  [      CELL_W-1:0] count_cell_reg;
  reg  [`OL_FANOUT_W-1:0] count_fanout_reg;
  wire                    count_init_done;

  always @(posedge clk) begin
    if (rst) begin
      count_valid_reg <= 1'b0;
    end else begin
      count_valid_reg <= |done_valid;
    end
    count_cell_reg   <= done_cell[channel_of(done_index)*CELL_W+:CELL_W];
    count_fanout_reg <= done_fanout[channel_of(done_index)*`OL_FANOUT_W+:`OL_FANOUT_W];
  end

  ol_buf_cnt u_cnt (
      .clk         (clk),
      .rst         (rst),
      .init_done   (count_init_done),
      .s_valid     (count_valid_reg),
      .s_cell      (count_cell_reg),
      .s_fanout    (count_fanout_reg),
      .m_free_valid(count_free_valid),
      .m_free_cell (count_free_cell)
  );

  // release of frames with fanout zero
  wire               add_valid;
  wire [COUNT_W-1:0] add_cells;
  wire [  PORTS-1:0] add_map;

  ol_buf_release u_release (
      .clk          (clk),
      .rst          (rst),
      .phase        (phase_reg),
      .drain_req    (drain_req),
      .drain_grant  (drain_grant),
      .drain_cell   (drain_cell),
      .drain_count  (drain_count),
      .drain_zero   (drain_zero),
      .drain_map    (drain_map),
      .link_write   (ram_en_reg && ram_we_reg),
      .link_addr    (ram_addr_reg),
      .link_next    (link_wdata_reg[CELL_W-1:0]),
      .release_valid(release_valid),
      .release_cell (release_cell),
      .add_valid    (add_valid),
      .add_cells    (add_cells),
      .add_map      (add_map)
  );

  // Cells leaving each port, from both channels. The transmitters' reports
  // are registered here, a long way from the ports.
  localparam DONE_W = `OL_DONE_W;
  localparam LEAVE_W = DONE_W + 1;
  localparam PORT_LEAVE_W = LEAVE_W + 1;

  reg [CHANNELS*DONE_W-1:0] cell_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      cell_done_reg <= {(CHANNELS * DONE_W) {1'b0}};
    end else begin
      cell_done_reg <= cell_done;
    end
  end

  integer leave_ch;
  integer port;
  reg [CHANNELS*LEAVE_W-1:0] cell_leave;
  reg [PORTS*PORT_LEAVE_W-1:0] port_leave;

  always @(*) begin
    for (leave_ch = 0; leave_ch < CHANNELS; leave_ch = leave_ch + 1) begin
      cell_leave[leave_ch*LEAVE_W+:LEAVE_W] = {1'b0, cell_done_reg[leave_ch*DONE_W+:DONE_W]} +
          {{DONE_W{1'b0}}, cell_drained[leave_ch]};
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      port_leave[port*PORT_LEAVE_W+:PORT_LEAVE_W] =
          {1'b0, cell_leave[2*port*LEAVE_W+:LEAVE_W]} +
          {1'b0, cell_leave[(2*port+1)*LEAVE_W+:LEAVE_W]};
    end
  end

  // Cells in use per egress port. The head cell of every copy counts from
  // its answer, so that admission sees it at once, and the commit and the
  // early cell count leave it out.
  integer e;
  wire [PORTS-1:0] ans_map = s_ans_valid ? s_ans[`OL_ANS_MAP] : {PORTS{1'b0}};
  wire [COUNT_W-1:0] add_rest = add_cells - 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      port_cells <= {(PORTS * `OL_CELL_CNT_W) {1'b0}};
    end else begin
      for (e = 0; e < PORTS; e = e + 1) begin
        port_cells[e*`OL_CELL_CNT_W+:`OL_CELL_CNT_W] <=
            port_cells[e*`OL_CELL_CNT_W+:`OL_CELL_CNT_W] +
            (inc_map[e] ? {{(`OL_CELL_CNT_W - 2) {1'b0}}, inc_cells} : {`OL_CELL_CNT_W{1'b0}}) +
            ((add_valid && add_map[e]) ?
                {{(`OL_CELL_CNT_W - COUNT_W) {1'b0}}, add_rest} : {`OL_CELL_CNT_W{1'b0}}) +
            {{(`OL_CELL_CNT_W - 1) {1'b0}}, ans_map[e]} -
            {{(`OL_CELL_CNT_W - PORT_LEAVE_W) {1'b0}}, port_leave[e*PORT_LEAVE_W+:PORT_LEAVE_W]};
      end
    end
  end

  // status
  always @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
      room <= 1'b0;
    end else begin
      init_done <= count_init_done;
      room <= free_cells >= ROOM_CELLS;
    end
  end

endmodule
