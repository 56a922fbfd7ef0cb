`timescale 1ns / 1ps

module tb_top;
  import ol_tb_pkg::*;
  import ol_tb_mm_pkg::*;

  logic clk;
  logic rst;

  logic [8*64-1:0] s_rx_data;
  logic [8*8-1:0] s_rx_ctrl;
  logic [7:0] s_rx_valid;
  logic [7:0] link_up;
  logic [8*64-1:0] m_tx_data;
  logic [8*8-1:0] m_tx_ctrl;
  logic [7:0] m_tx_valid;
  logic [7:0] m_tx_ready;

  logic [63:0] s_axis_tdata;
  logic [7:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [8:0] s_axis_tuser;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [3:0] m_axis_tuser;
  logic m_axis_tvalid;
  logic m_axis_tready;

  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic irq;

  // 533 MHz core clock
  initial clk = 0;
  always #0.9375 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  ol_switch dut (
      .clk(clk),
      .rst(rst),
      .s_rx_data(s_rx_data),
      .s_rx_ctrl(s_rx_ctrl),
      .s_rx_valid(s_rx_valid),
      .link_up(link_up),
      .m_tx_data(m_tx_data),
      .m_tx_ctrl(m_tx_ctrl),
      .m_tx_valid(m_tx_valid),
      .m_tx_ready(m_tx_ready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq)
  );

  // line port models
  for (genvar p = 0; p < NUM_LINE; p++) begin : g_port
    logic rx_valid;
    logic tx_ready;
    logic link;
    logic [63:0] gap_data;
    logic [7:0] gap_ctrl;
    logic [63:0] talker_data;
    logic [7:0] talker_ctrl;
    logic [63:0] partner_data;
    logic [7:0] partner_ctrl;

    ol_tb_pcs #(
        .PORT(p)
    ) u_pcs (
        .clk(clk),
        .rx_valid(rx_valid),
        .tx_ready(tx_ready),
        .link_up(link),
        .gap_data(gap_data),
        .gap_ctrl(gap_ctrl)
    );

    ol_tb_talker #(
        .PORT(p)
    ) u_talker (
        .clk(clk),
        .rx_valid(rx_valid),
        .link_up(link),
        .data(talker_data),
        .ctrl(talker_ctrl)
    );

    ol_tb_mm_tx #(
        .PORT(p)
    ) u_mm_tx (
        .clk(clk),
        .rx_valid(rx_valid),
        .link_up(link),
        .data(partner_data),
        .ctrl(partner_ctrl)
    );

    // the MAC merge partner takes the port over when a test turns it on, and
    // with gap noise on the PCS fills the cycles between strobes with junk
    assign s_rx_data[64*p+:64] = (pcs_rx_noise[p] && !rx_valid) ? gap_data :
        mm_partner_on[p] ? partner_data : talker_data;
    assign s_rx_ctrl[8*p+:8] = (pcs_rx_noise[p] && !rx_valid) ? gap_ctrl :
        mm_partner_on[p] ? partner_ctrl : talker_ctrl;

    ol_tb_listener #(
        .PORT(p)
    ) u_listener (
        .clk(clk),
        .rst(rst),
        .data(m_tx_data[64*p+:64]),
        .ctrl(m_tx_ctrl[8*p+:8]),
        .valid(m_tx_valid[p]),
        .ready(tx_ready)
    );

    assign s_rx_valid[p] = rx_valid;
    assign m_tx_ready[p] = tx_ready;
    assign link_up[p] = link;
  end

  ol_tb_host u_host (
      .clk(clk),
      .rst(rst),
      .s_tdata(s_axis_tdata),
      .s_tkeep(s_axis_tkeep),
      .s_tlast(s_axis_tlast),
      .s_tuser(s_axis_tuser),
      .s_tvalid(s_axis_tvalid),
      .s_tready(s_axis_tready),
      .m_tdata(m_axis_tdata),
      .m_tkeep(m_axis_tkeep),
      .m_tlast(m_axis_tlast),
      .m_tuser(m_axis_tuser),
      .m_tvalid(m_axis_tvalid),
      .m_tready(m_axis_tready)
  );

  ol_tb_axil u_axil (
      .clk(clk),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  // watchdog
  longint watchdog_limit = 300000;
  always @(posedge clk) begin
    if (cycle - progress_cycle > watchdog_limit) begin
      for (int p = 0; p < NUM_LINE; p++)
        $display("watchdog: port %0d queued %0d sending %0d expected %0d", p, talker_queue[p].size(),
                 talker_busy[p], sb.pending[p].size());
      $display("watchdog: host queued %0d sending %0d expected %0d, s_axis_tvalid %b tready %b", host_queue.size(),
               talker_busy[HOST], sb.pending[HOST].size(), s_axis_tvalid, s_axis_tready);
      $fatal(1, "watchdog: no progress for %0d cycles in test %s", watchdog_limit, test_name);
    end
  end

  `include "ol_tb_tests.svh"
  `include "ol_tb_tests_mm.svh"
  `include "ol_tb_tests_edge.svh"
  `include "ol_tb_tests_tsn.svh"
  `include "ol_tb_tests_mm2.svh"
  `include "ol_tb_tests_cnt.svh"
  `include "ol_tb_tests_regs.svh"
  `include "ol_tb_tests_lrs.svh"
  `include "ol_tb_tests_cbs.svh"
  `include "ol_tb_tests_frer2.svh"
  `include "ol_tb_tests_adm.svh"
  `include "ol_tb_tests_close.svh"
  `include "ol_tb_tests_rx.svh"
  `include "ol_tb_tests_mm3.svh"
  `include "ol_tb_tests_frag.svh"
  `include "ol_tb_tests_frer3.svh"
  `include "ol_tb_tests_adm2.svh"
  `include "ol_tb_tests_order.svh"
  `include "ol_tb_tests_rx2.svh"
  `include "ol_tb_cover.svh"

  // The design's registers hold unknown values until the synchronized reset
  // reaches them, so the bound checkers start after four cycles of reset.
  initial begin
    $assertoff(0, dut);
    repeat (4) @(posedge clk iff rst);
    $asserton(0, dut);
  end

  initial begin
    int seed;
    longint limit;
    rst = 1;
    cycle = 0;
    progress_cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("watchdog=%d", limit)) watchdog_limit = limit;
    void'($value$plusargs("max_errors=%d", max_errors));
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = {"out/", test_name};
    sb = new();
    model = new(sb);
    model.trace = $test$plusargs("trace_model");
    crc_init();
    rx_log_fd = $fopen({out_dir, "/rx.txt"}, "w");
    if (rx_log_fd == 0) $fatal(1, "cannot open %s/rx.txt (create the folder first)", out_dir);
    $display("test %s seed %0d", test_name, seed);
    run_test(test_name);
    finish_test();
  end
endmodule
