`include "ol_defs.vh"

module tb_ol_buf;

  localparam int PORTS = `OL_PORTS;
  localparam int HOST = `OL_HOST_PORT;
  localparam int CHANNELS = 2 * `OL_PORTS;
  localparam int CTXS = `OL_CTXS;
  localparam int LEVEL_W = 5;
  localparam int DW_W = `OL_DW_W;
  localparam int DESC_W = `OL_DESC_W;
  localparam int CELLS = `OL_CELLS;
  localparam int CELL_BYTES = `OL_CELL_BYTES;
  localparam int CNT_W = `OL_CELL_CNT_W;
  localparam int MAX_LEN = (1 << `OL_LEN_W) - 1;

  // word strobes per 1,024 cycles at 1, 2.5, 5 and 10 Gb/s
  localparam int RATE_1G = 30;
  localparam int RATE_2G5 = 75;
  localparam int RATE_5G = 150;
  localparam int RATE_10G = 300;
  // cycles from a start word at the buffer input to its offer on a read
  // channel, and from an offer to the transmit strobe that must find it
  localparam int START_DELAY = 45;
  localparam int FEED_CYCLES = 2;
  localparam int HEADER_WORD = 1;
  localparam int MIN_START_WORDS = 8;
  localparam int MIN_FRAGMENT_WORDS = 8;
  // gap, preamble and SMD between two frames or fragments on one port
  localparam int MIN_IDLE_WORDS = 3;
  localparam int ACCOUNT_DELAY = 8;
  localparam int STALL_LIMIT = 40000;
  localparam int RELEASE_WAIT = 2 * 256 + 64;
  localparam int INIT_LIMIT = 2 * `OL_RESET_CYCLES;

  typedef enum int {
    ANSWER_EARLY,
    ANSWER_AFTER_HEAD,
    ANSWER_AFTER_END,
    ANSWER_LATE
  } answer_mode_e;

  // own generator, so that every simulator replays the same stimulus
  class rng_c;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int range(int high, int low);
      if (high <= low) return low;
      return low + int'(next() % (high - low + 1));
    endfunction

    function int percent();
      return range(99, 0);
    endfunction
  endclass

  typedef class copy_c;

  class frame_c;
    int id;
    int port;
    int ctx;
    int len;
    bit bad;
    bit empty_tail;
    int gap;
    byte unsigned data[$];
    int words_total;
    int word_index;
    longint start_cycle;
    longint header_cycle;
    longint end_cycle;
    bit head_seen;
    bit end_seen;
    bit answered;
    bit released;
    bit released_early;
    bit preempted;
    int head_cell;
    longint end_time;
    int end_len;
    bit end_bad;
    answer_mode_e answer_mode;
    int answer_delay;
    int fanout;
    bit [PORTS-1:0] map;
    int accepted;
    int delivered;
    copy_c waiting[$];

    function new(int id, int port, int ctx, int len, bit bad, bit empty_tail, int gap, rng_c rng);
      this.id = id;
      this.port = port;
      this.ctx = ctx;
      this.len = len;
      this.bad = bad;
      this.empty_tail = empty_tail && len > 0 && len % 8 == 0;
      this.gap = gap;
      for (int i = 0; i < len; i++) data.push_back(8'(rng.next()));
      // frame number in the first bytes eases debugging
      for (int i = 0; i < 4 && i < len; i++) data[i] = 8'(id >> (24 - 8 * i));
      if (len == 0) words_total = 1;
      else words_total = (len + 7) / 8 + (this.empty_tail ? 1 : 0);
      header_cycle = -1;
    endfunction

    function logic [DW_W-1:0] word(int index, rng_c rng);
      logic [DW_W-1:0] w;
      int first = 8 * index;
      int count = len - first;
      if (count > 8) count = 8;
      if (count < 0) count = 0;
      w = {rng.next(), rng.next(), rng.next()};
      for (int b = 0; b < count; b++) w[8*b+:8] = data[first+b];
      w[`OL_DW_CNT] = `OL_BYTE_CNT_W'(count);
      w[`OL_DW_START] = index == 0;
      w[`OL_DW_END] = index == words_total - 1;
      w[`OL_DW_BAD] = index == words_total - 1 && bad;
      w[`OL_DW_PCTX] = port != HOST && ctx[0];
      return w;
    endfunction

    function int cells();
      return len == 0 ? 1 : (len + CELL_BYTES - 1) / CELL_BYTES;
    endfunction

    function int stored_cells();
      return end_len == 0 ? 1 : (end_len + CELL_BYTES - 1) / CELL_BYTES;
    endfunction

    function bit done();
      if (!end_seen || !answered) return 0;
      return released || delivered == fanout;
    endfunction
  endclass

  class copy_c;
    frame_c frame;
    int port;
    int channel;
    bit ct;
    logic [DESC_W-1:0] desc;
  endclass

  // dut
  logic clk;
  logic rst;
  wire init_done;
  logic [PORTS-1:0] s_dw_valid;
  logic [PORTS*DW_W-1:0] s_dw;
  wire room;
  wire m_head_valid;
  wire [`OL_HEAD_W-1:0] m_head;
  wire m_end_valid;
  wire [`OL_END_W-1:0] m_end;
  logic s_ans_valid;
  logic [`OL_ANS_W-1:0] s_ans;
  logic [PORTS-1:0] s_desc_valid;
  logic [PORTS-1:0] s_desc_pch;
  logic [PORTS*DESC_W-1:0] s_desc;
  wire [CHANNELS-1:0] s_desc_ready;
  wire [CHANNELS-1:0] m_rd_valid;
  wire [CHANNELS*DW_W-1:0] m_rd;
  wire [CHANNELS*DESC_W-1:0] m_rd_desc;
  wire [CHANNELS*LEVEL_W-1:0] m_rd_level;
  logic [CHANNELS-1:0] m_rd_ready;
  wire [CNT_W-1:0] free_cells;
  wire [PORTS*CNT_W-1:0] port_cells;
  wire [CHANNELS-1:0] m_rd_cell;
  logic [CHANNELS*`OL_DONE_W-1:0] cell_done;

  ol_buf dut (
      .clk         (clk),
      .rst         (rst),
      .init_done   (init_done),
      .s_dw_valid  (s_dw_valid),
      .s_dw        (s_dw),
      .room        (room),
      .m_head_valid(m_head_valid),
      .m_head      (m_head),
      .m_end_valid (m_end_valid),
      .m_end       (m_end),
      .s_ans_valid (s_ans_valid),
      .s_ans       (s_ans),
      .s_desc_valid(s_desc_valid),
      .s_desc_pch  (s_desc_pch),
      .s_desc      (s_desc),
      .s_desc_ready(s_desc_ready),
      .m_rd_valid  (m_rd_valid),
      .m_rd        (m_rd),
      .m_rd_desc   (m_rd_desc),
      .m_rd_level  (m_rd_level),
      .m_rd_ready  (m_rd_ready),
      .m_rd_cell   (m_rd_cell),
      .cell_done   (cell_done),
      .free_cells  (free_cells),
      .port_cells  (port_cells)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  // transmitter model: each marked word is finished a random number of
  // cycles after it is taken, at most a report's worth a cycle
  localparam int MARK_DELAY_MAX = 40;
  localparam int DONE_MAX = (1 << `OL_DONE_W) - 1;
  longint mark_due[CHANNELS][$];
  int marks_returned;

  // test state
  rng_c plan_rng;
  rng_c run_rng;
  int seed;
  int trace_channel;
  int trace_frame;
  int trace_context;
  bit late_answers;
  int phases;
  int length_cap;
  int max_errors;
  int ct_override;
  bit allow_preemption;
  longint cycle;
  longint last_progress;
  int errors;
  int next_id;
  bit running;
  string phase_name;

  // phase settings
  int fanout_mode;
  int ready_percent;
  int desc_percent;
  int ct_percent;
  int answer_max_delay;
  int cell_reserve;
  int rate_inc;
  bit paced;
  bit [CHANNELS-1:0] pace_mask;
  bit two_channel;
  int pch_ready_percent;
  int both_busy_cycles;

  frame_c plan[PORTS][$];
  frame_c current_express[PORTS];
  frame_c current_preempt[PORTS];
  int rate_acc[PORTS];
  int words_since_start[PORTS];
  int fragment_words[PORTS];
  int idle_words[PORTS];
  frame_c last_sent[PORTS];

  frame_c wait_head[CTXS][$];
  frame_c wait_end[CTXS][$];
  frame_c wait_answer[CTXS][$];
  frame_c live[$];
  int answer_rotor;

  copy_c channel_ready[CHANNELS][$];
  copy_c channel_out[CHANNELS][$];
  copy_c desc_current[PORTS];
  bit read_in_frame[CHANNELS];
  bit read_mismatch[CHANNELS];
  byte unsigned read_bytes[CHANNELS][$];
  bit stray_reported[CHANNELS];

  // statistics
  int frames_started;
  int frames_done;
  int copies_read;
  int copies_drained;
  int heads_seen;
  int ends_seen;
  int answers_sent;
  int fanout_seen[10];
  int min_free;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0d [%s]: %s", cycle, phase_name, message);
    if (errors >= max_errors) $fatal(1, "tb_ol_buf: too many errors");
  endfunction

  function automatic int random_percent();
    return run_rng.percent();
  endfunction

  function automatic bit traced(frame_c f);
    return f.id == trace_frame || f.ctx == trace_context;
  endfunction

  // stimulus plan
  function automatic void add_frame(int port, int len, bit preempt, bit bad, bit empty_tail, int gap);
    int ctx = port == HOST ? `OL_HOST_CTX : 2 * port + (preempt ? 1 : 0);
    frame_c f = new(next_id, port, ctx, len > length_cap ? len % (length_cap + 1) : len, bad, empty_tail, gap, plan_rng);
    int mode = paced ? 0 : plan_rng.range(late_answers ? 3 : 1, 0);
    next_id++;
    f.answer_mode = answer_mode_e'(mode);
    f.answer_delay = plan_rng.range(answer_max_delay, 3);
    plan[port].push_back(f);
  endfunction

  function automatic int pick_fanout(frame_c f);
    int roll = random_percent();
    case (fanout_mode)
      0: begin
        if (roll < 6) return 0;
        if (roll < 70) return 1;
        return run_rng.range(3, 2);
      end
      1: begin
        if (roll < 8) return 0;
        if (roll < 45) return 1;
        if (roll < 75) return run_rng.range(3, 2);
        if (roll < 93) return run_rng.range(8, 4);
        return 9;
      end
      2: return roll < 50 ? 9 : 8;
      default: return 1;
    endcase
  endfunction

  function automatic bit [PORTS-1:0] pick_map(frame_c f, int fanout);
    bit [PORTS-1:0] map = '0;
    int count = 0;
    if (fanout_mode >= 3) begin
      map[(f.port + 1) % `OL_LINE_PORTS] = 1'b1;
      return map;
    end
    if (fanout_mode == 2 && fanout == 8) begin
      map = '1;
      map[f.port] = 1'b0;
      return map;
    end
    while (count < fanout) begin
      int p = run_rng.range(PORTS - 1, 0);
      if (!map[p]) begin
        map[p] = 1'b1;
        count++;
      end
    end
    return map;
  endfunction

  // descriptors become ready when their frame allows it
  function automatic void release_copies(frame_c f);
    for (int i = f.waiting.size() - 1; i >= 0; i--) begin
      copy_c c = f.waiting[i];
      if ((c.ct && f.head_seen) || (!c.ct && f.end_seen)) begin
        c.desc = '0;
        c.desc[`OL_DESC_HEAD] = `OL_CELL_W'(f.head_cell);
        c.desc[`OL_DESC_CTX] = `OL_CTX_W'(f.ctx);
        c.desc[`OL_DESC_FANOUT] = `OL_FANOUT_W'(f.fanout);
        c.desc[`OL_DESC_CT] = c.ct;
        c.desc[`OL_DESC_BAD] = c.ct ? 1'b0 : f.end_bad;
        c.desc[`OL_DESC_LEN] = c.ct ? '0 : `OL_LEN_W'(f.end_len);
        c.desc[`OL_DESC_RTAG_OP] = `OL_RTAG_NONE;
        c.desc[`OL_DESC_SEQ] = 16'(run_rng.next());
        c.desc[`OL_DESC_TAGGED] = 1'(run_rng.next());
        c.desc[`OL_DESC_QUEUE] = `OL_QUEUE_W'(run_rng.range(`OL_QUEUES - 1, 0));
        c.desc[`OL_DESC_SRC] = `OL_PORT_W'(f.port);
        channel_ready[c.channel].push_back(c);
        f.waiting.delete(i);
      end
    end
  endfunction

  // head and end records
  task automatic monitor_records();
    if (m_head_valid) begin
      int ctx = int'(m_head[`OL_HEAD_CTX]);
      heads_seen++;
      last_progress = cycle;
      if (ctx >= CTXS || wait_head[ctx].size() == 0) begin
        fail($sformatf("head record for context %0d with no frame waiting for one", ctx));
      end else begin
        frame_c f = wait_head[ctx].pop_front();
        f.head_seen = 1;
        f.head_cell = int'(m_head[`OL_HEAD_CELL]);
        if (traced(f)) $display("trace %0d: frame %0d head record, cell %0d", cycle, f.id, f.head_cell);
        release_copies(f);
      end
    end

    if (m_end_valid) begin
      int ctx = int'(m_end[`OL_END_CTX]);
      ends_seen++;
      last_progress = cycle;
      if (ctx >= CTXS || wait_end[ctx].size() == 0) begin
        fail($sformatf("end record for context %0d with no frame waiting for one", ctx));
      end else begin
        frame_c f = wait_end[ctx].pop_front();
        int len = int'(m_end[`OL_END_LEN]);
        bit bad = m_end[`OL_END_BAD];
        if (!f.head_seen) fail($sformatf("frame %0d (context %0d): end record before its head record", f.id, ctx));
        if (f.word_index != f.words_total)
          fail($sformatf("frame %0d (context %0d): end record after %0d of %0d words", f.id, ctx, f.word_index,
                         f.words_total));
        if (!f.released_early) begin
          if (len != f.len || bad != f.bad)
            fail($sformatf("frame %0d (context %0d%s): end record length %0d bad %0d, expected %0d bad %0d", f.id,
                           ctx, f.preempted ? ", preempted" : "", len, bad, f.len, f.bad));
          if (f.head_seen && int'(m_end[`OL_END_CELL]) != f.head_cell)
            fail($sformatf("frame %0d (context %0d): end record names cell %0d, head cell %0d", f.id, ctx,
                           int'(m_end[`OL_END_CELL]), f.head_cell));
        end
        if (traced(f))
          $display("trace %0d: frame %0d end record, cell %0d length %0d bad %0d", cycle, f.id,
                   int'(m_end[`OL_END_CELL]), len, bad);
        f.end_seen = 1;
        f.end_time = cycle;
        f.end_len = len;
        f.end_bad = bad;
        release_copies(f);
      end
    end
  endtask

  // descriptors taken by the buffer
  task automatic monitor_descriptors();
    for (int p = 0; p < PORTS; p++) begin
      int channel = 2 * p + int'(s_desc_pch[p]);
      if (s_desc_valid[p] && s_desc_ready[channel]) begin
        copy_c c = desc_current[p];
        frame_c f = c.frame;
        f.accepted++;
        last_progress = cycle;
        if (trace_channel == channel)
          $display("trace %0d: channel %0d takes frame %0d (%0d bytes, context %0d, %s, fanout %0d, head %0d, end %0d)",
                   cycle, channel, f.id, f.len, f.ctx, c.ct ? "cut-through" : "store-and-forward", f.fanout,
                   f.head_cell, f.end_seen);
        if (c.ct || !f.end_bad) begin
          channel_out[channel].push_back(c);
        end else begin
          f.delivered++;
          copies_drained++;
        end
        desc_current[p] = null;
      end
    end
  endtask

  // read data
  task automatic monitor_reads();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [DW_W-1:0] w = m_rd[ch*DW_W+:DW_W];
      if (!m_rd_valid[ch]) continue;
      if (!read_in_frame[ch] && channel_out[ch].size() == 0) begin
        if (!stray_reported[ch]) fail($sformatf("channel %0d: read data with no descriptor outstanding", ch));
        stray_reported[ch] = 1;
        continue;
      end
      if (!m_rd_ready[ch]) continue;
      last_progress = cycle;
      if (trace_channel == ch)
        $display("trace %0d: channel %0d word start %0d end %0d bad %0d count %0d data %016x", cycle, ch,
                 w[`OL_DW_START], w[`OL_DW_END], w[`OL_DW_BAD], w[`OL_DW_CNT], w[`OL_DW_DATA]);
      begin
        copy_c c = channel_out[ch][0];
        frame_c f = c.frame;
        int count = int'(w[`OL_DW_CNT]);
        if (!read_in_frame[ch]) begin
          if (!w[`OL_DW_START]) fail($sformatf("channel %0d frame %0d: first word without start", ch, f.id));
          if (m_rd_desc[ch*DESC_W+:DESC_W] !== c.desc)
            fail($sformatf("channel %0d frame %0d: descriptor %h shown with the start word, %h handed in", ch,
                           f.id, m_rd_desc[ch*DESC_W+:DESC_W], c.desc));
          read_in_frame[ch] = 1;
          read_mismatch[ch] = 0;
          read_bytes[ch].delete();
        end else if (w[`OL_DW_START]) begin
          fail($sformatf("channel %0d frame %0d: start inside the frame after %0d bytes", ch, f.id,
                         read_bytes[ch].size()));
        end
        // a word that ends a cell of the copy carries its mark back from the transmitter
        begin
          int index = read_bytes[ch].size() / 8;
          bit late_empty = w[`OL_DW_END] && count == 0 && index % 8 == 0 && index > 0;
          bit mark = (index % 8 == 7) || (w[`OL_DW_END] && !late_empty);
          if (m_rd_cell[ch] !== mark)
            fail($sformatf("channel %0d frame %0d: word %0d cell mark %0d, expected %0d", ch, f.id, index,
                           m_rd_cell[ch], mark));
          if (m_rd_cell[ch]) mark_due[ch].push_back(cycle + run_rng.range(MARK_DELAY_MAX, 1));
        end
        for (int b = 0; b < 8 && !read_mismatch[ch]; b++) begin
          int offset = read_bytes[ch].size() + b;
          if ((w[`OL_DW_END] && b >= count) || offset >= f.len) break;
          if (w[8*b+:8] != f.data[offset]) begin
            read_mismatch[ch] = 1;
            fail($sformatf("channel %0d frame %0d (%0d bytes, context %0d, %s%s): byte %0d is %02x, expected %02x",
                           ch, f.id, f.len, f.ctx, c.ct ? "cut-through" : "store-and-forward",
                           f.preempted ? ", preempted" : "", offset, w[8*b+:8], f.data[offset]));
          end
        end
        if (w[`OL_DW_END]) begin
          bit bad_expected = c.ct ? f.bad : 1'b0;
          if (count > 8) fail($sformatf("channel %0d frame %0d: last word counts %0d bytes", ch, f.id, count));
          for (int b = 0; b < count && b < 8; b++) read_bytes[ch].push_back(w[8*b+:8]);
          if (read_bytes[ch].size() != f.len) begin
            fail($sformatf("channel %0d frame %0d: %0d bytes read, %0d stored", ch, f.id, read_bytes[ch].size(),
                           f.len));
          end
          if (w[`OL_DW_BAD] !== bad_expected)
            fail($sformatf("channel %0d frame %0d: end status bad %0d, expected %0d (%s)", ch, f.id,
                           w[`OL_DW_BAD], bad_expected, c.ct ? "cut-through" : "store-and-forward"));
          void'(channel_out[ch].pop_front());
          read_in_frame[ch] = 0;
          f.delivered++;
          copies_read++;
        end else begin
          for (int b = 0; b < 8; b++) read_bytes[ch].push_back(w[8*b+:8]);
          if (read_bytes[ch].size() > f.len + 8) begin
            fail($sformatf("channel %0d frame %0d: read runs past its %0d bytes (%s)", ch, f.id, f.len, c.ct ? "cut-through" : "store-and-forward"));
            void'(channel_out[ch].pop_front());
            read_in_frame[ch] = 0;
            f.delivered++;
          end
        end
      end
    end
  endtask

  task automatic return_cells();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      int count = 0;
      while (count < DONE_MAX && mark_due[ch].size() != 0 && mark_due[ch][0] <= cycle) begin
        void'(mark_due[ch].pop_front());
        count++;
      end
      marks_returned += count;
      cell_done[ch*`OL_DONE_W+:`OL_DONE_W] <= `OL_DONE_W'(count);
    end
  endtask

  // cells held by frames that not every reader has been given
  task automatic check_cells();
    int held = 0;
    if (free_cells > CELLS) fail($sformatf("free_cells %0d exceeds the buffer", free_cells));
    if (int'(free_cells) < min_free) min_free = int'(free_cells);
    foreach (live[i]) begin
      frame_c f = live[i];
      if (f.end_seen && cycle - f.end_time >= ACCOUNT_DELAY && !f.released && (!f.answered || f.accepted < f.fanout))
        held += f.stored_cells();
    end
    if (CELLS - int'(free_cells) < held)
      fail($sformatf("free_cells %0d, but %0d cells belong to frames not yet handed to every reader", free_cells,
                     held));
    for (int i = live.size() - 1; i >= 0; i--) begin
      if (live[i].done()) begin
        live.delete(i);
        frames_done++;
      end
    end
  endtask

  // ingress words at 10 Gb/s spacing
  function automatic bit can_start(int p, frame_c f);
    if (words_since_start[p] < MIN_START_WORDS + f.gap) return 0;
    if (int'(free_cells) < cell_reserve + f.cells()) return 0;
    if (f.ctx[0] && p != HOST) return current_express[p] == null && current_preempt[p] == null;
    if (current_preempt[p] != null && !allow_preemption) return 0;
    return current_express[p] == null && (current_preempt[p] == null || fragment_words[p] >= MIN_FRAGMENT_WORDS);
  endfunction

  task automatic send_word(int p, frame_c f);
    s_dw_valid[p] <= 1'b1;
    s_dw[p*DW_W+:DW_W] <= f.word(f.word_index, run_rng);
    last_progress = cycle;
    if (traced(f) && (f.word_index == 0 || f.word_index == f.words_total - 1))
      $display("trace %0d: frame %0d word %0d of %0d on port %0d, context %0d, free_cells %0d", cycle, f.id,
               f.word_index, f.words_total, p, f.ctx, free_cells);
    if (f.word_index == 0) begin
      f.start_cycle = cycle;
      wait_head[f.ctx].push_back(f);
      wait_end[f.ctx].push_back(f);
      wait_answer[f.ctx].push_back(f);
      live.push_back(f);
      frames_started++;
    end
    if (f.header_cycle < 0 && (f.word_index == HEADER_WORD || f.word_index == f.words_total - 1))
      f.header_cycle = cycle;
    f.word_index++;
    if (f.word_index == f.words_total) begin
      f.end_cycle = cycle;
      if (current_express[p] == f) current_express[p] = null;
      if (current_preempt[p] == f) current_preempt[p] = null;
    end
  endtask

  task automatic drive_words();
    s_dw_valid <= '0;
    for (int p = 0; p < PORTS; p++) begin
      rate_acc[p] += rate_inc;
      if (rate_acc[p] < 1024) continue;
      rate_acc[p] -= 1024;
      words_since_start[p]++;
      if (current_express[p] == null && plan[p].size() != 0 && can_start(p, plan[p][0])) begin
        frame_c f = plan[p].pop_front();
        words_since_start[p] = 0;
        if (f.ctx[0] && p != HOST) current_preempt[p] = f;
        else current_express[p] = f;
        if (current_preempt[p] != null && current_preempt[p] != f) current_preempt[p].preempted = 1;
        fragment_words[p] = 0;
      end
      begin
        frame_c next = current_express[p] != null ? current_express[p] : current_preempt[p];
        if (next != null && next != last_sent[p] && idle_words[p] < MIN_IDLE_WORDS) next = null;
        if (next == null) begin
          idle_words[p]++;
        end else begin
          if (next == current_preempt[p]) fragment_words[p]++;
          idle_words[p] = 0;
          last_sent[p] = next;
          send_word(p, next);
        end
      end
    end
  endtask

  // admission answers, one a cycle, in frame order per context
  task automatic drive_answer();
    s_ans_valid <= 1'b0;
    for (int k = 0; k < CTXS; k++) begin
      int ctx = (answer_rotor + k) % CTXS;
      frame_c f;
      bit go;
      if (wait_answer[ctx].size() == 0) continue;
      f = wait_answer[ctx][0];
      if (f.header_cycle < 0 || cycle < f.header_cycle + f.answer_delay) continue;
      case (f.answer_mode)
        ANSWER_EARLY: go = 1;
        ANSWER_AFTER_HEAD: go = f.head_seen;
        ANSWER_AFTER_END: go = f.end_seen;
        default: go = f.end_seen && cycle >= f.end_time + f.answer_delay;
      endcase
      if (!go) continue;
      void'(wait_answer[ctx].pop_front());
      answer_rotor = ctx + 1;
      f.fanout = pick_fanout(f);
      f.map = pick_map(f, f.fanout);
      f.answered = 1;
      answers_sent++;
      if (traced(f))
        $display("trace %0d: frame %0d answer fanout %0d map %03x", cycle, f.id, f.fanout, f.map);
      fanout_seen[f.fanout]++;
      s_ans_valid <= 1'b1;
      s_ans <= {`OL_PORTS'(f.map), `OL_FANOUT_W'(f.fanout), `OL_CTX_W'(ctx)};
      if (f.fanout == 0) begin
        f.released = 1;
        f.released_early = !f.end_seen;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (f.map[p]) begin
          copy_c c = new();
          c.frame = f;
          c.port = p;
          c.ct = random_percent() < ct_percent;
          if (feed_model) c.ct = !f.ctx[0] && c.ct;
          if (feed_model) c.channel = 2 * p + int'(f.ctx[0]);
          else if (two_channel) c.channel = 2 * p + (c.ct ? 0 : 1);
          else if (paced) c.channel = 2 * p;
          else c.channel = 2 * p + int'(run_rng.range(1, 0));
          f.waiting.push_back(c);
        end
      end
      release_copies(f);
      break;
    end
  endtask

  // descriptors, held until taken
  task automatic drive_descriptors();
    for (int p = 0; p < PORTS; p++) begin
      int first;
      if (desc_current[p] != null) continue;
      s_desc_valid[p] <= 1'b0;
      if (random_percent() >= desc_percent) continue;
      first = run_rng.range(1, 0);
      for (int k = 0; k < 2; k++) begin
        int channel = 2 * p + ((first + k) % 2);
        if (channel_ready[channel].size() != 0) begin
          copy_c c = channel_ready[channel].pop_front();
          desc_current[p] = c;
          s_desc_valid[p] <= 1'b1;
          s_desc_pch[p] <= 1'(channel % 2);
          s_desc[p*DESC_W+:DESC_W] <= c.desc;
          break;
        end
      end
    end
  endtask

  task automatic drive_ready();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (paced && pace_mask[ch]) continue;
      m_rd_ready[ch] <= random_percent() < (ch % 2 == 1 ? pch_ready_percent : ready_percent);
    end
    for (int p = 0; p < PORTS; p++)
      if (read_in_frame[2*p] && read_in_frame[2*p+1]) both_busy_cycles++;
  endtask

  // A paced channel takes words as a transmitter at the ingress rate would:
  // the start word at the first strobe at least FEED_CYCLES + 1 after the
  // offer, then one word a strobe, each due FEED_CYCLES before its strobe.
  int pace_phase[CHANNELS];
  longint pace_strobe[CHANNELS];
  bit pace_busy[CHANNELS];
  int pace_words[CHANNELS];
  int pace_starts;
  int pace_late;
  int start_delay_min;
  int start_delay_max;

  function automatic bit strobe_at(longint now, int phase);
    longint n = now - longint'(phase);
    if (n < 0) return 0;
    return (((n + 1) * rate_inc) >> 10) != ((n * rate_inc) >> 10);
  endfunction

  function automatic longint next_strobe(longint from, int phase);
    longint n = from;
    while (!strobe_at(n, phase)) n++;
    return n;
  endfunction

  task automatic pace_reads();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [DW_W-1:0] w = m_rd[ch*DW_W+:DW_W];
      bit take = 0;
      if (!pace_mask[ch]) continue;
      if (!pace_busy[ch]) begin
        if (m_rd_valid[ch] && w[`OL_DW_START] && channel_out[ch].size() != 0) begin
          copy_c c = channel_out[ch][0];
          frame_c f = c.frame;
          int delay = int'(cycle - f.start_cycle) - 1;
          pace_busy[ch] = 1;
          pace_words[ch] = 0;
          pace_phase[ch] = run_rng.range(40, 0);
          pace_strobe[ch] = next_strobe(cycle + FEED_CYCLES + 1, pace_phase[ch]);
          if (c.ct && f.answer_mode != ANSWER_LATE) begin
            pace_starts++;
            if (delay < start_delay_min) start_delay_min = delay;
            if (delay > start_delay_max) start_delay_max = delay;
            if (delay < START_DELAY && f.end_cycle < 0)
              fail($sformatf("channel %0d frame %0d: start word offered %0d cycles after it arrived", ch, f.id,
                             delay));
          end
        end
      end
      if (pace_busy[ch] && cycle == pace_strobe[ch] - FEED_CYCLES) begin
        if (!m_rd_valid[ch]) begin
          pace_late++;
          fail($sformatf("channel %0d: word %0d of a paced frame not offered %0d cycles before its strobe", ch,
                         pace_words[ch], FEED_CYCLES));
        end else begin
          take = 1;
          pace_words[ch]++;
          if (w[`OL_DW_END]) pace_busy[ch] = 0;
        end
        pace_strobe[ch] = next_strobe(pace_strobe[ch] + 1, pace_phase[ch]);
      end
      m_rd_ready[ch] <= take;
    end
  endtask

  // Line model of a transmitter: each channel has a feed that takes words
  // while it holds fewer than its depth, and the line sends one word a strobe
  // from the express feed or the preemptable one. A preemptable frame is split
  // after MIN_FRAGMENT_WORDS words when an express frame is ready and
  // SPLIT_REST_WORDS more words of it are held, and is continued when no
  // express frame waits. An R-TAG removal takes two words for the first word
  // sent and an insertion sends one word more. A word missing at its strobe is
  // an underrun.
  localparam int EXPRESS_FEED_WORDS = 6;
  localparam int PREEMPT_FEED_WORDS = 10;
  localparam int SPLIT_REST_WORDS = 8;

  typedef enum int {
    LINE_IDLE,
    LINE_EXPRESS,
    LINE_PREEMPT
  } line_e;

  bit feed_model;
  int rtag_mode[PORTS];
  longint feed_time[CHANNELS][$];
  bit feed_start[CHANNELS][$];
  bit feed_end[CHANNELS][$];
  line_e line_state[PORTS];
  int line_gap[PORTS];
  int line_phase[PORTS];
  bit line_held[PORTS];
  bit line_dry[PORTS];
  int fragment_sent[PORTS];
  int frame_sent[PORTS];
  int feed_splits;
  int feed_continued;
  int feed_express;
  bit remove_waited[PORTS];

  // a frame can start once its start word is held
  function automatic bit feed_at_start(int ch);
    return feed_time[ch].size() != 0 && feed_time[ch][0] <= cycle && feed_start[ch][0];
  endfunction

  // held words up to the frame's end, at most limit
  function automatic int feed_rest(int ch, int limit);
    int n = 0;
    foreach (feed_end[ch][i]) begin
      if (n == limit) break;
      n++;
      if (feed_end[ch][i]) break;
    end
    return n;
  endfunction

  function automatic void line_send(int p, int ch);
    int take = 1;
    bit last;
    if (rtag_mode[p] == 1 && frame_sent[p] == 1) begin
      frame_sent[p]++;
      return;
    end
    if (rtag_mode[p] == 2 && frame_sent[p] == 0 && feed_end[ch].size() != 0 && !feed_end[ch][0]) take = 2;
    if (feed_time[ch].size() < take || feed_time[ch][take-1] > cycle) begin
      if (!line_dry[p])
        fail($sformatf("port %0d: %s frame runs dry after %0d words on the line", p,
                       ch % 2 == 1 ? "preemptable" : "express", frame_sent[p]));
      line_dry[p] = 1;
      return;
    end
    line_dry[p] = 0;
    repeat (take) begin
      last = feed_end[ch].pop_front();
      void'(feed_time[ch].pop_front());
      void'(feed_start[ch].pop_front());
    end
    frame_sent[p]++;
    if (ch % 2 == 1) fragment_sent[p]++;
    if (last) begin
      line_state[p] = LINE_IDLE;
      line_gap[p] = MIN_IDLE_WORDS;
    end
  endfunction

  task automatic feed_reads();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [DW_W-1:0] w = m_rd[ch*DW_W+:DW_W];
      int depth;
      if (!pace_mask[ch]) continue;
      depth = (ch % 2 == 0 ? EXPRESS_FEED_WORDS : PREEMPT_FEED_WORDS) + (rtag_mode[ch/2] == 2 ? 1 : 0);
      if (m_rd_valid[ch] && m_rd_ready[ch]) begin
        feed_time[ch].push_back(cycle + FEED_CYCLES + (w[`OL_DW_START] ? 1 : 0));
        feed_start[ch].push_back(w[`OL_DW_START]);
        feed_end[ch].push_back(w[`OL_DW_END]);
      end
      m_rd_ready[ch] <= feed_time[ch].size() < depth;
    end
    for (int p = 0; p < `OL_LINE_PORTS; p++) begin
      int express = 2 * p;
      int preempt = 2 * p + 1;
      if (!strobe_at(cycle, line_phase[p])) continue;
      if (line_gap[p] > 0) begin
        line_gap[p]--;
        continue;
      end
      case (line_state[p])
        LINE_IDLE: begin
          frame_sent[p] = 0;
          // a cut-through start after a removal waits one strobe more, as the transmitter's does
          if (rtag_mode[p] == 2 && feed_at_start(express) && !remove_waited[p]) begin
            remove_waited[p] = 1;
          end else if (feed_at_start(express)) begin
            remove_waited[p] = 0;
            line_state[p] = LINE_EXPRESS;
            feed_express++;
            line_send(p, express);
          end else if (line_held[p]) begin
            line_state[p] = LINE_PREEMPT;
            line_held[p] = 0;
            fragment_sent[p] = 0;
            frame_sent[p] = 2;
            feed_continued++;
            line_send(p, preempt);
          end else if (feed_at_start(preempt)) begin
            line_state[p] = LINE_PREEMPT;
            fragment_sent[p] = 0;
            line_send(p, preempt);
          end
        end
        LINE_EXPRESS: line_send(p, express);
        default: begin
          line_send(p, preempt);
          if (line_state[p] == LINE_PREEMPT && !line_dry[p] && feed_at_start(express) &&
              fragment_sent[p] >= MIN_FRAGMENT_WORDS && feed_rest(preempt, SPLIT_REST_WORDS) == SPLIT_REST_WORDS &&
              !feed_end[preempt][SPLIT_REST_WORDS-1]) begin
            line_state[p] = LINE_IDLE;
            line_held[p] = 1;
            line_gap[p] = MIN_IDLE_WORDS + 1;
            feed_splits++;
          end
        end
      endcase
    end
  endtask

  // the sequences below act at the falling edge, so they never race the monitors
  always @(posedge clk) begin
    cycle++;
    if (running) begin
      monitor_records();
      monitor_descriptors();
      monitor_reads();
      check_cells();
      drive_words();
      drive_answer();
      drive_descriptors();
      drive_ready();
      if (paced && feed_model) feed_reads();
      else if (paced) pace_reads();
      return_cells();
    end else begin
      s_dw_valid <= '0;
      s_ans_valid <= 1'b0;
      s_desc_valid <= '0;
      m_rd_ready <= '0;
      cell_done <= '0;
    end
  end

  // phase control
  function automatic bit idle();
    for (int p = 0; p < PORTS; p++) begin
      if (plan[p].size() != 0 || current_express[p] != null || current_preempt[p] != null) return 0;
      if (desc_current[p] != null) return 0;
    end
    for (int ch = 0; ch < CHANNELS; ch++)
      if (channel_ready[ch].size() != 0 || channel_out[ch].size() != 0 || mark_due[ch].size() != 0) return 0;
    return live.size() == 0;
  endfunction

  task automatic dump_state();
    $display("state at %0d: %0d frames live", cycle, live.size());
    foreach (live[i]) begin
      frame_c f = live[i];
      if (i >= 12) break;
      $display("  frame %0d port %0d context %0d len %0d words %0d/%0d head %0d end %0d answered %0d fanout %0d accepted %0d delivered %0d waiting %0d",
               f.id, f.port, f.ctx, f.len, f.word_index, f.words_total, f.head_seen, f.end_seen, f.answered,
               f.fanout, f.accepted, f.delivered, f.waiting.size());
    end
    for (int ch = 0; ch < CHANNELS; ch++)
      if (channel_out[ch].size() != 0 || channel_ready[ch].size() != 0)
        $display("  channel %0d: %0d ready, %0d handed, in frame %0d after %0d bytes", ch, channel_ready[ch].size(),
                 channel_out[ch].size(), read_in_frame[ch], read_bytes[ch].size());
  endtask

  task automatic wait_idle();
    last_progress = cycle;
    while (!idle()) begin
      @(negedge clk);
      if (cycle - last_progress > STALL_LIMIT) begin
        fail("no progress");
        dump_state();
        $fatal(1, "tb_ol_buf: stalled in phase %s", phase_name);
      end
    end
    // A fanout-zero frame answered at its end is released one cell every two
    // cycles after the frame is done here, 512 cycles for the longest one.
    repeat (200) @(negedge clk);
    for (int wait_cycles = 0; wait_cycles < RELEASE_WAIT && free_cells != CELLS; wait_cycles++)
      @(negedge clk);
    if (free_cells != CELLS) fail($sformatf("idle with free_cells %0d, expected %0d", free_cells, CELLS));
    if (!room) fail("idle without room");
    for (int p = 0; p < PORTS; p++)
      if (port_cells[p*CNT_W+:CNT_W] != 0)
        fail($sformatf("idle with port_cells[%0d] = %0d", p, port_cells[p*CNT_W+:CNT_W]));
    $display("tb_ol_buf: phase %s done at cycle %0d, %0d frames, %0d copies read, %0d drained, lowest free_cells %0d",
             phase_name, cycle, frames_done, copies_read, copies_drained, min_free);
  endtask

  task automatic set_phase(string name, int fanouts, int ready, int desc, int ct, int max_delay);
    phase_name = name;
    fanout_mode = fanouts;
    ready_percent = ready;
    desc_percent = desc;
    ct_percent = ct_override >= 0 ? ct_override : ct;
    answer_max_delay = max_delay;
    pch_ready_percent = ready;
  endtask

  int random_frames;

  // reset in mid-traffic drops every frame under way
  task automatic clear_model();
    for (int p = 0; p < PORTS; p++) begin
      plan[p].delete();
      current_express[p] = null;
      current_preempt[p] = null;
      desc_current[p] = null;
      last_sent[p] = null;
      words_since_start[p] = MIN_START_WORDS;
      idle_words[p] = MIN_IDLE_WORDS;
      fragment_words[p] = 0;
    end
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      wait_head[ctx].delete();
      wait_end[ctx].delete();
      wait_answer[ctx].delete();
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      channel_ready[ch].delete();
      channel_out[ch].delete();
      read_in_frame[ch] = 0;
      stray_reported[ch] = 0;
      mark_due[ch].delete();
    end
    live.delete();
  endtask

  task automatic reset_in_traffic(int run_cycles);
    int waited = 0;
    set_phase("reset", 1, 60, 60, 50, 60);
    for (int i = 0; i < 400; i++)
      add_frame(plan_rng.range(PORTS - 1, 0), plan_rng.range(600, 0), plan_rng.percent() < 35, plan_rng.percent() < 10,
                plan_rng.percent() < 50, 0);
    repeat (run_cycles) @(negedge clk);
    rst <= 1'b1;
    running = 0;
    @(negedge clk);
    clear_model();
    repeat (4) begin
      @(negedge clk);
      if (m_head_valid || m_end_valid || m_rd_valid != 0) fail("records or read data in reset");
      if (s_desc_ready != 0) fail("descriptors accepted in reset");
      if (init_done) fail("init_done set in reset");
    end
    rst <= 1'b0;
    @(negedge clk);
    while (!init_done) begin
      @(negedge clk);
      waited++;
      if (m_head_valid || m_end_valid || m_rd_valid != 0) fail("output activity before init_done");
      if (waited > INIT_LIMIT) $fatal(1, "tb_ol_buf: init_done not set after %0d cycles", waited);
    end
    @(negedge clk);
    if (free_cells != CELLS) fail($sformatf("free_cells %0d after a reset in traffic", free_cells));
    if (!room) fail("no room after a reset in traffic");
    $display("tb_ol_buf: reset after %0d cycles of traffic, init_done %0d cycles later", run_cycles, waited);
    running = 1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    plan_rng = new(seed);
    run_rng = new(seed + 1000003);
    if (!$value$plusargs("frames=%d", random_frames)) random_frames = 3000;
    if (!$value$plusargs("trace=%d", trace_channel)) trace_channel = -1;
    if (!$value$plusargs("trace_frame=%d", trace_frame)) trace_frame = -1;
    if (!$value$plusargs("trace_context=%d", trace_context)) trace_context = -1;
    if (!$value$plusargs("late_answers=%d", late_answers)) late_answers = 1;
    if (!$value$plusargs("phases=%d", phases)) phases = 255;
    if (!$value$plusargs("max_len=%d", length_cap)) length_cap = MAX_LEN;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 30;
    if (!$value$plusargs("ct=%d", ct_override)) ct_override = -1;
    if (!$value$plusargs("preempt=%d", allow_preemption)) allow_preemption = 1;
    cycle = 0;
    errors = 0;
    next_id = 0;
    running = 0;
    min_free = CELLS;
    cell_reserve = 480;
    rate_inc = RATE_10G;
    paced = 0;
    two_channel = 0;
    pch_ready_percent = 100;
    pace_mask = '0;
    feed_model = 0;
    both_busy_cycles = 0;
    start_delay_min = 1 << 30;
    start_delay_max = 0;
    answer_rotor = 0;
    phase_name = "reset";
    rst = 1'b1;
    s_dw_valid = '0;
    s_dw = '0;
    s_ans_valid = 1'b0;
    s_ans = '0;
    s_desc_valid = '0;
    s_desc_pch = '0;
    s_desc = '0;
    m_rd_ready = '0;
    cell_done = '0;
    marks_returned = 0;
    for (int p = 0; p < PORTS; p++) begin
      rate_acc[p] = plan_rng.range(1023, 0);
      words_since_start[p] = MIN_START_WORDS;
      idle_words[p] = MIN_IDLE_WORDS;
    end
    repeat (6) @(negedge clk);
    for (int ch = 0; ch < CHANNELS; ch++)
      if (m_rd_valid[ch]) fail($sformatf("channel %0d read valid during reset", ch));
    if (m_head_valid || m_end_valid) fail("records during reset");
    rst <= 1'b0;

    // initialization
    begin
      automatic int waited = 0;
      @(negedge clk);
      while (!init_done) begin
        @(negedge clk);
        waited++;
        if (m_head_valid || m_end_valid || m_rd_valid != 0) fail("output activity before init_done");
        if (waited > INIT_LIMIT) $fatal(1, "tb_ol_buf: init_done not set after %0d cycles", waited);
      end
      $display("tb_ol_buf: init_done after %0d cycles", waited);
      @(negedge clk);
      if (free_cells != CELLS) fail($sformatf("free_cells %0d after initialization", free_cells));
      if (!room) fail("no room after initialization");
    end
    running = 1;

    // every size on every kind of context, one or a few readers
    set_phase("sizes", 0, 85, 80, 40, 30);
    if (phases & 1) begin
      for (int len = 0; len <= 1540; len++)
        add_frame(len % PORTS, len, (len / PORTS) % 3 == 2, len % 11 == 5, (len / 8) % 2 == 1, plan_rng.range(3, 0));
      add_frame(0, 2047, 0, 0, 0, 0);
      add_frame(1, 2048, 1, 0, 1, 0);
      add_frame(2, 2049, 0, 1, 0, 0);
      add_frame(3, 9018, 0, 0, 0, 0);
      add_frame(HOST, 9018, 0, 0, 0, 0);
      add_frame(4, MAX_LEN, 1, 0, 0, 0);
      wait_idle();
    end

    // random traffic with backpressure, fanout 0 to 9
    set_phase("random", 1, 60, 60, 50, 60);
    for (int i = 0; i < random_frames && (phases & 2) != 0; i++) begin
      automatic int roll = plan_rng.percent();
      automatic int len;
      if (roll < 5) len = 0;
      else if (roll < 35) len = plan_rng.range(70, 1);
      else if (roll < 75) len = plan_rng.range(300, 71);
      else if (roll < 97) len = plan_rng.range(1522, 301);
      else len = plan_rng.range(4000, 1523);
      add_frame(plan_rng.range(PORTS - 1, 0), len, plan_rng.percent() < 35, plan_rng.percent() < 10,
                plan_rng.percent() < 50, plan_rng.percent() < 60 ? 0 : plan_rng.range(30, 0));
    end
    wait_idle();

    // single-cell frames to every port, readers in step
    set_phase("multicast", 2, 100, 100, 50, 12);
    for (int i = 0; i < 900 && (phases & 4) != 0; i++)
      add_frame(i % PORTS, plan_rng.range(CELL_BYTES, 1), (i / PORTS) % 4 == 3, plan_rng.percent() < 10,
                plan_rng.percent() < 50, 0);
    wait_idle();

    // single-cell frames to every port under backpressure
    set_phase("multicast_backpressure", 2, 50, 70, 50, 12);
    for (int i = 0; i < 600 && (phases & 8) != 0; i++)
      add_frame(i % PORTS, plan_rng.range(CELL_BYTES, 0), (i / PORTS) % 4 == 3, plan_rng.percent() < 10,
                plan_rng.percent() < 50, 0);
    wait_idle();

    // reset in mid-traffic, then traffic again
    if (phases & 16) begin
      reset_in_traffic(3000);
      set_phase("after_reset", 1, 60, 60, 50, 60);
      for (int i = 0; i < 400; i++)
        add_frame(plan_rng.range(PORTS - 1, 0), plan_rng.range(600, 0), plan_rng.percent() < 35, plan_rng.percent() < 10,
                  plan_rng.percent() < 50, plan_rng.range(30, 0));
      wait_idle();
    end

    // Both channels of a port hold a frame at once: cut-through copies on the
    // express channel pass while store-and-forward copies on the preemptable
    // channel are read slowly, and every copy is drained by its reader.
    if (phases & 64) begin
      two_channel = 1;
      both_busy_cycles = 0;
      set_phase("two_channel", 4, 100, 100, 50, 12);
      pch_ready_percent = 15;
      for (int i = 0; i < 400; i++)
        add_frame(plan_rng.range(`OL_LINE_PORTS - 1, 0), plan_rng.range(1522, 64), plan_rng.percent() < 30,
                  plan_rng.percent() < 10, plan_rng.percent() < 50, plan_rng.range(20, 0));
      wait_idle();
      $display("tb_ol_buf: both channels of a port inside a frame in %0d cycles", both_busy_cycles);
      if (both_busy_cycles == 0) fail("no cycle with both channels of a port inside a frame");
      two_channel = 0;
    end

    // Each line port sends back-to-back stored preemptable frames and now and
    // then a cut-through express frame to the next port, whose transmitter
    // preempts and continues. Neither channel may run dry on the line, with or
    // without an R-TAG edit.
    if (phases & 128) begin
      two_channel = 1;
      paced = 1;
      feed_model = 1;
      feed_splits = 0;
      feed_continued = 0;
      feed_express = 0;
      for (int ch = 0; ch < CHANNELS; ch++) pace_mask[ch] = ch < 2 * `OL_LINE_PORTS;
      for (int p = 0; p < PORTS; p++) begin
        rtag_mode[p] = p % 3;
        line_state[p] = LINE_IDLE;
        line_gap[p] = 0;
        line_held[p] = 0;
        line_dry[p] = 0;
        line_phase[p] = plan_rng.range(40, 0);
      end
      // Express copies cut through, taken while their frames arrive, then
      // later and more often, and last half of them stored.
      for (int round = 0; round < 4; round++) begin
        set_phase($sformatf("preempt_feed_%0d", round), 4, 100, 100, round == 3 ? 50 : 100,
                  round == 0 ? 12 : round == 3 ? 40 : 20 * round + 20);
        for (int i = 0; i < 1200; i++) begin
          automatic int p = plan_rng.range(`OL_LINE_PORTS - 1, 0);
          if (plan_rng.percent() < (round == 0 ? 20 : 40))
            add_frame(p, plan_rng.range(100, 64), 0, 0, 0, plan_rng.range(40, 0));
          else
            add_frame(p, plan_rng.range(400, 64), 1, 0, plan_rng.percent() < 50, 0);
        end
        wait_idle();
      end
      $display("tb_ol_buf: %0d express frames on the line, %0d preemptable frames split and %0d continued",
               feed_express, feed_splits, feed_continued);
      if (feed_splits == 0 || feed_continued != feed_splits) fail("no split, or a split frame never continued");
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (feed_time[ch].size() != 0)
          fail($sformatf("channel %0d: %0d words left in its feed", ch, feed_time[ch].size()));
        feed_time[ch].delete();
        feed_start[ch].delete();
        feed_end[ch].delete();
      end
      feed_model = 0;
      two_channel = 0;
      paced = 0;
    end

    // cut-through pairs of equal rate, readers paced like the transmitter
    if (phases & 32) begin
      int rates[4] = '{RATE_1G, RATE_2G5, RATE_5G, RATE_10G};
      paced = 1;
      for (int ch = 0; ch < CHANNELS; ch++) pace_mask[ch] = ch % 2 == 0;
      foreach (rates[r]) begin
        rate_inc = rates[r];
        pace_starts = 0;
        start_delay_min = 1 << 30;
        start_delay_max = 0;
        set_phase($sformatf("paced_%0d", rate_inc), 3, 100, 100, 100, 3);
        for (int i = 0; i < (rate_inc == RATE_1G ? 8 : 20); i++) begin
          for (int p = 0; p < `OL_LINE_PORTS; p++) begin
            automatic int len = plan_rng.range(rate_inc == RATE_1G ? 300 : 1522, 64);
            add_frame(p, len, 0, plan_rng.percent() < 10, plan_rng.percent() < 50, len / 8 + 24);
          end
        end
        wait_idle();
        $display("tb_ol_buf: %0d paced starts at rate %0d, start word offered %0d to %0d cycles after it arrived",
                 pace_starts, rate_inc, start_delay_min, start_delay_max);
      end
      paced = 0;
      rate_inc = RATE_10G;
    end

    $display("tb_ol_buf: %0d frames, %0d heads, %0d ends, %0d answers, %0d copies read, %0d drained",
             frames_started, heads_seen, ends_seen, answers_sent, copies_read, copies_drained);
    for (int k = 0; k < 10; k++) $display("tb_ol_buf: fanout %0d answered %0d times", k, fanout_seen[k]);
    $display("tb_ol_buf: %0d cell marks finished", marks_returned);
    if (marks_returned == 0) fail("no cell mark came back");
    if (errors != 0) $fatal(1, "tb_ol_buf: FAIL, %0d errors", errors);
    $display("tb_ol_buf: PASS");
    $finish;
  end

endmodule
