`include "ol_defs.vh"

module ol_csr_host_in (
    input                     clk,
    input                     rst,
    input  [            63:0] s_axis_tdata,
    input  [             7:0] s_axis_tkeep,
    input                     s_axis_tlast,
    input  [   `OL_PORTS-1:0] s_axis_tuser,
    input                     s_axis_tvalid,
    output                    s_axis_tready,
    input                     ready,
    input                     buf_room,
    input                     cfg_rx_en,
    input  [   `OL_LEN_W-1:0] cfg_max_len,
    input  [   `OL_VID_W-1:0] cfg_pvid,
    input  [   `OL_PCP_W-1:0] cfg_pcp,
    output                    m_dw_valid,
    output [    `OL_DW_W-1:0] m_dw,
    output                    m_hdr_valid,
    input                     m_hdr_ready,
    output [   `OL_HDR_W-1:0] m_hdr,
    output                    m_tag_valid,
    input                     m_tag_ready,
    output [   `OL_TAG_W-1:0] m_tag,
    output                    m_lrn_valid,
    output [   `OL_LRN_W-1:0] m_lrn,
    output [ `OL_RXEV_DROP:0] rx_event,
    output [`OL_RXDROP_W-1:0] rx_drop_cause,
    output [   `OL_LEN_W-1:0] rx_bytes
);

  localparam [`OL_CTX_W-1:0] CTX = `OL_HOST_CTX;
  localparam [`OL_PORT_W-1:0] PORT = `OL_HOST_PORT;

  // Ten beats in 34 cycles, the 10 Gb/s word rate. A last beat also pays for
  // 20 bytes of preamble and gap, as on a line port, so that short host
  // frames never need more write slots than a line port's. The credit is kept
  // with an offset so that it can go below zero after a last beat.
  localparam [7:0] CREDIT_GAIN = 8'd10;
  localparam [7:0] CREDIT_BEAT = 8'd34;
  localparam [7:0] CREDIT_LAST = 8'd119;
  localparam [7:0] CREDIT_ZERO = 8'd128;
  localparam [7:0] CREDIT_MAX = CREDIT_ZERO + 8'd43;

  localparam [3:0] FULL_WORD = 4'd8;
  localparam [3:0] BYTES_TO_13 = 4'd6;
  localparam [3:0] BYTES_TO_17 = 4'd2;
  localparam [3:0] BYTES_TO_21 = 4'd6;
  localparam [1:0] BEAT_MAX = 2'd3;
  localparam [`OL_LEN_W-1:0] FCS_BYTES = 4;

  // pacing
  reg  [7:0] credit_reg;
  wire       credit_ok = (credit_reg >= CREDIT_ZERO + CREDIT_BEAT);
  wire       hdr_space;
  wire       tag_space;
  reg        in_valid_reg;
  wire       beat = s_axis_tvalid && s_axis_tready;
  wire [7:0] credit_cost = !beat ? 8'd0 : s_axis_tlast ? CREDIT_LAST : CREDIT_BEAT;
  wire [7:0] credit_gain = credit_reg + CREDIT_GAIN - credit_cost;

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= CREDIT_MAX;
    end else begin
      credit_reg <= (credit_gain > CREDIT_MAX) ? CREDIT_MAX : credit_gain;
    end
  end

  // beats are at least three cycles apart, so one stage holds them and the
  // record fifos always have room for what a beat pushes
  assign s_axis_tready = !rst && ready && credit_ok && !in_valid_reg && hdr_space && tag_space;

  // input stage
  reg     [         63:0] in_data_reg;
  reg     [          3:0] in_count_reg;
  reg                     in_last_reg;
  reg     [`OL_PORTS-1:0] in_user_reg;
  reg     [          3:0] keep_count;
  integer                 lane;

  always @(*) begin
    keep_count = 4'd0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (s_axis_tkeep[lane]) begin
        keep_count = lane[3:0] + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= beat;
    end
  end

  // bytes outside tkeep are zeroed so that a short frame's header fields are known
  wire [63:0] keep_mask;

  genvar keep_lane;
  generate
    for (keep_lane = 0; keep_lane < 8; keep_lane = keep_lane + 1) begin : g_keep
      assign keep_mask[8*keep_lane+:8] = {8{s_axis_tkeep[keep_lane]}};
    end
  endgenerate

  always @(posedge clk) begin
    if (beat) begin
      in_data_reg  <= s_axis_tdata & keep_mask;
      in_count_reg <= keep_count;
      in_last_reg  <= s_axis_tlast;
      in_user_reg  <= s_axis_tuser;
    end
  end

  // frame state
  reg                 frame_reg;
  reg                 keep_reg;
  reg [          1:0] beat_index_reg;
  reg [`OL_LEN_W-1:0] remaining_reg;
  reg [`OL_LEN_W-1:0] limit_reg;
  reg [         47:0] da_reg;
  reg [         47:0] sa_reg;
  reg [`OL_PORTS-1:0] dir_reg;
  reg                 tagged_reg;
  reg [         11:0] vid_reg;
  reg [          2:0] pcp_reg;
  reg                 hdr_done_reg;
  reg                 tag_done_reg;
  reg                 rtag_type_reg;

  always @(posedge clk) begin
    if (rst) begin
      limit_reg <= {`OL_LEN_W{1'b0}};
    end else begin
      limit_reg <= (cfg_max_len > FCS_BYTES) ? cfg_max_len - FCS_BYTES : {`OL_LEN_W{1'b0}};
    end
  end

  function [7:0] byte_at;
    input [63:0] word;
    input integer lane_index;
    begin
      byte_at = word[8*lane_index+:8];
    end
  endfunction

  wire first = !frame_reg;
  wire accept = cfg_rx_en && buf_room;
  wire use_beat = in_valid_reg && (first ? accept : keep_reg);
  wire discard = in_valid_reg && !use_beat;
  wire [1:0] index = first ? 2'd0 : beat_index_reg;
  wire [`OL_LEN_W-1:0] remaining = first ? limit_reg : remaining_reg;
  wire        over = ({10'd0, in_count_reg} > remaining)
      || (({10'd0, in_count_reg} == remaining) && !in_last_reg);
  wire [3:0] count = over ? remaining[3:0] : in_count_reg;
  wire last = in_last_reg || over;

  // header fields as far as this beat
  wire [47:0] da = (index == 2'd0) ? {byte_at(
      in_data_reg, 0
  ), byte_at(
      in_data_reg, 1
  ), byte_at(
      in_data_reg, 2
  ), byte_at(
      in_data_reg, 3
  ), byte_at(
      in_data_reg, 4
  ), byte_at(
      in_data_reg, 5
  )} : da_reg;
  wire [47:0] sa = (index == 2'd0) ? {byte_at(
      in_data_reg, 6
  ), byte_at(
      in_data_reg, 7
  ), 32'd0} : (index == 2'd1) ? {sa_reg[47:32], byte_at(
      in_data_reg, 0
  ), byte_at(
      in_data_reg, 1
  ), byte_at(
      in_data_reg, 2
  ), byte_at(
      in_data_reg, 3
  )} : sa_reg;
  wire [`OL_PORTS-1:0] dir = (index == 2'd0) ? in_user_reg : dir_reg;

  // ethertype and vlan tag, bytes 12 to 15
  wire [15:0] etype = {byte_at(in_data_reg, 4), byte_at(in_data_reg, 5)};
  wire [2:0] tci_pcp = in_data_reg[55:53];
  wire [11:0] tci_vid = {in_data_reg[51:48], in_data_reg[63:56]};
  wire has_etype = (index == 2'd1) && (count >= BYTES_TO_13);
  wire is_vlan = (etype == `OL_TPID_VLAN);
  wire hdr_untagged = has_etype && !is_vlan;
  wire hdr_tagged = has_etype && is_vlan && (count == FULL_WORD);
  wire [11:0] vid = (index == 2'd0) ? cfg_pvid : (index == 2'd1) ? (is_vlan ? tci_vid : cfg_pvid) :
      vid_reg;
  wire [2:0] pcp = (index == 2'd0) ? cfg_pcp : (index == 2'd1) ? (is_vlan ? tci_pcp : cfg_pcp) :
      pcp_reg;
  wire        hdr_tag_seen = (index == 2'd0) ? 1'b0 : (index == 2'd1) ? (has_etype && is_vlan) :
      tagged_reg;
  wire hdr_now = !hdr_done_reg && (hdr_untagged || hdr_tagged);
  wire hdr_short = !hdr_done_reg && !hdr_now && last;

  // a frame that ends inside its header, vlan tag included, is a runt
  wire runt = hdr_short;
  wire bad = runt || over;

  // r-tag: ethertype after the vlan tag or after sa, sequence number big-endian
  wire [15:0] etype_next = {byte_at(in_data_reg, 0), byte_at(in_data_reg, 1)};
  wire [15:0] seq_untagged = {byte_at(in_data_reg, 0), byte_at(in_data_reg, 1)};
  wire [15:0] seq_tagged = {byte_at(in_data_reg, 4), byte_at(in_data_reg, 5)};
  wire tag_none_1 = hdr_untagged && (etype != `OL_ETYPE_RTAG);
  wire        tag_rtag_untagged = (index == 2'd2) && !tagged_reg && rtag_type_reg
      && (count >= BYTES_TO_17);
  wire        tag_none_tagged = (index == 2'd2) && tagged_reg && (count >= BYTES_TO_17)
      && (etype_next != `OL_ETYPE_RTAG);
  wire        tag_rtag_tagged = (index == 2'd2) && tagged_reg && (etype_next == `OL_ETYPE_RTAG)
      && (count >= BYTES_TO_21);
  wire tag_rtag = tag_rtag_untagged || tag_rtag_tagged;
  wire tag_now = !tag_done_reg && (tag_none_1 || tag_none_tagged || tag_rtag);
  wire tag_short = !tag_done_reg && !tag_now && last;
  wire [15:0] seq = tag_rtag_tagged ? seq_tagged : seq_untagged;

  always @(posedge clk) begin
    if (rst) begin
      frame_reg      <= 1'b0;
      keep_reg       <= 1'b0;
      beat_index_reg <= 2'd0;
      hdr_done_reg   <= 1'b0;
      tag_done_reg   <= 1'b0;
    end else if (discard) begin
      frame_reg <= !in_last_reg;
      keep_reg  <= 1'b0;
    end else if (use_beat) begin
      frame_reg      <= !in_last_reg;
      keep_reg       <= !last;
      beat_index_reg <= (index == BEAT_MAX) ? BEAT_MAX : index + 2'd1;
      hdr_done_reg   <= !last && (hdr_now || hdr_done_reg);
      tag_done_reg   <= !last && (tag_now || tag_done_reg);
    end
  end

  always @(posedge clk) begin
    if (use_beat) begin
      remaining_reg <= remaining - {10'd0, count};
      da_reg        <= da;
      sa_reg        <= sa;
      dir_reg       <= dir;
      if (index == 2'd1) begin
        tagged_reg    <= is_vlan;
        vid_reg       <= vid;
        pcp_reg       <= pcp;
        rtag_type_reg <= hdr_untagged && (etype == `OL_ETYPE_RTAG);
      end
    end
  end

  // outputs
  reg                     dw_valid_reg;
  reg  [    `OL_DW_W-1:0] dw_reg;
  reg                     hdr_push_reg;
  reg  [   `OL_HDR_W-1:0] hdr_reg;
  reg                     tag_push_reg;
  reg  [   `OL_TAG_W-1:0] tag_reg;
  reg                     lrn_valid_reg;
  reg  [   `OL_LRN_W-1:0] lrn_reg;
  reg  [ `OL_RXEV_DROP:0] event_reg;
  reg  [ `OL_RXEV_DROP:0] event_next;
  reg  [`OL_RXDROP_W-1:0] cause_reg;
  reg  [   `OL_LEN_W-1:0] bytes_out_reg;

  // frame bytes as taken from s_axis
  reg  [   `OL_LEN_W-1:0] bytes_reg;
  wire [   `OL_LEN_W-1:0] bytes = (first ? {`OL_LEN_W{1'b0}} : bytes_reg) + {10'd0, count};

  always @(posedge clk) begin
    if (use_beat) begin
      bytes_reg <= bytes;
    end
  end

  always @(*) begin
    event_next = {(`OL_RXEV_DROP + 1) {1'b0}};
    if (in_valid_reg && first && !accept) begin
      event_next[`OL_RXEV_DROP] = 1'b1;
    end else if (use_beat && last) begin
      event_next[`OL_RXEV_RUNT] = runt;
      event_next[`OL_RXEV_OVERSIZE] = over && !runt;
      event_next[`OL_RXEV_GOOD] = !bad;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dw_valid_reg  <= 1'b0;
      hdr_push_reg  <= 1'b0;
      tag_push_reg  <= 1'b0;
      lrn_valid_reg <= 1'b0;
      event_reg     <= {(`OL_RXEV_DROP + 1) {1'b0}};
    end else begin
      dw_valid_reg  <= use_beat;
      hdr_push_reg  <= use_beat && (hdr_now || hdr_short);
      tag_push_reg  <= use_beat && (tag_now || tag_short);
      lrn_valid_reg <= use_beat && last && !bad && (hdr_done_reg || hdr_now) && !sa[40];
      event_reg     <= event_next;
    end
  end

  always @(posedge clk) begin
    cause_reg     <= cfg_rx_en ? `OL_RXDROP_FULL : `OL_RXDROP_DIS;
    bytes_out_reg <= bytes;
  end

  always @(posedge clk) begin
    if (use_beat) begin
      dw_reg  <= {1'b0, last && bad, last, first, count, in_data_reg};
      hdr_reg <= {dir, 1'b0, hdr_short, hdr_tag_seen, pcp, vid, sa, da, CTX};
      tag_reg <= {tag_short, seq & {16{tag_rtag}}, tag_rtag && !tag_short, CTX};
      lrn_reg <= {PORT, vid, sa};
    end
  end

  // record fifos
  wire [1:0] hdr_level;
  wire [1:0] tag_level;

  ol_fifo #(
      .WIDTH(`OL_HDR_W),
      .DEPTH(2)
  ) u_hdr_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(hdr_push_reg),
      .s_ready(hdr_space),
      .s_data (hdr_reg),
      .m_valid(m_hdr_valid),
      .m_ready(m_hdr_ready),
      .m_data (m_hdr),
      .level  (hdr_level)
  );

  ol_fifo #(
      .WIDTH(`OL_TAG_W),
      .DEPTH(2)
  ) u_tag_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(tag_push_reg),
      .s_ready(tag_space),
      .s_data (tag_reg),
      .m_valid(m_tag_valid),
      .m_ready(m_tag_ready),
      .m_data (m_tag),
      .level  (tag_level)
  );

  assign m_dw_valid = dw_valid_reg;
  assign m_dw = dw_reg;
  assign m_lrn_valid = lrn_valid_reg;
  assign m_lrn = lrn_reg;
  assign rx_event = event_reg;
  assign rx_drop_cause = cause_reg;
  assign rx_bytes = bytes_out_reg;

endmodule
