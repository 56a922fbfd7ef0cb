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
    input logic [     `OL_LEN_W-1:0] next_raw,
    input logic [               1:0] next_op,
    input logic                      next_vlan,
    input logic                      next_rtag,
    input logic                      next_ct,
    input logic                      read_taken,
    input logic [              63:0] read_data,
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
  localparam int PAD_BYTES = 60;
  localparam logic [15:0] RTAG_LANES = 16'hC1F1;

  function automatic logic [LEN_W-1:0] padded(input int bytes);
    return LEN_W'(bytes < PAD_BYTES ? PAD_BYTES : bytes);
  endfunction

  // One preemptable frame at a time. Its length as received, R-TAG operation, VLAN tag, R-TAG
  // and cut-through flag are drawn when the frame before it leaves, and its length as sent
  // follows from them as the interface specification edits a frame.
  logic [LEN_W-1:0] raw_reg;
  logic [1:0] op_reg;
  logic vlan_reg;
  logic rtag_reg;
  logic ct_reg;
  logic [LEN_W-1:0] len_reg;
  logic [LEN_W-1:0] offset_reg;
  logic [LEN_W-1:0] rest;
  logic [3:0] p_count;
  logic p_last;
  logic [`OL_TXE_W-1:0] p_entry;

  always @(*) begin
    if (op_reg == `OL_RTAG_INSERT && !rtag_reg) len_reg = padded(int'(raw_reg) + 6);
    else if (op_reg == `OL_RTAG_REMOVE && rtag_reg) len_reg = padded(int'(raw_reg) - 6);
    else len_reg = padded(int'(raw_reg));
  end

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

  // the frame's words as read into the R-TAG editor, in a stream of their own
  logic [LEN_W-1:0] read_offset;
  logic read_done;
  logic pushed;
  logic [LEN_W-1:0] read_left;
  logic read_end;
  logic [`OL_DW_W-1:0] read_word;

  assign read_left = raw_reg - read_offset;
  assign read_end = read_left <= 8;

  always @(*) begin
    read_word = '0;
    read_word[`OL_DW_DATA] = read_data;
    read_word[`OL_DW_CNT] = read_end ? read_left[3:0] : 4'd8;
    read_word[`OL_DW_START] = read_offset == 0;
    read_word[`OL_DW_END] = read_end;
  end

  logic e_pop;
  logic p_pop;
  logic p_split;
  logic p_legal;
  logic [31:0] p_mcrc;
  logic e_sent;
  logic p_sent;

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
      .read_taken  (read_taken),
      .read_word   (read_word),
      .read_op     (op_reg),
      .read_vlan   (vlan_reg),
      .read_len    (ct_reg ? '0 : raw_reg),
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
      raw_reg <= next_raw;
      op_reg <= next_op;
      vlan_reg <= next_vlan;
      rtag_reg <= next_rtag;
      ct_reg <= next_ct;
      offset_reg <= '0;
      read_offset <= '0;
      read_done <= 1'b0;
      pushed <= 1'b0;
    end else begin
      if (p_pop) offset_reg <= offset_reg + 8;
      if (read_taken) begin
        read_offset <= read_offset + 8;
        read_done <= read_end;
      end
      if (u_frag.lens_push) pushed <= 1'b1;
    end
  end

  // Environment. A frame holds 1 to MAX_LEN - 6 data bytes as received, its FCS excluded, and
  // one that carries an R-TAG holds its EtherType. The two bytes at the R-TAG place are its
  // EtherType exactly when the frame carries one. The frame's words are read one at a time from
  // its start to its end while the stored-length FIFO has room, because in ol_tx the charge
  // report's queue FIFO fills first and holds the channel back. Its first word reaches the head
  // only after its first word was read, and its last only after its last was read. The feed
  // never counts more bytes after its head word than the frame still has. A channel's head
  // word stays until it is taken, and add_frag_size does not change.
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
    assume (next_raw >= 1 && next_raw <= MAX_LEN - 6);
    assume (!next_rtag || next_raw >= (next_vlan ? 18 : 14));
    if (started) begin
      assume (raw_reg >= 1 && raw_reg <= MAX_LEN - 6);
      assume (!rtag_reg || raw_reg >= (vlan_reg ? 18 : 14));
    end
    if (!vlan_reg && read_offset == 8 && raw_reg >= 14) begin
      assume ((read_data[47:32] == RTAG_LANES) == rtag_reg);
    end
    if (vlan_reg && read_offset == 16 && raw_reg >= 18) begin
      assume ((read_data[15:0] == RTAG_LANES) == rtag_reg);
    end
    if (started && !rst) begin
      assume (!read_taken || (!read_done && u_frag.u_lens.s_ready));
      assume (!p_valid || read_offset != 0);
      assume (!(p_valid && p_last) || read_done);
      assume (p_known <= len_reg - p_entry[`OL_TXE_OFF]);
      assume (!e_held || (e_valid && e_entry == e_entry_last));
      assume (!p_held_word || p_valid);
      assume (add_frag == add_frag_last);
    end else begin
      assume (!read_taken);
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
      assert (u_frag.u_lens.level_reg == (pushed ? 1 : 0));
      assert (u_frag.u_lens.write_ptr_reg == 2'(u_frag.u_lens.read_ptr_reg + u_frag.u_lens.level_reg));
      assert (!pushed || u_frag.lens_head == (ct_reg ? '0 : len_reg));
    end
  end

  // The length is pushed once, when the editor has decided. Until then the unit holds the
  // frame's padded lengths, unedited and edited, and where it is in the frame.
  always @(posedge clk) begin
    if (started && !rst) begin
      assert (read_offset[2:0] == 0);
      assert (read_done ? (read_offset >= raw_reg && read_offset < raw_reg + 8) : read_offset < raw_reg);
      assert (u_frag.open_reg == (read_offset != 0 && !pushed));
      assert (!read_done || pushed);
      assert (!pushed || read_offset != 0);
      if (u_frag.open_reg) begin
        assert (!ct_reg && (op_reg == `OL_RTAG_INSERT || op_reg == `OL_RTAG_REMOVE));
        assert (u_frag.vlan_reg == vlan_reg && u_frag.insert_reg == (op_reg == `OL_RTAG_INSERT));
        assert (u_frag.second_reg == (read_offset == 8));
        assert (read_offset == 8 || (vlan_reg && read_offset == 16));
        assert (u_frag.len_kept_reg == padded(int'(raw_reg)));
        assert (u_frag.len_edited_reg == padded(int'(raw_reg) + (u_frag.insert_reg ? 6 : -6)));
      end
    end
  end

  // a split is reachable under these assumptions, also one that only the edited length allows
  always @(posedge clk) begin
    if (started && !rst) begin
      cover (p_sent && p_split);
      cover (p_sent && p_split && p_known < REST_MIN && len_reg != padded(int'(raw_reg)));
    end
  end

endmodule
