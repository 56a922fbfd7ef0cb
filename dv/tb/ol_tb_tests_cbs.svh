// bytes a 10 Gb/s port sends per cycle, preamble and gap included
localparam real CBS_LINE_BYTES = 10.0e9 / 8.0 / 533.0e6;
// a start word may move this many cycles against the shaper's decision
localparam int CBS_JITTER = 40;
localparam int CBS_PORT = 1;

typedef struct {
  longint start;
  longint first;
  longint last;
  int bytes;
  bit [47:0] da;
  int mark;
  int rtag;
} cbs_tx_t;

bit cbs_watch[NUM_LINE];
cbs_tx_t cbs_tx[NUM_LINE][$];
int cbs_da_count[NUM_LINE][bit [47:0]];

// egress frames of watched ports, with the cycles of their first and last byte
for (genvar p = 0; p < NUM_LINE; p++) begin : g_cbs_watch
  int count = -1;
  cbs_tx_t record;
  tsn_tx_t head;
  always @(posedge clk) begin
    if (cbs_watch[p] && m_tx_valid[p] && m_tx_ready[p]) begin
      for (int i = 0; i < 8; i++) begin
        bit is_ctrl;
        bit [7:0] value;
        is_ctrl = m_tx_ctrl[8*p+i];
        value = m_tx_data[64*p+8*i+:8];
        if (is_ctrl && value == 8'hFB) begin
          count = 0;
          record.start = cycle;
          head.start = cycle;
          head.head = 0;
        end else if (count >= 0) begin
          if (is_ctrl) begin
            record.bytes = count - 7;
            head.bytes = record.bytes;
            record.da = tsn_da(head);
            record.mark = tsn_mark(head, record.rtag);
            cbs_tx[p].push_back(record);
            if (cbs_da_count[p].exists(record.da)) cbs_da_count[p][record.da]++;
            else cbs_da_count[p][record.da] = 1;
            count = -1;
          end else begin
            if (count == 7) record.first = cycle;
            if (count >= 7) record.last = cycle;
            if (count >= 7 && count < 7 + 32) head.head[8*(count-7)+:8] = value;
            count++;
          end
        end
      end
    end
  end
end

function automatic int cbs_count(int port, bit [47:0] da);
  return cbs_da_count[port].exists(da) ? cbs_da_count[port][da] : 0;
endfunction

// comma-separated integers from a plusarg
function automatic void cbs_int_list(string text, ref int values[$]);
  int value = 0;
  bit have = 0;
  values.delete();
  for (int i = 0; i <= text.len(); i++) begin
    byte c = i < text.len() ? text[i] : ",";
    if (c >= "0" && c <= "9") begin
      value = value * 10 + int'(c - "0");
      have = 1;
    end else if (have) begin
      values.push_back(value);
      value = 0;
      have = 0;
    end
  end
endfunction

task automatic cbs_commit(ol_cbs_credit_model credit, int port, int queue, longint slope, longint hi, longint lo,
                          bit enable, bit [31:0] command = 1);
  reg_write(REG_CBS_INDEX, {20'b0, 4'(port), 3'b0, 5'(queue)});
  reg_write(REG_CBS_SLOPE, 32'(slope));
  reg_write(REG_CBS_HI, 32'(hi));
  reg_write(REG_CBS_LO, 32'(lo));
  reg_write(REG_CBS_CTRL, 32'(enable));
  reg_write(REG_CBS_CMD, command);
  if (credit != null) credit.commit(cycle, slope, hi, lo, enable);
  cbs_wait("shaper commit");
endtask

// credit read through CBS_CMD, with the cycles in which it may have been sampled
task automatic cbs_read(ol_cbs_credit_model credit, int port, int queue, longint hi, longint lo, string what,
                        output longint value);
  bit [31:0] data;
  longint from;
  reg_write(REG_CBS_INDEX, {20'b0, 4'(port), 3'b0, 5'(queue)});
  from = cycle;
  reg_write(REG_CBS_CMD, 2);
  cbs_wait(what);
  reg_read(REG_CBS_CREDIT, data);
  value = longint'(int'(data));
  if (value > hi || value < lo)
    tb_error($sformatf("%s: credit %0d outside [%0d, %0d]", what, value, lo, hi));
  if (credit != null) credit.read(from, cycle, value, what);
endtask

task automatic cbs_expect_params(int port, int queue, longint slope, longint hi, longint lo, bit enable,
                                 string what);
  bit [31:0] value;
  reg_write(REG_CBS_INDEX, {20'b0, 4'(port), 3'b0, 5'(queue)});
  reg_write(REG_CBS_CMD, 2);
  cbs_wait(what);
  expect_reg(REG_CBS_SLOPE, 32'(slope), {what, " CBS_SLOPE"});
  expect_reg(REG_CBS_HI, 32'(hi), {what, " CBS_HI"});
  expect_reg(REG_CBS_LO, 32'(lo), {what, " CBS_LO"});
  expect_reg(REG_CBS_CTRL, 32'(enable), {what, " CBS_CTRL"});
endtask

// stream frames of one port's watch record, for rate and burst
function automatic ol_shaper_model cbs_stream_record(int port, bit [47:0] da, longint slope, longint hi, longint lo,
                                                     int from, ol_cbs_credit_model credit);
  ol_shaper_model shaper = new(slope, hi, lo);
  for (int i = from; i < cbs_tx[port].size(); i++) begin
    if (cbs_tx[port][i].da != da) continue;
    shaper.add(cbs_tx[port][i].start, cbs_tx[port][i].bytes);
    if (credit != null) credit.sent(cbs_tx[port][i].first, cbs_tx[port][i].last, cbs_tx[port][i].bytes);
  end
  return shaper;
endfunction

// Longest run of the stream's frames sent back to back: each starts within
// its predecessor's time on the line, at the minimum gap, plus one word.
function automatic int cbs_longest_run(int port, bit [47:0] da, int from, output longint at);
  int run = 0, best = 0;
  longint previous_start = -1;
  real previous_time = 0.0;
  at = -1;
  for (int i = from; i < cbs_tx[port].size(); i++) begin
    if (cbs_tx[port][i].da != da) begin
      run = 0;
      continue;
    end
    if (run > 0 && real'(cbs_tx[port][i].start - previous_start) <= previous_time + 8.0) run++;
    else run = 1;
    if (run > best) begin
      best = run;
      at = cbs_tx[port][i].start;
    end
    previous_start = cbs_tx[port][i].start;
    previous_time = real'(cbs_tx[port][i].bytes + CHARGE_OVERHEAD) / CBS_LINE_BYTES;
  end
  return best;
endfunction

// credit tolerance of a replay: charge reports trail the port by a few cycles
function automatic real cbs_tolerance(longint slope);
  return 64.0 * 65536.0 + 48.0 * (real'(slope) > CBS_LINE_BYTES * 65536.0 ? real'(slope) : CBS_LINE_BYTES * 65536.0);
endfunction

bit cbs_stop;
int cbs_read_period = 20000;

// keeps up to `window` frames of the stream outstanding until stopped or `total` are sent
task automatic cbs_feed_stream(int ingress, bit [47:0] group, bit [47:0] talker, int size, int total, int window,
                               int mark_base, ref int sent, ref ol_frame frames[$]);
  int base = cbs_count(CBS_PORT, group) - sent;
  while (sent < total && !cbs_stop) begin
    if (sent - (cbs_count(CBS_PORT, group) - base) < window) begin
      ol_frame f = tsn_frame(ingress, group, talker, size, 1, -1, mark_base + sent);
      frames.push_back(f);
      send(f);
      sent++;
    end
    @(posedge clk);
  end
endtask

// best-effort frames of class 0 to the shaped port, a few outstanding
task automatic cbs_feed_best_effort(int ingress, int min_size, int max_size, ref int sent);
  int base = cbs_count(CBS_PORT, port_mac[CBS_PORT]) - sent;
  while (!cbs_stop) begin
    if (sent - (cbs_count(CBS_PORT, port_mac[CBS_PORT]) - base) < 6) begin
      send(frame_to(ingress, port_mac[CBS_PORT], min_size + int'($urandom % (max_size - min_size + 1))));
      sent++;
    end
    @(posedge clk);
  end
endtask

// A shaped stream of one frame size and best-effort frames of class 0 share
// the 10 Gb/s port. The stream's charged rate over `count` frames after the
// warm-up must be within 0.5% of its idle slope.
task automatic cbs_size_phase(int k, int size, int count, longint slope, ref int failures);
  bit [47:0] group = {40'h01_00_5E_40_07, 8'(k)};
  bit [47:0] talker = 48'h02_00_00_00_20_09;
  int warmup = 20;
  int queue = 8 + k;
  int charged = size + CHARGE_OVERHEAD;
  // a best-effort frame of 1,522 bytes ahead of the stream must not clip its credit
  longint hi = slope * 800;
  longint lo = -longint'(4 * 1542) * 65536;
  int total = count + warmup + 1;
  int stream_sent = 0, be_sent = 0, be_seen;
  int from = cbs_tx[CBS_PORT].size();
  int be_from = cbs_count(CBS_PORT, port_mac[CBS_PORT]);
  longint deadline, value;
  bit stalled = 0;
  ol_frame frames[$];
  ol_shaper_model shaper;
  ol_cbs_credit_model credit = new();
  real rate, error, excess, allowed;
  int first, last, errors_before = error_count;

  tsn_stream(100 + k, group, 1, 9'(1 << CBS_PORT), 6, .sq_valid(1), .sq(queue));
  cbs_commit(credit, CBS_PORT, queue, slope, hi, lo, 1);
  deadline = cycle + 5 * longint'(total) * charged * 65536 / slope / 4 + 20000;
  cbs_stop = 0;
  fork
    cbs_feed_stream(0, group, talker, size, total, 24, 0, stream_sent, frames);
    cbs_feed_best_effort(2, 64, 1522, be_sent);
    begin
      longint last_seen = cycle;
      int seen = 0;
      while (cbs_count(CBS_PORT, group) < total && !stalled) begin
        @(posedge clk);
        if (cbs_count(CBS_PORT, group) != seen) begin
          seen = cbs_count(CBS_PORT, group);
          last_seen = cycle;
          note_progress();
        end
        stalled = cycle - last_seen > 100000 || cycle > deadline;
      end
      cbs_stop = 1;
    end
    begin
      while (!cbs_stop) begin
        repeat (cbs_read_period) if (!cbs_stop) @(posedge clk);
        if (!cbs_stop) cbs_read(credit, CBS_PORT, queue, hi, lo, $sformatf("cbs_sizes %0d", size), value);
      end
    end
  join
  be_seen = cbs_count(CBS_PORT, port_mac[CBS_PORT]) - be_from;
  shaper = cbs_stream_record(CBS_PORT, group, slope, hi, lo, from, credit);
  if (stalled) begin
    tb_error($sformatf("cbs_sizes %0d: %0d of %0d stream frames out by cycle %0d, 5/4 of the time the idle slope needs",
                       size, shaper.starts.size(), total, cycle));
    if (shaper.starts.size() > warmup + 1)
      $display("cbs_sizes %0d: %0.5f bytes/cycle charged over %0d frames, slope %0.5f, %0d best-effort frames", size,
               shaper.rate(warmup, shaper.starts.size() - warmup - 1), shaper.starts.size() - warmup - 1,
               shaper.slope_bytes(), be_seen);
    failures++;
    drain();
    return;
  end
  drain();

  // rate over whole frames, bytes charged as they left
  rate = shaper.rate(warmup, count);
  error = (rate - shaper.slope_bytes()) / shaper.slope_bytes();
  excess = shaper.burst_excess(first, last);
  allowed = real'(hi) / 65536.0 + shaper.slope_bytes() * CBS_JITTER;
  $display("cbs_sizes %0d: %0d frames measured after %0d, %0.5f bytes/cycle charged against slope %0.5f (%0.3f%%), %0d best-effort frames on the port",
           size, count, warmup, rate, shaper.slope_bytes(), 100.0 * error, be_seen);
  $display("cbs_sizes %0d: largest burst excess %0.1f bytes (frames %0d to %0d), allowed %0.1f", size, excess, first,
           last, allowed);
  if (error > 0.005 || error < -0.005)
    tb_error($sformatf("cbs_sizes %0d: rate off the idle slope by %0.3f%%", size, 100.0 * error));
  if (excess > allowed) tb_error($sformatf("cbs_sizes %0d: burst of %0.1f bytes over the slope, allowed %0.1f", size,
                                           excess, allowed));
  if (be_seen < 2) tb_error($sformatf("cbs_sizes %0d: only %0d best-effort frames shared the port", size, be_seen));

  // credit replay against the reads
  credit.backlog(frames[0].end_cycle, shaper.starts[$]);
  void'(credit.check(cbs_tolerance(slope)));
  $display("cbs_sizes %0d: %0d credit reads against the replay, replay between %0.0f and %0.0f", size,
           credit.reads.size(), credit.lowest, credit.highest);
  if (error_count != errors_before) failures++;
endtask

task automatic test_cbs_sizes();
  string text = "64,65,71,72,512,1522";
  int sizes[$];
  int count = 10000;
  longint slope = TSN_LINE_SLOPE * 3 / 4;
  int failures = 0;

  void'($value$plusargs("cbs_sizes=%s", text));
  void'($value$plusargs("cbs_frames=%d", count));
  void'($value$plusargs("cbs_slope=%d", slope));
  void'($value$plusargs("cbs_read_period=%d", cbs_read_period));
  cbs_int_list(text, sizes);
  if (sizes.size() == 0) $fatal(1, "cbs_sizes: no frame size in +cbs_sizes=%s", text);
  $display("cbs_sizes: sizes %p, %0d frames each, idle slope %0d (%0.3f Gb/s)", sizes, count, slope,
           real'(slope) * 533.0e6 * 8.0 / 65536.0 / 1.0e9);
  learn_ports();
  cbs_watch[CBS_PORT] = 1;
  idle(100);
  foreach (sizes[k]) cbs_size_phase(k, sizes[k], count, slope, failures);
  $display("cbs_sizes: %0d of %0d sizes failed", failures, sizes.size());
endtask

// class 7 frames from two ports keep the shaped port busy while `cbs_block` is set
bit cbs_block;

task automatic cbs_feed_high(bit [47:0] group, bit [47:0] talker, ref int sent);
  int base = cbs_count(CBS_PORT, group) - sent;
  while (!cbs_stop) begin
    if (cbs_block && sent - (cbs_count(CBS_PORT, group) - base) < 8) begin
      send(tsn_frame(sent % 2 == 0 ? 2 : 4, group, talker, 200 + int'($urandom % 300), 1, -1, sent));
      sent++;
    end
    @(posedge clk);
  end
endtask

// A shaped stream with a small hiCredit is held off by class 7 frames and
// by best-effort frames, then released. Its credit must read hiCredit while
// it is held off, stay in range, and follow the replay, and no burst may
// exceed what hiCredit allows.
task automatic test_cbs_burst();
  bit [47:0] group = 48'h01_00_5E_40_08_01;
  bit [47:0] high_group = 48'h01_00_5E_40_08_02;
  bit [47:0] talker = 48'h02_00_00_00_20_0A;
  int queue = 7;
  longint slope = TSN_LINE_SLOPE / 4;
  longint lo = -longint'(2 * 1542) * 65536;
  int sizes[4] = '{64, 64, 300, 128};
  int hi_frames[4] = '{1, 4, 2, 8};
  int rounds = 3;

  learn_ports();
  cbs_watch[CBS_PORT] = 1;
  tsn_stream(110, group, 1, 9'(1 << CBS_PORT), 5, .sq_valid(1), .sq(queue));
  tsn_stream(111, high_group, 1, 9'(1 << CBS_PORT), 7);
  idle(100);

  foreach (sizes[k]) begin
    int size = sizes[k];
    int charged = size + CHARGE_OVERHEAD;
    longint hi = longint'(hi_frames[k]) * charged * 65536;
    int from = cbs_tx[CBS_PORT].size();
    int stream_sent = 0, be_sent = 0, high_sent = 0;
    int reads_at_hi = 0;
    ol_frame frames[$];
    ol_cbs_credit_model credit = new();
    ol_shaper_model shaper;
    real excess, allowed;
    int first, last, run, bound;
    longint run_at, value;
    string what = $sformatf("cbs_burst %0d-byte frames, hiCredit %0d frames", size, hi_frames[k]);

    cbs_commit(credit, CBS_PORT, queue, slope, hi, lo, 1);
    cbs_stop = 0;
    cbs_block = 0;
    fork
      cbs_feed_stream(0, group, talker, size, 1 << 30, 16, 10000 * k, stream_sent, frames);
      cbs_feed_best_effort(3, 64, 1522, be_sent);
      cbs_feed_high(high_group, talker, high_sent);
      begin
        idle(3000);
        for (int r = 0; r < rounds; r++) begin
          // held off: the credit climbs to hiCredit and stays there
          cbs_block = 1;
          idle(6000 + int'(hi / slope));
          cbs_read(credit, CBS_PORT, queue, hi, lo, {what, " held off"}, value);
          if (value == hi) reads_at_hi++;
          else tb_error($sformatf("%s: credit %0d while held off, hiCredit %0d", what, value, hi));
          idle(2000);
          cbs_block = 0;

          // released: reads through the burst
          for (int j = 0; j < 8; j++) begin
            idle(200 + int'($urandom % 400));
            cbs_read(credit, CBS_PORT, queue, hi, lo, {what, " released"}, value);
          end
          idle(3000);
        end
        cbs_stop = 1;
      end
    join
    drain();

    shaper = cbs_stream_record(CBS_PORT, group, slope, hi, lo, from, credit);
    excess = shaper.burst_excess(first, last);
    allowed = real'(hi) / 65536.0 + shaper.slope_bytes() * CBS_JITTER;
    run = cbs_longest_run(CBS_PORT, group, from, run_at);
    bound = cbs_run_bound(real'(hi) / 65536.0, shaper.slope_bytes(), CBS_LINE_BYTES, charged,
                          shaper.slope_bytes() * CBS_JITTER);
    $display("%s: %0d stream frames, %0d class 7 and %0d best-effort frames sent", what, shaper.starts.size(),
             high_sent, be_sent);
    $display("%s: largest burst excess %0.1f bytes (frames %0d to %0d), allowed %0.1f", what, excess, first, last,
             allowed);
    $display("%s: longest back-to-back run %0d frames (ending at cycle %0d), bound %0d", what, run, run_at, bound);
    if (excess > allowed) tb_error($sformatf("%s: burst of %0.1f bytes over the slope, hiCredit allows %0.1f", what,
                                             excess, allowed));
    if (run > bound) tb_error($sformatf("%s: %0d frames back to back, hiCredit allows %0d", what, run, bound));
    if (shaper.starts.size() < 20) tb_error($sformatf("%s: only %0d stream frames left", what, shaper.starts.size()));
    credit.backlog(frames[0].end_cycle, shaper.starts[$]);
    void'(credit.check(cbs_tolerance(slope)));
    $display("%s: %0d credit reads, %0d at hiCredit while held off, replay between %0.0f and %0.0f", what,
             credit.reads.size(), reads_at_hi, credit.lowest, credit.highest);
  end
endtask

// A shaper's parameters are rewritten while its frames are queued and
// leaving. Each commit must show all four new parameters, the credit must
// move into the new range, a commit that clears en must zero the credit, and
// every frame must leave once and in order.
task automatic test_cbs_rewrite();
  bit [47:0] group = 48'h01_00_5E_40_09_01;
  bit [47:0] talker = 48'h02_00_00_00_20_0B;
  int queue = 3;
  longint slopes[4] = '{TSN_LINE_SLOPE / 2, TSN_LINE_SLOPE / 4, TSN_LINE_SLOPE / 3, TSN_LINE_SLOPE * 3 / 8};
  longint his[4] = '{TSN_LINE_SLOPE / 2 * 800, 2 * 620 * 65536, 5 * 65536, TSN_LINE_SLOPE * 3 / 8 * 900};
  longint los[4] = '{-longint'(4 * 1542) * 65536, -longint'(1542) * 65536, -longint'(2 * 1542) * 65536, -longint'(3 * 1542) * 65536};
  bit enables[4] = '{1, 1, 0, 1};
  int stream_sent = 0, be_sent = 0;
  ol_frame frames[$];
  ol_cbs_credit_model credit = new();
  longint value, phase_start[4];
  int marks[$];
  int rtag;
  bit [31:0] data;
  ol_shaper_model shaper;

  learn_ports();
  cbs_watch[CBS_PORT] = 1;
  tsn_stream(120, group, 1, 9'(1 << CBS_PORT), 6, .sq_valid(1), .sq(queue));
  cbs_commit(credit, CBS_PORT, queue, slopes[0], his[0], los[0], enables[0]);
  idle(100);
  cbs_stop = 0;
  fork
    begin
      while (!cbs_stop) begin
        if (stream_sent - cbs_count(CBS_PORT, group) < 20) begin
          ol_frame f = tsn_frame(0, group, talker, 64 + int'($urandom % 537), 1, -1, stream_sent);
          frames.push_back(f);
          send(f);
          stream_sent++;
        end
        @(posedge clk);
      end
    end
    cbs_feed_best_effort(2, 64, 1522, be_sent);
    begin
      for (int k = 0; k < 4; k++) begin
        string what = $sformatf("cbs_rewrite phase %0d", k);
        longint hi = enables[k] ? his[k] : 0, lo = enables[k] ? los[k] : 0;
        if (k > 0) begin
          // commits land while frames of the queue are leaving
          while (cbs_tx[CBS_PORT].size() == 0 || cbs_tx[CBS_PORT][$].da != group || cycle - cbs_tx[CBS_PORT][$].start > 40)
            @(posedge clk);
          cbs_commit(credit, CBS_PORT, queue, slopes[k], his[k], los[k], enables[k], k == 3 ? 3 : 1);
        end
        phase_start[k] = cycle;
        if (k == 3) begin
          // both command bits run the commit only: the staging registers keep the host's values
          expect_reg(REG_CBS_SLOPE, 32'(slopes[k]), {what, " staged CBS_SLOPE after commit"});
          expect_reg(REG_CBS_HI, 32'(his[k]), {what, " staged CBS_HI after commit"});
        end
        for (int j = 0; j < 3; j++)
          cbs_read(credit, CBS_PORT, queue, enables[k] ? his[k] : 0, enables[k] ? los[k] : 0, {what, " after commit"},
                   value);
        cbs_expect_params(CBS_PORT, queue, slopes[k], his[k], los[k], enables[k], what);
        for (int j = 0; j < 30; j++) begin
          idle(800 + int'($urandom % 800));
          cbs_read(credit, CBS_PORT, queue, enables[k] ? his[k] : 0, enables[k] ? los[k] : 0, what, value);
          if (!enables[k] && value != 0) tb_error($sformatf("%s: credit %0d with en clear", what, value));
        end
      end

      // a command for port 9 changes nothing and reads zero
      reg_write(REG_CBS_INDEX, {20'b0, 4'd9, 3'b0, 5'(queue)});
      reg_write(REG_CBS_SLOPE, 32'h1234);
      reg_write(REG_CBS_HI, 32'h5678);
      reg_write(REG_CBS_LO, 32'hFFFF_0000);
      reg_write(REG_CBS_CTRL, 32'h0);
      reg_write(REG_CBS_CMD, 1);
      cbs_wait("cbs_rewrite port 9 commit");
      reg_write(REG_CBS_CMD, 2);
      cbs_wait("cbs_rewrite port 9 read");
      expect_reg(REG_CBS_SLOPE, 0, "cbs_rewrite port 9 read CBS_SLOPE");
      expect_reg(REG_CBS_HI, 0, "cbs_rewrite port 9 read CBS_HI");
      expect_reg(REG_CBS_LO, 0, "cbs_rewrite port 9 read CBS_LO");
      expect_reg(REG_CBS_CTRL, 0, "cbs_rewrite port 9 read CBS_CTRL");
      expect_reg(REG_CBS_CREDIT, 0, "cbs_rewrite port 9 read CBS_CREDIT");
      cbs_expect_params(CBS_PORT, queue, slopes[3], his[3], los[3], enables[3], "cbs_rewrite after port 9 commit");
      cbs_stop = 1;
    end
  join
  drain();

  // every stream frame once and in order
  foreach (cbs_tx[CBS_PORT][i]) if (cbs_tx[CBS_PORT][i].da == group) marks.push_back(cbs_tx[CBS_PORT][i].mark);
  if (marks.size() != stream_sent)
    tb_error($sformatf("cbs_rewrite: %0d stream frames left port %0d, %0d sent", marks.size(), CBS_PORT, stream_sent));
  foreach (marks[i])
    if (marks[i] != i) begin
      tb_error($sformatf("cbs_rewrite: stream frame %0d on port %0d carries mark %0d", i, CBS_PORT, marks[i]));
      break;
    end
  shaper = cbs_stream_record(CBS_PORT, group, 0, 0, 0, 0, credit);
  for (int k = 0; k < 4; k++) begin
    longint phase_end = k < 3 ? phase_start[k+1] : shaper.starts[$];
    int n = 0, bytes = 0;
    foreach (shaper.starts[i])
      if (shaper.starts[i] >= phase_start[k] && shaper.starts[i] < phase_end) begin
        n++;
        bytes += shaper.charged[i];
      end
    $display("cbs_rewrite phase %0d: en %0d slope %0.4f bytes/cycle, %0d frames, %0.4f bytes/cycle charged", k,
             enables[k], real'(slopes[k]) / 65536.0, n, real'(bytes) / real'(phase_end - phase_start[k]));
  end
  credit.backlog(frames[0].end_cycle, shaper.starts[$]);
  void'(credit.check(cbs_tolerance(TSN_LINE_SLOPE / 2)));
  $display("cbs_rewrite: %0d stream frames in order, %0d best-effort frames, %0d credit reads against the replay",
           marks.size(), be_sent, credit.reads.size());
endtask

// recovery counters of a stream against the window model
task automatic frer_window_check(int stream, ol_frer_window_model window, string what);
  bit [31:0] values[7];
  int unsigned expected[7];
  frer_counter_e name;
  expected = '{window.passed, window.discarded, 0, 0, 0, 0, window.resets};
  frer_read(stream, values);
  for (int k = 0; k < 7; k++) begin
    name = frer_counter_e'(k);
    if (values[k] != expected[k])
      tb_error($sformatf("%s: stream %0d %s reads %0d, model %0d", what, stream, name.name(), values[k], expected[k]));
  end
  $display("%s: stream %0d passed %0d discarded %0d resets %0d", what, stream, values[0], values[1], values[6]);
endtask

// one frame of the stream's last number; the package model only keeps its copy as optional
function automatic ol_frame frer_window_frame(int ingress, bit [47:0] group, bit [47:0] talker, int number, int mark,
                                              int egress);
  ol_frame f = tsn_frame(ingress, group, talker, 64, 1, number, mark);
  sb.add(egress, f, 5, 1, model.egress_bytes(f, egress));
  send(f);
  return f;
endfunction

// marks of the stream's frames that left the port from one mark on
function automatic void frer_window_left(int port, bit [47:0] group, int from, int to, ref int left[$]);
  left.delete();
  foreach (cbs_tx[port][i])
    if (cbs_tx[port][i].da == group && cbs_tx[port][i].mark >= from && cbs_tx[port][i].mark < to)
      left.push_back(cbs_tx[port][i].mark);
endfunction

// Duplicates of a recovery stream's last passed number are offered back to
// back from seven ports through the whole reset window, so that frames are
// decided in the cycles around the sweep's reset. Each window must pass
// exactly one of them, inside the window, and count one reset.
task automatic test_frer_timer_frame();
  bit [47:0] group = 48'h01_00_5E_40_0A_01;
  bit [47:0] talker = 48'h02_00_00_00_20_0C;
  int stream = 130;
  int egress = 7;
  int reset_ticks = 2;
  int number = 4000;
  int rounds = 4;
  int mark = 0;
  int left[$];
  ol_frame f;
  ol_frer_window_model window;

  void'($value$plusargs("timer_rounds=%d", rounds));
  window = new(reset_ticks);
  cbs_watch[egress] = 1;
  tsn_stream(stream, group, 1, 9'(1 << egress), 5, .rcv(1), .hist(8), .reset_time(reset_ticks));
  // The package model cannot place the reset inside its window, so the
  // window model decides this stream and each copy is added as optional.
  model.streams[stream].bitmap = 0;
  model.streams[stream].rcv = 0;
  // the seed sets where the windows fall against the sweep
  idle(100 + int'($urandom % FRER_SWEEP));

  // the first frame after the commit passes and starts the timer
  f = frer_window_frame(0, group, talker, number, mark++, egress);
  wait_ended(f);
  window.first_pass(f.start_cycle);
  idle(500);
  frer_window_left(egress, group, 0, 1, left);
  if (left.size() != 1) tb_error("frer_timer_frame: the first frame after the commit did not pass");
  else tsn_expect(egress, number, 0);
  frer_window_check(stream, window, "frer_timer_frame first frame");

  for (int r = 0; r < rounds; r++) begin
    string what = $sformatf("frer_timer_frame window %0d", r);
    longint from = window.window_low() - 600;
    longint phase_end = window.window_high() + 600;
    longint seen_at = -1;
    int first_mark = mark;
    int passed;
    ol_frame offered[$];
    int offered_marks[$];

    while (cycle < from) idle(1);
    while (cycle < phase_end && (seen_at < 0 || cycle < seen_at + 2000)) begin
      for (int p = 0; p < NUM_LINE; p++)
        if (p != egress && talker_queue[p].size() < 2) begin
          offered_marks.push_back(mark);
          offered.push_back(frer_window_frame(p, group, talker, number, mark++, egress));
        end
      if (seen_at < 0) begin
        frer_window_left(egress, group, first_mark, mark, left);
        if (left.size() != 0) seen_at = cycle;
      end
      idle(1);
    end
    wait_inputs();
    idle(1000);
    foreach (offered[i]) window.offer(offered[i].start_cycle, offered_marks[i]);
    frer_window_left(egress, group, first_mark, mark, left);
    passed = window.judge(left, what);
    if (passed >= 0) tsn_expect(egress, number, passed);
    frer_window_check(stream, window, what);
    if (r == 0) begin
      irq_expect(IRQ_FRER, 1, what);
      reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_FRER);
    end
  end

  // silent: one reset, and none again while no frame passes
  while (cycle < window.window_high() + 2000) idle(1);
  window.resets++;
  frer_window_check(stream, window, "frer_timer_frame silent reset");
  idle(3 * (reset_ticks + 2) * FRER_TICK);
  frer_window_check(stream, window, "frer_timer_frame still silent");
  f = frer_window_frame(1, group, talker, number, mark++, egress);
  wait_ended(f);
  idle(500);
  frer_window_left(egress, group, mark - 1, mark, left);
  if (left.size() != 1) tb_error("frer_timer_frame: a duplicate after the silent reset did not pass");
  else tsn_expect(egress, number, mark - 1);
  window.passed++;
  frer_window_check(stream, window, "frer_timer_frame after the silent reset");
  $display("frer_timer_frame: %0d frames offered in %0d windows", mark, rounds);
endtask

// The package model's recovery order of the streams that end without a bad
// copy or a block reset, for the capture check against the listeners.
final begin
  int fd;
  if (test_name == "frer_two_paths" || test_name == "frer_wrap_timer") begin
    fd = $fopen({out_dir, "/frer_model.txt"}, "w");
    for (int s = 0; s < 256; s++) begin
      string line;
      if (!model.streams[s].valid || !model.streams[s].rcv || model.frer.pass_order[s].size() == 0) continue;
      line = $sformatf("%0d %012x %03x %03x %0d", s, model.streams[s].da, model.streams[s].bitmap,
                       model.streams[s].rm_ports, model.streams[s].gen);
      foreach (model.frer.pass_order[s][i]) line = {line, $sformatf(" %0d", model.frer.pass_order[s][i])};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  end
end

task automatic run_cbs_test(string name, output bit found);
  found = 1;
  case (name)
    "cbs_sizes": fork test_cbs_sizes(); join
    "cbs_burst": fork test_cbs_burst(); join
    "cbs_rewrite": fork test_cbs_rewrite(); join
    "frer_timer_frame": fork test_frer_timer_frame(); join
    default: found = 0;
  endcase
endtask
