`include "ol_defs.vh"

module ol_cls_learn (
    input                            clk,
    input                            rst,
    input  [          `OL_PORTS-1:0] s_lrn_valid,
    input  [`OL_PORTS*`OL_LRN_W-1:0] s_lrn,
    input  [          `OL_PORTS-1:0] cfg_learn_en,
    input                            fdb_cmd_valid,
    output                           fdb_cmd_ready,
    input  [       `OL_FDB_OP_W-1:0] fdb_cmd_op,
    input  [          `OL_MAC_W-1:0] fdb_cmd_mac,
    input  [          `OL_VID_W-1:0] fdb_cmd_vid,
    input  [         `OL_PORT_W-1:0] fdb_cmd_port,
    input                            fdb_cmd_static,
    output                           m_op_valid,
    input                            m_op_ready,
    output [       `OL_FDB_OP_W-1:0] m_op_code,
    output [          `OL_MAC_W-1:0] m_op_mac,
    output [          `OL_VID_W-1:0] m_op_vid,
    output [         `OL_PORT_W-1:0] m_op_port,
    output                           m_op_static,
    output [   `OL_FDB_BUCKET_W-1:0] m_op_bucket,
    input                            engine_fail,
    output [        `OL_LFAIL_W-1:0] learn_fail_count
);

  localparam PORTS = `OL_PORTS;
  localparam PORT_INDEX_W = 4;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_LEVEL_W = 4;
  localparam OP_W = `OL_FDB_OP_W + `OL_MAC_W + `OL_VID_W + `OL_PORT_W + 1 + `OL_FDB_BUCKET_W;
  localparam FAIL_W = `OL_LFAIL_W;
  localparam [`OL_FDB_OP_W-1:0] OP_LEARN = 2'd0;

  // group bit of a mac address, the first bit on the wire
  localparam GROUP_BIT = 40;

  // one held learn per port
  reg     [           PORTS-1:0] held_reg;
  reg     [       `OL_LRN_W-1:0] held_lrn_reg    [0:PORTS-1];
  wire    [           PORTS-1:0] arrive;
  wire    [           PORTS-1:0] drop;
  wire    [           PORTS-1:0] drain;
  wire    [           PORTS-1:0] mover_grant;
  wire    [    PORT_INDEX_W-1:0] mover_index;

  // queue input
  wire                           queue_ready;
  wire                           push_learn;
  wire                           push_host;
  reg     [       `OL_LRN_W-1:0] moved_lrn;
  reg                            host_seen_reg;
  reg     [       `OL_MAC_W-1:0] host_mac_reg;
  reg     [       `OL_VID_W-1:0] host_vid_reg;
  wire    [`OL_FDB_BUCKET_W-1:0] host_bucket;
  wire    [`OL_FDB_BUCKET_W-1:0] learn_bucket;
  wire    [            OP_W-1:0] in_op;
  wire    [            OP_W-1:0] out_op;
  wire    [   QUEUE_LEVEL_W-1:0] queue_level;

  // failures of the cycle
  reg     [          FAIL_W-1:0] fail_count;
  reg     [          FAIL_W-1:0] fail_count_reg;
  integer                        port;
  integer                        held;

  genvar lane;

  // hold per port
  generate
    for (lane = 0; lane < PORTS; lane = lane + 1) begin : g_lane
      assign arrive[lane] = s_lrn_valid[lane] && cfg_learn_en[lane] &&
          !s_lrn[`OL_LRN_W*lane+GROUP_BIT];
      assign drop[lane] = arrive[lane] && held_reg[lane] && !drain[lane];

      always @(posedge clk) begin
        if (rst) begin
          held_reg[lane] <= 1'b0;
        end else if (arrive[lane]) begin
          held_reg[lane] <= 1'b1;
        end else if (drain[lane]) begin
          held_reg[lane] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (arrive[lane] && (!held_reg[lane] || drain[lane])) begin
          held_lrn_reg[lane] <= s_lrn[`OL_LRN_W*lane+:`OL_LRN_W];
        end
      end
    end
  endgenerate

  // one held learn a cycle into the queue
  ol_rr_arb #(
      .N(PORTS)
  ) u_mover (
      .clk        (clk),
      .rst        (rst),
      .req        (held_reg),
      .accept     (push_learn),
      .grant      (mover_grant),
      .grant_index(mover_index)
  );

  assign push_learn = (|held_reg) && queue_ready;
  assign drain = push_learn ? mover_grant : {PORTS{1'b0}};

  always @(*) begin
    moved_lrn = {`OL_LRN_W{1'b0}};
    for (held = 0; held < PORTS; held = held + 1) begin
      moved_lrn = moved_lrn | ({`OL_LRN_W{mover_grant[held]}} & held_lrn_reg[held]);
    end
  end

  // A host command waits until every learn that arrived before it is in the
  // queue, so the write engine sees both in arrival order. It is also taken
  // no earlier than its second cycle, when its stable address is in a
  // register and hashed from there.
  always @(posedge clk) begin
    if (rst) begin
      host_seen_reg <= 1'b0;
    end else begin
      host_seen_reg <= fdb_cmd_valid && !push_host;
    end
  end

  always @(posedge clk) begin
    host_mac_reg <= fdb_cmd_mac;
    host_vid_reg <= fdb_cmd_vid;
  end

  ol_cls_hash u_host_hash (
      .mac   (host_mac_reg),
      .vid   (host_vid_reg),
      .bucket(host_bucket)
  );

  assign fdb_cmd_ready = !rst && host_seen_reg && !(|held_reg) && queue_ready;
  assign push_host = fdb_cmd_valid && fdb_cmd_ready;

  ol_cls_hash u_learn_hash (
      .mac   (moved_lrn[`OL_LRN_SA]),
      .vid   (moved_lrn[`OL_LRN_VID]),
      .bucket(learn_bucket)
  );

  assign in_op = push_host ?
      {fdb_cmd_op, fdb_cmd_mac, fdb_cmd_vid, fdb_cmd_port, fdb_cmd_static, host_bucket} :
      {OP_LEARN, moved_lrn[`OL_LRN_SA], moved_lrn[`OL_LRN_VID], moved_lrn[`OL_LRN_PORT], 1'b0,
       learn_bucket};

  ol_fifo #(
      .WIDTH(OP_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_learn || push_host),
      .s_ready(queue_ready),
      .s_data (in_op),
      .m_valid(m_op_valid),
      .m_ready(m_op_ready),
      .m_data (out_op),
      .level  (queue_level)
  );

  assign {m_op_code, m_op_mac, m_op_vid, m_op_port, m_op_static, m_op_bucket} = out_op;

  // Every failure of a cycle is counted: up to one drop per port and one
  // full bucket from the write engine.
  always @(*) begin
    fail_count = {{(FAIL_W - 1) {1'b0}}, engine_fail};
    for (port = 0; port < PORTS; port = port + 1) begin
      fail_count = fail_count + {{(FAIL_W - 1) {1'b0}}, drop[port]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fail_count_reg <= {FAIL_W{1'b0}};
    end else begin
      fail_count_reg <= fail_count;
    end
  end

  assign learn_fail_count = {FAIL_W{!rst}} & fail_count_reg;

endmodule
