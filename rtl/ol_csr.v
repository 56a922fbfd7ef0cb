`include "ol_defs.vh"

module ol_csr (
    input                                   clk,
    input                                   rst,
    input  [                          15:0] s_axil_awaddr,
    input  [                           2:0] s_axil_awprot,
    input                                   s_axil_awvalid,
    output                                  s_axil_awready,
    input  [                          31:0] s_axil_wdata,
    input  [                           3:0] s_axil_wstrb,
    input                                   s_axil_wvalid,
    output                                  s_axil_wready,
    output [                           1:0] s_axil_bresp,
    output                                  s_axil_bvalid,
    input                                   s_axil_bready,
    input  [                          15:0] s_axil_araddr,
    input  [                           2:0] s_axil_arprot,
    input                                   s_axil_arvalid,
    output                                  s_axil_arready,
    output [                          31:0] s_axil_rdata,
    output [                           1:0] s_axil_rresp,
    output                                  s_axil_rvalid,
    input                                   s_axil_rready,
    output                                  irq,
    input  [                          63:0] s_axis_tdata,
    input  [                           7:0] s_axis_tkeep,
    input                                   s_axis_tlast,
    input  [                 `OL_PORTS-1:0] s_axis_tuser,
    input                                   s_axis_tvalid,
    output                                  s_axis_tready,
    output [                          63:0] m_axis_tdata,
    output [                           7:0] m_axis_tkeep,
    output                                  m_axis_tlast,
    output [                `OL_PORT_W-1:0] m_axis_tuser,
    output                                  m_axis_tvalid,
    input                                   m_axis_tready,
    input                                   ready,
    input                                   buf_room,
    output                                  m_dw_valid,
    output [                  `OL_DW_W-1:0] m_dw,
    output                                  m_hdr_valid,
    input                                   m_hdr_ready,
    output [                 `OL_HDR_W-1:0] m_hdr,
    output                                  m_tag_valid,
    input                                   m_tag_ready,
    output [                 `OL_TAG_W-1:0] m_tag,
    output                                  m_lrn_valid,
    output [                 `OL_LRN_W-1:0] m_lrn,
    input  [                           1:0] s_rd_valid,
    input  [                2*`OL_DW_W-1:0] s_rd,
    input  [              2*`OL_DESC_W-1:0] s_rd_desc,
    output [                           1:0] s_rd_ready,
    input  [                           1:0] s_rd_cell,
    output [              2*`OL_DONE_W-1:0] cell_done,
    output [               2*`OL_CHG_W-1:0] tx_charge,
    input  [            `OL_LINE_PORTS-1:0] link_up,
    input  [            `OL_CELL_CNT_W-1:0] free_cells,
    input  [ `OL_LINE_PORTS*`OL_RXEV_W-1:0] rx_event,
    input  [ `OL_LINE_PORTS*`OL_TXEV_W-1:0] tx_event,
    input  [ `OL_LINE_PORTS*`OL_MMST_W-1:0] mm_status,
    output [`OL_LINE_PORTS*`OL_MMCFG_W-1:0] cfg_mm,
    output [`OL_LINE_PORTS*`OL_CLASSES-1:0] cfg_pre_mask,
    input  [                 `OL_PORTS-1:0] adm_drop_event,
    input  [      `OL_PORTS*`OL_ADMK_W-1:0] adm_drop_kind,
    output [                 `OL_PORTS-1:0] cfg_flush,
    input  [                 `OL_PORTS-1:0] flush_event,
    input  [                 `OL_PORTS-1:0] flush_done,
    input  [                 `OL_PORTS-1:0] adm_prot_event,
    input  [                           1:0] frer_irq_event,
    input  [               `OL_LFAIL_W-1:0] learn_fail_count,
    output [                 `OL_PORTS-1:0] cfg_rx_en,
    output [                 `OL_PORTS-1:0] cfg_tx_en,
    output [                 `OL_PORTS-1:0] cfg_ct_en,
    output [                 `OL_PORTS-1:0] cfg_learn_en,
    output [      `OL_PORTS*`OL_RATE_W-1:0] cfg_rate,
    output [       `OL_PORTS*`OL_VID_W-1:0] cfg_pvid,
    output [       `OL_PORTS*`OL_PCP_W-1:0] cfg_pcp,
    output [   `OL_PORTS*`OL_PCP_MAP_W-1:0] cfg_pcp_map,
    output [       `OL_PORTS*`OL_PORTS-1:0] cfg_flood,
    output [       `OL_PORTS*`OL_LEN_W-1:0] cfg_max_len,
    output [  `OL_PORTS*`OL_CELL_CNT_W-1:0] cfg_be_limit,
    output [                          15:0] cfg_age_period,
    output [            `OL_CELL_CNT_W-1:0] cfg_cell_reserve,
    output [            `OL_DESC_IDX_W-1:0] cfg_desc_reserve,
    output                                  st_cmd_valid,
    input                                   st_cmd_ready,
    output                                  st_cmd_write,
    output [              `OL_STREAM_W-1:0] st_cmd_index,
    output [                `OL_SKEY_W-1:0] st_cmd_key,
    output [                `OL_SCFG_W-1:0] st_cmd_cfg,
    input                                   st_rsp_valid,
    input  [                `OL_SKEY_W-1:0] st_rsp_key,
    input  [                `OL_SCFG_W-1:0] st_rsp_cfg,
    output                                  fdb_cmd_valid,
    input                                   fdb_cmd_ready,
    output [              `OL_FDB_OP_W-1:0] fdb_cmd_op,
    output [                 `OL_MAC_W-1:0] fdb_cmd_mac,
    output [                 `OL_VID_W-1:0] fdb_cmd_vid,
    output [                `OL_PORT_W-1:0] fdb_cmd_port,
    output                                  fdb_cmd_static,
    input                                   fdb_rsp_valid,
    input  [             `OL_FDB_RES_W-1:0] fdb_rsp_result,
    input  [                `OL_PORT_W-1:0] fdb_rsp_port,
    input                                   fdb_rsp_static,
    output                                  m_cnt_valid,
    input                                   m_cnt_ready,
    output [              `OL_STREAM_W-1:0] m_cnt_stream,
    input                                   s_cnt_valid,
    input  [               `OL_FRCNT_W-1:0] s_cnt_data,
    output                                  shp_cmd_valid,
    output                                  shp_cmd_write,
    output [                `OL_PORT_W-1:0] shp_cmd_port,
    output [                  `OL_SQ_W-1:0] shp_cmd_sq,
    output [                 `OL_SHP_W-1:0] shp_cmd_cfg,
    input                                   shp_rsp_valid,
    input  [                 `OL_SHP_W-1:0] shp_rsp_cfg,
    input  [              `OL_CREDIT_W-1:0] shp_rsp_credit
);

  localparam PORTS = `OL_PORTS;
  localparam LINE_PORTS = `OL_LINE_PORTS;
  localparam HOST = `OL_HOST_PORT;
  localparam PER_PORT = 8;

  wire [    `OL_PORT_W-1:0] cnt_rd_port;
  wire [               2:0] cnt_rd_index;
  wire [              31:0] cnt_rd_data;
  wire [   `OL_RXEV_DROP:0] host_rx_event;
  wire [  `OL_RXDROP_W-1:0] host_rx_cause;
  wire [     `OL_LEN_W-1:0] host_rx_bytes;
  wire                      host_tx_event;
  wire [     `OL_LEN_W-1:0] host_tx_bytes;
  wire [PORTS*PER_PORT-1:0] events;

  // counter events per port: rx causes, tx frames, admission drops
  genvar p;
  generate
    for (p = 0; p < LINE_PORTS; p = p + 1) begin : g_events
      assign events[PER_PORT*p+:PER_PORT] = {
        adm_drop_event[p],
        tx_event[`OL_TXEV_W*p+`OL_TXEV_FRAME],
        rx_event[`OL_RXEV_W*p+:`OL_RXEV_DROP+1]
      };
    end
  endgenerate

  assign events[PER_PORT*HOST+:PER_PORT] = {
    adm_drop_event[HOST], host_tx_event, host_rx_event[`OL_RXEV_DROP:0]
  };


  // register pages served outside ol_csr_regs
  wire [           3:0] page_wr_offset;
  wire [          31:0] page_wr_data;
  wire [          31:0] page_wr_mask;
  wire [           3:0] page_rd_offset;
  wire                  page_rd_sample;

  // interrupt causes from the line ports and the stream units
  wire [LINE_PORTS-1:0] underrun_event;

  generate
    for (p = 0; p < LINE_PORTS; p = p + 1) begin : g_underrun
      assign underrun_event[p] = tx_event[`OL_TXEV_W*p+`OL_TXEV_UNDERRUN];
    end
  endgenerate

  wire        underrun_cause = |underrun_event;
  wire        frer_cause = |frer_irq_event;
  wire        protected_drop_cause = |adm_prot_event;

  // mac merge registers and counters of the line ports
  wire        mm_wr_en;
  wire [ 2:0] mm_wr_port;
  wire [ 2:0] mm_rd_port;
  wire [31:0] mm_rd_data;
  wire        verify_change;

  ol_csr_mm u_mm (
      .clk          (clk),
      .rst          (rst),
      .wr_en        (mm_wr_en),
      .wr_port      (mm_wr_port),
      .wr_offset    (page_wr_offset),
      .wr_data      (page_wr_data),
      .wr_mask      (page_wr_mask),
      .rd_port      (mm_rd_port),
      .rd_offset    (page_rd_offset),
      .rd_sample    (page_rd_sample),
      .rd_data      (mm_rd_data),
      .rx_event     (rx_event),
      .tx_event     (tx_event),
      .mm_status    (mm_status),
      .cfg_mm       (cfg_mm),
      .cfg_pre_mask (cfg_pre_mask),
      .verify_change(verify_change)
  );

  // stream recovery counters
  wire        frer_wr_en;
  wire [31:0] frer_rd_data;

  ol_csr_frer u_frer (
      .clk         (clk),
      .rst         (rst),
      .wr_en       (frer_wr_en),
      .wr_offset   (page_wr_offset),
      .wr_data     (page_wr_data[`OL_STREAM_W-1:0]),
      .wr_mask     (page_wr_mask[`OL_STREAM_W-1:0]),
      .rd_offset   (page_rd_offset),
      .rd_sample   (page_rd_sample),
      .rd_data     (frer_rd_data),
      .m_cnt_valid (m_cnt_valid),
      .m_cnt_ready (m_cnt_ready),
      .m_cnt_stream(m_cnt_stream),
      .s_cnt_valid (s_cnt_valid),
      .s_cnt_data  (s_cnt_data)
  );

  // shaper registers
  wire        cbs_wr_en;
  wire [31:0] cbs_rd_data;

  ol_csr_cbs u_cbs (
      .clk           (clk),
      .rst           (rst),
      .wr_en         (cbs_wr_en),
      .wr_offset     (page_wr_offset),
      .wr_data       (page_wr_data),
      .wr_mask       (page_wr_mask),
      .rd_offset     (page_rd_offset),
      .rd_sample     (page_rd_sample),
      .rd_data       (cbs_rd_data),
      .shp_cmd_valid (shp_cmd_valid),
      .shp_cmd_write (shp_cmd_write),
      .shp_cmd_port  (shp_cmd_port),
      .shp_cmd_sq    (shp_cmd_sq),
      .shp_cmd_cfg   (shp_cmd_cfg),
      .shp_rsp_valid (shp_rsp_valid),
      .shp_rsp_cfg   (shp_rsp_cfg),
      .shp_rsp_credit(shp_rsp_credit)
  );

  // port statistics events
  // low bits of the event fields
  localparam RXEV_LEN_LSB = (0 ? `OL_RXEV_LEN);
  localparam RXEV_CAUSE_LSB = (0 ? `OL_RXEV_CAUSE);
  localparam TXEV_LEN_LSB = (0 ? `OL_TXEV_LEN);

  wire [          PORTS-1:0] stat_rx_good;
  wire [PORTS*`OL_LEN_W-1:0] stat_rx_len;
  wire [          PORTS-1:0] stat_tx_frame;
  wire [PORTS*`OL_LEN_W-1:0] stat_tx_len;
  wire [          PORTS-1:0] stat_rx_drop;
  wire [PORTS*`OL_RXDROP_W-1:0] stat_rx_cause;

  generate
    for (p = 0; p < LINE_PORTS; p = p + 1) begin : g_stat_events
      assign stat_rx_good[p] = rx_event[`OL_RXEV_W*p+`OL_RXEV_GOOD];
      assign stat_rx_len[`OL_LEN_W*p+:`OL_LEN_W] = rx_event[`OL_RXEV_W*p+RXEV_LEN_LSB+:`OL_LEN_W];
      assign stat_tx_frame[p] = tx_event[`OL_TXEV_W*p+`OL_TXEV_FRAME];
      assign stat_tx_len[`OL_LEN_W*p+:`OL_LEN_W] = tx_event[`OL_TXEV_W*p+TXEV_LEN_LSB+:`OL_LEN_W];
      assign stat_rx_drop[p] = rx_event[`OL_RXEV_W*p+`OL_RXEV_DROP];
      assign stat_rx_cause[`OL_RXDROP_W*p+:`OL_RXDROP_W] =
          rx_event[`OL_RXEV_W*p+RXEV_CAUSE_LSB+:`OL_RXDROP_W];
    end
  endgenerate

  assign stat_rx_good[HOST] = host_rx_event[`OL_RXEV_GOOD];
  assign stat_rx_len[`OL_LEN_W*HOST+:`OL_LEN_W] = host_rx_bytes;
  assign stat_tx_frame[HOST] = host_tx_event;
  assign stat_tx_len[`OL_LEN_W*HOST+:`OL_LEN_W] = host_tx_bytes;
  assign stat_rx_drop[HOST] = host_rx_event[`OL_RXEV_DROP];
  assign stat_rx_cause[`OL_RXDROP_W*HOST+:`OL_RXDROP_W] = host_rx_cause;

  wire [`OL_PORT_W-1:0] stats_rd_port;
  wire                  stats_rd_sample;
  wire [          31:0] stats_rd_data;

  ol_csr_stats u_stats (
      .clk          (clk),
      .rst          (rst),
      .rx_good      (stat_rx_good),
      .rx_len       (stat_rx_len),
      .tx_frame     (stat_tx_frame),
      .tx_len       (stat_tx_len),
      .rx_drop      (stat_rx_drop),
      .rx_drop_cause(stat_rx_cause),
      .adm_drop     (adm_drop_event),
      .adm_drop_kind(adm_drop_kind),
      .flush_event  (flush_event),
      .rd_port      (stats_rd_port),
      .rd_offset    (page_rd_offset),
      .rd_sample    (stats_rd_sample),
      .rd_data      (stats_rd_data)
  );

  ol_csr_regs u_regs (
      .clk                 (clk),
      .rst                 (rst),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .ready               (ready),
      .link_up             (link_up),
      .free_cells          (free_cells),
      .learn_fail_count    (learn_fail_count),
      .verify_change       (verify_change),
      .underrun_cause      (underrun_cause),
      .frer_cause          (frer_cause),
      .protected_drop_cause(protected_drop_cause),
      .cnt_rd_port         (cnt_rd_port),
      .cnt_rd_index        (cnt_rd_index),
      .cnt_rd_data         (cnt_rd_data),
      .page_wr_offset      (page_wr_offset),
      .page_wr_data        (page_wr_data),
      .page_wr_mask        (page_wr_mask),
      .page_rd_offset      (page_rd_offset),
      .page_rd_sample      (page_rd_sample),
      .mm_wr_en            (mm_wr_en),
      .mm_wr_port          (mm_wr_port),
      .mm_rd_port          (mm_rd_port),
      .mm_rd_data          (mm_rd_data),
      .frer_wr_en          (frer_wr_en),
      .frer_rd_data        (frer_rd_data),
      .cbs_wr_en           (cbs_wr_en),
      .cbs_rd_data         (cbs_rd_data),
      .stats_rd_port       (stats_rd_port),
      .stats_rd_sample     (stats_rd_sample),
      .stats_rd_data       (stats_rd_data),
      .cfg_flush           (cfg_flush),
      .flush_done          (flush_done),
      .cfg_rx_en           (cfg_rx_en),
      .cfg_tx_en           (cfg_tx_en),
      .cfg_ct_en           (cfg_ct_en),
      .cfg_learn_en        (cfg_learn_en),
      .cfg_rate            (cfg_rate),
      .cfg_pvid            (cfg_pvid),
      .cfg_pcp             (cfg_pcp),
      .cfg_pcp_map         (cfg_pcp_map),
      .cfg_flood           (cfg_flood),
      .cfg_max_len         (cfg_max_len),
      .cfg_be_limit        (cfg_be_limit),
      .cfg_age_period      (cfg_age_period),
      .cfg_cell_reserve    (cfg_cell_reserve),
      .cfg_desc_reserve    (cfg_desc_reserve),
      .st_cmd_valid        (st_cmd_valid),
      .st_cmd_ready        (st_cmd_ready),
      .st_cmd_write        (st_cmd_write),
      .st_cmd_index        (st_cmd_index),
      .st_cmd_key          (st_cmd_key),
      .st_cmd_cfg          (st_cmd_cfg),
      .st_rsp_valid        (st_rsp_valid),
      .st_rsp_key          (st_rsp_key),
      .st_rsp_cfg          (st_rsp_cfg),
      .fdb_cmd_valid       (fdb_cmd_valid),
      .fdb_cmd_ready       (fdb_cmd_ready),
      .fdb_cmd_op          (fdb_cmd_op),
      .fdb_cmd_mac         (fdb_cmd_mac),
      .fdb_cmd_vid         (fdb_cmd_vid),
      .fdb_cmd_port        (fdb_cmd_port),
      .fdb_cmd_static      (fdb_cmd_static),
      .fdb_rsp_valid       (fdb_rsp_valid),
      .fdb_rsp_result      (fdb_rsp_result),
      .fdb_rsp_port        (fdb_rsp_port),
      .fdb_rsp_static      (fdb_rsp_static)
  );

  ol_csr_counters #(
      .PORTS   (PORTS),
      .PER_PORT(PER_PORT),
      .INDEX_W (3)
  ) u_counters (
      .clk     (clk),
      .rst     (rst),
      .events  (events),
      .rd_port (cnt_rd_port),
      .rd_index(cnt_rd_index),
      .rd_data (cnt_rd_data)
  );

  ol_csr_host_in u_host_in (
      .clk          (clk),
      .rst          (rst),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .ready        (ready),
      .buf_room     (buf_room),
      .cfg_rx_en    (cfg_rx_en[HOST]),
      .cfg_max_len  (cfg_max_len[`OL_LEN_W*HOST+:`OL_LEN_W]),
      .cfg_pvid     (cfg_pvid[`OL_VID_W*HOST+:`OL_VID_W]),
      .cfg_pcp      (cfg_pcp[`OL_PCP_W*HOST+:`OL_PCP_W]),
      .m_dw_valid   (m_dw_valid),
      .m_dw         (m_dw),
      .m_hdr_valid  (m_hdr_valid),
      .m_hdr_ready  (m_hdr_ready),
      .m_hdr        (m_hdr),
      .m_tag_valid  (m_tag_valid),
      .m_tag_ready  (m_tag_ready),
      .m_tag        (m_tag),
      .m_lrn_valid  (m_lrn_valid),
      .m_lrn        (m_lrn),
      .rx_event     (host_rx_event),
      .rx_drop_cause(host_rx_cause),
      .rx_bytes     (host_rx_bytes)
  );

  ol_csr_host_out u_host_out (
      .clk          (clk),
      .rst          (rst),
      .s_rd_valid   (s_rd_valid),
      .s_rd         (s_rd),
      .s_rd_desc    (s_rd_desc),
      .s_rd_ready   (s_rd_ready),
      .s_rd_cell    (s_rd_cell),
      .cell_done    (cell_done),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .frame_event  (host_tx_event),
      .frame_bytes  (host_tx_bytes),
      .tx_charge    (tx_charge)
  );

endmodule
