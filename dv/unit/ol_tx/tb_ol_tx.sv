`include "ol_defs.vh"

module tb_ol_tx;

  localparam LEVEL_W = 5;
  localparam CLOCK_PERIOD = 2;
  localparam [7:0] SMD_E = 8'hD5;
  localparam [7:0] SMD_V = 8'h07;
  localparam [7:0] SMD_R = 8'h19;
  localparam int STALL_LIMIT = 200000;

  typedef byte unsigned bytes_t[$];

  // word_at holds the cycle, after offered, from which each word may be read; empty means all.
  // stale fills the last word past the end, as an old cell would, else random bytes do.
  // late_end closes a frame of whole words with an empty end word, as when its end is learned late.
  typedef struct {
    bytes_t data;
    bit bad;
    bit ct;
    int offered;
    bit [1:0] op;
    bit [15:0] seq;
    bit [5:0] queue;
    int word_at[$];
    bytes_t stale;
    bit late_end;
  } frame_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [63:0] m_tx_data;
  logic [7:0] m_tx_ctrl;
  logic m_tx_valid;
  logic m_tx_ready = 1'b0;
  logic link_up = 1'b1;
  logic cfg_tx_en = 1'b1;
  logic [`OL_RATE_W-1:0] cfg_rate = `OL_RATE_10G;
  logic [1:0] s_rd_valid;
  logic [2*`OL_DW_W-1:0] s_rd;
  logic [2*`OL_DESC_W-1:0] s_rd_desc;
  logic [2*LEVEL_W-1:0] s_rd_level;
  logic [1:0] s_rd_ready;
  logic [`OL_MMCFG_W-1:0] cfg_mm;
  logic mm_verify_rx = 1'b0;
  logic mm_respond_rx = 1'b0;
  logic mm_active;
  logic [`OL_MMST_W-1:0] mm_status;
  logic [`OL_TXEV_W-1:0] tx_event;
  logic [2*`OL_CHG_W-1:0] tx_charge;
  logic [1:0] rd_soon = 2'b00;
  logic [1:0] s_rd_cell;
  logic [2*`OL_DONE_W-1:0] cell_done;

  // mac merge configuration fields
  logic mm_tx_en = 1'b0;
  logic mm_rx_en = 1'b1;
  logic mm_verify_dis = 1'b0;
  logic mm_hold = 1'b0;
  logic [1:0] mm_add_frag = 2'd0;
  logic [2:0] mm_verify_limit = 3'd3;
  logic [15:0] mm_verify_time = 16'd1;
  bit partner_responds = 1'b1;

  always_comb begin
    cfg_mm = '0;
    cfg_mm[`OL_MMCFG_TX_EN] = mm_tx_en;
    cfg_mm[`OL_MMCFG_RX_EN] = mm_rx_en;
    cfg_mm[`OL_MMCFG_VERIFY_DIS] = mm_verify_dis;
    cfg_mm[`OL_MMCFG_HOLD] = mm_hold;
    cfg_mm[`OL_MMCFG_ADD_FRAG] = mm_add_frag;
    cfg_mm[`OL_MMCFG_VLIMIT] = mm_verify_limit;
    cfg_mm[`OL_MMCFG_VTIME] = mm_verify_time;
  end

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  ol_tx #(
      .PORT   (0),
      .LEVEL_W(LEVEL_W)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .m_tx_data    (m_tx_data),
      .m_tx_ctrl    (m_tx_ctrl),
      .m_tx_valid   (m_tx_valid),
      .m_tx_ready   (m_tx_ready),
      .link_up      (link_up),
      .cfg_tx_en    (cfg_tx_en),
      .cfg_rate     (cfg_rate),
      .s_rd_valid   (s_rd_valid),
      .s_rd         (s_rd),
      .s_rd_desc    (s_rd_desc),
      .s_rd_level   (s_rd_level),
      .s_rd_soon    (rd_soon),
      .s_rd_ready   (s_rd_ready),
      .s_rd_cell    (s_rd_cell),
      .cell_done    (cell_done),
      .cfg_mm       (cfg_mm),
      .mm_verify_rx (mm_verify_rx),
      .mm_respond_rx(mm_respond_rx),
      .mm_active    (mm_active),
      .mm_status    (mm_status),
      .tx_event     (tx_event),
      .tx_charge    (tx_charge)
  );

  int errors = 0;

  // lengths of good frames, as counted by the frame events and as seen on the line
  int event_lengths[$];
  int line_lengths[$];

  function automatic void fail(string text);
    errors++;
    $display("tb_ol_tx: ERROR at %0t: %s", $time, text);
    if (errors > 20) $fatal(1, "tb_ol_tx: too many errors");
  endfunction

  // reference crc-32, as zlib computes it
  function automatic bit [31:0] crc32(const ref bytes_t data, input int first, input int count);
    bit [31:0] crc = 32'hFFFFFFFF;
    for (int i = first; i < first + count; i++) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic bit [31:0] tail_word(const ref bytes_t data);
    int n = data.size();
    return {data[n-1], data[n-2], data[n-3], data[n-4]};
  endfunction

  // r-tag place: after the vlan tag when bytes 12-13 are its tpid, else after the source address
  function automatic int rtag_place(const ref bytes_t data);
    return (data.size() >= 14 && data[12] == 8'h81 && data[13] == 8'h00) ? 16 : 12;
  endfunction

  function automatic bit carries_rtag(const ref bytes_t data);
    int at = rtag_place(data);
    return data.size() >= at + 2 && data[at] == 8'hF1 && data[at+1] == 8'hC1;
  endfunction

  // frame bytes after editing, before padding and fcs
  function automatic bytes_t edited(frame_t frame);
    bytes_t data = frame.data;
    int at = rtag_place(frame.data);
    bit carries = carries_rtag(frame.data);
    byte unsigned tag[6] = '{8'hF1, 8'hC1, 8'h00, 8'h00, frame.seq[15:8], frame.seq[7:0]};
    if (frame.op == `OL_RTAG_INSERT && carries) begin
      if (at + 4 < data.size()) data[at+4] = frame.seq[15:8];
      if (at + 5 < data.size()) data[at+5] = frame.seq[7:0];
    end else if (frame.op == `OL_RTAG_INSERT) begin
      for (int i = 5; i >= 0; i--) data.insert(at, tag[i]);
    end else if (frame.op == `OL_RTAG_REMOVE && carries) begin
      for (int i = 0; i < 6 && at < data.size(); i++) data.delete(at);
    end
    return data;
  endfunction

  function automatic logic [`OL_DESC_W-1:0] descriptor(frame_t frame);
    logic [`OL_DESC_W-1:0] desc = '0;
    desc[`OL_DESC_CT] = frame.ct;
    desc[`OL_DESC_LEN] = frame.ct ? '0 : `OL_LEN_W'(frame.data.size());
    desc[`OL_DESC_RTAG_OP] = frame.op;
    desc[`OL_DESC_SEQ] = frame.seq;
    desc[`OL_DESC_TAGGED] = rtag_place(frame.data) == 16;
    desc[`OL_DESC_QUEUE] = frame.queue;
    return desc;
  endfunction

  // charge of each frame read, wire bytes and overhead, in read order per channel
  int charge_expect[2][$];
  bit [5:0] charge_queue[2][$];
  // a frame ended before its first word was read is charged ahead of its read
  bit charge_owed[2] = '{0, 0};
  int charge_owed_seen = 0;

  // read channels
  frame_t queue_in[2][$];
  int offered_at[2][$];
  int position[2] = '{0, 0};
  frame_t sent_frames[2][$];
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  logic [1:0] took = '0;

  always @(posedge clk) took <= s_rd_valid & s_rd_ready & {2{!rst}};

  // Cell marks, as the buffer sets them: on the eighth word of every 64 bytes
  // and on the end word, unless that is an empty end word after a full cell.
  // Every mark handed over must come back finished, and none before it was
  // handed over.
  int marks_given[2] = '{0, 0};
  int marks_done[2] = '{0, 0};

  always @(posedge clk) begin
    if (!rst) begin
      for (int ch = 0; ch < 2; ch++) begin
        marks_given[ch] += int'(s_rd_valid[ch] && s_rd_ready[ch] && s_rd_cell[ch]);
        marks_done[ch] += int'(cell_done[`OL_DONE_W*ch+:`OL_DONE_W]);
        if (marks_done[ch] > marks_given[ch])
          fail($sformatf("channel %0d: %0d cells finished, only %0d marks given", ch, marks_done[ch],
                         marks_given[ch]));
      end
    end
  end

  // inputs change at the falling edge, away from the sampling edge
  always @(negedge clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (took[ch] && position[ch] == 0 && charge_owed[ch]) begin
        charge_owed[ch] = 0;
      end else if (took[ch] && position[ch] == 0) begin
        charge_expect[ch].push_back(expected_bytes(queue_in[ch][0]).size() + `OL_CHG_OVERHEAD);
        charge_queue[ch].push_back(queue_in[ch][0].queue);
      end
      if (took[ch]) begin
        if (position[ch] + 8 >= queue_in[ch][0].data.size()
            && !(queue_in[ch][0].late_end && position[ch] + 8 == queue_in[ch][0].data.size())) begin
          sent_frames[ch].push_back(queue_in[ch][0]);
          void'(queue_in[ch].pop_front());
          void'(offered_at[ch].pop_front());
          position[ch] = 0;
        end else begin
          position[ch] = position[ch] + 8;
        end
      end
    end
    s_rd_valid = '0;
    s_rd = '0;
    s_rd_cell = '0;
    s_rd_desc = '0;
    s_rd_level = '0;
    for (int ch = 0; ch < 2; ch++) begin
      if (queue_in[ch].size() > 0 && offered_at[ch][0] <= cycle) begin
        automatic int len = queue_in[ch][0].data.size();
        automatic int left = len - position[ch];
        automatic int count = (left > 8) ? 8 : left;
        automatic int words = (left == 0) ? 1 : (left + 7) / 8;
        automatic logic [`OL_DW_W-1:0] word = '0;
        automatic int ready_words = words;
        automatic int first_word = position[ch] / 8;
        // the descriptor is at the channel head before its first word
        s_rd_desc[`OL_DESC_W*ch+:`OL_DESC_W] = descriptor(queue_in[ch][0]);
        if (queue_in[ch][0].word_at.size() > 0) begin
          ready_words = 0;
          // an empty end word comes with the last full one
          while (ready_words < words && offered_at[ch][0]
                 + queue_in[ch][0].word_at[(left == 0) ? first_word - 1 : first_word + ready_words] <= cycle)
            ready_words++;
          if (ready_words == 0) continue;
        end
        for (int i = 0; i < 8; i++) begin
          if (i < count) word[8*i+:8] = queue_in[ch][0].data[position[ch]+i];
          else if (i - count < queue_in[ch][0].stale.size()) word[8*i+:8] = queue_in[ch][0].stale[i-count];
          else word[8*i+:8] = 8'($urandom);
        end
        word[`OL_DW_CNT] = count[3:0];
        word[`OL_DW_START] = (position[ch] == 0);
        word[`OL_DW_END] = (left <= 8) && !(left == 8 && queue_in[ch][0].late_end);
        word[`OL_DW_BAD] = word[`OL_DW_END] && queue_in[ch][0].bad;
        s_rd_valid[ch] = 1'b1;
        s_rd[`OL_DW_W*ch+:`OL_DW_W] = word;
        s_rd_cell[ch] = (first_word % 8 == 7) ||
            (word[`OL_DW_END] && !(count == 0 && first_word % 8 == 0 && first_word > 0));
        s_rd_level[LEVEL_W*ch+:LEVEL_W] = (ready_words > 31) ? 5'd31 : ready_words[4:0];
      end
    end
  end

  task automatic offer(input int ch, input int len, input bit bad = 0, input bit ct = 0,
                       input int delay = 0);
    frame_t frame;
    for (int i = 0; i < len; i++) frame.data.push_back(8'($urandom));
    frame.bad = bad;
    frame.ct = ct;
    frame.offered = cycle + delay;
    queue_in[ch].push_back(frame);
    offered_at[ch].push_back(cycle + delay);
  endtask

  // pcs strobe, 3.41 cycles a word at 10 Gb/s
  int phase_acc = 0;
  int strobe_step = 100;
  int strobe_period = 341;

  always @(posedge clk) begin
    if (phase_acc + strobe_step >= strobe_period) begin
      phase_acc  <= phase_acc + strobe_step - strobe_period;
      m_tx_ready <= 1'b1;
    end else begin
      phase_acc  <= phase_acc + strobe_step;
      m_tx_ready <= 1'b0;
    end
  end

  // independent decoder of the transmitted words
  bit in_packet = 0;
  bytes_t packet;
  bytes_t assembly;
  bit assembly_open = 0;
  int assembly_frame_count;
  int expect_frag_count;
  int split_offsets[$];
  int express_expect = 0;
  int preempt_expect = 0;
  int express_seen = 0;
  int preempt_seen = 0;
  int verify_seen = 0;
  int respond_seen = 0;
  int frag_seen = 0;
  int aborted_seen = 0;
  bit abort_allowed = 0;
  int fragments_under_hold = 0;
  int max_frag_count_seen = 0;
  int hold_low_cycle = 0;
  int packet_start;
  int express_wait_max[4] = '{0, 0, 0, 0};
  bit hold_seen_at_start;

  function automatic int smd_s_count(byte unsigned smd);
    case (smd)
      8'hE6:   return 0;
      8'h4C:   return 1;
      8'h7F:   return 2;
      8'hB3:   return 3;
      default: return -1;
    endcase
  endfunction

  function automatic int smd_c_count(byte unsigned smd);
    case (smd)
      8'h61:   return 0;
      8'h52:   return 1;
      8'h9E:   return 2;
      8'h2A:   return 3;
      default: return -1;
    endcase
  endfunction

  function automatic bytes_t expected_bytes(frame_t frame);
    bytes_t bytes = edited(frame);
    bit [31:0] fcs;
    while (bytes.size() < 60) bytes.push_back(8'h00);
    fcs = crc32(bytes, 0, bytes.size());
    if (frame.bad) fcs = ~fcs;
    for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
    return bytes;
  endfunction

  function automatic void check_frame(int ch, const ref bytes_t got);
    bytes_t want;
    int index = (ch == 0) ? express_seen : preempt_seen;
    if (index >= sent_frames[ch].size()) begin
      fail($sformatf("channel %0d frame %0d seen before it was read", ch, index));
      return;
    end
    want = expected_bytes(sent_frames[ch][index]);
    if (got != want) begin
      fail($sformatf(
           "channel %0d frame %0d differs: %0d bytes, expected %0d",
           ch,
           index,
           got.size(),
           want.size()
           ));
    end else if (!sent_frames[ch][index].bad) begin
      line_lengths.push_back(got.size());
    end
    if (ch == 0) express_seen++;
    else preempt_seen++;
  endfunction

  function automatic int min_fragment();
    return 64 * (1 + mm_add_frag) - 4;
  endfunction

  // the minimum fragment rounded up to a word, the 64 bytes left with the fcs, one word more,
  // gap and preamble, at 3.41 cycles a word, and twelve cycles of pipeline
  function automatic int express_bound();
    int bytes = (min_fragment() + 7) / 8 * 8 + 64 + 8 + 15 + 8;
    return bytes * 341 / 800 + 12;
  endfunction

  task automatic packet_done(bit aborted);
    int smd_index = 6;
    byte unsigned smd;
    bytes_t payload;
    if (aborted && abort_allowed) begin
      aborted_seen++;
      return;
    end
    if (packet.size() < 8) begin
      fail("packet shorter than its preamble");
      return;
    end
    for (int i = 0; i < 5; i++) if (packet[i] != 8'h55) fail("preamble byte is not 0x55");
    for (int i = 7; i < packet.size(); i++) payload.push_back(packet[i]);
    if ($test$plusargs("trace")) begin
      $display("tb_ol_tx: packet at %0d, preamble %02x smd %02x, %0d bytes", packet_start,
               packet[5], packet[6], payload.size());
    end
    if (aborted) begin
      aborted_seen++;
      if (!abort_allowed) fail("packet ended with the error character");
      return;
    end
    if (smd_c_count(packet[5]) >= 0) begin
      int count = smd_c_count(packet[5]);
      int frag = smd_s_count(packet[6]);
      if (packet[5] == 8'h55) fail("continuation without smd-c");
      frag_seen++;
      if (!assembly_open) fail("continuation without an open frame");
      if (count != assembly_frame_count) fail("continuation frame count differs");
      if (frag != expect_frag_count) begin
        fail($sformatf("fragment count %0d, expected %0d", frag, expect_frag_count));
      end
      if (frag > max_frag_count_seen) max_frag_count_seen = frag;
      expect_frag_count = (expect_frag_count + 1) % 4;
      if (hold_seen_at_start) fragments_under_hold++;
      preempt_fragment(payload);
      return;
    end
    if (packet[5] != 8'h55) fail("seventh preamble byte is not 0x55");
    smd = packet[6];
    if (smd == SMD_E) begin
      if (express_seen < sent_frames[0].size() && payload == expected_bytes(
              sent_frames[0][express_seen]
          )) begin
        int wait_time = packet_start - sent_frames[0][express_seen].offered;
        if (mm_active && wait_time > express_wait_max[mm_add_frag]) begin
          express_wait_max[mm_add_frag] = wait_time;
        end
        if (!sent_frames[0][express_seen].bad) line_lengths.push_back(payload.size());
        express_seen++;
      end else if (preempt_seen < sent_frames[1].size() && payload == expected_bytes(
              sent_frames[1][preempt_seen]
          )) begin
        if (!sent_frames[1][preempt_seen].bad) line_lengths.push_back(payload.size());
        preempt_seen++;
      end else begin
        fail($sformatf("express frame of %0d bytes matches neither channel", payload.size()));
      end
    end else if (smd_s_count(smd) >= 0) begin
      if (assembly_open) fail("smd-s while a frame is open");
      if (hold_seen_at_start) fragments_under_hold++;
      assembly.delete();
      split_offsets.delete();
      assembly_open = 1;
      assembly_frame_count = smd_s_count(smd);
      expect_frag_count = 0;
      preempt_fragment(payload);
    end else if (smd == SMD_V || smd == SMD_R) begin
      bit [31:0] mcrc;
      if (payload.size() != 64) fail("verify or respond mpacket is not 60 bytes and an mcrc");
      for (int i = 0; i < 60 && i < payload.size(); i++) begin
        if (payload[i] != 0) fail("verify or respond data is not zero");
      end
      mcrc = crc32(payload, 0, 60) ^ `OL_MCRC_XOR;
      if (tail_word(payload) != mcrc) fail("verify or respond mcrc is wrong");
      if (smd == SMD_V) verify_seen++;
      else respond_seen++;
    end else begin
      fail($sformatf("unknown smd 0x%02x", smd));
    end
  endtask

  // a fragment ends with an mcrc, or with the frame's fcs when it is the last
  task automatic preempt_fragment(bytes_t payload);
    int n = payload.size() - 4;
    bit [31:0] check = tail_word(payload);
    if (n < 0) begin
      fail("fragment shorter than its check");
      return;
    end
    if (check == (crc32(payload, 0, n) ^ `OL_MCRC_XOR)) begin
      if (n < min_fragment()) fail($sformatf("fragment of %0d bytes below the minimum", n));
      for (int i = 0; i < n; i++) assembly.push_back(payload[i]);
      split_offsets.push_back(assembly.size());
    end else begin
      bytes_t whole = assembly;
      for (int i = 0; i < payload.size(); i++) whole.push_back(payload[i]);
      if (split_offsets.size() > 0) begin
        if (whole.size() - split_offsets[$] < 64) begin
          fail($sformatf("split leaves %0d bytes", whole.size() - split_offsets[$]));
        end
      end
      check_frame(1, whole);
      assembly_open = 0;
    end
  endtask

  always @(posedge clk) begin
    if (!dut.u_verify.hold_reg) hold_low_cycle <= cycle;
  end

  always @(posedge clk) begin
    if (!rst && m_tx_ready) begin
      for (int lane = 0; lane < 8; lane++) begin
        automatic byte unsigned value = m_tx_data[8*lane+:8];
        automatic bit control = m_tx_ctrl[lane];
        if (!in_packet) begin
          if (control && value == 8'hFB) begin
            in_packet = 1;
            packet.delete();
            packet_start = cycle;
            hold_seen_at_start = (cycle - hold_low_cycle > 10);
          end else if (!(control && value == 8'h07)) begin
            fail($sformatf("unexpected byte 0x%02x outside a packet", value));
          end
        end else if (control) begin
          in_packet = 0;
          if (value == 8'hFD) packet_done(0);
          else if (value == 8'hFE) packet_done(1);
          else fail($sformatf("control 0x%02x inside a packet", value));
        end else begin
          packet.push_back(value);
        end
      end
    end
  end

  // link partner: answers every verify after a short delay
  int verify_at = -1;
  int verify_answered = 0;

  always @(posedge clk) begin
    mm_respond_rx <= 1'b0;
    if (verify_seen > verify_answered && partner_responds && dut.u_verify.waiting_reg) begin
      verify_at <= cycle + 40;
      verify_answered <= verify_seen;
    end
    if (cycle == verify_at) begin
      mm_respond_rx <= 1'b1;
    end
  end

  // event counts
  int event_count[`OL_TXEV_W];

  always @(posedge clk) begin
    if (!rst) begin
      for (int i = 0; i < `OL_TXEV_W; i++) if (tx_event[i]) event_count[i]++;
      if (tx_event[`OL_TXEV_FRAME]) event_lengths.push_back(int'(tx_event[`OL_TXEV_LEN]));
      else if (tx_event[`OL_TXEV_LEN] != 0) fail("frame length without a frame event");
    end
  end

  function automatic void check_lengths();
    if (event_lengths.size() != line_lengths.size()) begin
      fail($sformatf("%0d frame events, %0d good frames on the line", event_lengths.size(),
                     line_lengths.size()));
    end
    for (int i = 0; i < event_lengths.size() && i < line_lengths.size(); i++) begin
      if (event_lengths[i] != line_lengths[i]) begin
        fail($sformatf("frame %0d counted as %0d bytes, %0d on the line", i, event_lengths[i],
                       line_lengths[i]));
      end
    end
  endfunction

  // charge report: bytes add up per frame to its wire length and the overhead, exactly
  // one done per frame read, busy from the first byte through done, held only while busy
  bit charge_exact = 1;
  int charge_sum[2] = '{0, 0};
  bit charge_busy[2] = '{0, 0};
  int charge_done[2] = '{0, 0};
  int charge_held_cycles = 0;

  always @(posedge clk) begin
    if (!rst) begin
      for (int ch = 0; ch < 2; ch++) begin
        automatic logic [`OL_CHG_W-1:0] charge = tx_charge[`OL_CHG_W*ch+:`OL_CHG_W];
        automatic int bytes = charge[`OL_CHG_BYTES];
        if (bytes != 0 && !charge[`OL_CHG_BUSY]) fail($sformatf("channel %0d bytes charged while not busy", ch));
        if (charge[`OL_CHG_HELD] && (ch == 0 || !charge[`OL_CHG_BUSY]))
          fail($sformatf("channel %0d held outside a frame", ch));
        if (charge[`OL_CHG_HELD]) charge_held_cycles++;
        if (charge_busy[ch] && !charge[`OL_CHG_BUSY]) fail($sformatf("channel %0d busy ended before done", ch));
        if (charge[`OL_CHG_BUSY] && !charge_busy[ch] && bytes == 0 && !charge[`OL_CHG_DONE])
          fail($sformatf("channel %0d busy without a byte", ch));
        charge_sum[ch] += bytes;
        charge_busy[ch] = charge[`OL_CHG_BUSY] && !charge[`OL_CHG_DONE];
        if (charge[`OL_CHG_DONE]) begin
          if (charge_expect[ch].size() == 0 && (charge_exact || queue_in[ch].size() == 0 || charge_owed[ch])) begin
            fail($sformatf("channel %0d done without a frame read", ch));
          end else if (charge_expect[ch].size() == 0) begin
            charge_owed[ch] = 1;
            charge_owed_seen++;
            if (charge_sum[ch] != `OL_CHG_OVERHEAD)
              fail($sformatf("channel %0d frame not read charged %0d bytes", ch, charge_sum[ch]));
            if (charge[`OL_CHG_QUEUE] != queue_in[ch][0].queue)
              fail($sformatf("channel %0d charge for queue %0d, expected %0d", ch, charge[`OL_CHG_QUEUE],
                             queue_in[ch][0].queue));
          end else begin
            automatic int want = charge_expect[ch].pop_front();
            automatic bit [5:0] queue = charge_queue[ch].pop_front();
            if (charge_exact ? charge_sum[ch] != want : charge_sum[ch] > want || charge_sum[ch] < `OL_CHG_OVERHEAD)
              fail($sformatf("channel %0d frame charged %0d bytes, expected %0d", ch, charge_sum[ch], want));
            if (charge[`OL_CHG_QUEUE] != queue)
              fail($sformatf("channel %0d charge for queue %0d, expected %0d", ch, charge[`OL_CHG_QUEUE], queue));
          end
          charge_sum[ch] = 0;
          charge_done[ch]++;
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(string name);
    int waited = 0;
    while (queue_in[0].size() > 0 || queue_in[1].size() > 0 || in_packet
           || dut.u_emit.phase_reg != 0 || dut.p_present || dut.e_valid) begin
      @(posedge clk);
      waited++;
      if (waited > STALL_LIMIT) $fatal(1, "tb_ol_tx: %s stalled", name);
    end
    wait_cycles(20);
    // the last cells finish when the pcs takes their words, two strobes at most
    for (int i = 0; i < 80 && marks_done != marks_given; i++) @(posedge clk);
    for (int ch = 0; ch < 2; ch++) begin
      if (charge_expect[ch].size() != 0)
        fail($sformatf("%s: channel %0d has %0d frames read but not charged", name, ch, charge_expect[ch].size()));
      if (marks_done[ch] != marks_given[ch])
        fail($sformatf("%s: channel %0d finished %0d cells of %0d marks given", name, ch, marks_done[ch],
                       marks_given[ch]));
    end
  endtask

  task automatic express(int len, bit bad = 0, bit ct = 0, int delay = 0);
    offer(0, len, bad, ct, delay);
    express_expect++;
  endtask

  task automatic preemptable(int len, int delay = 0);
    offer(1, len, 0, 0, delay);
    preempt_expect++;
  endtask

  // a frame with an optional vlan tag and r-tag, cut or grown to len bytes
  function automatic frame_t tag_frame(int len, bit vlan, bit rtag, bit [1:0] op, bit ct = 0);
    frame_t frame;
    for (int i = 0; i < 12; i++) frame.data.push_back(8'($urandom));
    if (vlan) begin
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'($urandom));
      frame.data.push_back(8'($urandom));
    end
    if (rtag) begin
      frame.data.push_back(8'hF1);
      frame.data.push_back(8'hC1);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'($urandom));
      frame.data.push_back(8'($urandom));
    end
    frame.data.push_back(8'h88);
    frame.data.push_back(8'hB5);
    while (frame.data.size() < len) frame.data.push_back(8'($urandom));
    while (frame.data.size() > len) frame.stale.push_front(frame.data.pop_back());
    frame.op = op;
    frame.late_end = 1'($urandom);
    frame.seq = 16'($urandom);
    frame.queue = 6'($urandom_range(0, 39));
    frame.ct = ct;
    return frame;
  endfunction

  function automatic bit [1:0] random_op();
    case ($urandom_range(0, 2))
      0: return `OL_RTAG_NONE;
      1: return `OL_RTAG_INSERT;
      default: return `OL_RTAG_REMOVE;
    endcase
  endfunction

  task automatic offer_frame(input int ch, input frame_t frame, input int delay = 0);
    frame.offered = cycle + delay;
    queue_in[ch].push_back(frame);
    offered_at[ch].push_back(cycle + delay);
    if (ch == 0) express_expect++;
    else preempt_expect++;
  endtask

  // A frame still arriving at the port's own rate: word k enters the buffer k word times after
  // the start word, the start word is read 45 cycles after it entered and every later word at
  // most 43 cycles after it entered. With latest set every later word comes at that bound.
  task automatic arriving(ref frame_t frame, input bit latest);
    int words = (frame.data.size() + 7) / 8;
    int at = 0;
    frame.word_at.delete();
    for (int k = 0; k < words; k++) begin
      int entered = k * strobe_period / strobe_step;
      int late = latest ? 43 : $urandom_range(0, 43);
      if (k > 0 && entered + late - 45 > at) at = entered + late - 45;
      frame.word_at.push_back(at);
    end
  endtask

  task automatic check_counts(string name);
    if (express_seen != express_expect) begin
      fail($sformatf("%s: %0d express frames seen, %0d expected", name, express_seen, express_expect
           ));
    end
    if (preempt_seen != preempt_expect) begin
      fail($sformatf(
           "%s: %0d preemptable frames seen, %0d expected", name, preempt_seen, preempt_expect));
    end
  endtask

  int frags_before;
  int edit_lengths[] = '{14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 60, 61, 62, 63, 64, 65,
                         66, 67, 68, 69, 70, 71, 72, 73, 74, 75, 76, 77, 78};
  int rate_steps[] = '{100, 50, 25, 10};

  initial begin
    for (int i = 0; i < `OL_TXEV_W; i++) event_count[i] = 0;
    wait_cycles(5);
    rst = 1'b0;
    wait_cycles(10);

    // mac merge off: both channels go out whole with smd-e
    express(100);
    preemptable(300);
    express(64);
    preemptable(1500);
    wait_drained("plain");
    check_counts("plain");
    if (frag_seen != 0) fail("continuation sent with mac merge off");

    // r-tag editing on both channels: every operation on tagged and untagged frames with and
    // without an r-tag, from the shortest host frames up, and 64-byte frames padded after removal
    foreach (edit_lengths[i]) begin
      for (int op = 0; op < 3; op++) begin
        for (int kind = 0; kind < 4; kind++) begin
          automatic bit vlan = kind[0];
          automatic bit rtag = kind[1];
          automatic int len = edit_lengths[i] + (vlan ? 2 : 0);
          automatic frame_t frame = tag_frame(len, vlan, rtag, 2'(op));
          offer_frame($urandom_range(0, 1), frame);
        end
      end
    end
    for (int i = 0; i < 60; i++) begin
      offer_frame($urandom_range(0, 1), tag_frame($urandom_range(60, 1500), $urandom_range(0, 1),
                                                  $urandom_range(0, 3) != 0, random_op()));
    end
    wait_drained("edit");
    check_counts("edit");

    // verify exchange, answered by the partner
    mm_tx_en <= 1'b1;
    wait_cycles(4000);
    if (!mm_active) fail("mac merge not active after a good verify");
    if (mm_status[`OL_MMST_VERIFY] != `OL_VST_SUCCEEDED) fail("verify status is not succeeded");
    if (verify_seen == 0) fail("no verify mpacket sent");

    // express frames break into long preemptable frames at legal points
    for (int minimum = 0; minimum < 4; minimum++) begin
      int at;
      at = 0;
      mm_add_frag = minimum[1:0];
      for (int i = 0; i < 12; i++) preemptable(200 + $urandom_range(0, 1300));
      for (int i = 0; i < 12; i++) begin
        at += $urandom_range(100, 500);
        express(64 + $urandom_range(0, 200), 0, 0, at);
      end
      wait_drained("preempt");
      $display("tb_ol_tx: minimum fragment %0d bytes, longest express wait %0d cycles",
               min_fragment(), express_wait_max[minimum]);
      if (express_wait_max[minimum] > express_bound()) begin
        fail($sformatf(
             "express waited %0d cycles, bound %0d", express_wait_max[minimum], express_bound()));
      end
    end
    check_counts("preempt");
    if (frag_seen == 0) fail("no continuation sent");

    // preemption of edited frames, the express frames edited too
    frags_before = frag_seen;
    for (int minimum = 0; minimum < 2; minimum++) begin
      int at;
      at = 0;
      mm_add_frag = minimum[1:0];
      for (int i = 0; i < 12; i++) begin
        offer_frame(1, tag_frame($urandom_range(200, 1500), $urandom_range(0, 1),
                                 $urandom_range(0, 3) != 0, random_op()));
      end
      for (int i = 0; i < 12; i++) begin
        at += $urandom_range(100, 500);
        offer_frame(0, tag_frame($urandom_range(60, 300), $urandom_range(0, 1),
                                 $urandom_range(0, 3) != 0, random_op()), at);
      end
      wait_drained("edit preempt");
    end
    check_counts("edit preempt");
    if (frag_seen == frags_before) fail("no edited frame preempted");

    // frames too short to split
    mm_add_frag <= 2'd0;
    for (int i = 0; i < 8; i++) begin
      preemptable(60 + $urandom_range(0, 70));
      express(64, 0, 0, $urandom_range(0, 40));
    end
    wait_drained("short");
    check_counts("short");

    // an express frame offered at every point of one preemptable frame: 123 bytes never split,
    // 124 is the shortest that splits after a first fragment of whole words, and 184 and 188
    // keep 60 bytes and the fcs after a split
    begin
      int rest_lengths[] = '{123, 124, 184, 188};
      foreach (rest_lengths[n]) begin
        frags_before = frag_seen;
        for (int at = 0; at < 100; at += 2) begin
          preemptable(rest_lengths[n]);
          express(64, 0, 0, at);
          wait_drained("split rest");
        end
        if (rest_lengths[n] < 124 && frag_seen != frags_before)
          fail($sformatf("a %0d-byte frame was split", rest_lengths[n]));
        if (rest_lengths[n] >= 124 && frag_seen == frags_before)
          fail($sformatf("no %0d-byte frame was split", rest_lengths[n]));
      end
      check_counts("split rest");
    end

    // a stored frame whose second cell is read late, with an express frame waiting from its
    // start: the first fragment ends at the first legal point, 64 bytes, before the feed has
    // run dry, and the frame is continued once the cell is in
    for (int i = 0; i < 6; i++) begin
      automatic frame_t frame = tag_frame(300 + 40 * i, i % 2, 0, `OL_RTAG_NONE);
      for (int k = 0; k < (frame.data.size() + 7) / 8; k++) frame.word_at.push_back(k < 8 ? 0 : 60);
      offer_frame(1, frame);
      express(64, 0, 0, 10 + i);
      wait_drained("late cell");
      if (split_offsets.size() == 0 || split_offsets[0] != 64)
        fail($sformatf("first fragment of %0d bytes, the first legal point is 64",
                       split_offsets.size() == 0 ? 0 : split_offsets[0]));
    end
    check_counts("late cell");

    // edited frames of the shortest splittable lengths as sent, their last words read late: every
    // edit splits at the first legal point from its stored length, and a frame one byte shorter
    // is never split
    for (int minimum = 0; minimum < 2; minimum++) begin
      automatic int first_point = 64 * (1 + minimum);
      automatic int shortest = first_point + 60;
      mm_add_frag = minimum[1:0];
      for (int n = shortest - 2; n <= shortest + 6; n++) begin
        for (int op = 0; op < 3; op++) begin
          for (int kind = 0; kind < 4; kind++) begin
            automatic bit vlan = kind[0];
            automatic bit rtag = kind[1];
            automatic int grow = (op == `OL_RTAG_INSERT && !rtag) ? 6 :
                (op == `OL_RTAG_REMOVE && rtag) ? -6 : 0;
            automatic frame_t frame = tag_frame(n - grow, vlan, rtag, 2'(op));
            if (edited(frame).size() != n) fail($sformatf("edge frame edited to %0d bytes", edited(frame).size()));
            for (int k = 0; k < (frame.data.size() + 7) / 8; k++) begin
              frame.word_at.push_back(k <= first_point / 8 ? 0 : (k - 3) * strobe_period / strobe_step);
            end
            offer_frame(1, frame);
            express(64, 0, 0, 10);
            wait_drained("edited edge");
            if (n >= shortest && (split_offsets.size() == 0 || split_offsets[0] != first_point)) begin
              fail($sformatf("%0d bytes as sent, op %0d, vlan %0d, r-tag %0d: first fragment of %0d bytes, expected %0d",
                             n, op, vlan, rtag, split_offsets.size() == 0 ? 0 : split_offsets[0], first_point));
            end
            if (n < shortest && split_offsets.size() != 0) begin
              fail($sformatf("%0d bytes as sent, op %0d, vlan %0d, r-tag %0d: split after %0d bytes",
                             n, op, vlan, rtag, split_offsets[0]));
            end
          end
        end
      end
    end
    mm_add_frag = 2'd0;
    check_counts("edited edge");

    // hold splits one frame five times, so the fragment count wraps
    frags_before = frag_seen;
    preemptable(1500);
    wait_cycles(60);
    for (int i = 0; i < 5; i++) begin
      mm_hold = 1'b1;
      wait_cycles(150);
      mm_hold = 1'b0;
      wait_cycles(60);
    end
    wait_drained("hold");
    check_counts("hold");
    if (frag_seen - frags_before != 5) begin
      fail($sformatf("%0d continuations under hold toggling, expected 5", frag_seen - frags_before
           ));
    end
    if (fragments_under_hold != 0) fail("preemptable data started under hold");
    if (max_frag_count_seen != 3) fail("fragment count did not reach 3");

    // hold splits frames whose r-tag is removed and inserted, held charge reported
    begin
      automatic int held_before = charge_held_cycles;
      frags_before = frag_seen;
      offer_frame(1, tag_frame(1500, 1, 1, `OL_RTAG_REMOVE));
      offer_frame(1, tag_frame(1400, 0, 0, `OL_RTAG_INSERT));
      wait_cycles(60);
      for (int i = 0; i < 8; i++) begin
        mm_hold = 1'b1;
        wait_cycles(150);
        mm_hold = 1'b0;
        wait_cycles(60);
      end
      wait_drained("edit hold");
      check_counts("edit hold");
      if (frag_seen - frags_before < 6) fail("edited frames not split under hold");
      if (charge_held_cycles - held_before < 600) fail("held frames not reported held");
    end

    // a respond to the partner's verify goes out
    mm_verify_rx <= 1'b1;
    wait_cycles(1);
    mm_verify_rx <= 1'b0;
    wait_cycles(200);
    if (respond_seen != 1) fail("no respond to the partner's verify");

    // cut-through express frame that ends bad is stomped
    express(300, 1, 1);
    express(200, 0, 1);
    wait_drained("stomp");
    check_counts("stomp");

    // a held frame is dropped when mac merge is disabled
    charge_exact = 0;
    preemptable(1500);
    wait_cycles(60);
    mm_hold <= 1'b1;
    wait_cycles(300);
    mm_tx_en <= 1'b0;
    wait_cycles(50);
    mm_hold <= 1'b0;
    wait_drained("abort");
    preempt_seen++;
    assembly_open = 0;
    if (event_count[`OL_TXEV_MM_DROP] != 1) fail("held frame not counted as dropped");
    if (mm_active) fail("mac merge still active after disable");
    charge_exact = 1;
    preemptable(400);
    express(100, 0, 0, 30);
    wait_drained("after abort");
    check_counts("after abort");

    // a failed verify leaves every frame express
    partner_responds <= 1'b0;
    mm_tx_en <= 1'b1;
    wait_cycles(4 * 512 * 2 + 2000);
    if (mm_status[`OL_MMST_VERIFY] != `OL_VST_FAILED) fail("verify did not fail");
    if (mm_active) fail("mac merge active after a failed verify");
    frags_before = frag_seen;
    preemptable(1500);
    express(80, 0, 0, 100);
    wait_drained("failed verify");
    check_counts("failed verify");
    if (frag_seen != frags_before) fail("continuation after a failed verify");

    // link down while a fragment is on the line, then while a frame is held
    partner_responds <= 1'b1;
    mm_tx_en <= 1'b0;
    wait_cycles(20);
    mm_tx_en <= 1'b1;
    wait_cycles(3000);
    if (!mm_active) fail("mac merge not active after the second verify");
    abort_allowed = 1;
    charge_exact = 0;
    preemptable(1500);
    wait_cycles(150);
    link_up <= 1'b0;
    wait_cycles(40);
    link_up <= 1'b1;
    wait_drained("link down on the line");
    preempt_seen++;
    assembly_open = 0;
    if (aborted_seen != 1)
      fail($sformatf("%0d packets aborted at link down, expected 1", aborted_seen));
    if (event_count[`OL_TXEV_MM_DROP] != 2) fail("frame on the line not counted at link down");
    wait_cycles(3000);
    if (!mm_active) fail("mac merge not active after link up");
    preemptable(1500);
    wait_cycles(60);
    mm_hold <= 1'b1;
    wait_cycles(300);
    link_up <= 1'b0;
    wait_cycles(40);
    link_up <= 1'b1;
    mm_hold <= 1'b0;
    wait_drained("link down while held");
    preempt_seen++;
    assembly_open = 0;
    abort_allowed = 0;
    charge_exact = 1;
    if (aborted_seen != 1) fail("held frame sent an error character");
    if (event_count[`OL_TXEV_MM_DROP] != 3) fail("held frame not counted at link down");
    wait_cycles(3000);
    preemptable(600);
    express(100, 0, 0, 100);
    wait_drained("after link down");
    check_counts("after link down");

    // mac merge turned off with a fragment on the line: the frame finishes whole
    preemptable(1500);
    wait_cycles(100);
    mm_tx_en <= 1'b0;
    wait_drained("disable on the line");
    check_counts("disable on the line");
    if (event_count[`OL_TXEV_MM_DROP] != 3) fail("frame on the line dropped at disable");

    // a frame started as express is finished whole when verify completes during it
    frags_before = frag_seen;
    mm_tx_en <= 1'b1;
    wait_cycles(12);
    preemptable(1500);
    express(80, 0, 0, 200);
    wait_drained("verify during a plain frame");
    check_counts("verify during a plain frame");
    if (!mm_active) fail("mac merge not active");

    // one gigabit
    strobe_step = 10;
    mm_add_frag <= 2'd0;
    for (int i = 0; i < 4; i++) begin
      preemptable(300 + $urandom_range(0, 600));
      express(64 + $urandom_range(0, 100), 0, 0, $urandom_range(100, 2000));
    end
    wait_drained("one gigabit");
    check_counts("one gigabit");

    // cut-through frames still arriving at the port's rate, one at a time on an idle port, each
    // later word as late as the buffer may bring it or at random; removal must not underrun
    foreach (rate_steps[r]) begin
      strobe_step = rate_steps[r];
      for (int i = 0; i < 16; i++) begin
        automatic frame_t frame = tag_frame($urandom_range(60, (r == 3) ? 200 : 600), $urandom_range(0, 1),
                                            i % 4 != 3, (i % 3 == 0) ? `OL_RTAG_NONE :
                                            (i % 3 == 1) ? `OL_RTAG_REMOVE : `OL_RTAG_INSERT, 1);
        arriving(frame, i % 2 == 0);
        offer_frame(0, frame, $urandom_range(0, 40));
        wait_drained("arriving");
      end
      check_counts("arriving");
    end

    // a start on a promise of the buffer that is not kept at 1 Gb/s: the frame underruns before
    // its first word is read, is charged once, drains, and later charges stay in step
    begin
      automatic frame_t frame = tag_frame(200, 1, 1, `OL_RTAG_NONE, 1);
      cfg_rate = `OL_RATE_1G;
      strobe_step = 10;
      wait_cycles(10);
      abort_allowed = 1;
      charge_exact = 0;
      for (int k = 0; k < 25; k++) frame.word_at.push_back(600);
      offer_frame(0, frame);
      rd_soon[0] = 1'b1;
      while (!dut.u_emit.start_taken) @(posedge clk);
      wait_cycles(100);
      rd_soon[0] = 1'b0;
      wait_drained("promise cut");
      express_seen++;
      if (aborted_seen != 2) fail("start on a broken promise not ended");
      if (event_count[`OL_TXEV_UNDERRUN] != 1) fail("broken promise not counted as an underrun");
      if (charge_owed_seen != 1) fail("frame ended before its read not charged ahead of it");
      abort_allowed = 0;
      charge_exact = 1;
      for (int i = 0; i < 4; i++) offer_frame(0, tag_frame($urandom_range(60, 300), 1, 1, random_op(), i % 2));
      wait_drained("after promise cut");
      check_counts("after promise cut");
      cfg_rate = `OL_RATE_10G;
    end
    strobe_step = 100;

    if (event_count[`OL_TXEV_FRAG] != frag_seen) fail("fragment events differ from continuations");
    if (event_count[`OL_TXEV_UNDERRUN] != 1) fail("underruns counted beyond the broken promise");
    check_lengths();
    $display("tb_ol_tx: %0d frame lengths compared", line_lengths.size());
    $display("tb_ol_tx: express %0d, preemptable %0d, continuations %0d, verify %0d, respond %0d",
             express_seen, preempt_seen, frag_seen, verify_seen, respond_seen);
    $display("tb_ol_tx: charges done express %0d, preemptable %0d, %0d cycles held", charge_done[0],
             charge_done[1], charge_held_cycles);
    $display("tb_ol_tx: cells finished express %0d, preemptable %0d", marks_done[0], marks_done[1]);
    if (marks_done[0] == 0 || marks_done[1] == 0) fail("no cell finished on a channel");
    if (errors != 0) $fatal(1, "tb_ol_tx: FAIL, %0d errors", errors);
    $display("tb_ol_tx: PASS");
    $finish;
  end

endmodule
