`include "ol_defs.vh"

module ol_switch (
    input  wire                               clk,
    input  wire                               rst,
    input  wire [`OL_LINE_PORTS*64-1:0]       s_rx_data,
    input  wire [ `OL_LINE_PORTS*8-1:0]       s_rx_ctrl,
    input  wire [   `OL_LINE_PORTS-1:0]       s_rx_valid,
    input  wire [   `OL_LINE_PORTS-1:0]       link_up,
    output wire [`OL_LINE_PORTS*64-1:0]       m_tx_data,
    output wire [ `OL_LINE_PORTS*8-1:0]       m_tx_ctrl,
    output wire [   `OL_LINE_PORTS-1:0]       m_tx_valid,
    input  wire [   `OL_LINE_PORTS-1:0]       m_tx_ready,
    input  wire [                 63:0]       s_axis_tdata,
    input  wire [                  7:0]       s_axis_tkeep,
    input  wire                               s_axis_tlast,
    input  wire [        `OL_PORTS-1:0]       s_axis_tuser,
    input  wire                               s_axis_tvalid,
    output wire                               s_axis_tready,
    output wire [                 63:0]       m_axis_tdata,
    output wire [                  7:0]       m_axis_tkeep,
    output wire                               m_axis_tlast,
    output wire [       `OL_PORT_W-1:0]       m_axis_tuser,
    output wire                               m_axis_tvalid,
    input  wire                               m_axis_tready,
    input  wire [                 15:0]       s_axil_awaddr,
    input  wire [                  2:0]       s_axil_awprot,
    input  wire                               s_axil_awvalid,
    output wire                               s_axil_awready,
    input  wire [                 31:0]       s_axil_wdata,
    input  wire [                  3:0]       s_axil_wstrb,
    input  wire                               s_axil_wvalid,
    output wire                               s_axil_wready,
    output wire [                  1:0]       s_axil_bresp,
    output wire                               s_axil_bvalid,
    input  wire                               s_axil_bready,
    input  wire [                 15:0]       s_axil_araddr,
    input  wire [                  2:0]       s_axil_arprot,
    input  wire                               s_axil_arvalid,
    output wire                               s_axil_arready,
    output wire [                 31:0]       s_axil_rdata,
    output wire [                  1:0]       s_axil_rresp,
    output wire                               s_axil_rvalid,
    input  wire                               s_axil_rready,
    output wire                               irq
);

  localparam integer PORTS = `OL_PORTS;
  localparam integer LINE_PORTS = `OL_LINE_PORTS;
  localparam integer CHANNELS = 2 * `OL_PORTS;
  localparam integer LEVEL_W = 5;

  // reset
  wire rst_sync;

  ol_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_sync)
  );

  // configuration from ol_csr
  wire [        PORTS-1:0] cfg_rx_en;
  wire [        PORTS-1:0] cfg_tx_en;
  wire [        PORTS-1:0] cfg_ct_en;
  wire [        PORTS-1:0] cfg_learn_en;
  wire [PORTS*`OL_RATE_W-1:0] cfg_rate;
  wire [ PORTS*`OL_VID_W-1:0] cfg_pvid;
  wire [ PORTS*`OL_PCP_W-1:0] cfg_pcp;
  wire [PORTS*`OL_PCP_MAP_W-1:0] cfg_pcp_map;
  wire [      PORTS*PORTS-1:0] cfg_flood;
  wire [ PORTS*`OL_LEN_W-1:0] cfg_max_len;
  wire [PORTS*`OL_CELL_CNT_W-1:0] cfg_be_limit;
  wire [                 15:0] cfg_age_period;
  wire [   `OL_CELL_CNT_W-1:0] cfg_cell_reserve;
  wire [   `OL_DESC_IDX_W-1:0] cfg_desc_reserve;

  // status
  wire                         buf_init_done;
  wire                         qm_init_done;
  wire                         frer_init_done;
  wire                         ready;
  wire                         buf_room;
  wire [   `OL_CELL_CNT_W-1:0] free_cells;
  wire [PORTS*`OL_CELL_CNT_W-1:0] port_cells;
  wire [            PORTS-1:0] link_map;

  assign ready = buf_init_done & qm_init_done & frer_init_done;
  assign link_map = {1'b1, link_up};

  // ingress records, one lane per port
  wire [          PORTS-1:0] dw_valid;
  wire [PORTS*`OL_DW_W-1:0] dw;
  wire [          PORTS-1:0] hdr_valid;
  wire [          PORTS-1:0] hdr_ready;
  wire [PORTS*`OL_HDR_W-1:0] hdr;
  wire [          PORTS-1:0] tag_valid;
  wire [          PORTS-1:0] tag_ready;
  wire [PORTS*`OL_TAG_W-1:0] tag;
  wire [          PORTS-1:0] lrn_valid;
  wire [PORTS*`OL_LRN_W-1:0] lrn;
  wire [LINE_PORTS*`OL_RXEV_W-1:0] rx_event;

  // classification, frer and queueing records
  wire                   cls_valid;
  wire                   cls_ready;
  wire [`OL_CLS_W-1:0]   cls;
  wire                   fwd_valid;
  wire                   fwd_ready;
  wire [`OL_FWD_W-1:0]   fwd;
  wire                   head_valid;
  wire [`OL_HEAD_W-1:0]  head;
  wire                   end_valid;
  wire [`OL_END_W-1:0]   end_rec;
  wire                   ans_valid;
  wire [`OL_ANS_W-1:0]   ans;

  // descriptors and egress read data, channel 2e is express, 2e+1 preemptable
  wire [            PORTS-1:0] desc_valid;
  wire [            PORTS-1:0] desc_pch;
  wire [PORTS*`OL_DESC_W-1:0] desc;
  wire [         CHANNELS-1:0] desc_ready;
  wire [         CHANNELS-1:0] rd_valid;
  wire [CHANNELS*`OL_DW_W-1:0] rd;
  wire [CHANNELS*`OL_DESC_W-1:0] rd_desc;
  wire [  CHANNELS*LEVEL_W-1:0] rd_level;
  wire [         CHANNELS-1:0] rd_ready;
  wire [         CHANNELS-1:0] rd_soon;
  wire [         CHANNELS-1:0] rd_cell;
  wire [CHANNELS*`OL_DONE_W-1:0] cell_done;

  // events
  wire [LINE_PORTS*`OL_TXEV_W-1:0] tx_event;
  wire [2*`OL_PORTS*`OL_CHG_W-1:0] tx_charge;
  wire [LINE_PORTS*`OL_MMST_W-1:0] mm_status;
  wire [LINE_PORTS*`OL_MMCFG_W-1:0] cfg_mm;
  wire [LINE_PORTS*`OL_CLASSES-1:0] cfg_pre_mask;
  wire [LINE_PORTS-1:0] mm_active;
  wire [LINE_PORTS-1:0] mm_verify_rx;
  wire [LINE_PORTS-1:0] mm_respond_rx;
  wire [PORTS-1:0] adm_drop_event;
  wire [PORTS*`OL_ADMK_W-1:0] adm_drop_kind;
  wire [PORTS-1:0] cfg_flush;
  wire [PORTS-1:0] flush_event;
  wire [PORTS-1:0] flush_done;
  wire [`OL_LFAIL_W-1:0] learn_fail_count;

  // table access
  wire                   st_cmd_valid;
  wire                   st_cmd_ready;
  wire                   st_cmd_write;
  wire [`OL_STREAM_W-1:0] st_cmd_index;
  wire [ `OL_SKEY_W-1:0] st_cmd_key;
  wire [ `OL_SCFG_W-1:0] st_cmd_cfg;
  wire                   st_rsp_valid;
  wire [ `OL_SKEY_W-1:0] st_rsp_key;
  wire [ `OL_SCFG_W-1:0] st_rsp_cfg;
  wire                   fdb_cmd_valid;
  wire                   fdb_cmd_ready;
  wire [`OL_FDB_OP_W-1:0] fdb_cmd_op;
  wire [  `OL_MAC_W-1:0] fdb_cmd_mac;
  wire [  `OL_VID_W-1:0] fdb_cmd_vid;
  wire [ `OL_PORT_W-1:0] fdb_cmd_port;
  wire                   fdb_cmd_static;
  wire                   fdb_rsp_valid;
  wire [`OL_FDB_RES_W-1:0] fdb_rsp_result;
  wire [ `OL_PORT_W-1:0] fdb_rsp_port;
  wire                   fdb_rsp_static;

  // stream recovery counters and interrupt causes
  wire                    frer_cnt_req_valid;
  wire                    frer_cnt_req_ready;
  wire [`OL_STREAM_W-1:0] frer_cnt_req_stream;
  wire                    frer_cnt_rsp_valid;
  wire [ `OL_FRCNT_W-1:0] frer_cnt_rsp_data;
  wire [             1:0] frer_irq_event;

  // shaper commands and protected admission drops
  wire                     shp_cmd_valid;
  wire                     shp_cmd_write;
  wire [   `OL_PORT_W-1:0] shp_cmd_port;
  wire [     `OL_SQ_W-1:0] shp_cmd_sq;
  wire [    `OL_SHP_W-1:0] shp_cmd_cfg;
  wire                     shp_rsp_valid;
  wire [    `OL_SHP_W-1:0] shp_rsp_cfg;
  wire [ `OL_CREDIT_W-1:0] shp_rsp_credit;
  wire [        PORTS-1:0] adm_prot_event;

  // line ports
  genvar p;
  generate
    for (p = 0; p < LINE_PORTS; p = p + 1) begin : g_line
      ol_rx #(
          .PORT(p)
      ) u_rx (
          .clk          (clk),
          .rst          (rst_sync),
          .s_rx_data    (s_rx_data[64*p+:64]),
          .s_rx_ctrl    (s_rx_ctrl[8*p+:8]),
          .s_rx_valid   (s_rx_valid[p]),
          .link_up      (link_up[p]),
          .ready        (ready),
          .buf_room     (buf_room),
          .cfg_rx_en    (cfg_rx_en[p]),
          .cfg_max_len  (cfg_max_len[`OL_LEN_W*p+:`OL_LEN_W]),
          .cfg_pvid     (cfg_pvid[`OL_VID_W*p+:`OL_VID_W]),
          .cfg_pcp      (cfg_pcp[`OL_PCP_W*p+:`OL_PCP_W]),
          .m_dw_valid   (dw_valid[p]),
          .m_dw         (dw[`OL_DW_W*p+:`OL_DW_W]),
          .m_hdr_valid  (hdr_valid[p]),
          .m_hdr_ready  (hdr_ready[p]),
          .m_hdr        (hdr[`OL_HDR_W*p+:`OL_HDR_W]),
          .m_tag_valid  (tag_valid[p]),
          .m_tag_ready  (tag_ready[p]),
          .m_tag        (tag[`OL_TAG_W*p+:`OL_TAG_W]),
          .m_lrn_valid  (lrn_valid[p]),
          .m_lrn        (lrn[`OL_LRN_W*p+:`OL_LRN_W]),
          .rx_event     (rx_event[`OL_RXEV_W*p+:`OL_RXEV_W]),
          .cfg_mm       (cfg_mm[`OL_MMCFG_W*p+:`OL_MMCFG_W]),
          .mm_verify_rx (mm_verify_rx[p]),
          .mm_respond_rx(mm_respond_rx[p])
      );

      ol_tx #(
          .PORT(p)
      ) u_tx (
          .clk          (clk),
          .rst          (rst_sync),
          .m_tx_data    (m_tx_data[64*p+:64]),
          .m_tx_ctrl    (m_tx_ctrl[8*p+:8]),
          .m_tx_valid   (m_tx_valid[p]),
          .m_tx_ready   (m_tx_ready[p]),
          .link_up      (link_up[p]),
          .cfg_tx_en    (cfg_tx_en[p]),
          .cfg_rate     (cfg_rate[`OL_RATE_W*p+:`OL_RATE_W]),
          .s_rd_valid   (rd_valid[2*p+:2]),
          .s_rd         (rd[2*`OL_DW_W*p+:2*`OL_DW_W]),
          .s_rd_desc    (rd_desc[2*`OL_DESC_W*p+:2*`OL_DESC_W]),
          .s_rd_level   (rd_level[2*LEVEL_W*p+:2*LEVEL_W]),
          .s_rd_ready   (rd_ready[2*p+:2]),
          .s_rd_soon    (rd_soon[2*p+:2]),
          .s_rd_cell    (rd_cell[2*p+:2]),
          .cell_done    (cell_done[2*`OL_DONE_W*p+:2*`OL_DONE_W]),
          .cfg_mm       (cfg_mm[`OL_MMCFG_W*p+:`OL_MMCFG_W]),
          .mm_verify_rx (mm_verify_rx[p]),
          .mm_respond_rx(mm_respond_rx[p]),
          .mm_active    (mm_active[p]),
          .mm_status    (mm_status[`OL_MMST_W*p+:`OL_MMST_W]),
          .tx_event     (tx_event[`OL_TXEV_W*p+:`OL_TXEV_W]),
          .tx_charge    (tx_charge[2*`OL_CHG_W*p+:2*`OL_CHG_W])
      );
    end
  endgenerate

  ol_buf u_buf (
      .clk         (clk),
      .rst         (rst_sync),
      .init_done   (buf_init_done),
      .s_dw_valid  (dw_valid),
      .s_dw        (dw),
      .room        (buf_room),
      .m_head_valid(head_valid),
      .m_head      (head),
      .m_end_valid (end_valid),
      .m_end       (end_rec),
      .s_ans_valid (ans_valid),
      .s_ans       (ans),
      .s_desc_valid(desc_valid),
      .s_desc_pch  (desc_pch),
      .s_desc      (desc),
      .s_desc_ready(desc_ready),
      .m_rd_valid  (rd_valid),
      .m_rd        (rd),
      .m_rd_desc   (rd_desc),
      .m_rd_level  (rd_level),
      .m_rd_ready  (rd_ready),
      .m_rd_soon   (rd_soon),
      .m_rd_cell   (rd_cell),
      .cell_done   (cell_done),
      .free_cells  (free_cells),
      .port_cells  (port_cells)
  );

  ol_cls u_cls (
      .clk           (clk),
      .rst           (rst_sync),
      .s_hdr_valid   (hdr_valid),
      .s_hdr_ready   (hdr_ready),
      .s_hdr         (hdr),
      .s_lrn_valid   (lrn_valid),
      .s_lrn         (lrn),
      .m_cls_valid   (cls_valid),
      .m_cls_ready   (cls_ready),
      .m_cls         (cls),
      .link_map      (link_map),
      .cfg_tx_en     (cfg_tx_en),
      .cfg_ct_en     (cfg_ct_en),
      .cfg_learn_en  (cfg_learn_en),
      .cfg_rate      (cfg_rate),
      .cfg_pcp_map   (cfg_pcp_map),
      .cfg_flood     (cfg_flood),
      .cfg_age_period(cfg_age_period),
      .st_cmd_valid  (st_cmd_valid),
      .st_cmd_ready  (st_cmd_ready),
      .st_cmd_write  (st_cmd_write),
      .st_cmd_index  (st_cmd_index),
      .st_cmd_key    (st_cmd_key),
      .st_cmd_cfg    (st_cmd_cfg),
      .st_rsp_valid  (st_rsp_valid),
      .st_rsp_key    (st_rsp_key),
      .st_rsp_cfg    (st_rsp_cfg),
      .fdb_cmd_valid (fdb_cmd_valid),
      .fdb_cmd_ready (fdb_cmd_ready),
      .fdb_cmd_op    (fdb_cmd_op),
      .fdb_cmd_mac   (fdb_cmd_mac),
      .fdb_cmd_vid   (fdb_cmd_vid),
      .fdb_cmd_port  (fdb_cmd_port),
      .fdb_cmd_static(fdb_cmd_static),
      .fdb_rsp_valid (fdb_rsp_valid),
      .fdb_rsp_result(fdb_rsp_result),
      .fdb_rsp_port  (fdb_rsp_port),
      .fdb_rsp_static(fdb_rsp_static),
      .learn_fail_count(learn_fail_count)
  );

  ol_frer u_frer (
      .clk        (clk),
      .rst        (rst_sync),
      .init_done  (frer_init_done),
      .s_cls_valid(cls_valid),
      .s_cls_ready(cls_ready),
      .s_cls      (cls),
      .s_tag_valid(tag_valid),
      .s_tag_ready(tag_ready),
      .s_tag      (tag),
      .s_end_valid(end_valid),
      .s_end      (end_rec),
      .m_fwd_valid(fwd_valid),
      .m_fwd_ready(fwd_ready),
      .m_fwd      (fwd),
      .st_cmd_valid(st_cmd_valid),
      .st_cmd_ready(st_cmd_ready),
      .st_cmd_write(st_cmd_write),
      .st_cmd_index(st_cmd_index),
      .st_cmd_cfg  (st_cmd_cfg),
      .s_cnt_valid (frer_cnt_req_valid),
      .s_cnt_ready (frer_cnt_req_ready),
      .s_cnt_stream(frer_cnt_req_stream),
      .m_cnt_valid (frer_cnt_rsp_valid),
      .m_cnt_data  (frer_cnt_rsp_data),
      .frer_irq_event(frer_irq_event)
  );

  ol_qm u_qm (
      .clk             (clk),
      .rst             (rst_sync),
      .init_done       (qm_init_done),
      .s_fwd_valid     (fwd_valid),
      .s_fwd_ready     (fwd_ready),
      .s_fwd           (fwd),
      .s_head_valid    (head_valid),
      .s_head          (head),
      .s_end_valid     (end_valid),
      .s_end           (end_rec),
      .m_ans_valid     (ans_valid),
      .m_ans           (ans),
      .m_desc_valid    (desc_valid),
      .m_desc_pch      (desc_pch),
      .m_desc          (desc),
      .m_desc_ready    (desc_ready),
      .link_map        (link_map),
      .free_cells      (free_cells),
      .port_cells      (port_cells),
      .cfg_cell_reserve(cfg_cell_reserve),
      .cfg_desc_reserve(cfg_desc_reserve),
      .cfg_be_limit    (cfg_be_limit),
      .adm_drop_event  (adm_drop_event),
      .adm_drop_kind   (adm_drop_kind),
      .cfg_flush       (cfg_flush),
      .flush_event     (flush_event),
      .flush_done      (flush_done),
      .mm_active       (mm_active),
      .cfg_pre_mask    (cfg_pre_mask),
      .adm_prot_event  (adm_prot_event),
      .tx_charge       (tx_charge),
      .shp_cmd_valid   (shp_cmd_valid),
      .shp_cmd_write   (shp_cmd_write),
      .shp_cmd_port    (shp_cmd_port),
      .shp_cmd_sq      (shp_cmd_sq),
      .shp_cmd_cfg     (shp_cmd_cfg),
      .shp_rsp_valid   (shp_rsp_valid),
      .shp_rsp_cfg     (shp_rsp_cfg),
      .shp_rsp_credit  (shp_rsp_credit)
  );

  ol_csr u_csr (
      .clk              (clk),
      .rst              (rst_sync),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .ready            (ready),
      .buf_room         (buf_room),
      .m_dw_valid       (dw_valid[`OL_HOST_PORT]),
      .m_dw             (dw[`OL_DW_W*`OL_HOST_PORT+:`OL_DW_W]),
      .m_hdr_valid      (hdr_valid[`OL_HOST_PORT]),
      .m_hdr_ready      (hdr_ready[`OL_HOST_PORT]),
      .m_hdr            (hdr[`OL_HDR_W*`OL_HOST_PORT+:`OL_HDR_W]),
      .m_tag_valid      (tag_valid[`OL_HOST_PORT]),
      .m_tag_ready      (tag_ready[`OL_HOST_PORT]),
      .m_tag            (tag[`OL_TAG_W*`OL_HOST_PORT+:`OL_TAG_W]),
      .m_lrn_valid      (lrn_valid[`OL_HOST_PORT]),
      .m_lrn            (lrn[`OL_LRN_W*`OL_HOST_PORT+:`OL_LRN_W]),
      .s_rd_valid       (rd_valid[2*`OL_HOST_PORT+:2]),
      .s_rd             (rd[2*`OL_DW_W*`OL_HOST_PORT+:2*`OL_DW_W]),
      .s_rd_desc        (rd_desc[2*`OL_DESC_W*`OL_HOST_PORT+:2*`OL_DESC_W]),
      .s_rd_ready       (rd_ready[2*`OL_HOST_PORT+:2]),
      .s_rd_cell        (rd_cell[2*`OL_HOST_PORT+:2]),
      .cell_done        (cell_done[2*`OL_DONE_W*`OL_HOST_PORT+:2*`OL_DONE_W]),
      .tx_charge        (tx_charge[2*`OL_CHG_W*`OL_HOST_PORT+:2*`OL_CHG_W]),
      .link_up          (link_up),
      .free_cells       (free_cells),
      .rx_event         (rx_event[`OL_RXEV_W*LINE_PORTS-1:0]),
      .tx_event         (tx_event),
      .mm_status        (mm_status),
      .cfg_mm           (cfg_mm),
      .cfg_pre_mask     (cfg_pre_mask),
      .adm_drop_event   (adm_drop_event),
      .adm_drop_kind    (adm_drop_kind),
      .cfg_flush        (cfg_flush),
      .flush_event      (flush_event),
      .flush_done       (flush_done),
      .learn_fail_count (learn_fail_count),
      .cfg_rx_en        (cfg_rx_en),
      .cfg_tx_en        (cfg_tx_en),
      .cfg_ct_en        (cfg_ct_en),
      .cfg_learn_en     (cfg_learn_en),
      .cfg_rate         (cfg_rate),
      .cfg_pvid         (cfg_pvid),
      .cfg_pcp          (cfg_pcp),
      .cfg_pcp_map      (cfg_pcp_map),
      .cfg_flood        (cfg_flood),
      .cfg_max_len      (cfg_max_len),
      .cfg_be_limit     (cfg_be_limit),
      .cfg_age_period   (cfg_age_period),
      .cfg_cell_reserve (cfg_cell_reserve),
      .cfg_desc_reserve (cfg_desc_reserve),
      .st_cmd_valid     (st_cmd_valid),
      .st_cmd_ready     (st_cmd_ready),
      .st_cmd_write     (st_cmd_write),
      .st_cmd_index     (st_cmd_index),
      .st_cmd_key       (st_cmd_key),
      .st_cmd_cfg       (st_cmd_cfg),
      .st_rsp_valid     (st_rsp_valid),
      .st_rsp_key       (st_rsp_key),
      .st_rsp_cfg       (st_rsp_cfg),
      .fdb_cmd_valid    (fdb_cmd_valid),
      .fdb_cmd_ready    (fdb_cmd_ready),
      .fdb_cmd_op       (fdb_cmd_op),
      .fdb_cmd_mac      (fdb_cmd_mac),
      .fdb_cmd_vid      (fdb_cmd_vid),
      .fdb_cmd_port     (fdb_cmd_port),
      .fdb_cmd_static   (fdb_cmd_static),
      .fdb_rsp_valid    (fdb_rsp_valid),
      .fdb_rsp_result   (fdb_rsp_result),
      .fdb_rsp_port     (fdb_rsp_port),
      .fdb_rsp_static   (fdb_rsp_static),
      .frer_irq_event   (frer_irq_event),
      .m_cnt_valid      (frer_cnt_req_valid),
      .m_cnt_ready      (frer_cnt_req_ready),
      .m_cnt_stream     (frer_cnt_req_stream),
      .s_cnt_valid      (frer_cnt_rsp_valid),
      .s_cnt_data       (frer_cnt_rsp_data),
      .adm_prot_event   (adm_prot_event),
      .shp_cmd_valid    (shp_cmd_valid),
      .shp_cmd_write    (shp_cmd_write),
      .shp_cmd_port     (shp_cmd_port),
      .shp_cmd_sq       (shp_cmd_sq),
      .shp_cmd_cfg      (shp_cmd_cfg),
      .shp_rsp_valid    (shp_rsp_valid),
      .shp_rsp_cfg      (shp_rsp_cfg),
      .shp_rsp_credit   (shp_rsp_credit)
  );

endmodule
