`include "ol_defs.vh"

module ol_tx_frag_fv #(
    parameter int MAX_LEN = 1524
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      e_valid,
    input logic [     `OL_TXE_W-1:0] e_entry,
    input logic                      ct_ok,
    input logic                      p_valid,
    input logic [              63:0] p_data,
    input logic [              31:0] p_crc,
    input logic [     `OL_LEN_W-1:0] p_known,
    input logic [     `OL_LEN_W-1:0] first_len,
    input logic                      first_remove,
    input logic [     `OL_LEN_W-1:0] next_len,
    input logic [`OL_ADD_FRAG_W-1:0] add_frag,
    input logic                      mm_active,
    input logic                      mm_hold,
    input logic                      verify_req,
    input logic                      respond_req,
    input logic                      link,
    input logic                      tx_en,
    input logic                      m_tx_ready
);

  localparam int LEN_W = `OL_LEN_W;
  // data bytes that must remain after a split, the FCS making up the 64
  localparam int REST_MIN = 64 - 4;

  // preemptable frames: the length of the frame at the head of the channel is
  // drawn when its first word is offered, and its words follow from it
  logic [LEN_W-1:0] len_reg;
  logic [LEN_W-1:0] offset_reg;
  logic [LEN_W-1:0] rest;
  logic [3:0] p_count;
  logic p_last;
  logic [`OL_TXE_W-1:0] p_entry;

  assign rest = len_reg - offset_reg;
  assign p_last = rest <= 8;
  assign p_count = p_last ? rest[3:0] : 4'd8;

  always @(*) begin
    p_entry = '0;
    p_entry[`OL_TXE_DATA] = p_data;
    p_entry[`OL_TXE_CNT] = p_count;
    p_entry[`OL_TXE_FIRST] = offset_reg == 0;
    p_entry[`OL_TXE_LAST] = p_last;
    p_entry[`OL_TXE_CRC] = p_crc;
    p_entry[`OL_TXE_OFF] = offset_reg + p_count;
  end

  logic e_pop;
  logic p_pop;
  logic p_split;
  logic p_legal;
  logic [31:0] p_mcrc;
  logic e_sent;
  logic p_sent;

  // The stored length of a frame is taken once after reset and then as the frame before it
  // leaves, so that one length is held for the frame at the head.
  logic len_owed;
  logic first_taken;

  assign first_taken = !rst && ((len_owed && u_frag.u_lens.s_ready) || (p_pop && p_last));

  always @(posedge clk) begin
    if (rst) len_owed <= 1'b1;
    else if (first_taken) len_owed <= 1'b0;
  end

  ol_tx_frag u_frag (
      .clk         (clk),
      .rst         (rst),
      .head_valid  (p_valid),
      .head_data   (p_entry[`OL_TXE_DATA]),
      .head_count  (p_entry[`OL_TXE_CNT]),
      .head_last   (p_entry[`OL_TXE_LAST]),
      .head_offset (p_entry[`OL_TXE_OFF]),
      .head_pop    (p_pop),
      .split       (p_split),
      .known       (p_known),
      .first_taken (first_taken),
      .first_len   (first_len),
      .first_remove(first_remove),
      .add_frag    (add_frag),
      .legal       (p_legal),
      .mcrc        (p_mcrc)
  );

  ol_tx_emit u_emit (
      .clk           (clk),
      .rst           (rst),
      .e_valid       (e_valid),
      .e_entry       (e_entry),
      .e_pop         (e_pop),
      .ct_ok         (ct_ok),
      .p_valid       (p_valid),
      .p_entry       (p_entry),
      .p_pop         (p_pop),
      .p_split       (p_split),
      .p_legal       (p_legal),
      .p_mcrc        (p_mcrc),
      .mm_active     (mm_active),
      .mm_hold       (mm_hold),
      .verify_req    (verify_req),
      .respond_req   (respond_req),
      .verify_sent   (),
      .respond_sent  (),
      .link          (link),
      .tx_en         (tx_en),
      .m_tx_data     (),
      .m_tx_ctrl     (),
      .m_tx_ready    (m_tx_ready),
      .frame_event   (),
      .underrun_event(),
      .frag_event    (),
      .drop_event    (),
      .e_sent        (e_sent),
      .p_sent        (p_sent),
      .e_cut         (),
      .p_cut         (),
      .p_held        (),
      .e_cells_done  (),
      .p_cells_done  ()
  );

  // reset in the first cycle
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (rst);
  end

  always @(posedge clk) begin
    if (rst || (p_pop && p_last)) begin
      len_reg <= next_len;
      offset_reg <= '0;
    end else if (p_pop) begin
      offset_reg <= offset_reg + 8;
    end
  end

  // Environment. A frame holds 60 to MAX_LEN data bytes, its FCS excluded.
  // The feed never counts more bytes after its head word than the frame
  // still has, and a stored length is never more than the frame's length
  // with an r-tag that is to be removed. A channel's head word stays until it
  // is taken, its first word comes after its stored length, and add_frag_size
  // does not change.
  logic [`OL_TXE_W-1:0] e_entry_last;
  logic e_held;
  logic p_held_word;
  logic [`OL_ADD_FRAG_W-1:0] add_frag_last;

  always @(posedge clk) begin
    e_entry_last <= e_entry;
    e_held <= !rst && e_valid && !e_pop;
    p_held_word <= !rst && p_valid && !p_pop;
    add_frag_last <= add_frag;
  end

  always @(*) begin
    assume (next_len >= 60 && next_len <= MAX_LEN);
    if (started) begin
      assume (len_reg >= 60 && len_reg <= MAX_LEN);
    end
    if (first_taken) begin
      assume (first_len <= (p_pop && p_last ? next_len : len_reg) + (first_remove ? 6 : 0));
    end
    if (started && !rst) begin
      assume (p_known <= len_reg - p_entry[`OL_TXE_OFF]);
      assume (!len_owed || !p_valid);
      assume (!e_held || (e_valid && e_entry == e_entry_last));
      assume (!p_held_word || p_valid);
      assume (add_frag == add_frag_last);
    end
  end

  // bytes of the fragment sent so far, counted from the words sent
  logic [LEN_W-1:0] frag_sent;
  wire [LEN_W-1:0] frag_with_word = frag_sent + p_count;
  wire [LEN_W-1:0] min_frag = 64 * (add_frag + 1) - 4;

  always @(posedge clk) begin
    if (rst || (p_pop && (p_last || p_split))) frag_sent <= '0;
    else if (p_sent) frag_sent <= frag_with_word;
  end

  // A split leaves the minimum fragment behind it and the minimum rest
  // ahead. The other assertions state what the fragment unit and the
  // emitter keep about the frame, which the induction needs.
  localparam logic [2:0] PH_START = 3'd1;
  localparam logic [2:0] PH_DATA = 3'd2;
  localparam logic [2:0] PH_WAIT = 3'd5;
  wire sending = u_emit.phase_reg == PH_START || u_emit.phase_reg == PH_DATA;

  always @(posedge clk) begin
    if (started && !rst) begin
      assert (offset_reg[2:0] == 0 && offset_reg < len_reg);
      assert (u_frag.frag_start_reg[2:0] == 0 && u_frag.frag_start_reg <= offset_reg);
      assert (u_emit.p_drain_reg || frag_sent == offset_reg - u_frag.frag_start_reg);
      assert (!((u_emit.p_drain_reg || u_emit.p_held_reg) && u_emit.src_preempt_reg && sending));
      assert (u_emit.phase_reg != PH_WAIT || u_emit.src_express_reg);
      assert (!(p_sent && p_split) || (frag_with_word >= min_frag && rest - p_count >= REST_MIN));
      assert (u_frag.u_lens.level_reg == (len_owed ? 0 : 1));
      assert (u_frag.u_lens.write_ptr_reg == 2'(u_frag.u_lens.read_ptr_reg + u_frag.u_lens.level_reg));
      assert (len_owed || u_frag.lens_head <= len_reg);
    end
  end

  // a split is reachable under these assumptions
  always @(posedge clk) begin
    if (started && !rst) cover (p_sent && p_split);
  end

endmodule
