`include "ol_defs.vh"

module ol_csr_chk (
    input                                  clk,
    input                                  rst,
    input [                          15:0] s_axil_awaddr,
    input                                  s_axil_awvalid,
    input                                  s_axil_awready,
    input [                          31:0] s_axil_wdata,
    input [                           3:0] s_axil_wstrb,
    input                                  s_axil_wvalid,
    input                                  s_axil_wready,
    input [                           1:0] s_axil_bresp,
    input                                  s_axil_bvalid,
    input                                  s_axil_bready,
    input [                          15:0] s_axil_araddr,
    input                                  s_axil_arvalid,
    input                                  s_axil_arready,
    input [                          31:0] s_axil_rdata,
    input [                           1:0] s_axil_rresp,
    input                                  s_axil_rvalid,
    input                                  s_axil_rready,
    input                                  irq,
    input [                           5:0] irq_status,
    input [                           5:0] irq_enable,
    input [                 `OL_PORTS-1:0] adm_prot_event,
    input [                           1:0] frer_irq_event,
    input [                          63:0] s_axis_tdata,
    input [                           7:0] s_axis_tkeep,
    input                                  s_axis_tlast,
    input [                           8:0] s_axis_tuser,
    input                                  s_axis_tvalid,
    input                                  s_axis_tready,
    input [                          63:0] m_axis_tdata,
    input [                           7:0] m_axis_tkeep,
    input                                  m_axis_tlast,
    input [                           3:0] m_axis_tuser,
    input                                  m_axis_tvalid,
    input                                  m_axis_tready,
    input                                  ready,
    input                                  m_dw_valid,
    input [                          71:0] m_dw,
    input                                  hdr_push,
    input                                  hdr_space,
    input                                  tag_push,
    input                                  tag_space,
    input                                  fdb_cmd_valid,
    input                                  fdb_cmd_ready,
    input [                          66:0] fdb_cmd_payload,
    input                                  st_cmd_valid,
    input                                  st_cmd_ready,
    input [                         133:0] st_cmd_payload,
    input [ `OL_LINE_PORTS*`OL_RXEV_W-1:0] rx_event,
    input [ `OL_LINE_PORTS*`OL_TXEV_W-1:0] tx_event,
    input [ `OL_LINE_PORTS*`OL_MMST_W-1:0] mm_status,
    input [`OL_LINE_PORTS*`OL_MMCFG_W-1:0] cfg_mm,
    input [`OL_LINE_PORTS*`OL_CLASSES-1:0] cfg_pre_mask,
    input                                  frer_busy,
    input                                  m_cnt_valid,
    input                                  m_cnt_ready,
    input [              `OL_STREAM_W-1:0] m_cnt_stream,
    input                                  s_cnt_valid,
    input                                  cbs_busy,
    input                                  shp_cmd_valid,
    input                                  shp_rsp_valid,
    input [               2*`OL_CHG_W-1:0] tx_charge,
    input [            `OL_LINE_PORTS-1:0] link_up,
    input [               `OL_LFAIL_W-1:0] learn_fail_count,
    input [                          31:0] learn_fail,
    input [                 `OL_PORTS-1:0] adm_drop_event,
    input [      `OL_PORTS*`OL_ADMK_W-1:0] adm_drop_kind,
    input [                 `OL_PORTS-1:0] cfg_flush,
    input [                 `OL_PORTS-1:0] flush_event,
    input [                 `OL_PORTS-1:0] flush_done,
    input [               `OL_RXEV_DROP:0] host_rx_event,
    input [              `OL_RXDROP_W-1:0] host_rx_cause,
    input [                 `OL_LEN_W-1:0] host_rx_bytes,
    input                                  host_tx_event,
    input [                 `OL_LEN_W-1:0] host_tx_bytes
);

  localparam PACE_WINDOW = 34;
  localparam PACE_BEATS = 10;

  // Nothing offered or taken in reset. The registered valids drop at the
  // first edge that takes the reset, so the check starts one edge later.
  a_quiet_in_reset :
  assert property (@(posedge clk) rst && $past(rst) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid && !s_axis_tready && !m_axis_tvalid && !irq);

  // axi4-lite master side
  m_aw_held :
  assume property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  m_w_held :
  assume property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  m_ar_held :
  assume property (@(posedge clk) disable iff (rst)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // axi4-lite slave side
  a_b_held :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_r_held :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_okay :
  assert property (@(posedge clk) disable iff (rst)
      (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00));

  // one write and one read outstanding, responses only after their requests
  integer aw_open;
  integer w_open;
  integer ar_open;

  always @(posedge clk) begin
    if (rst) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + (s_axil_awvalid && s_axil_awready) - (s_axil_bvalid && s_axil_bready);
      w_open  <= w_open + (s_axil_wvalid && s_axil_wready) - (s_axil_bvalid && s_axil_bready);
      ar_open <= ar_open + (s_axil_arvalid && s_axil_arready) - (s_axil_rvalid && s_axil_rready);
    end
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (rst) aw_open <= 1 && w_open <= 1);

  a_one_read :
  assert property (@(posedge clk) disable iff (rst) ar_open <= 1);

  a_b_after_request :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> aw_open == 1 && w_open == 1);

  a_r_after_request :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> ar_open == 1);

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status & irq_enable));

  // causes of the stream units and line ports set their bits
  logic [`OL_LINE_PORTS-1:0] underrun_event;

  always_comb begin
    for (int p = 0; p < `OL_LINE_PORTS; p++)
    underrun_event[p] = tx_event[`OL_TXEV_W*p+`OL_TXEV_UNDERRUN];
  end

  a_irq_underrun :
  assert property (@(posedge clk) disable iff (rst) |underrun_event |=> irq_status[3]);

  a_irq_frer :
  assert property (@(posedge clk) disable iff (rst) |frer_irq_event |=> irq_status[4]);

  a_irq_protected_drop :
  assert property (@(posedge clk) disable iff (rst) |adm_prot_event |=> irq_status[5]);


  // stream recovery counter reads: one request at a time, answered two cycles after it is taken
  localparam int CNT_LATENCY = 2;

  a_cnt_request_held :
  assert property (@(posedge clk) disable iff (rst)
      m_cnt_valid && !m_cnt_ready |=> m_cnt_valid && $stable(
      m_cnt_stream
  ));

  a_cnt_request_busy :
  assert property (@(posedge clk) disable iff (rst) m_cnt_valid |-> frer_busy);

  a_cnt_answer :
  assert property (@(posedge clk) disable iff (rst)
      m_cnt_valid && m_cnt_ready |-> ##CNT_LATENCY s_cnt_valid);

  a_cnt_answer_requested :
  assert property (@(posedge clk) disable iff (rst) s_cnt_valid |-> $past(
      m_cnt_valid && m_cnt_ready, CNT_LATENCY
  ) && frer_busy);

  a_cnt_one_request :
  assert property (@(posedge clk) disable iff (rst)
      m_cnt_valid && m_cnt_ready |=> !m_cnt_valid [*CNT_LATENCY]);

  // shaper commands: always taken, one at a time, each answered after a fixed delay
  localparam int SHP_LATENCY = 4;

  a_shp_command_busy :
  assert property (@(posedge clk) disable iff (rst) shp_cmd_valid |-> cbs_busy);

  a_shp_one_command :
  assert property (@(posedge clk) disable iff (rst)
      shp_cmd_valid |=> !shp_cmd_valid [*SHP_LATENCY]);

  a_shp_answer :
  assert property (@(posedge clk) disable iff (rst) shp_cmd_valid |-> ##SHP_LATENCY shp_rsp_valid);

  a_shp_answer_requested :
  assert property (@(posedge clk) disable iff (rst) shp_rsp_valid |-> $past(
      shp_cmd_valid, SHP_LATENCY
  ) && cbs_busy);

  // host charge report, one cycle behind the beats on m_axis
  localparam int CHG_W = `OL_CHG_W;
  wire [CHG_W-1:0] charge = tx_charge[CHG_W-1:0];
  wire charge_busy = charge[`OL_CHG_BUSY];
  wire charge_done = charge[`OL_CHG_DONE];
  wire [`OL_CHG_BYTES_W-1:0] charge_bytes = charge[`OL_CHG_BYTES];
  wire [`OL_QUEUE_W-1:0] charge_queue = charge[`OL_CHG_QUEUE];
  wire m_beat = m_axis_tvalid && m_axis_tready;

  a_charge_one_channel :
  assert property (@(posedge clk) disable iff (rst)
      tx_charge[2*CHG_W-1:CHG_W] == '0 && !charge[`OL_CHG_HELD]);

  logic [`OL_CHG_BYTES_W-1:0] beat_charge;

  always_comb beat_charge = $countones(m_axis_tkeep) + (m_axis_tlast ? `OL_CHG_OVERHEAD : 0);

  a_charge_bytes :
  assert property (@(posedge clk) disable iff (rst) m_beat |=> charge_bytes == $past(beat_charge));

  a_charge_idle :
  assert property (@(posedge clk) disable iff (rst) !m_beat |=> charge_bytes == 0 && !charge_done);

  a_charge_done :
  assert property (@(posedge clk) disable iff (rst) m_beat |=> charge_busy && charge_done == $past(
      m_axis_tlast
  ));

  a_charge_busy :
  assert property (@(posedge clk) disable iff (rst)
      charge_busy && !charge_done |=> charge_busy && $stable(
      charge_queue
  ));

  a_charge_starts_with_beat :
  assert property (@(posedge clk) disable iff (rst) $rose(charge_busy) |-> $past(m_beat));

  // host streams
  m_s_axis_held :
  assume property (@(posedge clk) disable iff (rst)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  a_s_axis_ready :
  assert property (@(posedge clk) disable iff (rst) s_axis_tready |-> ready);

  a_m_axis_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  a_m_axis_keep :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid |-> m_axis_tkeep != 8'd0 && (m_axis_tkeep & (m_axis_tkeep + 8'd1)) == 8'd0
      && (m_axis_tlast || m_axis_tkeep == 8'hFF));

  reg [PACE_WINDOW-1:0] beat_history_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_history_reg <= {PACE_WINDOW{1'b0}};
    end else begin
      beat_history_reg <= {beat_history_reg[PACE_WINDOW-2:0], s_axis_tvalid && s_axis_tready};
    end
  end

  a_host_pacing :
  assert property (@(posedge clk) disable iff (rst) $countones(beat_history_reg) <= PACE_BEATS);

  // framer words and records
  a_dw_full_words :
  assert property (@(posedge clk) disable iff (rst)
      m_dw_valid && !m_dw[69] |-> m_dw[67:64] == 4'd8);

  a_hdr_fifo_room :
  assert property (@(posedge clk) disable iff (rst) hdr_push |-> hdr_space);

  a_tag_fifo_room :
  assert property (@(posedge clk) disable iff (rst) tag_push |-> tag_space);

  // table commands
  a_fdb_cmd_held :
  assert property (@(posedge clk) disable iff (rst)
      fdb_cmd_valid && !fdb_cmd_ready |=> fdb_cmd_valid && $stable(
      fdb_cmd_payload
  ));

  a_st_cmd_held :
  assert property (@(posedge clk) disable iff (rst)
      st_cmd_valid && !st_cmd_ready |=> st_cmd_valid && $stable(
      st_cmd_payload
  ));

  // mac merge registers: a register model fed from the bus
  localparam int LINE = `OL_LINE_PORTS;
  localparam int MM_COUNTERS = 9;
  localparam logic [31:0] MM_CTRL_RESET = 32'h28AA0300;
  localparam logic [31:0] MM_CTRL_MASK = 32'hFFFF073F;

  logic [31:0] mm_ctrl[LINE];
  logic [7:0] mm_pre[LINE];
  logic [31:0] mm_count[LINE][MM_COUNTERS];
  logic [15:0] aw_addr_seen;
  logic [31:0] w_data_seen;
  logic [3:0] w_strb_seen;
  logic bvalid_last;
  logic [15:0] ar_addr_seen;
  logic read_mm;
  logic [31:0] read_expect;
  logic read_status;
  int read_port;
  logic ar_take_last;

  // event of counter k (offset 0x10 + 4k) of port p
  function automatic logic mm_event(int p, int k);
    logic [`OL_RXEV_W-1:0] rx = rx_event[`OL_RXEV_W*p+:`OL_RXEV_W];
    logic [`OL_TXEV_W-1:0] tx = tx_event[`OL_TXEV_W*p+:`OL_TXEV_W];
    case (k)
      0: return rx[`OL_RXEV_ASSY_ERR];
      1: return rx[`OL_RXEV_SMD_ERR];
      2: return rx[`OL_RXEV_ASSY_OK];
      3: return rx[`OL_RXEV_FRAG];
      4: return tx[`OL_TXEV_FRAG];
      5: return tx[`OL_TXEV_HOLD];
      6: return rx[`OL_RXEV_MM_DROP];
      7: return tx[`OL_TXEV_MM_DROP];
      default: return tx[`OL_TXEV_UNDERRUN];
    endcase
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] data,
                                               logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < LINE; p++) begin
        mm_ctrl[p] = MM_CTRL_RESET;
        mm_pre[p]  = '0;
        for (int k = 0; k < MM_COUNTERS; k++) mm_count[p][k] = '0;
      end
      bvalid_last <= 1'b0;
      ar_take_last <= 1'b0;
      read_mm <= 1'b0;
    end else begin
      bvalid_last  <= s_axil_bvalid;
      ar_take_last <= s_axil_arvalid && s_axil_arready;
      if (s_axil_awvalid && s_axil_awready) aw_addr_seen <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        w_data_seen <= s_axil_wdata;
        w_strb_seen <= s_axil_wstrb;
      end

      // a write has taken effect when its response rises
      if (s_axil_bvalid && !bvalid_last && aw_addr_seen[15:9] == 7'h04) begin
        automatic int p = int'(aw_addr_seen[8:6]);
        if (aw_addr_seen[5:2] == 4'h0)
          mm_ctrl[p] = strobe_merge(mm_ctrl[p], w_data_seen, w_strb_seen) & MM_CTRL_MASK;
        if (aw_addr_seen[5:2] == 4'h1)
          mm_pre[p] = 8'(strobe_merge(32'(mm_pre[p]), w_data_seen, w_strb_seen));
      end

      // the read samples counters without the increments of its own cycle
      if (s_axil_arvalid && s_axil_arready) begin
        automatic int p = int'(s_axil_araddr[8:6]);
        automatic int w = int'(s_axil_araddr[5:2]);
        ar_addr_seen <= s_axil_araddr;
        read_mm <= s_axil_araddr[15:9] == 7'h04;
        read_port <= p;
        read_status <= s_axil_araddr[15:9] == 7'h04 && w < 3;
        if (w >= 4 && w <= 12) read_expect <= mm_count[p][w-4];
        else read_expect <= '0;
      end

      // registers are sampled a cycle after the address is taken
      if (ar_take_last && read_status) begin
        case (ar_addr_seen[5:2])
          4'h0: read_expect <= mm_ctrl[read_port];
          4'h1: read_expect <= {24'd0, mm_pre[read_port]};
          default:
          read_expect <= {{(32 - `OL_MMST_W) {1'b0}}, mm_status[`OL_MMST_W*read_port+:`OL_MMST_W]};
        endcase
      end
      if (s_axil_rvalid && s_axil_rready) read_mm <= 1'b0;
      for (int p = 0; p < LINE; p++)
      for (int k = 0; k < MM_COUNTERS; k++) mm_count[p][k] = mm_count[p][k] + 32'(mm_event(p, k));

      // configuration outputs follow the registers
      for (int p = 0; p < LINE; p++) begin
        automatic logic [`OL_MMCFG_W-1:0] c = cfg_mm[`OL_MMCFG_W*p+:`OL_MMCFG_W];
        a_mm_cfg :
        assert (c[`OL_MMCFG_TX_EN] == mm_ctrl[p][0] && c[`OL_MMCFG_RX_EN] == mm_ctrl[p][1] &&
                c[`OL_MMCFG_VERIFY_DIS] == mm_ctrl[p][2] && c[`OL_MMCFG_HOLD] == mm_ctrl[p][3] &&
                c[`OL_MMCFG_ADD_FRAG] == mm_ctrl[p][5:4] && c[`OL_MMCFG_VLIMIT] == mm_ctrl[p][10:8] &&
                c[`OL_MMCFG_VTIME] == mm_ctrl[p][31:16] &&
                cfg_pre_mask[`OL_CLASSES*p+:`OL_CLASSES] == mm_pre[p])
        else
          $error(
              "ol_csr: port %0d mac merge configuration %h, pre mask %h, registers %h %h",
              p,
              c,
              cfg_pre_mask[`OL_CLASSES*p+:`OL_CLASSES],
              mm_ctrl[p],
              mm_pre[p]
          );
      end
    end
  end

  // every cause from the block's inputs, and the clear applied where bvalid rises
  logic [`OL_LINE_PORTS-1:0] link_last;
  logic [`OL_LINE_PORTS-1:0] verify_event;
  logic [5:0] irq_cause;
  logic [5:0] irq_clear;
  logic irq_write_seen;

  always_comb begin
    for (int p = 0; p < `OL_LINE_PORTS; p++)
    verify_event[p] = tx_event[`OL_TXEV_W*p+`OL_TXEV_VERIFY_CHG];
  end

  always @(posedge clk) link_last <= link_up;

  assign irq_cause = {
    |adm_prot_event,
    |frer_irq_event,
    |underrun_event,
    |verify_event,
    learn_fail_count != '0,
    link_up != link_last
  };

  // the clear of the write whose bvalid rises in this cycle
  assign irq_write_seen = s_axil_bvalid && !bvalid_last && aw_addr_seen[15:2] == 14'h0002;
  assign irq_clear = irq_write_seen ? (w_data_seen[5:0] & {6{w_strb_seen[0]}}) : '0;

  a_irq_update :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> irq_status == (($past(
      irq_status
  ) & ~irq_clear) | $past(
      irq_cause
  )));

  // a cause in the cycle of its clear keeps the bit
  a_irq_cause_at_clear :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && ((irq_clear & $past(
      irq_cause
  )) != '0) |-> ((irq_status & irq_clear & $past(
      irq_cause
  )) == (irq_clear & $past(
      irq_cause
  ))));

  // every lost learn of a cycle is counted, also several at once
  a_learn_fail_count :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      rst, 2
  ) |-> learn_fail == $past(
      learn_fail
  ) + 32'($past(
      learn_fail_count, 2
  )));

  c_learn_fail_several :
  cover property (@(posedge clk) disable iff (rst) learn_fail_count > 1);

  c_irq_cause_at_clear :
  cover property (@(posedge clk) disable iff (rst) (irq_clear & $past(irq_cause)) != '0);

  c_irq_cleared :
  cover property (@(posedge clk) disable iff (rst) (irq_clear & $past(
      irq_status
  ) & ~irq_status) != '0);

  // port statistics: a model of every count from the unit reports, read on the bus
  localparam int PORTS = `OL_PORTS;
  localparam int STAT_COUNTERS = 8;

  logic [63:0] stat_rx_bytes[PORTS];
  logic [63:0] stat_tx_bytes[PORTS];
  logic [31:0] stat_rx_latch[PORTS];
  logic [31:0] stat_tx_latch[PORTS];
  logic [31:0] stat_count[PORTS][STAT_COUNTERS];
  logic read_stats;
  logic [31:0] stats_expect;

  // reports of port p, from the line ports or the host framer and deframer
  function automatic logic [`OL_RXEV_W-1:0] rx_report(int p);
    logic [`OL_RXEV_W-1:0] rx = '0;
    if (p < `OL_LINE_PORTS) return rx_event[`OL_RXEV_W*p+:`OL_RXEV_W];
    rx[`OL_RXEV_DROP:0] = host_rx_event;
    rx[`OL_RXEV_CAUSE] = host_rx_cause;
    rx[`OL_RXEV_LEN] = host_rx_bytes;
    return rx;
  endfunction

  function automatic logic [`OL_TXEV_W-1:0] tx_report(int p);
    logic [`OL_TXEV_W-1:0] tx = '0;
    if (p < `OL_LINE_PORTS) return tx_event[`OL_TXEV_W*p+:`OL_TXEV_W];
    tx[`OL_TXEV_FRAME] = host_tx_event;
    tx[`OL_TXEV_LEN]   = host_tx_bytes;
    return tx;
  endfunction

  // event of counter k (offset 0x10 + 4k) of port p
  function automatic logic stat_event(int p, int k);
    logic [`OL_RXEV_W-1:0] rx = rx_report(p);
    logic drop = rx[`OL_RXEV_DROP];
    logic [`OL_RXDROP_W-1:0] cause = rx[`OL_RXEV_CAUSE];
    logic [`OL_ADMK_W-1:0] kind = adm_drop_kind[`OL_ADMK_W*p+:`OL_ADMK_W];
    case (k)
      0: return drop && cause == `OL_RXDROP_DIS;
      1: return drop && cause == `OL_RXDROP_FULL;
      2: return drop && cause != `OL_RXDROP_DIS && cause != `OL_RXDROP_FULL;
      3: return adm_drop_event[p] && kind == `OL_ADMK_LINK;
      4: return adm_drop_event[p] && kind == `OL_ADMK_DESC;
      5: return adm_drop_event[p] && kind == `OL_ADMK_CELL;
      6: return adm_drop_event[p] && kind == `OL_ADMK_LIMIT;
      default: return flush_event[p];
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < PORTS; p++) begin
        stat_rx_bytes[p] = '0;
        stat_tx_bytes[p] = '0;
        stat_rx_latch[p] = '0;
        stat_tx_latch[p] = '0;
        for (int k = 0; k < STAT_COUNTERS; k++) stat_count[p][k] = '0;
      end
      read_stats <= 1'b0;
    end else begin
      // a read takes the counts of the cycles before its address handshake
      if (s_axil_arvalid && s_axil_arready) begin
        automatic int p = int'(s_axil_araddr[9:6]);
        automatic int w = int'(s_axil_araddr[5:2]);
        read_stats   <= s_axil_araddr[15:10] == 6'h04;
        stats_expect <= '0;
        if (s_axil_araddr[15:10] == 6'h04 && p < PORTS) begin
          case (w)
            0: begin
              stats_expect <= stat_rx_bytes[p][31:0];
              stat_rx_latch[p] = stat_rx_bytes[p][63:32];
            end
            1: stats_expect <= stat_rx_latch[p];
            2: begin
              stats_expect <= stat_tx_bytes[p][31:0];
              stat_tx_latch[p] = stat_tx_bytes[p][63:32];
            end
            3: stats_expect <= stat_tx_latch[p];
            default: if (w < 4 + STAT_COUNTERS) stats_expect <= stat_count[p][w-4];
          endcase
        end
      end
      if (s_axil_rvalid && s_axil_rready) read_stats <= 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        automatic logic [`OL_RXEV_W-1:0] rx = rx_report(p);
        automatic logic [`OL_TXEV_W-1:0] tx = tx_report(p);
        if (rx[`OL_RXEV_GOOD]) stat_rx_bytes[p] = stat_rx_bytes[p] + 64'(rx[`OL_RXEV_LEN]);
        if (tx[`OL_TXEV_FRAME]) stat_tx_bytes[p] = stat_tx_bytes[p] + 64'(tx[`OL_TXEV_LEN]);
        for (int k = 0; k < STAT_COUNTERS; k++)
        stat_count[p][k] = stat_count[p][k] + 32'(stat_event(p, k));
      end
    end
  end

  a_stats_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && read_stats |->
      s_axil_rdata == stats_expect);

  c_stats_high_read :
  cover property (@(posedge clk) disable iff (rst) s_axil_rvalid && read_stats && s_axil_rdata != 0 &&
      ar_addr_seen[15:10] == 6'h04 && ar_addr_seen[5:2] inside {4'h1, 4'h3});

  // line ports report one of the three drop causes
  logic [`OL_LINE_PORTS-1:0] drop_cause_unknown;

  always_comb begin
    for (int p = 0; p < `OL_LINE_PORTS; p++) begin
      automatic logic [`OL_RXEV_W-1:0] rx = rx_report(p);
      drop_cause_unknown[p] = rx[`OL_RXEV_DROP] && rx[`OL_RXEV_CAUSE] == 2'd3;
    end
  end

  a_drop_cause_known :
  assert property (@(posedge clk) disable iff (rst) drop_cause_unknown == '0);

  // port flush: set by a write of PORT_CMD, held until the done strobe
  logic [PORTS-1:0] flush_write;

  always_comb begin
    for (int p = 0; p < PORTS; p++)
    flush_write[p] = s_axil_bvalid && !bvalid_last && aw_addr_seen[15:2] == 14'(('h100 + 'h40 * p + 'h1C) >> 2)
        && w_strb_seen[0] && w_data_seen[0];
  end

  a_flush_start :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> ((flush_write & ~$past(
      cfg_flush
  )) & ~cfg_flush) == '0);

  a_flush_only_by_write :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> (cfg_flush & ~$past(
      cfg_flush
  ) & ~flush_write) == '0);

  a_flush_held :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> (($past(
      cfg_flush
  ) & ~$past(
      flush_done
  )) & ~cfg_flush) == '0);

  a_flush_ends :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> ($past(
      cfg_flush
  ) & $past(
      flush_done
  ) & cfg_flush) == '0);

  a_flush_done_while_flushing :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> (flush_done & ~(cfg_flush & $past(
      cfg_flush
  ))) == '0);

  c_flush_write_while_running :
  cover property (@(posedge clk) disable iff (rst) (flush_write & $past(cfg_flush)) != '0);

  a_mm_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && read_mm |->
      s_axil_rdata == read_expect);

  c_cnt_answer :
  cover property (@(posedge clk) disable iff (rst) s_cnt_valid);

  c_shp_answer :
  cover property (@(posedge clk) disable iff (rst) shp_rsp_valid);

  c_charge_done :
  cover property (@(posedge clk) disable iff (rst) charge_done);

  c_mm_counter_read :
  cover property (@(posedge clk) disable iff (rst) s_axil_rvalid && read_mm && s_axil_rdata != 0 &&
      ar_addr_seen[5:2] >= 4);

endmodule

module ol_csr_counters_chk #(
    parameter int COUNTERS = 8
) (
    input                   clk,
    input                   rst,
    input [   COUNTERS-1:0] events,
    input [COUNTERS*32-1:0] count
);

  // every event of cycle t is in the count from cycle t+2, one each, wrapping
  for (genvar k = 0; k < COUNTERS; k++) begin : g_count
    a_no_lost_increment :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) && !$past(
        rst, 2
    ) |-> count[32*k+:32] == $past(
        count[32*k+:32]
    ) + 32'($past(
        events[k], 2
    )));
  end

  c_wrap :
  cover property (@(posedge clk) disable iff (rst) count[31:0] == 32'd0 && $past(
      count[31:0]
  ) != 32'd0);

endmodule

module ol_csr_bytes_chk (
    input                 clk,
    input                 rst,
    input                 add,
    input [`OL_LEN_W-1:0] len,
    input [         31:0] lo,
    input                 carry,
    input [         31:0] hi,
    input [         31:0] hi_now
);

  // the count is the high half plus the pending carry, then the low half
  wire [63:0] count = {hi + 32'(carry), lo};

  a_no_lost_bytes :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> count == $past(
      count
  ) + 64'($past(
      add
  ) ? $past(
      len
  ) : '0));

  a_high_exact :
  assert property (@(posedge clk) disable iff (rst) hi_now == count[63:32]);

  c_carry :
  cover property (@(posedge clk) disable iff (rst) carry);

endmodule
