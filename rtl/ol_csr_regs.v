`include "ol_defs.vh"

module ol_csr_regs (
    input                                 clk,
    input                                 rst,
    input  [                        15:0] s_axil_awaddr,
    input                                 s_axil_awvalid,
    output                                s_axil_awready,
    input  [                        31:0] s_axil_wdata,
    input  [                         3:0] s_axil_wstrb,
    input                                 s_axil_wvalid,
    output                                s_axil_wready,
    output [                         1:0] s_axil_bresp,
    output                                s_axil_bvalid,
    input                                 s_axil_bready,
    input  [                        15:0] s_axil_araddr,
    input                                 s_axil_arvalid,
    output                                s_axil_arready,
    output [                        31:0] s_axil_rdata,
    output [                         1:0] s_axil_rresp,
    output                                s_axil_rvalid,
    input                                 s_axil_rready,
    output                                irq,
    input                                 ready,
    input  [          `OL_LINE_PORTS-1:0] link_up,
    input  [          `OL_CELL_CNT_W-1:0] free_cells,
    input  [             `OL_LFAIL_W-1:0] learn_fail_count,
    input                                 verify_change,
    input                                 underrun_cause,
    input                                 frer_cause,
    input                                 protected_drop_cause,
    output [              `OL_PORT_W-1:0] cnt_rd_port,
    output [                         2:0] cnt_rd_index,
    input  [                        31:0] cnt_rd_data,
    output [                         3:0] page_wr_offset,
    output [                        31:0] page_wr_data,
    output [                        31:0] page_wr_mask,
    output [                         3:0] page_rd_offset,
    output                                page_rd_sample,
    output                                mm_wr_en,
    output [                         2:0] mm_wr_port,
    output [                         2:0] mm_rd_port,
    input  [                        31:0] mm_rd_data,
    output                                frer_wr_en,
    input  [                        31:0] frer_rd_data,
    output                                cbs_wr_en,
    input  [                        31:0] cbs_rd_data,
    output [              `OL_PORT_W-1:0] stats_rd_port,
    output                                stats_rd_sample,
    input  [                        31:0] stats_rd_data,
    output [               `OL_PORTS-1:0] cfg_flush,
    input  [               `OL_PORTS-1:0] flush_done,
    output [               `OL_PORTS-1:0] cfg_rx_en,
    output [               `OL_PORTS-1:0] cfg_tx_en,
    output [               `OL_PORTS-1:0] cfg_ct_en,
    output [               `OL_PORTS-1:0] cfg_learn_en,
    output [    `OL_PORTS*`OL_RATE_W-1:0] cfg_rate,
    output [     `OL_PORTS*`OL_VID_W-1:0] cfg_pvid,
    output [     `OL_PORTS*`OL_PCP_W-1:0] cfg_pcp,
    output [ `OL_PORTS*`OL_PCP_MAP_W-1:0] cfg_pcp_map,
    output [     `OL_PORTS*`OL_PORTS-1:0] cfg_flood,
    output [     `OL_PORTS*`OL_LEN_W-1:0] cfg_max_len,
    output [`OL_PORTS*`OL_CELL_CNT_W-1:0] cfg_be_limit,
    output [                        15:0] cfg_age_period,
    output [          `OL_CELL_CNT_W-1:0] cfg_cell_reserve,
    output [          `OL_DESC_IDX_W-1:0] cfg_desc_reserve,
    output                                st_cmd_valid,
    input                                 st_cmd_ready,
    output                                st_cmd_write,
    output [            `OL_STREAM_W-1:0] st_cmd_index,
    output [              `OL_SKEY_W-1:0] st_cmd_key,
    output [              `OL_SCFG_W-1:0] st_cmd_cfg,
    input                                 st_rsp_valid,
    input  [              `OL_SKEY_W-1:0] st_rsp_key,
    input  [              `OL_SCFG_W-1:0] st_rsp_cfg,
    output                                fdb_cmd_valid,
    input                                 fdb_cmd_ready,
    output [            `OL_FDB_OP_W-1:0] fdb_cmd_op,
    output [               `OL_MAC_W-1:0] fdb_cmd_mac,
    output [               `OL_VID_W-1:0] fdb_cmd_vid,
    output [              `OL_PORT_W-1:0] fdb_cmd_port,
    output                                fdb_cmd_static,
    input                                 fdb_rsp_valid,
    input  [           `OL_FDB_RES_W-1:0] fdb_rsp_result,
    input  [              `OL_PORT_W-1:0] fdb_rsp_port,
    input                                 fdb_rsp_static
);

  localparam PORTS = `OL_PORTS;
  localparam IRQ_W = 6;
  localparam [31:0] ID_VALUE = 32'h4F4C0100;
  localparam [1:0] RESP_OKAY = 2'b00;

  // global word indices (address bits 7:2, page 0)
  localparam [5:0] A_ID = 6'h00;
  localparam [5:0] A_STATUS = 6'h01;
  localparam [5:0] A_IRQ_STATUS = 6'h02;
  localparam [5:0] A_IRQ_ENABLE = 6'h03;
  localparam [5:0] A_AGE_PERIOD = 6'h04;
  localparam [5:0] A_CELL_RESERVE = 6'h05;
  localparam [5:0] A_DESC_RESERVE = 6'h06;
  localparam [5:0] A_LEARN_FAIL = 6'h07;
  localparam [5:0] A_FREE_CELLS = 6'h08;
  localparam [5:0] A_FDB_MAC_LO = 6'h10;
  localparam [5:0] A_FDB_MAC_HI = 6'h11;
  localparam [5:0] A_FDB_DATA = 6'h12;
  localparam [5:0] A_FDB_CMD = 6'h13;
  localparam [5:0] A_ST_INDEX = 6'h20;
  localparam [5:0] A_ST_DA_LO = 6'h21;
  localparam [5:0] A_ST_DA_HI = 6'h22;
  localparam [5:0] A_ST_CFG0 = 6'h23;
  localparam [5:0] A_ST_CFG1 = 6'h24;
  localparam [5:0] A_ST_CMD = 6'h25;

  // port word offsets (address bits 5:2)
  localparam [3:0] P_CTRL = 4'h0;
  localparam [3:0] P_VLAN = 4'h1;
  localparam [3:0] P_PCP_MAP = 4'h2;
  localparam [3:0] P_FLOOD = 4'h3;
  localparam [3:0] P_MAX_LEN = 4'h4;
  localparam [3:0] P_BE_LIMIT = 4'h5;
  localparam [3:0] P_STATUS = 4'h6;
  localparam [3:0] P_CMD = 4'h7;
  localparam [3:0] PORT_PAGE_FIRST = 4'h4;
  localparam [3:0] PORT_PAGE_LAST = 4'hC;

  // mac merge pages of the line ports, 0x0800 to 0x09FF
  localparam [6:0] MM_PAGE = 7'h04;

  // stream recovery counters at 0x0A00 and shapers at 0x0C00, 16 words each
  localparam [9:0] FRER_PAGE = 10'h028;
  localparam [9:0] CBS_PAGE = 10'h030;

  // port statistics at 0x1000, 16 words a port
  localparam [5:0] STATS_PAGE = 6'h04;

  // reset values
  localparam [5:0] CTRL_RESET = 6'h2F;
  localparam [14:0] VLAN_RESET = 15'h0001;
  localparam [23:0] PCP_MAP_RESET = 24'hFAC688;
  localparam [8:0] FLOOD_RESET = 9'h1FF;
  localparam [13:0] MAX_LEN_RESET = 14'd1522;
  localparam [12:0] BE_LIMIT_RESET = 13'd1024;
  localparam [12:0] CELL_RESERVE_RESET = 13'd512;
  localparam [10:0] DESC_RESERVE_RESET = 11'd64;

  // read pipeline steps
  localparam READ_STEPS = 3;


  // write channel
  reg         aw_have_reg;
  reg  [15:2] aw_addr_reg;
  reg         w_have_reg;
  reg  [31:0] w_data_reg;
  reg  [ 3:0] w_strb_reg;
  reg         bvalid_reg;

  wire        aw_take = s_axil_awvalid && s_axil_awready;
  wire        w_take = s_axil_wvalid && s_axil_wready;
  wire        wr_en = aw_have_reg && w_have_reg && !bvalid_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_have_reg <= 1'b0;
      w_have_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_have_reg <= 1'b1;
      end else if (wr_en) begin
        aw_have_reg <= 1'b0;
      end
      if (w_take) begin
        w_have_reg <= 1'b1;
      end else if (wr_en) begin
        w_have_reg <= 1'b0;
      end
      if (wr_en) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr[15:2];
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  assign s_axil_awready = !rst && !aw_have_reg && !bvalid_reg;
  assign s_axil_wready  = !rst && !w_have_reg && !bvalid_reg;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = RESP_OKAY;

  // write decode
  // byte strobes as a bit mask
  wire [31:0] w_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };

  wire wr_global = wr_en && (aw_addr_reg[15:8] == 8'd0);
  wire [5:0] wr_word = aw_addr_reg[7:2];
  wire [3:0] wr_page = aw_addr_reg[9:6];
  wire       wr_port_any = wr_en && (aw_addr_reg[15:10] == 6'd0) && (wr_page >= PORT_PAGE_FIRST)
      && (wr_page <= PORT_PAGE_LAST);
  wire [3:0] wr_port = wr_page - PORT_PAGE_FIRST;
  wire [3:0] wr_offset = aw_addr_reg[5:2];

  assign page_wr_offset = aw_addr_reg[5:2];
  assign page_wr_data = w_data_reg;
  assign page_wr_mask = w_mask;
  assign mm_wr_en = wr_en && (aw_addr_reg[15:9] == MM_PAGE);
  assign mm_wr_port = aw_addr_reg[8:6];
  assign frer_wr_en = wr_en && (aw_addr_reg[15:6] == FRER_PAGE);
  assign cbs_wr_en = wr_en && (aw_addr_reg[15:6] == CBS_PAGE);

  // global registers
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [15:0] age_period_reg;
  reg [12:0] cell_reserve_reg;
  reg [10:0] desc_reserve_reg;
  reg [31:0] learn_fail_reg;
  reg [`OL_LFAIL_W-1:0] learn_fail_count_reg;
  reg [`OL_LINE_PORTS-1:0] link_prev_reg;

  wire [IRQ_W-1:0] wr_irq_clear = w_data_reg[IRQ_W-1:0] & w_mask[IRQ_W-1:0];
  wire [IRQ_W-1:0] irq_cause;

  always @(posedge clk) begin
    link_prev_reg <= link_up;
  end

  assign irq_cause = {
    protected_drop_cause,
    frer_cause,
    underrun_cause,
    verify_change,
    |learn_fail_count,
    |(link_up ^ link_prev_reg)
  };

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      age_period_reg <= 16'd0;
      cell_reserve_reg <= CELL_RESERVE_RESET;
      desc_reserve_reg <= DESC_RESERVE_RESET;
      learn_fail_reg <= 32'd0;
      learn_fail_count_reg <= {`OL_LFAIL_W{1'b0}};
    end else begin
      // a cause in the cycle of its clear stays set
      if (wr_global && wr_word == A_IRQ_STATUS) begin
        irq_status_reg <= (irq_status_reg & ~wr_irq_clear) | irq_cause;
      end else begin
        irq_status_reg <= irq_status_reg | irq_cause;
      end
      if (wr_global && wr_word == A_IRQ_ENABLE) begin
        irq_enable_reg <= (irq_enable_reg & ~w_mask[IRQ_W-1:0]) | (w_data_reg[IRQ_W-1:0] & w_mask[IRQ_W-1:0]);
      end
      if (wr_global && wr_word == A_AGE_PERIOD) begin
        age_period_reg <= (age_period_reg & ~w_mask[15:0]) | (w_data_reg[15:0] & w_mask[15:0]);
      end
      if (wr_global && wr_word == A_CELL_RESERVE) begin
        cell_reserve_reg <= (cell_reserve_reg & ~w_mask[12:0]) | (w_data_reg[12:0] & w_mask[12:0]);
      end
      if (wr_global && wr_word == A_DESC_RESERVE) begin
        desc_reserve_reg <= (desc_reserve_reg & ~w_mask[10:0]) | (w_data_reg[10:0] & w_mask[10:0]);
      end
      // registered once, as the other counter events
      learn_fail_count_reg <= learn_fail_count;
      learn_fail_reg <= learn_fail_reg + {{(32 - `OL_LFAIL_W) {1'b0}}, learn_fail_count_reg};
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // fdb access
  reg [31:0] fdb_mac_lo_reg;
  reg [27:0] fdb_mac_hi_reg;
  reg [3:0] fdb_port_reg;
  reg fdb_static_reg;
  reg fdb_valid_reg;
  reg fdb_busy_reg;
  reg [1:0] fdb_result_reg;
  reg fdb_cmd_valid_reg;
  reg [1:0] fdb_cmd_op_reg;
  reg [47:0] fdb_cmd_mac_reg;
  reg [11:0] fdb_cmd_vid_reg;
  reg [3:0] fdb_cmd_port_reg;
  reg fdb_cmd_static_reg;

  wire        fdb_start = wr_global && wr_word == A_FDB_CMD && w_strb_reg[0]
      && (w_data_reg[1:0] != 2'd0) && !fdb_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      fdb_mac_lo_reg    <= 32'd0;
      fdb_mac_hi_reg    <= 28'd0;
      fdb_port_reg      <= 4'd0;
      fdb_static_reg    <= 1'b0;
      fdb_valid_reg     <= 1'b0;
      fdb_busy_reg      <= 1'b0;
      fdb_result_reg    <= `OL_FDB_RES_DONE;
      fdb_cmd_valid_reg <= 1'b0;
    end else begin
      if (wr_global && wr_word == A_FDB_MAC_LO) begin
        fdb_mac_lo_reg <= (fdb_mac_lo_reg & ~w_mask) | (w_data_reg & w_mask);
      end
      if (wr_global && wr_word == A_FDB_MAC_HI) begin
        fdb_mac_hi_reg <= (fdb_mac_hi_reg & ~w_mask[27:0]) | (w_data_reg[27:0] & w_mask[27:0]);
      end
      if (fdb_start) begin
        fdb_busy_reg      <= 1'b1;
        fdb_cmd_valid_reg <= 1'b1;
      end else begin
        if (fdb_cmd_valid && fdb_cmd_ready) begin
          fdb_cmd_valid_reg <= 1'b0;
        end
        if (fdb_rsp_valid) begin
          fdb_busy_reg   <= 1'b0;
          fdb_result_reg <= fdb_rsp_result;
        end
      end
      // a host write to FDB_DATA in the cycle of a lookup answer wins
      if (wr_global && wr_word == A_FDB_DATA) begin
        fdb_port_reg   <= (fdb_port_reg & ~w_mask[3:0]) | (w_data_reg[3:0] & w_mask[3:0]);
        fdb_static_reg <= w_mask[8] ? w_data_reg[8] : fdb_static_reg;
        fdb_valid_reg  <= w_mask[9] ? w_data_reg[9] : fdb_valid_reg;
      end else if (fdb_rsp_valid && fdb_cmd_op_reg == `OL_FDB_OP_LOOKUP) begin
        fdb_port_reg   <= fdb_rsp_port;
        fdb_static_reg <= fdb_rsp_static;
        fdb_valid_reg  <= (fdb_rsp_result == `OL_FDB_RES_DONE);
      end
    end
  end

  always @(posedge clk) begin
    if (fdb_start) begin
      fdb_cmd_op_reg     <= w_data_reg[1:0];
      fdb_cmd_mac_reg    <= {fdb_mac_hi_reg[15:0], fdb_mac_lo_reg};
      fdb_cmd_vid_reg    <= fdb_mac_hi_reg[27:16];
      fdb_cmd_port_reg   <= fdb_port_reg;
      fdb_cmd_static_reg <= fdb_static_reg;
    end
  end

  assign fdb_cmd_valid = fdb_cmd_valid_reg;
  assign fdb_cmd_op = fdb_cmd_op_reg;
  assign fdb_cmd_mac = fdb_cmd_mac_reg;
  assign fdb_cmd_vid = fdb_cmd_vid_reg;
  assign fdb_cmd_port = fdb_cmd_port_reg;
  assign fdb_cmd_static = fdb_cmd_static_reg;

  // stream table access
  reg [7:0] st_index_reg;
  reg [31:0] st_da_lo_reg;
  reg [15:0] st_da_hi_reg;
  reg [11:0] st_vid_reg;
  reg st_valid_reg;
  reg [28:0] st_cfg0_reg;
  reg [`OL_HIST_W-1:0] st_hist_reg;
  reg [`OL_SEQ_W-1:0] st_reset_time_reg;
  reg st_busy_reg;
  reg st_cmd_valid_reg;
  reg st_cmd_write_reg;
  reg [7:0] st_cmd_index_reg;
  reg [`OL_SKEY_W-1:0] st_cmd_key_reg;
  reg [`OL_SCFG_W-1:0] st_cmd_cfg_reg;

  wire        st_start = wr_global && wr_word == A_ST_CMD && w_strb_reg[0]
      && (w_data_reg[1:0] != 2'd0) && !st_busy_reg;
  wire st_take = st_cmd_valid_reg && st_cmd_ready;

  // staged entry as a configuration word
  reg [`OL_SCFG_W-1:0] st_cfg_word;

  always @(*) begin
    st_cfg_word = {`OL_SCFG_W{1'b0}};
    st_cfg_word[28:0] = st_cfg0_reg;
    st_cfg_word[`OL_SCFG_HIST] = st_hist_reg;
    st_cfg_word[`OL_SCFG_RESET] = st_reset_time_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      st_index_reg      <= 8'd0;
      st_da_lo_reg      <= 32'd0;
      st_da_hi_reg      <= 16'd0;
      st_vid_reg        <= 12'd0;
      st_valid_reg      <= 1'b0;
      st_cfg0_reg       <= 29'd0;
      st_hist_reg       <= {`OL_HIST_W{1'b0}};
      st_reset_time_reg <= {`OL_SEQ_W{1'b0}};
      st_busy_reg       <= 1'b0;
      st_cmd_valid_reg  <= 1'b0;
      st_cmd_write_reg  <= 1'b0;
    end else begin
      if (st_start) begin
        st_busy_reg      <= 1'b1;
        st_cmd_valid_reg <= 1'b1;
        st_cmd_write_reg <= w_data_reg[0];
      end else begin
        if (st_take) begin
          st_cmd_valid_reg <= 1'b0;
          if (st_cmd_write_reg) begin
            st_busy_reg <= 1'b0;
          end
        end
        if (st_rsp_valid) begin
          st_busy_reg <= 1'b0;
        end
      end
      if (wr_global && wr_word == A_ST_INDEX) begin
        st_index_reg <= (st_index_reg & ~w_mask[7:0]) | (w_data_reg[7:0] & w_mask[7:0]);
      end
      // a host write to a staging register in the cycle of a read answer wins
      if (wr_global && wr_word == A_ST_DA_LO) begin
        st_da_lo_reg <= (st_da_lo_reg & ~w_mask) | (w_data_reg & w_mask);
      end else if (st_rsp_valid) begin
        st_da_lo_reg <= st_rsp_key[31:0];
      end
      if (wr_global && wr_word == A_ST_DA_HI) begin
        st_da_hi_reg <= (st_da_hi_reg & ~w_mask[15:0]) | (w_data_reg[15:0] & w_mask[15:0]);
        st_vid_reg   <= (st_vid_reg & ~w_mask[27:16]) | (w_data_reg[27:16] & w_mask[27:16]);
        st_valid_reg <= w_mask[31] ? w_data_reg[31] : st_valid_reg;
      end else if (st_rsp_valid) begin
        st_da_hi_reg <= st_rsp_key[47:32];
        st_vid_reg   <= st_rsp_key[`OL_SKEY_VID];
        st_valid_reg <= st_rsp_key[`OL_SKEY_VALID];
      end
      if (wr_global && wr_word == A_ST_CFG0) begin
        st_cfg0_reg <= (st_cfg0_reg & ~w_mask[28:0]) | (w_data_reg[28:0] & w_mask[28:0]);
      end else if (st_rsp_valid) begin
        st_cfg0_reg <= st_rsp_cfg[28:0];
      end
      if (wr_global && wr_word == A_ST_CFG1) begin
        st_hist_reg <= (st_hist_reg & ~w_mask[4:0]) | (w_data_reg[4:0] & w_mask[4:0]);
        st_reset_time_reg <= (st_reset_time_reg & ~w_mask[31:16]) | (w_data_reg[31:16] & w_mask[31:16]);
      end else if (st_rsp_valid) begin
        st_hist_reg <= st_rsp_cfg[`OL_SCFG_HIST];
        st_reset_time_reg <= st_rsp_cfg[`OL_SCFG_RESET];
      end
    end
  end

  always @(posedge clk) begin
    if (st_start) begin
      st_cmd_index_reg <= st_index_reg;
      st_cmd_key_reg   <= {st_valid_reg, st_vid_reg, st_da_hi_reg, st_da_lo_reg};
      st_cmd_cfg_reg   <= st_cfg_word;
    end
  end

  assign st_cmd_valid = st_cmd_valid_reg;
  assign st_cmd_write = st_cmd_write_reg;
  assign st_cmd_index = st_cmd_index_reg;
  assign st_cmd_key   = st_cmd_key_reg;
  assign st_cmd_cfg   = st_cmd_cfg_reg;

  // port registers
  reg     [ PORTS*6-1:0] ctrl_reg;
  reg     [PORTS*15-1:0] vlan_reg;
  reg     [PORTS*24-1:0] pcp_map_reg;
  reg     [ PORTS*9-1:0] flood_reg;
  reg     [PORTS*14-1:0] max_len_reg;
  reg     [PORTS*13-1:0] be_limit_reg;
  integer                port;

  always @(posedge clk) begin
    if (rst) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        ctrl_reg[6*port+:6]       <= CTRL_RESET;
        vlan_reg[15*port+:15]     <= VLAN_RESET;
        pcp_map_reg[24*port+:24]  <= PCP_MAP_RESET;
        flood_reg[9*port+:9]      <= FLOOD_RESET;
        max_len_reg[14*port+:14]  <= MAX_LEN_RESET;
        be_limit_reg[13*port+:13] <= BE_LIMIT_RESET;
      end
    end else begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (wr_port_any && {28'd0, wr_port} == port) begin
          case (wr_offset)
            P_CTRL:
            ctrl_reg[6*port+:6] <= (ctrl_reg[6*port+:6] & ~w_mask[5:0]) | (w_data_reg[5:0] & w_mask[5:0]);
            P_VLAN:
            vlan_reg[15*port+:15] <= (vlan_reg[15*port+:15] & ~w_mask[14:0]) | (w_data_reg[14:0] & w_mask[14:0]);
            P_PCP_MAP:
            pcp_map_reg[24*port+:24] <= (pcp_map_reg[24*port+:24] & ~w_mask[23:0]) | (w_data_reg[23:0] & w_mask[23:0]);
            P_FLOOD:
            flood_reg[9*port+:9] <= (flood_reg[9*port+:9] & ~w_mask[8:0]) | (w_data_reg[8:0] & w_mask[8:0]);
            P_MAX_LEN:
            max_len_reg[14*port+:14] <= (max_len_reg[14*port+:14] & ~w_mask[13:0]) | (w_data_reg[13:0] & w_mask[13:0]);
            P_BE_LIMIT:
            be_limit_reg[13*port+:13] <= (be_limit_reg[13*port+:13] & ~w_mask[12:0]) | (w_data_reg[12:0] & w_mask[12:0]);
            default: ;
          endcase
        end
      end
    end
  end

  // port flush, from a write of PORT_CMD to the queue manager's done strobe
  reg [PORTS-1:0] flush_reg;

  always @(posedge clk) begin
    if (rst) begin
      flush_reg <= {PORTS{1'b0}};
    end else begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (flush_reg[port] && flush_done[port]) begin
          flush_reg[port] <= 1'b0;
        end else if (wr_port_any && {28'd0, wr_port} == port && wr_offset == P_CMD && w_mask[0]
            && w_data_reg[0]) begin
          flush_reg[port] <= 1'b1;
        end
      end
    end
  end

  assign cfg_flush = flush_reg;

  // configuration outputs
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_cfg
      assign cfg_rx_en[p] = ctrl_reg[6*p+0];
      assign cfg_tx_en[p] = ctrl_reg[6*p+1];
      assign cfg_rate[`OL_RATE_W*p+:`OL_RATE_W] = ctrl_reg[6*p+2+:2];
      assign cfg_ct_en[p] = ctrl_reg[6*p+4];
      assign cfg_learn_en[p] = ctrl_reg[6*p+5];
      assign cfg_pvid[`OL_VID_W*p+:`OL_VID_W] = vlan_reg[15*p+:12];
      assign cfg_pcp[`OL_PCP_W*p+:`OL_PCP_W] = vlan_reg[15*p+12+:3];
    end
  endgenerate

  assign cfg_pcp_map = pcp_map_reg;
  assign cfg_flood = flood_reg;
  assign cfg_max_len = max_len_reg;
  assign cfg_be_limit = be_limit_reg;
  assign cfg_age_period = age_period_reg;
  assign cfg_cell_reserve = cell_reserve_reg;
  assign cfg_desc_reserve = desc_reserve_reg;

  // read channel, fixed latency
  reg [15:2] ar_addr_reg;
  reg [READ_STEPS-1:0] read_step_reg;
  reg rvalid_reg;
  reg [31:0] rdata_reg;
  reg [31:0] local_rdata_reg;
  reg counter_sel_reg;
  reg mm_sel_reg;
  reg frer_sel_reg;
  reg cbs_sel_reg;
  reg stats_sel_reg;
  reg [31:0] local_rdata;

  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire rd_global = (ar_addr_reg[15:8] == 8'd0);
  wire [5:0] rd_word = ar_addr_reg[7:2];
  wire [3:0] rd_page = ar_addr_reg[9:6];
  wire                   rd_port_any = (ar_addr_reg[15:10] == 6'd0) && (rd_page >= PORT_PAGE_FIRST)
      && (rd_page <= PORT_PAGE_LAST);
  wire [3:0] rd_port = rd_page - PORT_PAGE_FIRST;
  wire [3:0] rd_offset = ar_addr_reg[5:2];
  wire [PORTS-1:0] link_map = {1'b1, link_up};

  // port registers read through a one-hot select, never past the last port
  reg [31:0] port_rdata;

  always @(*) begin
    port_rdata = 32'd0;
    for (port = 0; port < PORTS; port = port + 1) begin
      if ({28'd0, rd_port} == port) begin
        case (rd_offset)
          P_CTRL: port_rdata = {26'd0, ctrl_reg[6*port+:6]};
          P_VLAN: port_rdata = {17'd0, vlan_reg[15*port+:15]};
          P_PCP_MAP: port_rdata = {8'd0, pcp_map_reg[24*port+:24]};
          P_FLOOD: port_rdata = {23'd0, flood_reg[9*port+:9]};
          P_MAX_LEN: port_rdata = {18'd0, max_len_reg[14*port+:14]};
          P_BE_LIMIT: port_rdata = {19'd0, be_limit_reg[13*port+:13]};
          P_STATUS: port_rdata = {31'd0, link_map[port]};
          P_CMD: port_rdata = {31'd0, flush_reg[port]};
          default: port_rdata = 32'd0;
        endcase
      end
    end
  end

  always @(*) begin
    local_rdata = 32'd0;
    if (rd_global) begin
      case (rd_word)
        A_ID: local_rdata = ID_VALUE;
        A_STATUS: local_rdata = {31'd0, ready};
        A_IRQ_STATUS: local_rdata = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
        A_IRQ_ENABLE: local_rdata = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
        A_AGE_PERIOD: local_rdata = {16'd0, age_period_reg};
        A_CELL_RESERVE: local_rdata = {19'd0, cell_reserve_reg};
        A_DESC_RESERVE: local_rdata = {21'd0, desc_reserve_reg};
        A_LEARN_FAIL: local_rdata = learn_fail_reg;
        A_FREE_CELLS: local_rdata = {19'd0, free_cells};
        A_FDB_MAC_LO: local_rdata = fdb_mac_lo_reg;
        A_FDB_MAC_HI: local_rdata = {4'd0, fdb_mac_hi_reg};
        A_FDB_DATA: local_rdata = {22'd0, fdb_valid_reg, fdb_static_reg, 4'd0, fdb_port_reg};
        A_FDB_CMD: local_rdata = {fdb_busy_reg, 29'd0, fdb_result_reg};
        A_ST_INDEX: local_rdata = {24'd0, st_index_reg};
        A_ST_DA_LO: local_rdata = st_da_lo_reg;
        A_ST_DA_HI: local_rdata = {st_valid_reg, 3'd0, st_vid_reg, st_da_hi_reg};
        A_ST_CFG0: local_rdata = {3'd0, st_cfg0_reg};
        A_ST_CFG1: local_rdata = {st_reset_time_reg, 11'd0, st_hist_reg};
        A_ST_CMD: local_rdata = {st_busy_reg, 31'd0};
        default: local_rdata = 32'd0;
      endcase
    end else if (rd_port_any) begin
      local_rdata = port_rdata;
    end
  end


  always @(posedge clk) begin
    if (rst) begin
      read_step_reg <= {READ_STEPS{1'b0}};
      rvalid_reg    <= 1'b0;
    end else begin
      read_step_reg <= {read_step_reg[READ_STEPS-2:0], ar_take};
      if (read_step_reg[READ_STEPS-1]) begin
        rvalid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // counters are sampled one cycle after the address is taken
  always @(posedge clk) begin
    if (ar_take) begin
      ar_addr_reg <= s_axil_araddr[15:2];
    end
    if (read_step_reg[0]) begin
      local_rdata_reg <= local_rdata;
      counter_sel_reg <= rd_port_any && rd_offset[3];
      mm_sel_reg <= ar_addr_reg[15:9] == MM_PAGE;
      frer_sel_reg <= ar_addr_reg[15:6] == FRER_PAGE;
      cbs_sel_reg <= ar_addr_reg[15:6] == CBS_PAGE;
      stats_sel_reg <= ar_addr_reg[15:10] == STATS_PAGE;
    end
    if (read_step_reg[READ_STEPS-1]) begin
      if (mm_sel_reg) begin
        rdata_reg <= mm_rd_data;
      end else if (frer_sel_reg) begin
        rdata_reg <= frer_rd_data;
      end else if (cbs_sel_reg) begin
        rdata_reg <= cbs_rd_data;
      end else if (stats_sel_reg) begin
        rdata_reg <= stats_rd_data;
      end else if (counter_sel_reg) begin
        rdata_reg <= cnt_rd_data;
      end else begin
        rdata_reg <= local_rdata_reg;
      end
    end
  end

  assign s_axil_arready = !rst && !(|read_step_reg) && !rvalid_reg;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = RESP_OKAY;
  assign cnt_rd_port = rd_port;
  assign cnt_rd_index = rd_offset[2:0];
  assign mm_rd_port = ar_addr_reg[8:6];
  assign page_rd_offset = ar_addr_reg[5:2];
  assign page_rd_sample = read_step_reg[0];
  assign stats_rd_port = ar_addr_reg[9:6];
  assign stats_rd_sample = read_step_reg[0] && (ar_addr_reg[15:10] == STATS_PAGE);

endmodule
