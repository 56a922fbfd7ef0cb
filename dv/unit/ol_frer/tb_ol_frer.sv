`include "ol_defs.vh"

module tb_ol_frer;

  localparam int PORTS = `OL_PORTS;
  localparam int CTXS = `OL_CTXS;
  localparam int STREAMS = `OL_STREAMS;
  localparam int CLS_W = `OL_CLS_W;
  localparam int TAG_W = `OL_TAG_W;
  localparam int FWD_W = `OL_FWD_W;
  localparam int END_W = `OL_END_W;
  localparam int SCFG_W = `OL_SCFG_W;
  localparam int CNT_W = `OL_FRCNT_W;
  localparam int SETTLE = 10;
  localparam int TICK = 8192;
  localparam int PATHS = 3;
  localparam int LANES = 4;
  localparam int STALL_LIMIT = 4000;

  // own generator, so that every simulator replays the same stimulus
  class rng_c;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h0F1E_2D3C_4B5A_6978;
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

  // sequential reference of vector recovery, written from the specification
  typedef struct {
    bit rcv;
    int length;
    int reset_ticks;
    bit take_any;
    int recov;
    bit history[32];
    int generation;
    int passes;
  } stream_t;

  typedef enum {
    REC_NONE,
    REC_PASSED,
    REC_HELD
  } kind_t;

  typedef struct {
    bit decided;
    bit ended;
    bit bad;
    kind_t kind;
    int stream;
    int seq;
    bit any;
    int generation;
    int passes;
    bit dup;
    int dup_ctx;
    int id;
  } record_t;

  typedef struct {
    bit valid;
    bit decided;
    bit forward;
    bit open;
    int id;
    int stream;
    int link_ctx;
    int link_id;
  } park_t;

  typedef struct {
    int id;
    bit pass;
  } expect_t;

  stream_t streams[STREAMS];
  record_t records[CTXS][$];
  int end_ahead[CTXS][$];
  park_t parks[CTXS];
  expect_t expected[CTXS][$];
  longint counters[STREAMS][7];
  int frame_ids;
  int seen_held_forward;
  int seen_held_drop;
  int seen_forced;
  int seen_forced_other;
  int seen_bad_first;
  int seen_any_restore;
  int seen_gen_bypass;
  int seen_gen_checked;

  localparam int C_PASSED = 0;
  localparam int C_DISCARDED = 1;
  localparam int C_OOO = 2;
  localparam int C_ROGUE = 3;
  localparam int C_LOST = 4;
  localparam int C_TAGLESS = 5;
  localparam int C_RESETS = 6;

  function automatic int wrap(int value);
    return value & 16'hFFFF;
  endfunction

  function automatic int signed_delta(int seq, int recov);
    int d = wrap(seq - recov);
    return d >= 32768 ? d - 65536 : d;
  endfunction

  function automatic void ref_config(int s, bit rcv, int length, int reset_ticks);
    streams[s].rcv = rcv;
    streams[s].length = length;
    streams[s].reset_ticks = reset_ticks;
    streams[s].take_any = 1;
    foreach (streams[s].history[i]) streams[s].history[i] = 0;
    streams[s].generation = (streams[s].generation + 1) & 8'hFF;
  endfunction

  function automatic void ref_reset(int s);
    streams[s].take_any = 1;
    foreach (streams[s].history[i]) streams[s].history[i] = 0;
    streams[s].generation = (streams[s].generation + 1) & 8'hFF;
    counters[s][C_RESETS]++;
  endfunction

  function automatic int port_of(int c);
    return c == `OL_HOST_CTX ? `OL_HOST_PORT : c / 2;
  endfunction

  // a held frame leaves ahead of the next frame of its port
  function automatic void ref_release(int c);
    expect_t e;
    e.id   = parks[c].id;
    e.pass = parks[c].decided && parks[c].forward;
    expected[c].push_back(e);
    parks[c].valid = 0;
  endfunction

  function automatic int find_record(int c, int id);
    for (int i = 0; i < records[c].size(); i++) if (records[c][i].id == id) return i;
    return -1;
  endfunction

  function automatic void ref_frame(int c, int id, int s, bit rcv, bit has_tag, int seq,
                                    bit short_frame);
    record_t r;
    bit ended_first = 0;
    bit bad_first = 0;
    bit pass = 0;
    bit hold = 0;
    bit any = 0;
    expect_t e;
    stream_t st;
    if (end_ahead[c].size() != 0) begin
      ended_first = 1;
      bad_first   = end_ahead[c].pop_front();
    end

    for (int x = 0; x < CTXS; x++) begin
      if (port_of(x) != port_of(c) || !parks[x].valid) continue;
      if (!parks[x].decided) begin
        seen_forced++;
        if (x != c) seen_forced_other++;
        counters[parks[x].stream][C_DISCARDED]++;
        begin
          int k = find_record(parks[x].link_ctx, parks[x].link_id);
          if (k >= 0) records[parks[x].link_ctx][k].dup = 0;
        end
        if (parks[x].open) begin
          int k = find_record(x, parks[x].id);
          if (k >= 0) records[x][k].kind = REC_NONE;
        end
      end
      ref_release(x);
    end

    st = streams[s];
    if (!rcv) begin
      pass = 1;
    end else if (short_frame || bad_first) begin
      if (bad_first) seen_bad_first++;
      pass = 0;
    end else if (!has_tag) begin
      counters[s][C_TAGLESS]++;
      pass = 0;
    end else if (st.take_any) begin
      st.take_any = 0;
      st.recov = seq;
      foreach (st.history[i]) st.history[i] = (i == 0);
      pass = 1;
      any  = 1;
    end else begin
      // out of range at H or more either way (IEEE 802.1CB-2017, 7.4.3.4)
      int delta = signed_delta(seq, st.recov);
      if (delta >= st.length || delta <= -st.length) begin
        counters[s][C_ROGUE]++;
      end else if (delta >= 1) begin
        bit old[32] = st.history;
        int lost = 0;
        for (int i = 0; i < st.length; i++) begin
          if (i + delta >= st.length && !old[i]) lost++;
        end
        for (int i = 0; i < 32; i++) begin
          st.history[i] = (i == 0) ? 1 : (i < st.length && i >= delta) ? old[i-delta] : 0;
        end
        st.recov = seq;
        counters[s][C_LOST] += lost;
        if (delta != 1) counters[s][C_OOO]++;
        pass = 1;
      end else begin
        if (!st.history[-delta]) begin
          st.history[-delta] = 1;
          counters[s][C_OOO]++;
          pass = 1;
        end else begin
          int found_ctx = -1;
          int found_id = -1;
          for (int x = 0; x < CTXS && found_ctx < 0; x++) begin
            for (int k = 0; k < records[x].size(); k++) begin
              if (found_ctx < 0 && records[x][k].decided && records[x][k].kind == REC_PASSED &&
                  !records[x][k].dup && records[x][k].stream == s && records[x][k].seq == seq) begin
                found_ctx = x;
                found_id = records[x][k].id;
                records[x][k].dup = 1;
                records[x][k].dup_ctx = c;
              end
            end
          end
          if (found_ctx >= 0) begin
            hold = 1;
            parks[c].valid = 1;
            parks[c].decided = 0;
            parks[c].forward = 0;
            parks[c].open = !ended_first;
            parks[c].id = id;
            parks[c].stream = s;
            parks[c].link_ctx = found_ctx;
            parks[c].link_id = found_id;
          end else begin
            counters[s][C_DISCARDED]++;
          end
        end
      end
      if (pass) begin
        counters[s][C_PASSED]++;
      end
    end
    if (pass && rcv && !short_frame && !bad_first && has_tag) begin
      if (any) counters[s][C_PASSED]++;
      st.passes = (st.passes + 1) & 16'hFFFF;
    end
    if (rcv) streams[s] = st;

    if (!hold) begin
      e.id   = id;
      e.pass = pass;
      expected[c].push_back(e);
    end

    if (!ended_first) begin
      r.decided = 1;
      r.ended = 0;
      r.bad = 0;
      r.kind = hold ? REC_HELD : (pass && rcv) ? REC_PASSED : REC_NONE;
      r.stream = s;
      r.seq = seq;
      r.any = any;
      r.generation = st.generation;
      r.passes = st.passes;
      r.dup = 0;
      r.dup_ctx = 0;
      r.id = id;
      records[c].push_back(r);
    end
  endfunction

  function automatic void ref_rollback(record_t r);
    int s = r.stream;
    int back;
    if (streams[s].generation != r.generation) return;
    if (r.any && streams[s].passes == r.passes) begin
      seen_any_restore++;
      streams[s].take_any = 1;
      foreach (streams[s].history[i]) streams[s].history[i] = 0;
      return;
    end
    back = wrap(streams[s].recov - r.seq);
    if (back < streams[s].length) streams[s].history[back] = 0;
  endfunction

  function automatic void ref_end(int c, bit bad);
    record_t r;
    if (records[c].size() == 0) begin
      end_ahead[c].push_back(bad);
      return;
    end
    r = records[c].pop_front();
    if (r.kind == REC_PASSED) begin
      if (r.dup) begin
        int y = r.dup_ctx;
        parks[y].decided = 1;
        parks[y].forward = bad;
        if (bad) seen_held_forward++;
        else seen_held_drop++;
        counters[parks[y].stream][bad?C_PASSED : C_DISCARDED]++;
        if (parks[y].open) begin
          int k = find_record(y, parks[y].id);
          if (bad) begin
            records[y][k].kind = REC_PASSED;
            records[y][k].any = r.any;
            records[y][k].generation = r.generation;
            records[y][k].passes = r.passes;
          end else begin
            records[y][k].kind = REC_NONE;
          end
        end
        ref_release(y);
      end else if (bad) begin
        ref_rollback(r);
      end
    end else if (r.kind == REC_HELD) begin
      parks[c].open = 0;
      if (bad && parks[c].valid && !parks[c].decided) begin
        int k = find_record(parks[c].link_ctx, parks[c].link_id);
        if (k >= 0) records[parks[c].link_ctx][k].dup = 0;
        parks[c].decided = 1;
        parks[c].forward = 0;
        counters[parks[c].stream][C_DISCARDED]++;
        ref_release(c);
      end
    end
  endfunction

  // dut
  logic clk;
  logic rst;
  wire init_done;
  logic s_cls_valid;
  wire s_cls_ready;
  logic [CLS_W-1:0] s_cls;
  logic [PORTS-1:0] s_tag_valid;
  wire [PORTS-1:0] s_tag_ready;
  logic [PORTS*TAG_W-1:0] s_tag;
  logic s_end_valid;
  logic [END_W-1:0] s_end;
  wire m_fwd_valid;
  logic m_fwd_ready;
  wire [FWD_W-1:0] m_fwd;
  logic st_cmd_valid;
  logic st_cmd_write;
  logic [7:0] st_cmd_index;
  logic [SCFG_W-1:0] st_cmd_cfg;
  logic s_cnt_valid;
  wire s_cnt_ready;
  logic [7:0] s_cnt_stream;
  wire m_cnt_valid;
  wire [CNT_W-1:0] m_cnt_data;

  ol_frer dut (
      .clk         (clk),
      .rst         (rst),
      .init_done   (init_done),
      .s_cls_valid (s_cls_valid),
      .s_cls_ready (s_cls_ready),
      .s_cls       (s_cls),
      .s_tag_valid (s_tag_valid),
      .s_tag_ready (s_tag_ready),
      .s_tag       (s_tag),
      .s_end_valid (s_end_valid),
      .s_end       (s_end),
      .m_fwd_valid (m_fwd_valid),
      .m_fwd_ready (m_fwd_ready),
      .m_fwd       (m_fwd),
      .st_cmd_valid(st_cmd_valid),
      .st_cmd_ready(1'b1),
      .st_cmd_write(st_cmd_write),
      .st_cmd_index(st_cmd_index),
      .st_cmd_cfg  (st_cmd_cfg),
      .s_cnt_valid (s_cnt_valid),
      .s_cnt_ready (s_cnt_ready),
      .s_cnt_stream(s_cnt_stream),
      .m_cnt_valid (m_cnt_valid),
      .m_cnt_data  (m_cnt_data)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  longint cycle;
  int errors;
  rng_c rng;
  int ready_percent;
  bit exact;

  always @(posedge clk) cycle <= rst ? 0 : cycle + 1;

  task automatic fail(string message);
    $error("tb_ol_frer: %s", message);
    errors++;
    if (errors >= 30) $fatal(1, "tb_ol_frer: too many errors");
  endtask

  // requests as they leave, checked in order per context and per port
  int id_of_seq[CTXS][$];
  int id_of_port[PORTS][$];
  expect_t port_log[PORTS][$];
  int out_count[CTXS];
  int passed_good[STREAMS][int];
  bit frame_good[int];
  int frame_stream[int];
  int frame_seq[int];
  bit strict_duplicates;

  always @(posedge clk) begin
    if (!rst) begin
      m_fwd_ready <= rng.percent() < ready_percent;
      if (m_fwd_valid && m_fwd_ready) begin
        automatic int c = m_fwd[`OL_CLS_CTX];
        automatic int q = port_of(c);
        automatic
        int
        id = m_fwd[`OL_CLS_MAP] | (m_fwd[`OL_CLS_SQ] << 9) | (m_fwd[`OL_CLS_CLASS] << 14);
        automatic bit pass = m_fwd[`OL_FWD_PASS];
        out_count[c]++;
        port_log[q].push_back('{id: id, pass: pass});
        if (id_of_port[q].size() != 0 && id_of_port[q][0] == id) begin
          void'(id_of_port[q].pop_front());
        end else begin
          fail($sformatf(
               "port %0d sent frame %0d of context %0d out of header order, expected frame %0d",
               q,
               id,
               c,
               id_of_port[q].size() != 0 ? id_of_port[q][0] : -1
               ));
          foreach (id_of_port[q][n])
          if (id_of_port[q][n] == id) begin
            id_of_port[q].delete(n);
            break;
          end
        end
        if (m_fwd[`OL_CLS_GEN]) begin
          if (!gen_expect.exists(id)) begin
            fail($sformatf("frame %0d left with a generated number, none assigned", id));
          end else begin
            if (m_fwd[`OL_FWD_SEQ] != gen_expect[id])
              fail($sformatf(
                   "stream %0d frame %0d has generated number %0d, expected %0d",
                   m_fwd[`OL_CLS_HANDLE],
                   id,
                   m_fwd[`OL_FWD_SEQ],
                   gen_expect[id]
                   ));
            gen_expect.delete(id);
            seen_gen_checked++;
          end
        end
        if (id_of_seq[c].size() == 0 || id_of_seq[c][0] != id) begin
          fail($sformatf(
               "context %0d sent frame %0d pass %0d out of order, expected frame %0d",
               c,
               id,
               pass,
               id_of_seq[c].size() != 0 ? id_of_seq[c][0] : -1
               ));
        end else begin
          void'(id_of_seq[c].pop_front());
        end
        if (exact) begin
          if (expected[c].size() == 0) begin
            fail($sformatf("context %0d sent frame %0d, none expected", c, id));
          end else begin
            automatic expect_t e = expected[c].pop_front();
            if (e.id != id || e.pass != pass)
              fail($sformatf(
                   "context %0d frame %0d pass %0d, expected frame %0d pass %0d",
                   c,
                   id,
                   pass,
                   e.id,
                   e.pass
                   ));
          end
        end
        if (pass && m_fwd[`OL_CLS_RCV] && frame_good[id] && strict_duplicates) begin
          automatic int s = frame_stream[id];
          automatic int q = frame_seq[id];
          if (passed_good[s].exists(q))
            fail($sformatf("stream %0d sequence %0d passed twice", s, q));
          passed_good[s][q] = 1;
        end
      end
    end
  end

  // generated numbers, assigned in the order in which results are taken
  int gen_count [STREAMS];
  int gen_expect[int];
  bit gen_stream[STREAMS];

  always @(negedge clk) begin
    if (!rst && s_cls_valid && s_cls_ready && s_cls[`OL_CLS_GEN]) begin
      automatic int s = s_cls[`OL_CLS_HANDLE];
      automatic
      int
      id = s_cls[`OL_CLS_MAP] | (s_cls[`OL_CLS_SQ] << 9) | (s_cls[`OL_CLS_CLASS] << 14);
      gen_expect[id] = gen_count[s];
      gen_count[s]   = wrap(gen_count[s] + 1);
    end
  end

  // back-to-back joins of one generation stream use the row bypass
  always @(posedge clk) begin
    if (!rst && dut.d_valid_reg && dut.d_kind_reg == 2'd0 && dut.d_gen && dut.bypass_hit_reg)
      seen_gen_bypass++;
  end

  // decisions taken a cycle early against the same decisions taken late
  int seen_frame_after;

  always @(negedge clk) begin
    if (!rst && dut.a_valid_reg) begin
      automatic bit late = dut.d_valid_reg && dut.d_kind_reg == 2'd0 && dut.d_ctx_reg == dut.a_ctx;
      if (dut.d_frame_after_reg != late)
        fail($sformatf(
             "join stage position flag %0d, context compare gives %0d", dut.d_frame_after_reg, late
             ));
      if (late) seen_frame_after++;
    end
    if (!rst && dut.d_valid_reg && dut.d_kind_reg == 2'd0) begin
      for (int r = 0; r < CTXS * 4; r++) begin
        if (dut.u_decide.rec_used[r] && dut.u_decide.cam_key_reg[r] !=
            (dut.u_decide.rec_stream[r] == dut.d_stream_reg &&
             dut.u_decide.rec_seq[r] == dut.d_seq_reg))
          fail($sformatf("duplicate search key of record %0d is %0d", r, dut.u_decide.cam_key_reg[r]
               ));
      end
    end
  end

  // stimulus helpers
  task automatic tick(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic configure(int s, bit rcv, int length, int reset_ticks);
    @(posedge clk);
    st_cmd_valid <= 1;
    st_cmd_write <= 1;
    st_cmd_index <= s;
    st_cmd_cfg <= '0;
    st_cmd_cfg[`OL_SCFG_RCV] <= rcv;
    st_cmd_cfg[`OL_SCFG_HIST] <= length - 1;
    st_cmd_cfg[`OL_SCFG_RESET] <= reset_ticks;
    @(posedge clk);
    st_cmd_valid <= 0;
    st_cmd_write <= 0;
    ref_config(s, rcv, length, reset_ticks);
  endtask

  semaphore result_lock = new(1);
  semaphore end_lock = new(1);

  // one frame's result and tag, presented together
  task automatic send_result(int c, int id, int s, bit rcv, bit has_tag, int seq, bit short_frame);
    logic [CLS_W-1:0] cls = '0;
    logic [TAG_W-1:0] tag = '0;
    int port = c == `OL_HOST_CTX ? `OL_HOST_PORT : c / 2;
    int waited = 0;
    bit cls_pending = 1;
    bit tag_pending = 1;
    bit cls_go;
    bit tag_go;
    cls[`OL_CLS_CTX] = c;
    cls[`OL_CLS_HIT] = 1;
    cls[`OL_CLS_HANDLE] = s;
    cls[`OL_CLS_MAP] = id & 9'h1FF;
    cls[`OL_CLS_SQ] = (id >> 9) & 5'h1F;
    cls[`OL_CLS_CLASS] = (id >> 14) & 3'h7;
    cls[`OL_CLS_RCV] = rcv;
    cls[`OL_CLS_GEN] = gen_stream[s];
    cls[`OL_CLS_SHORT] = short_frame;
    tag[`OL_TAG_CTX] = c;
    tag[`OL_TAG_RTAG] = has_tag;
    tag[`OL_TAG_SEQ] = seq;
    tag[`OL_TAG_SHORT] = short_frame;
    result_lock.get(1);
    // a result never starts in the time step in which the last one ended
    @(posedge clk);
    id_of_seq[c].push_back(id);
    id_of_port[port].push_back(id);
    frame_stream[id] = s;
    frame_seq[id] = seq;
    s_cls_valid <= 1;
    s_cls <= cls;
    s_tag_valid[port] <= 1;
    s_tag[port*TAG_W+:TAG_W] <= tag;
    // ready is sampled mid-cycle, so the handshake never depends on the
    // order of processes at the clock edge
    while (cls_pending || tag_pending) begin
      @(negedge clk);
      cls_go = cls_pending && s_cls_ready;
      tag_go = tag_pending && s_tag_ready[port];
      @(posedge clk);
      if (cls_go) begin
        s_cls_valid <= 0;
        cls_pending = 0;
      end
      if (tag_go) begin
        s_tag_valid[port] <= 0;
        tag_pending = 0;
      end
      waited++;
      if (waited == STALL_LIMIT) fail($sformatf("result of context %0d not taken", c));
    end
    result_lock.put(1);
  endtask

  task automatic send_end(int c, bit bad);
    end_lock.get(1);
    @(posedge clk);
    s_end_valid <= 1;
    s_end <= '0;
    s_end[`OL_END_CTX] <= c;
    s_end[`OL_END_BAD] <= bad;
    @(posedge clk);
    s_end_valid <= 0;
    end_lock.put(1);
  endtask

  // results of generation streams presented in consecutive cycles, with
  // their tag records alongside, none with an R-TAG, and each frame's end
  // record after its result
  task automatic send_burst(int c, int stream_list[$]);
    int port = c == `OL_HOST_CTX ? `OL_HOST_PORT : c / 2;
    int ids[$];
    int taken = 0;
    result_lock.get(1);
    end_lock.get(1);
    foreach (stream_list[n]) begin
      ids.push_back(frame_ids);
      id_of_seq[c].push_back(frame_ids);
      id_of_port[port].push_back(frame_ids);
      frame_ids++;
    end
    fork
      begin
        int n = 0;
        int waited = 0;
        bit go;
        logic [CLS_W-1:0] cls;
        @(posedge clk);
        while (n < stream_list.size()) begin
          cls = '0;
          cls[`OL_CLS_CTX] = c;
          cls[`OL_CLS_HIT] = 1;
          cls[`OL_CLS_HANDLE] = stream_list[n];
          cls[`OL_CLS_MAP] = ids[n] & 9'h1FF;
          cls[`OL_CLS_SQ] = (ids[n] >> 9) & 5'h1F;
          cls[`OL_CLS_CLASS] = (ids[n] >> 14) & 3'h7;
          cls[`OL_CLS_GEN] = 1;
          s_cls_valid <= 1;
          s_cls <= cls;
          @(negedge clk);
          go = s_cls_ready;
          @(posedge clk);
          if (go) begin
            n++;
            taken = n;
          end
          waited++;
          if (waited == STALL_LIMIT) begin
            fail($sformatf("burst of context %0d not taken", c));
            n = stream_list.size();
            taken = n;
          end
        end
        s_cls_valid <= 0;
      end
      begin
        int n = 0;
        while (n < stream_list.size()) begin
          @(posedge clk);
          if (n < taken) begin
            s_end_valid <= 1;
            s_end <= '0;
            s_end[`OL_END_CTX] <= c;
            n++;
          end else begin
            s_end_valid <= 0;
          end
        end
        @(posedge clk);
        s_end_valid <= 0;
      end
      begin
        int n = 0;
        int waited = 0;
        bit go;
        logic [TAG_W-1:0] tag;
        @(posedge clk);
        while (n < stream_list.size()) begin
          tag = '0;
          tag[`OL_TAG_CTX] = c;
          s_tag_valid[port] <= 1;
          s_tag[port*TAG_W+:TAG_W] <= tag;
          @(negedge clk);
          go = s_tag_ready[port];
          @(posedge clk);
          if (go) n++;
          waited++;
          if (waited == STALL_LIMIT) begin
            fail($sformatf("burst tags of context %0d not taken", c));
            n = stream_list.size();
          end
        end
        s_tag_valid[port] <= 0;
      end
    join
    end_lock.put(1);
    result_lock.put(1);
  endtask

  task automatic drain();
    longint start = cycle;
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int c = 0; c < CTXS; c++) if (id_of_seq[c].size() != 0) busy = 1;
      if (cycle - start > STALL_LIMIT) begin
        fail("requests did not drain");
        for (int c = 0; c < CTXS; c++) id_of_seq[c].delete();
        busy = 0;
      end
    end while (busy);
    tick(SETTLE);
  endtask

  task automatic read_counters(int s, output longint values[7]);
    @(posedge clk);
    s_cnt_valid  <= 1;
    s_cnt_stream <= s;
    forever begin
      @(negedge clk);
      if (s_cnt_ready) break;
    end
    @(posedge clk);
    s_cnt_valid <= 0;
    do @(posedge clk); while (!m_cnt_valid);
    for (int k = 0; k < 7; k++) values[k] = m_cnt_data[k*32+:32];
  endtask

  task automatic check_counters(string phase);
    for (int s = 0; s < 8; s++) begin
      @(posedge clk);
      s_cnt_valid  <= 1;
      s_cnt_stream <= s;
      forever begin
        @(negedge clk);
        if (s_cnt_ready) break;
      end
      @(posedge clk);
      s_cnt_valid <= 0;
      do @(posedge clk); while (!m_cnt_valid);
      for (int k = 0; k < 7; k++) begin
        if (m_cnt_data[k*32+:32] != 32'(counters[s][k]))
          fail($sformatf(
               "%s: stream %0d counter %0d is %0d, expected %0d",
               phase,
               s,
               k,
               m_cnt_data[k*32+:32],
               32'(counters[s][k])
               ));
      end
    end
  endtask

  // paths: each context receives copies of the talkers' frames in order
  typedef struct {
    int id;
    int stream;
    bit rcv;
    bit has_tag;
    int seq;
    bit bad;
    bit short_frame;
  } copy_t;

  copy_t path_queue[CTXS][$];
  int results_open[CTXS];
  int ends_open[CTXS];
  copy_t sent[CTXS][$];

  // Path 0 arrives express or preemptable on port 0, so that the frames of
  // one port meet in two contexts; the other paths are express only.
  int split_percent;

  function automatic int lane_ctx(int n);
    return n < PATHS ? 2 * n : 1;
  endfunction

  copy_t stress_open[CTXS][$];

  function automatic int copies_left();
    int n = 0;
    for (int c = 0; c < CTXS; c++) n += path_queue[c].size();
    return n;
  endfunction

  function automatic int open_left();
    int n = 0;
    for (int c = 0; c < CTXS; c++) n += stress_open[c].size();
    return n;
  endfunction

  // talkers: one frame of stream s, copied to every path with its own fate
  task automatic talk(int s, int seq, bit rcv, int bad_percent, int loss_percent,
                      int corrupt_percent, int tagless_percent);
    bit has_tag = rng.percent() >= tagless_percent;
    for (int p = 0; p < PATHS; p++) begin
      copy_t k;
      if (rng.percent() < loss_percent) continue;
      k.id = frame_ids++;
      k.stream = s;
      k.rcv = rcv;
      k.has_tag = has_tag;
      k.bad = rng.percent() < bad_percent;
      k.seq = (k.bad && rng.percent() < corrupt_percent) ? wrap(seq + rng.range(40, 1)) : seq;
      k.short_frame = 0;
      frame_good[k.id] = !k.bad;
      if (p == 0 && rng.percent() < split_percent) path_queue[1].push_back(k);
      else path_queue[2*p].push_back(k);
    end
  endtask

  // exact mode: one event at a time, each settled before the next
  task automatic step_result(int c);
    copy_t k = path_queue[c].pop_front();
    send_result(c, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
    ref_frame(c, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
    sent[c].push_back(k);
    tick(SETTLE);
  endtask

  task automatic step_end(int c);
    copy_t k;
    if (sent[c].size() != 0) begin
      k = sent[c].pop_front();
    end else begin
      k = path_queue[c][0];
      ends_open[c]++;
    end
    send_end(c, k.bad);
    ref_end(c, k.bad);
    tick(SETTLE);
  endtask

  // one copy's result, its verdict as worked out from the standard
  task automatic frame_verdict(int c, int s, int seq, bit bad, bit want_pass);
    copy_t k = '{
        id: frame_ids++,
        stream: s,
        rcv: 1,
        has_tag: 1,
        seq: wrap(seq),
        bad: bad,
        short_frame: 0
    };
    frame_good[k.id] = !bad;
    send_result(c, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
    ref_frame(c, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
    if (expected[c].size() == 0 || expected[c][$].id != k.id)
      fail($sformatf("no reference verdict for number %0d", k.seq));
    else if (expected[c][$].pass != want_pass)
      fail($sformatf("reference passes number %0d as %0d, standard gives %0d", k.seq,
                     expected[c][$].pass, want_pass));
    sent[c].push_back(k);
    tick(SETTLE);
  endtask

  task automatic edge_frame(int s, int seq, bit want_pass);
    frame_verdict(0, s, seq, 0, want_pass);
    step_end(0);
  endtask

  // runs the queued copies in a random interleaving of results and ends
  task automatic run_exact(int end_first_percent);
    bit work;
    do begin
      int c = lane_ctx(rng.range(LANES - 1, 0));
      int ahead = sent[c].size();
      work = 0;
      for (int n = 0; n < LANES; n++) begin
        int x = lane_ctx(n);
        if (path_queue[x].size() != 0 || sent[x].size() != 0) work = 1;
      end
      if (ends_open[c] > 0 && path_queue[c].size() != 0) begin
        // the end of this copy is in, so its result comes next
        ends_open[c]--;
        begin
          copy_t k = path_queue[c].pop_front();
          send_result(c, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
          ref_frame(c, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
          tick(SETTLE);
        end
      end else if (path_queue[c].size() != 0 && ahead < 2 && rng.percent() < 55) begin
        step_result(c);
      end else if (ahead > 0) begin
        step_end(c);
      end else if (path_queue[c].size() != 0 && ends_open[c] == 0 &&
                   rng.percent() < end_first_percent) begin
        step_end(c);
      end
    end while (work);
  endtask

  // stress mode: results, tags and ends overlap at random, checked by properties
  task automatic run_stress(int frames, int bad_percent, int loss_percent);
    int seq[8];
    for (int s = 0; s < 8; s++) seq[s] = 65530 - s;
    for (int n = 0; n < frames; n++) begin
      automatic int s = rng.range(7, 0);
      talk(s, seq[s], s != 7, bad_percent, loss_percent, 0, 0);
      seq[s] = wrap(seq[s] + 1);
    end
    // one process presents results and one sends end records, so an end
    // can pass the result of its own frame
    fork
      begin
        while (copies_left() != 0) begin
          automatic int c = lane_ctx(rng.range(LANES - 1, 0));
          if (path_queue[c].size() != 0 && stress_open[c].size() < 2) begin
            automatic copy_t k = path_queue[c].pop_front();
            stress_open[c].push_back(k);
            send_result(c, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
          end
          tick(rng.range(6, 0));
        end
      end
      begin
        while (copies_left() != 0 || open_left() != 0) begin
          automatic int c = lane_ctx(rng.range(LANES - 1, 0));
          if (stress_open[c].size() != 0 && rng.percent() < 30) begin
            automatic copy_t k = stress_open[c].pop_front();
            send_end(c, k.bad);
          end else begin
            tick(1);
          end
        end
      end
    join
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    errors = 0;
    frame_ids = 1;
    ready_percent = 100;
    split_percent = 40;
    exact = 1;
    strict_duplicates = 1;
    seen_gen_bypass = 0;
    seen_gen_checked = 0;
    seen_frame_after = 0;
    seen_forced_other = 0;
    for (int s = 0; s < STREAMS; s++) begin
      streams[s] = '{default: 0};
      for (int k = 0; k < 7; k++) counters[s][k] = 0;
      gen_count[s]  = 0;
      gen_stream[s] = s == 6 || (s >= 8 && s < 12);
    end
    for (int c = 0; c < CTXS; c++) begin
      parks[c] = '{default: 0};
      out_count[c] = 0;
    end
    rst = 1;
    s_cls_valid = 0;
    s_cls = '0;
    s_tag_valid = '0;
    s_tag = '0;
    s_end_valid = 0;
    s_end = '0;
    st_cmd_valid = 0;
    st_cmd_write = 0;
    st_cmd_index = 0;
    st_cmd_cfg = '0;
    s_cnt_valid = 0;
    s_cnt_stream = 0;
    m_fwd_ready = 1;
    tick(5);
    rst = 0;
    while (!init_done) @(posedge clk);

    // streams 0 to 5 recover with various history lengths, 6 and 7 do not
    configure(0, 1, 2, 0);
    configure(1, 1, 4, 0);
    configure(2, 1, 8, 0);
    configure(3, 1, 32, 0);
    configure(4, 1, 1, 0);
    configure(5, 1, 3, 0);
    configure(6, 0, 1, 0);
    configure(7, 0, 1, 0);

    // directed: overlapping copies, the first ending bad
    $display("tb_ol_frer: held duplicates");
    begin
      copy_t k;
      k = '{
          id: frame_ids++,
          stream: 0,
          rcv: 1,
          has_tag: 1,
          seq: 100,
          bad: 1,
          short_frame: 0
      };
      path_queue[0].push_back(k);
      frame_good[k.id] = 0;
      k = '{
          id: frame_ids++,
          stream: 0,
          rcv: 1,
          has_tag: 1,
          seq: 100,
          bad: 0,
          short_frame: 0
      };
      path_queue[2].push_back(k);
      frame_good[k.id] = 1;
      step_result(0);
      step_result(2);
      if (expected[2].size() != 0 || parks[2].valid != 1) fail("second copy was not held");
      step_end(0);
      step_end(2);
      drain();
    end

    // directed: a duplicate held on the preemptable context of port 0 is
    // dropped by the next express frame of port 0, and its request leaves
    // first; the passed copy on port 2 ends bad after that
    $display("tb_ol_frer: held frame dropped by the other context of its port");
    begin
      copy_t k;
      int held_id, next_id;
      longint prior[7], later[7];
      drain();
      configure(0, 1, 2, 0);
      read_counters(0, prior);
      k = '{
          id: frame_ids++,
          stream: 0,
          rcv: 1,
          has_tag: 1,
          seq: 200,
          bad: 1,
          short_frame: 0
      };
      path_queue[4].push_back(k);
      frame_good[k.id] = 0;
      held_id = frame_ids;
      k = '{
          id: frame_ids++,
          stream: 0,
          rcv: 1,
          has_tag: 1,
          seq: 200,
          bad: 0,
          short_frame: 0
      };
      path_queue[1].push_back(k);
      frame_good[k.id] = 1;
      next_id = frame_ids;
      k = '{
          id: frame_ids++,
          stream: 0,
          rcv: 1,
          has_tag: 1,
          seq: 201,
          bad: 0,
          short_frame: 0
      };
      path_queue[0].push_back(k);
      frame_good[k.id] = 1;
      port_log[0].delete();
      step_result(4);
      step_result(1);
      if (port_log[0].size() != 0 || !parks[1].valid)
        fail("the preemptable duplicate was not held");
      step_result(0);
      if (port_log[0].size() != 2 || port_log[0][0].id != held_id || port_log[0][0].pass ||
          port_log[0][1].id != next_id || !port_log[0][1].pass)
        fail($sformatf(
             "port 0 sent %0d requests, expected frame %0d discarded, then frame %0d passed",
             port_log[0].size(),
             held_id,
             next_id
             ));
      step_end(4);
      step_end(1);
      step_end(0);
      drain();
      if (port_log[0].size() != 2)
        fail($sformatf("port 0 sent %0d requests, expected 2", port_log[0].size()));
      read_counters(0, later);
      if (later[C_PASSED] - prior[C_PASSED] != 2 ||
          later[C_DISCARDED] - prior[C_DISCARDED] != 1 || later[C_ROGUE] != prior[C_ROGUE])
        fail($sformatf(
             "held frame dropped by its port: passed +%0d discarded +%0d rogue +%0d, expected +2 +1 +0",
             later[C_PASSED] - prior[C_PASSED],
             later[C_DISCARDED] - prior[C_DISCARDED],
             later[C_ROGUE] - prior[C_ROGUE]
             ));
      check_counters("held frame dropped by its port");
    end

    // directed: a corrupted number taken in the take-any state ends bad
    $display("tb_ol_frer: take-any rollback");
    begin
      copy_t k;
      configure(5, 1, 3, 0);
      k = '{
          id: frame_ids++,
          stream: 5,
          rcv: 1,
          has_tag: 1,
          seq: 9000,
          bad: 1,
          short_frame: 0
      };
      path_queue[0].push_back(k);
      frame_good[k.id] = 0;
      k = '{id: frame_ids++, stream: 5, rcv: 1, has_tag: 1, seq: 7, bad: 0, short_frame: 0};
      path_queue[0].push_back(k);
      frame_good[k.id] = 1;
      step_result(0);
      step_end(0);
      step_result(0);
      step_end(0);
      drain();
      if (expected[0].size() != 0) fail("frames left in the reference");
    end

    // directed: numbers at H-1 and H ahead of and behind the last passed
    // number, across the wrap, for history lengths 1 to 32
    $display("tb_ol_frer: window edges");
    begin
      int lengths[] = '{1, 2, 3, 8, 31, 32};
      foreach (lengths[n]) begin
        int h = lengths[n];
        int base = 65535 - h / 2;
        drain();
        passed_good[5].delete();
        configure(5, 1, h, 0);
        edge_frame(5, base, 1);
        edge_frame(5, base + h, 0);
        edge_frame(5, base - h, 0);
        edge_frame(5, base + h - 1, h > 1);
        edge_frame(5, base, 0);
        edge_frame(5, base - 1, 0);
        if (h > 2) edge_frame(5, base + 1, 1);
        edge_frame(5, base + 2 * h - 1, 0);
        edge_frame(5, base + 2 * h - 2, h > 1);
        edge_frame(5, base + h - 1, 0);
      end
      drain();
      passed_good[5].delete();
      configure(5, 1, 3, 0);
      if (expected[0].size() != 0) fail("frames left in the reference");
      check_counters("window edges");
    end

    // directed: numbers 65534, 65535 and 0 on two paths, the first copy of
    // 65534 bad with its number corrupted to 1 and rolled back to the
    // take-any state, so that the lagging path's 65534 starts the window and
    // the leading path's 0 is H ahead, out of range; the lagging path's copy
    // of 0 ends bad before its decision
    $display("tb_ol_frer: window started by the lagging path");
    begin
      copy_t k;
      drain();
      passed_good[0].delete();
      configure(0, 1, 2, 0);
      frame_verdict(0, 0, 1, 1, 1);
      frame_verdict(0, 0, 65535, 0, 0);
      step_end(0);
      step_end(0);
      frame_verdict(2, 0, 65534, 0, 1);
      step_end(2);
      frame_verdict(0, 0, 0, 0, 0);
      step_end(0);
      frame_verdict(2, 0, 65535, 0, 1);
      step_end(2);
      k = '{id: frame_ids++, stream: 0, rcv: 1, has_tag: 1, seq: 0, bad: 1, short_frame: 0};
      frame_good[k.id] = 0;
      path_queue[2].push_back(k);
      step_end(2);
      ends_open[2]--;
      k = path_queue[2].pop_front();
      send_result(2, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
      ref_frame(2, k.id, k.stream, k.rcv, k.has_tag, k.seq, k.short_frame);
      tick(SETTLE);
      drain();
      if (expected[0].size() != 0 || expected[2].size() != 0) fail("frames left in the reference");
      check_counters("window started by the lagging path");
    end

    // random exact runs over every interleaving of results and ends
    $display("tb_ol_frer: exact runs");
    for (int round = 0; round < 60; round++) begin
      int seq[6];
      for (int s = 0; s < 6; s++) seq[s] = wrap(65528 + 3 * s + round);
      for (int n = 0; n < 12; n++) begin
        automatic int s = rng.range(7, 0);
        automatic int jump = rng.percent() < 10 ? rng.range(5, 2) : 1;
        talk(s, s < 6 ? seq[s] : 0, s < 6, 25, 15, 30, 3);
        if (s < 6) seq[s] = wrap(seq[s] + jump);
      end
      ready_percent = (round % 3 == 0) ? 40 : 100;
      if (round % 10 == 0) $display("tb_ol_frer: round %0d at cycle %0d", round, cycle);
      run_exact(20);
      drain();
    end
    check_counters("exact runs");

    // reset timer: a silent stream resets, and then takes any number
    $display("tb_ol_frer: reset timer");
    begin
      copy_t k;
      configure(1, 1, 4, 2);
      k = '{
          id: frame_ids++,
          stream: 1,
          rcv: 1,
          has_tag: 1,
          seq: 500,
          bad: 0,
          short_frame: 0
      };
      path_queue[0].push_back(k);
      frame_good[k.id] = 1;
      step_result(0);
      step_end(0);
      tick(4 * TICK);
      ref_reset(1);
      k = '{
          id: frame_ids++,
          stream: 1,
          rcv: 1,
          has_tag: 1,
          seq: 20000,
          bad: 0,
          short_frame: 0
      };
      path_queue[2].push_back(k);
      frame_good[k.id] = 1;
      step_result(2);
      step_end(2);
      drain();
      check_counters("reset timer");
    end

    // stress: overlapping traffic with backpressure, checked by properties
    $display("tb_ol_frer: stress");
    exact = 0;
    for (int s = 0; s < 8; s++) configure(s, s != 7, s == 4 ? 2 : 8, 0);
    for (int s = 0; s < STREAMS; s++) passed_good[s].delete();
    ready_percent = 70;
    run_stress(600, 10, 10);
    drain();

    // generation: back-to-back results of a few streams, then a reset,
    // after which every counter starts again from 0
    $display("tb_ol_frer: generation, %0d generated numbers checked before", seen_gen_checked);
    ready_percent = 100;
    for (int round = 0; round < 2; round++) begin
      for (int burst = 0; burst < 20; burst++) begin
        int list[$];
        int length;
        list.delete();
        length = rng.range(24, 2);
        for (int n = 0; n < length; n++) list.push_back(rng.range(11, 8));
        if (burst % 5 == 0) list.push_back(6);
        send_burst(lane_ctx(rng.range(LANES - 1, 0)), list);
        tick(rng.range(3, 0));
      end
      drain();
      if (gen_expect.size() != 0)
        fail($sformatf("%0d generated numbers never left", gen_expect.size()));
      if (round == 0) begin
        @(posedge clk);
        rst <= 1;
        tick(3);
        rst <= 0;
        for (int s = 0; s < STREAMS; s++) gen_count[s] = 0;
        @(posedge clk);
        while (!init_done) @(posedge clk);
      end
    end
    $display("tb_ol_frer: generated numbers checked %0d, back to back on one stream %0d",
             seen_gen_checked, seen_gen_bypass);
    $display("tb_ol_frer: frames joined behind one of their own context %0d", seen_frame_after);
    if (seen_frame_after == 0) fail("no frame joined behind one of its own context");
    if (seen_gen_bypass == 0 || seen_gen_checked < 600)
      fail("generation was not exercised back to back");

    for (int c = 0; c < CTXS; c++) begin
      if (id_of_seq[c].size() != 0) fail($sformatf("context %0d has frames without requests", c));
      if (c < PORTS && id_of_port[c].size() != 0)
        fail($sformatf("port %0d has frames without requests", c));
      if (exact && expected[c].size() != 0)
        fail($sformatf("context %0d expected more requests", c));
    end
    $display(
        "tb_ol_frer: held and forwarded %0d, held and dropped %0d, forced out %0d, by the other context %0d",
        seen_held_forward, seen_held_drop, seen_forced, seen_forced_other);
    $display("tb_ol_frer: ended bad before decision %0d, take-any restored %0d", seen_bad_first,
             seen_any_restore);
    if (seen_held_forward == 0 || seen_held_drop == 0 || seen_forced == 0 ||
        seen_forced_other < 2 || seen_bad_first == 0 || seen_any_restore == 0)
      fail("a recovery case was never reached");
    if (errors != 0) $fatal(1, "tb_ol_frer: FAIL, %0d errors", errors);
    $display("tb_ol_frer: PASS");
    $finish;
  end

  initial begin
    #4000000;
    for (int c = 0; c < CTXS; c++) begin
      if (path_queue[c].size() != 0 || id_of_seq[c].size() != 0)
        $display(
            "tb_ol_frer: context %0d has %0d copies to send and %0d requests to come",
            c,
            path_queue[c].size(),
            id_of_seq[c].size()
        );
    end
    $display("tb_ol_frer: join %0d tag %0d frame room %0d out room %0d event room %0d end ops %0d",
             dut.a_valid_reg, dut.a_tag_have, dut.frame_room, dut.out_room, dut.event_room,
             dut.endq_valid);
    $display("tb_ol_frer: s_cls_valid %0d ready %0d tag valid %b ready %b", s_cls_valid,
             s_cls_ready, s_tag_valid, s_tag_ready);
    $display("tb_ol_frer: m_fwd_valid %0d ready %0d queue %0d held %0d%0d%0d", m_fwd_valid,
             m_fwd_ready, dut.out_level, dut.u_decide.park_valid[0], dut.u_decide.park_valid[2],
             dut.u_decide.park_valid[4]);
    $fatal(1, "tb_ol_frer: timeout at cycle %0d", cycle);
  end

endmodule
