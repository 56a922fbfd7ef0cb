`include "ol_defs.vh"

module tb_ol_qm;

  localparam int PORTS = `OL_PORTS;
  localparam int LINE = `OL_LINE_PORTS;
  localparam int DESC_W = `OL_DESC_W;
  localparam int CHG_W = `OL_CHG_W;
  localparam int SETTLE = 40;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  // queue management under test, every port up and ready
  logic init_done;
  logic s_fwd_valid = 1'b0;
  logic s_fwd_ready;
  logic [`OL_FWD_W-1:0] s_fwd = '0;
  logic s_head_valid = 1'b0;
  logic [`OL_HEAD_W-1:0] s_head = '0;
  logic s_end_valid = 1'b0;
  logic [`OL_END_W-1:0] s_end = '0;
  logic m_ans_valid;
  logic [`OL_ANS_W-1:0] m_ans;
  logic [PORTS-1:0] m_desc_valid;
  logic [PORTS-1:0] m_desc_pch;
  logic [PORTS*DESC_W-1:0] m_desc;
  logic [PORTS-1:0] adm_drop_event;
  logic [PORTS*`OL_ADMK_W-1:0] adm_drop_kind;
  logic [PORTS-1:0] flush_event;
  logic [PORTS-1:0] flush_done;
  logic [PORTS-1:0] adm_prot_event;
  logic shp_rsp_valid;
  logic [`OL_SHP_W-1:0] shp_rsp_cfg;
  logic [`OL_CREDIT_W-1:0] shp_rsp_credit;

  ol_qm dut (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .s_fwd_valid     (s_fwd_valid),
      .s_fwd_ready     (s_fwd_ready),
      .s_fwd           (s_fwd),
      .s_head_valid    (s_head_valid),
      .s_head          (s_head),
      .s_end_valid     (s_end_valid),
      .s_end           (s_end),
      .m_ans_valid     (m_ans_valid),
      .m_ans           (m_ans),
      .m_desc_valid    (m_desc_valid),
      .m_desc_pch      (m_desc_pch),
      .m_desc          (m_desc),
      .m_desc_ready    ({(2 * PORTS) {1'b1}}),
      .link_map        ({PORTS{1'b1}}),
      .free_cells      (`OL_CELL_CNT_W'(`OL_CELLS)),
      .port_cells      ({(PORTS * `OL_CELL_CNT_W) {1'b0}}),
      .cfg_cell_reserve({`OL_CELL_CNT_W{1'b0}}),
      .cfg_desc_reserve({`OL_DESC_IDX_W{1'b0}}),
      .cfg_be_limit    ({(PORTS * `OL_CELL_CNT_W) {1'b1}}),
      .adm_drop_event  (adm_drop_event),
      .adm_drop_kind   (adm_drop_kind),
      .cfg_flush       ({PORTS{1'b0}}),
      .flush_event     (flush_event),
      .flush_done      (flush_done),
      .adm_prot_event  (adm_prot_event),
      .mm_active       ({LINE{1'b0}}),
      .cfg_pre_mask    ({(LINE * `OL_CLASSES) {1'b0}}),
      .tx_charge       ({(2 * PORTS * CHG_W) {1'b0}}),
      .shp_cmd_valid   (1'b0),
      .shp_cmd_write   (1'b0),
      .shp_cmd_port    ({`OL_PORT_W{1'b0}}),
      .shp_cmd_sq      ({`OL_SQ_W{1'b0}}),
      .shp_cmd_cfg     ({`OL_SHP_W{1'b0}}),
      .shp_rsp_valid   (shp_rsp_valid),
      .shp_rsp_cfg     (shp_rsp_cfg),
      .shp_rsp_credit  (shp_rsp_credit)
  );

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  // copies handed to each port's read engines, in order: head cell and cut-through bit
  int sent_cell[PORTS][$];
  bit sent_ct  [PORTS][$];

  always @(posedge clk) begin
    if (!rst) begin
      for (int e = 0; e < PORTS; e++) begin
        if (m_desc_valid[e]) begin
          automatic logic [DESC_W-1:0] d = m_desc[e*DESC_W+:DESC_W];
          sent_cell[e].push_back(int'(d[`OL_DESC_HEAD]));
          sent_ct[e].push_back(d[`OL_DESC_CT]);
        end
      end
    end
  end

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // one request, held until taken
  task automatic request(int ctx, bit [PORTS-1:0] map, bit [PORTS-1:0] ct_map, int class_id);
    logic [`OL_FWD_W-1:0] f = '0;
    f[`OL_CLS_CTX] = `OL_CTX_W'(ctx);
    f[`OL_CLS_HIT] = 1'b1;
    f[`OL_CLS_MAP] = map;
    f[`OL_CLS_CT_MAP] = ct_map;
    f[`OL_CLS_CLASS] = `OL_CLASS_W'(class_id);
    f[`OL_FWD_PASS] = 1'b1;
    s_fwd <= f;
    s_fwd_valid <= 1'b1;
    do @(posedge clk); while (!s_fwd_ready);
    s_fwd_valid <= 1'b0;
  endtask

  // two requests taken in consecutive cycles
  task automatic request_pair(int ctx0, bit [PORTS-1:0] map0, int ctx1, bit [PORTS-1:0] map1,
                              bit [PORTS-1:0] ct_map1, int class_id);
    logic [`OL_FWD_W-1:0] f = '0;
    f[`OL_CLS_HIT]   = 1'b1;
    f[`OL_CLS_CLASS] = `OL_CLASS_W'(class_id);
    f[`OL_FWD_PASS]  = 1'b1;
    f[`OL_CLS_CTX]   = `OL_CTX_W'(ctx0);
    f[`OL_CLS_MAP]   = map0;
    s_fwd <= f;
    s_fwd_valid <= 1'b1;
    do @(posedge clk); while (!s_fwd_ready);
    f[`OL_CLS_CTX] = `OL_CTX_W'(ctx1);
    f[`OL_CLS_MAP] = map1;
    f[`OL_CLS_CT_MAP] = ct_map1;
    s_fwd <= f;
    @(posedge clk);
    if (!s_fwd_ready) fail("second request of the pair not taken in the next cycle");
    s_fwd_valid <= 1'b0;
  endtask

  task automatic head(int ctx, int head_cell, bit after);
    s_head <= {after, `OL_CELL_W'(head_cell), `OL_CTX_W'(ctx)};
    s_head_valid <= 1'b1;
    @(posedge clk);
    s_head_valid <= 1'b0;
  endtask

  task automatic tail(int ctx, int head_cell, int len);
    s_end <= {`OL_LEN_W'(len), 1'b0, `OL_CELL_W'(head_cell), `OL_CTX_W'(ctx)};
    s_end_valid <= 1'b1;
    @(posedge clk);
    s_end_valid <= 1'b0;
  endtask

  task automatic expect_port(int e, int cells[], bit cts[], string what);
    if (sent_cell[e].size() != cells.size()) begin
      fail($sformatf(
           "%s: port %0d got %0d copies, expected %0d", what, e, sent_cell[e].size(), cells.size()
           ));
      return;
    end
    for (int i = 0; i < cells.size(); i++) begin
      if (sent_cell[e][i] != cells[i] || sent_ct[e][i] != cts[i])
        fail($sformatf(
             "%s: port %0d copy %0d is head cell %0d cut-through %0d, expected %0d %0d",
             what,
             e,
             i,
             sent_cell[e][i],
             sent_ct[e][i],
             cells[i],
             cts[i]
             ));
    end
  endtask

  initial begin
    cycles(5);
    rst <= 1'b0;
    wait (init_done);
    cycles(2);

    // A preemptable frame B and the express frame C after it on port 0, decided in consecutive
    // cycles with C's head record first: C is held on port 1, where B waits in the same queue,
    // and cut through on port 2.
    head(1, 20, 1'b0);
    head(0, 10, 1'b1);
    request_pair(1, 9'b000000010, 0, 9'b000000110, 9'b000000110, 2);
    cycles(6);
    tail(1, 20, 100);
    cycles(6);
    tail(0, 10, 64);
    cycles(SETTLE);
    expect_port(1, '{20, 10}, '{0, 0}, "decision in the cycle after the preemptable one");
    expect_port(2, '{10}, '{1}, "decision in the cycle after the preemptable one");

    // The same with C decided before its head record: the head record holds it on port 2 and
    // releases it on port 3.
    head(3, 30, 1'b0);
    request(3, 9'b000000100, 9'b0, 4);
    request(2, 9'b000001100, 9'b000001100, 4);
    cycles(6);
    head(2, 40, 1'b1);
    cycles(4);
    tail(3, 30, 200);
    cycles(4);
    tail(2, 40, 80);
    cycles(SETTLE);
    expect_port(2, '{10, 30, 40}, '{1, 0, 0}, "release by the head record");
    expect_port(3, '{40}, '{1}, "release by the head record");

    // A preemptable frame of another queue holds nothing back.
    head(5, 50, 1'b0);
    request(5, 9'b000010000, 9'b0, 1);
    request(4, 9'b000010000, 9'b000010000, 5);
    cycles(4);
    head(4, 60, 1'b1);
    cycles(4);
    tail(5, 50, 300);
    cycles(4);
    tail(4, 60, 90);
    cycles(SETTLE);
    expect_port(4, '{60, 50}, '{1, 0}, "another queue");

    // The preemptable end record one or two cycles ahead of the express head record: the
    // stored copy reaches the port first.
    for (int gap = 1; gap <= 2; gap++) begin
      automatic int pre = 70 + 10 * gap;
      head(7, pre, 1'b0);
      request(7, 9'b000100000, 9'b0, 2);
      request(6, 9'b000100000, 9'b000100000, 2);
      cycles(6);
      tail(7, pre, 120);
      cycles(gap - 1);
      head(6, pre + 1, 1'b0);
      cycles(6);
      tail(6, pre + 1, 64);
      cycles(SETTLE);
    end
    expect_port(5, '{80, 81, 90, 91}, '{0, 1, 0, 1}, "end record just ahead of the head record");

    if (errors != 0) $fatal(1, "tb_ol_qm: FAIL, %0d errors", errors);
    $display("tb_ol_qm: PASS");
    $finish;
  end

endmodule
