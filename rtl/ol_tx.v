`include "ol_defs.vh"

module ol_tx #(
    parameter PORT    = 0,
    parameter LEVEL_W = 5
) (
    input                     clk,
    input                     rst,
    output [            63:0] m_tx_data,
    output [             7:0] m_tx_ctrl,
    output                    m_tx_valid,
    input                     m_tx_ready,
    input                     link_up,
    input                     cfg_tx_en,
    input  [  `OL_RATE_W-1:0] cfg_rate,
    input  [             1:0] s_rd_valid,
    input  [  2*`OL_DW_W-1:0] s_rd,
    input  [2*`OL_DESC_W-1:0] s_rd_desc,
    input  [   2*LEVEL_W-1:0] s_rd_level,
    input  [             1:0] s_rd_soon,
    output [             1:0] s_rd_ready,
    input  [             1:0] s_rd_cell,
    output [2*`OL_DONE_W-1:0] cell_done,
    input  [ `OL_MMCFG_W-1:0] cfg_mm,
    input                     mm_verify_rx,
    input                     mm_respond_rx,
    output                    mm_active,
    output [  `OL_MMST_W-1:0] mm_status,
    output [  `OL_TXEV_W-1:0] tx_event,
    output [ 2*`OL_CHG_W-1:0] tx_charge
);

  localparam EXPRESS_DEPTH = 4;
  // nine words behind the slice cover the 60 data bytes that must follow a split
  localparam PREEMPT_DEPTH = 8;

  // Cut-through start threshold in words offered, indexed by port rate (1, 2.5, 5, 10 Gb/s).
  // The buffer holds a cut-through start word back until no later word can be late, so one
  // word is enough. At 1 Gb/s the start may go out on the buffer's promise of that word.
  localparam [4*4-1:0] CT_START_WORDS = {4'd1, 4'd1, 4'd1, 4'd0};

  // frames between the read channel and the end of their charge
  localparam QUEUE_DEPTH = 4;
  localparam [`OL_CHG_BYTES_W-1:0] NO_CHARGE = 0;
  localparam [`OL_CHG_BYTES_W-1:0] FCS_CHARGE = 4;
  localparam [`OL_CHG_BYTES_W-1:0] OVERHEAD_CHARGE = `OL_CHG_OVERHEAD;
  // a removal start waits for a pcs strobe this many cycles after its first word is read
  localparam [1:0] REMOVE_WAIT = 2'd2;

  reg  [            3:0] start_words_reg;
  reg                    link_reg;
  reg                    link_emit_reg;
  reg                    tx_en_reg;
  reg  [`OL_MMCFG_W-1:0] cfg_mm_reg;
  reg                    verify_rx_reg;
  reg                    respond_rx_reg;

  wire                   ct_ok;
  wire                   e_valid;
  wire                   e_pop;
  wire [  `OL_TXE_W-1:0] e_entry;
  wire                   e_read;
  wire                   p_present;
  wire                   p_pop;
  wire                   p_split;
  wire                   p_legal;
  wire [           31:0] p_mcrc;
  wire [  `OL_TXE_W-1:0] p_entry;
  wire [  `OL_LEN_W-1:0] p_known;
  wire                   p_read;
  wire                   verify_req;
  wire                   respond_req;
  wire                   verify_sent;
  wire                   respond_sent;
  wire                   hold;
  wire                   status_event;
  wire                   hold_event;
  wire                   frame_event;
  wire                   underrun_event;
  wire                   frag_event;
  wire                   drop_event;
  wire                   e_sent;
  wire                   p_sent;
  wire                   e_cut;
  wire                   p_cut;
  wire                   p_held;
  wire [            1:0] rd_take;
  wire [            1:0] queue_room;
  wire                   e_edit_valid;
  wire [   `OL_DW_W-1:0] e_edit_word;
  wire                   p_edit_valid;
  wire [   `OL_DW_W-1:0] p_edit_word;
  wire [            1:0] e_edit_cells;
  wire [            1:0] p_edit_cells;
  wire [ `OL_DONE_W-1:0] e_cells_done;
  wire [ `OL_DONE_W-1:0] p_cells_done;

  wire [ `OL_DESC_W-1:0] e_desc = s_rd_desc[0+:`OL_DESC_W];
  wire [ `OL_DESC_W-1:0] p_desc = s_rd_desc[`OL_DESC_W+:`OL_DESC_W];
  wire [            1:0] rd_offer = s_rd_valid & queue_room;

  // inputs registered at the boundary
  // A link coming up reaches the emitter a cycle after the verify state, so the first start
  // sees mac merge active as it follows the link. A link going down reaches both at once.
  always @(posedge clk) begin
    if (rst) begin
      start_words_reg <= CT_START_WORDS[4*`OL_RATE_10G+:4];
      link_reg        <= 1'b0;
      link_emit_reg   <= 1'b0;
      tx_en_reg       <= 1'b0;
      cfg_mm_reg      <= {`OL_MMCFG_W{1'b0}};
      verify_rx_reg   <= 1'b0;
      respond_rx_reg  <= 1'b0;
    end else begin
      start_words_reg <= CT_START_WORDS[4*cfg_rate+:4];
      link_reg        <= link_up;
      link_emit_reg   <= link_up && link_reg;
      tx_en_reg       <= cfg_tx_en;
      cfg_mm_reg      <= cfg_mm;
      verify_rx_reg   <= mm_verify_rx;
      respond_rx_reg  <= mm_respond_rx;
    end
  end

  // r-tag editors, ahead of the fcs
  ol_frer_rtag u_rtag (
      .clk     (clk),
      .rst     (rst),
      .s_valid (rd_offer[0]),
      .s_word  (s_rd[0+:`OL_DW_W]),
      .s_cell  (s_rd_cell[0]),
      .s_op    (e_desc[`OL_DESC_RTAG_OP]),
      .s_seq   (e_desc[`OL_DESC_SEQ]),
      .s_tagged(e_desc[`OL_DESC_TAGGED]),
      .s_ready (rd_take[0]),
      .m_valid (e_edit_valid),
      .m_word  (e_edit_word),
      .m_cells (e_edit_cells),
      .m_ready (e_read)
  );

  ol_frer_rtag u_prtag (
      .clk     (clk),
      .rst     (rst),
      .s_valid (rd_offer[1]),
      .s_word  (s_rd[`OL_DW_W+:`OL_DW_W]),
      .s_cell  (s_rd_cell[1]),
      .s_op    (p_desc[`OL_DESC_RTAG_OP]),
      .s_seq   (p_desc[`OL_DESC_SEQ]),
      .s_tagged(p_desc[`OL_DESC_TAGGED]),
      .s_ready (rd_take[1]),
      .m_valid (p_edit_valid),
      .m_word  (p_edit_word),
      .m_cells (p_edit_cells),
      .m_ready (p_read)
  );

  // A cut-through frame on a removal port needs each word one word time after the start rule
  // would, because every word out takes bytes of the next word in. Its start waits for one
  // more pcs strobe.
  reg remove_hold_reg;
  reg [1:0] remove_age_reg;
  wire       remove_start = rd_take[0] && s_rd[`OL_DW_START] && e_desc[`OL_DESC_CT]
      && (e_desc[`OL_DESC_RTAG_OP] == `OL_RTAG_REMOVE);

  always @(posedge clk) begin
    if (rst) begin
      remove_hold_reg <= 1'b0;
      remove_age_reg  <= 2'd0;
    end else if (remove_start) begin
      remove_hold_reg <= 1'b1;
      remove_age_reg  <= 2'd0;
    end else if (remove_hold_reg) begin
      if (remove_age_reg != REMOVE_WAIT) begin
        remove_age_reg <= remove_age_reg + 2'd1;
      end else if (m_tx_ready) begin
        remove_hold_reg <= 1'b0;
      end
    end
  end

  // express channel; the descriptor moves on with the last word read, ahead of a word the
  // editor adds, so the cut-through flag goes with the first word only
  ol_tx_feed #(
      .LEVEL_W(LEVEL_W),
      .DEPTH  (EXPRESS_DEPTH)
  ) u_feed (
      .clk        (clk),
      .rst        (rst),
      .s_rd_valid (e_edit_valid),
      .s_rd       (e_edit_word),
      .s_rd_cells (e_edit_cells),
      .s_rd_ct    (e_desc[`OL_DESC_CT] && e_edit_word[`OL_DW_START]),
      .s_rd_level (s_rd_level[0+:LEVEL_W]),
      .s_rd_soon  (s_rd_soon[0]),
      .s_rd_ready (e_read),
      .start_words(start_words_reg),
      .ct_ok      (ct_ok),
      .known      (),
      .m_valid    (e_valid),
      .m_ready    (e_pop),
      .m_entry    (e_entry)
  );

  // preemptable channel, never cut through
  ol_tx_feed #(
      .LEVEL_W(LEVEL_W),
      .DEPTH  (PREEMPT_DEPTH)
  ) u_pfeed (
      .clk        (clk),
      .rst        (rst),
      .s_rd_valid (p_edit_valid),
      .s_rd       (p_edit_word),
      .s_rd_cells (p_edit_cells),
      .s_rd_ct    (1'b0),
      .s_rd_level (s_rd_level[LEVEL_W+:LEVEL_W]),
      .s_rd_soon  (s_rd_soon[1]),
      .s_rd_ready (p_read),
      .start_words(start_words_reg),
      .ct_ok      (),
      .known      (p_known),
      .m_valid    (p_present),
      .m_ready    (p_pop),
      .m_entry    (p_entry)
  );

  // stored length of each preemptable frame, edited as its editor decides
  wire [`OL_LEN_W-1:0] p_first_len = p_desc[`OL_DESC_CT] ? {`OL_LEN_W{1'b0}} : p_desc[`OL_DESC_LEN];

  ol_tx_frag u_frag (
      .clk         (clk),
      .rst         (rst),
      .head_valid  (p_present),
      .head_data   (p_entry[`OL_TXE_DATA]),
      .head_count  (p_entry[`OL_TXE_CNT]),
      .head_last   (p_entry[`OL_TXE_LAST]),
      .head_offset (p_entry[`OL_TXE_OFF]),
      .head_pop    (p_pop),
      .split       (p_split),
      .known       (p_known),
      .read_taken  (rd_take[1]),
      .read_word   (s_rd[`OL_DW_W+:`OL_DW_W]),
      .read_op     (p_desc[`OL_DESC_RTAG_OP]),
      .read_vlan   (p_desc[`OL_DESC_TAGGED]),
      .read_len    (p_first_len),
      .add_frag    (cfg_mm_reg[`OL_MMCFG_ADD_FRAG]),
      .legal       (p_legal),
      .mcrc        (p_mcrc)
  );

  ol_tx_verify u_verify (
      .clk         (clk),
      .rst         (rst),
      .link        (link_reg),
      .cfg_mm      (cfg_mm_reg),
      .verify_rx   (verify_rx_reg),
      .respond_rx  (respond_rx_reg),
      .verify_sent (verify_sent),
      .respond_sent(respond_sent),
      .verify_req  (verify_req),
      .respond_req (respond_req),
      .active      (mm_active),
      .hold        (hold),
      .status      (mm_status),
      .status_event(status_event),
      .hold_event  (hold_event)
  );

  ol_tx_emit u_emit (
      .clk           (clk),
      .rst           (rst),
      .e_valid       (e_valid),
      .e_entry       (e_entry),
      .e_pop         (e_pop),
      .ct_ok         (ct_ok && !remove_hold_reg),
      .p_valid       (p_present),
      .p_entry       (p_entry),
      .p_pop         (p_pop),
      .p_split       (p_split),
      .p_legal       (p_legal),
      .p_mcrc        (p_mcrc),
      .mm_active     (mm_active),
      .mm_hold       (hold),
      .verify_req    (verify_req),
      .respond_req   (respond_req),
      .verify_sent   (verify_sent),
      .respond_sent  (respond_sent),
      .link          (link_emit_reg),
      .tx_en         (tx_en_reg),
      .m_tx_data     (m_tx_data),
      .m_tx_ctrl     (m_tx_ctrl),
      .m_tx_ready    (m_tx_ready),
      .frame_event   (frame_event),
      .underrun_event(underrun_event),
      .frag_event    (frag_event),
      .drop_event    (drop_event),
      .e_sent        (e_sent),
      .p_sent        (p_sent),
      .e_cut         (e_cut),
      .p_cut         (p_cut),
      .p_held        (p_held),
      .e_cells_done  (e_cells_done),
      .p_cells_done  (p_cells_done)
  );

  assign s_rd_ready = rd_take;
  assign m_tx_valid = !rst;

  // cells finished per channel, registered toward the buffer
  reg [2*`OL_DONE_W-1:0] cell_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      cell_done_reg <= {(2 * `OL_DONE_W) {1'b0}};
    end else begin
      cell_done_reg <= {p_cells_done, e_cells_done};
    end
  end

  assign cell_done = cell_done_reg;

  // frame length as sent, per channel over every fragment
  // The words sent are registered first and summed a cycle later, so the
  // frame strobe is delayed by one cycle to meet its length. The last word
  // brings the four FCS bytes with it.
  localparam [3:0] FCS_COUNT = 4'd4;

  reg [1:0] len_sent_reg;
  reg len_first_reg;
  reg len_last_reg;
  reg [3:0] len_count_reg;
  reg [`OL_LEN_W-1:0] len_run_reg[0:1];
  reg [`OL_LEN_W-1:0] frame_len_reg;
  reg frame_strobe_reg;

  wire len_ch = len_sent_reg[1];
  wire [`OL_LEN_W-1:0] len_base = len_first_reg ? {`OL_LEN_W{1'b0}} : len_run_reg[len_ch];
  wire [`OL_LEN_W-1:0] len_sum = len_base + {{(`OL_LEN_W - 4) {1'b0}}, len_count_reg};

  always @(posedge clk) begin
    if (rst) begin
      len_sent_reg     <= 2'b00;
      frame_strobe_reg <= 1'b0;
    end else begin
      len_sent_reg     <= {p_sent, e_sent};
      frame_strobe_reg <= frame_event;
    end
    len_first_reg <= p_sent ? p_entry[`OL_TXE_FIRST] : e_entry[`OL_TXE_FIRST];
    len_last_reg <= p_sent ? p_entry[`OL_TXE_LAST] : e_entry[`OL_TXE_LAST];
    len_count_reg <= p_sent ? p_entry[`OL_TXE_CNT] + (p_entry[`OL_TXE_LAST] ? FCS_COUNT : 4'd0) :
        e_entry[`OL_TXE_CNT] + (e_entry[`OL_TXE_LAST] ? FCS_COUNT : 4'd0);
    if (|len_sent_reg) begin
      len_run_reg[len_ch] <= len_sum;
    end
    if (|len_sent_reg && len_last_reg) begin
      frame_len_reg <= len_sum;
    end
  end

  // counter events
  reg [`OL_TXEV_W-1:0] events;

  always @(*) begin
    events                      = {`OL_TXEV_W{1'b0}};
    events[`OL_TXEV_FRAME]      = frame_strobe_reg;
    events[`OL_TXEV_LEN]        = frame_strobe_reg ? frame_len_reg : {`OL_LEN_W{1'b0}};
    events[`OL_TXEV_UNDERRUN]   = underrun_event;
    events[`OL_TXEV_FRAG]       = frag_event;
    events[`OL_TXEV_HOLD]       = hold_event;
    events[`OL_TXEV_MM_DROP]    = drop_event;
    events[`OL_TXEV_VERIFY_CHG] = status_event;
  end

  assign tx_event = events;

  // charge report per channel, express first
  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_charge
      wire [`OL_QUEUE_W-1:0] read_queue = (ch == 0) ? e_desc[`OL_DESC_QUEUE] : p_desc[`OL_DESC_QUEUE];
      wire first_read = rd_take[ch] && s_rd[`OL_DW_W*ch+`OL_DW_START];
      wire [3:0] count = (ch == 0) ? e_entry[`OL_TXE_CNT] : p_entry[`OL_TXE_CNT];
      wire last = (ch == 0) ? e_entry[`OL_TXE_LAST] : p_entry[`OL_TXE_LAST];
      wire sent = (ch == 0) ? e_sent : p_sent;
      wire cut = (ch == 0) ? e_cut : p_cut;
      wire held = (ch == 0) ? 1'b0 : p_held;
      wire last_sent = sent && last;
      wire [`OL_CHG_BYTES_W-1:0] sent_bytes = !sent ? NO_CHARGE :
          {1'b0, count} + (last ? FCS_CHARGE : NO_CHARGE);
      wire queue_valid;
      wire [`OL_QUEUE_W-1:0] queue;

      reg busy_reg;
      reg done_reg;
      reg owed_reg;
      reg [`OL_CHG_W-1:0] charge_reg;

      // An express frame started on the buffer's promise can end (underrun, link down) before
      // its first word is read. Its queue then comes from the descriptor at the channel head,
      // and its first word, read later to be drained, pushes nothing.
      wire owed_now = done_reg && !queue_valid;
      wire queue_push = first_read && !owed_reg && !owed_now;

      always @(posedge clk) begin
        if (rst) begin
          owed_reg <= 1'b0;
        end else begin
          owed_reg <= (owed_reg || owed_now) && !first_read;
        end
      end

      // queue of each frame read, until its charge is done
      ol_fifo #(
          .WIDTH(`OL_QUEUE_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queues (
          .clk    (clk),
          .rst    (rst),
          .s_valid(queue_push),
          .s_ready(queue_room[ch]),
          .s_data (read_queue),
          .m_valid(queue_valid),
          .m_ready(done_reg),
          .m_data (queue),
          .level  ()
      );

      // The overhead comes a cycle after the last word, so a full word, its fcs and the
      // overhead never meet in one count.
      always @(posedge clk) begin
        if (rst) begin
          busy_reg   <= 1'b0;
          done_reg   <= 1'b0;
          charge_reg <= {`OL_CHG_W{1'b0}};
        end else begin
          busy_reg                  <= (busy_reg || sent) && !last_sent && !cut;
          done_reg                  <= last_sent || cut;
          charge_reg[`OL_CHG_BUSY]  <= busy_reg || sent || done_reg;
          charge_reg[`OL_CHG_HELD]  <= held;
          charge_reg[`OL_CHG_DONE]  <= done_reg;
          charge_reg[`OL_CHG_BYTES] <= sent_bytes + (done_reg ? OVERHEAD_CHARGE : NO_CHARGE);
          charge_reg[`OL_CHG_QUEUE] <= queue_valid ? queue : read_queue;
        end
      end

      assign tx_charge[`OL_CHG_W*ch+:`OL_CHG_W] = charge_reg;
    end
  endgenerate

endmodule
