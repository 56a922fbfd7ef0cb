// FRER, R-TAG editing and credit-based shaping tests

localparam bit [15:0] TSN_MARK = 16'hC81B;
localparam longint TSN_LINE_SLOPE = 153600;
// start words may move by this many cycles against the shaper's own decision
localparam int TSN_BURST_JITTER = 40;

localparam int IRQ_UNDERRUN = 3;
localparam int IRQ_FRER = 4;
localparam int IRQ_STREAM_REFUSED = 5;

typedef struct {
  longint start;
  int bytes;
  bit [255:0] head;
} tsn_tx_t;

bit tsn_watch[NUM_LINE];
tsn_tx_t tsn_tx[NUM_LINE][$];
int tsn_da_count[NUM_LINE][bit [47:0]];
int tsn_expect_fd;

// egress frames of watched ports: start, length and first 32 bytes
for (genvar p = 0; p < NUM_LINE; p++) begin : g_tsn_watch
  int count = -1;
  tsn_tx_t record;
  always @(posedge clk) begin
    if (tsn_watch[p] && m_tx_valid[p] && m_tx_ready[p]) begin
      for (int i = 0; i < 8; i++) begin
        bit is_ctrl;
        bit [7:0] value;
        is_ctrl = m_tx_ctrl[8*p+i];
        value = m_tx_data[64*p+8*i+:8];
        if (is_ctrl && value == 8'hFB) begin
          count = 0;
          record.start = cycle;
          record.head = 0;
        end else if (count >= 0) begin
          if (is_ctrl) begin
            bit [47:0] da;
            record.bytes = count - 7;
            da = tsn_da(record);
            tsn_tx[p].push_back(record);
            if (tsn_da_count[p].exists(da)) tsn_da_count[p][da]++;
            else tsn_da_count[p][da] = 1;
            count = -1;
          end else begin
            if (count >= 7 && count < 7 + 32) record.head[8*(count-7)+:8] = value;
            count++;
          end
        end
      end
    end
  end
end

function automatic bit [7:0] tsn_byte(tsn_tx_t t, int i);
  return t.head[8*i+:8];
endfunction

function automatic bit [47:0] tsn_da(tsn_tx_t t);
  bit [47:0] da;
  for (int i = 0; i < 6; i++) da[8*(5-i)+:8] = tsn_byte(t, i);
  return da;
endfunction

// marker after the test EtherType, -1 when absent; rtag gets the R-TAG number or -1
function automatic int tsn_mark(tsn_tx_t t, output int rtag);
  int at = 12;
  rtag = -1;
  if (tsn_byte(t, 12) == 8'h81 && tsn_byte(t, 13) == 8'h00) at = 16;
  if (tsn_byte(t, at) == 8'hF1 && tsn_byte(t, at + 1) == 8'hC1) begin
    rtag = int'({tsn_byte(t, at + 4), tsn_byte(t, at + 5)});
    at += RTAG_BYTES;
  end
  if ({tsn_byte(t, at), tsn_byte(t, at + 1)} != 16'h88B5 || {tsn_byte(t, at + 2), tsn_byte(t, at + 3)} != TSN_MARK)
    return -1;
  return int'({tsn_byte(t, at + 4), tsn_byte(t, at + 5)});
endfunction

function automatic int tsn_count(int port, bit [47:0] da);
  return tsn_da_count[port].exists(da) ? tsn_da_count[port][da] : 0;
endfunction

// Frame with an optional VLAN tag and R-TAG, then the test EtherType and a
// 16-bit marker. The fill follows from marker and length, so copies sent
// on two paths are equal.
function automatic ol_frame tsn_frame(int ingress, bit [47:0] da, bit [47:0] sa, int length, int vid, int rtag,
                                      int mark, int pcp = 0);
  ol_frame f = new();
  bit [31:0] fill = 32'(mark) * 32'd2654435761 + 32'(length);
  f.ingress = ingress;
  f.kind = KIND_GOOD;
  for (int i = 5; i >= 0; i--) f.data.push_back(da[8*i+:8]);
  for (int i = 5; i >= 0; i--) f.data.push_back(sa[8*i+:8]);
  if (vid >= 0) begin
    f.data.push_back(8'h81);
    f.data.push_back(8'h00);
    f.data.push_back({3'(pcp), 1'b0, 4'(vid >> 8)});
    f.data.push_back(8'(vid));
  end
  if (rtag >= 0) begin
    f.data.push_back(8'hF1);
    f.data.push_back(8'hC1);
    f.data.push_back(8'h00);
    f.data.push_back(8'h00);
    f.data.push_back(8'(rtag >> 8));
    f.data.push_back(8'(rtag));
  end
  f.data.push_back(8'h88);
  f.data.push_back(8'hB5);
  f.data.push_back(TSN_MARK[15:8]);
  f.data.push_back(TSN_MARK[7:0]);
  f.data.push_back(8'(mark >> 8));
  f.data.push_back(8'(mark));
  while (f.data.size() < length - 4) begin
    fill = fill * 32'd1103515245 + 32'd12345;
    f.data.push_back(fill[23:16]);
  end
  if (ingress != HOST) f.data = with_fcs(f.data);
  return f;
endfunction

function automatic ol_frame tsn_bad(ol_frame f);
  int last = f.data.size() - 1;
  f.data[last] = f.data[last] ^ 8'h5A;
  f.kind = KIND_BADFCS;
  return f;
endfunction

// one line per expected marked frame for the capture check: port, R-TAG number or -, marker
function automatic void tsn_expect(int port, int rtag, int mark);
  if (tsn_expect_fd == 0) begin
    tsn_expect_fd = $fopen({out_dir, "/tsn_expect.txt"}, "w");
    if (tsn_expect_fd == 0) $fatal(1, "cannot open %s/tsn_expect.txt", out_dir);
  end
  if (rtag < 0) $fdisplay(tsn_expect_fd, "%0d - %0d", port, mark & 'hFFFF);
  else $fdisplay(tsn_expect_fd, "%0d %0d %0d", port, rtag, mark & 'hFFFF);
endfunction

task automatic tsn_stream(int index, bit [47:0] da, int vid, bit [8:0] bitmap, int cls, bit gen = 0, bit rcv = 0,
                          bit [8:0] rm_ports = 0, int hist = 1, int reset_time = 0, bit sq_valid = 0, int sq = 0);
  bit [31:0] cmd;
  longint start = cycle;
  reg_write(REG_ST_INDEX, 32'(index));
  reg_write(REG_ST_DA_LO, da[31:0]);
  reg_write(REG_ST_DA_HI, {1'b1, 3'b0, 12'(vid), da[47:32]});
  reg_write(REG_ST_CFG0, {3'b0, rm_ports, rcv, gen, 5'(sq), sq_valid, 3'(cls), bitmap});
  reg_write(REG_ST_CFG1, {16'(reset_time), 11'b0, 5'(hist - 1)});
  reg_write(REG_ST_CMD, 1);
  do begin
    u_axil.read(REG_ST_CMD, cmd);
    if (cycle - start > 5000) begin
      tb_error("ST_CMD.busy stuck");
      return;
    end
  end while (cmd[31]);
endtask

task automatic frer_read(int stream, output bit [31:0] values[7]);
  bit [31:0] cmd;
  longint start = cycle;
  reg_write(REG_FRER_INDEX, 32'(stream));
  reg_write(REG_FRER_CMD, 1);
  do begin
    u_axil.read(REG_FRER_CMD, cmd);
    if (cycle - start > 5000) begin
      tb_error("FRER_CMD.busy stuck");
      break;
    end
  end while (cmd[31]);
  for (int k = 0; k < 7; k++) reg_read(REG_FRER_PASSED + 16'(4 * k), values[k]);
endtask

task automatic frer_check(int stream, string what);
  bit [31:0] values[7];
  frer_counter_e name;
  string line = "";
  model.frer.sync(cycle);
  frer_read(stream, values);
  for (int k = 0; k < 7; k++) begin
    name = frer_counter_e'(k);
    line = {line, $sformatf(" %s %0d", name.name(), values[k])};
    if (values[k] != model.frer.counters[stream][k])
      tb_error($sformatf("%s: stream %0d %s reads %0d, model %0d", what, stream, name.name(), values[k],
                         model.frer.counters[stream][k]));
  end
  $display("%s: stream %0d counters%s", what, stream, line);
endtask

task automatic frer_no_ambiguity(string what);
  if (model.frer.ambiguous != 0)
    tb_error($sformatf("%s: %0d recovery events too close to predict, the stimulus needs more spacing", what,
                       model.frer.ambiguous));
endtask

task automatic irq_expect(int index, bit expected, string what);
  bit [31:0] value;
  reg_read(REG_IRQ_STATUS, value);
  if (value[index] !== expected)
    tb_error($sformatf("%s: IRQ_STATUS bit %0d is %0d, expected %0d", what, index, value[index], expected));
endtask

task automatic cbs_wait(string what);
  bit [31:0] cmd;
  longint start = cycle;
  do begin
    u_axil.read(REG_CBS_CMD, cmd);
    if (cycle - start > 5000) begin
      tb_error({what, ": CBS_CMD.busy stuck"});
      return;
    end
  end while (cmd[31]);
endtask

task automatic cbs_write(int port, int queue, longint slope, longint hi, longint lo, bit enable);
  reg_write(REG_CBS_INDEX, {20'b0, 4'(port), 3'b0, 5'(queue)});
  reg_write(REG_CBS_SLOPE, 32'(slope));
  reg_write(REG_CBS_HI, 32'(hi));
  reg_write(REG_CBS_LO, 32'(lo));
  reg_write(REG_CBS_CTRL, 32'(enable));
  reg_write(REG_CBS_CMD, 1);
  cbs_wait("shaper commit");
endtask

// reads a shaper back and checks its parameters and the credit range
task automatic cbs_check(int port, int queue, longint slope, longint hi, longint lo, output int credit);
  bit [31:0] value;
  reg_write(REG_CBS_INDEX, {20'b0, 4'(port), 3'b0, 5'(queue)});
  reg_write(REG_CBS_CMD, 2);
  cbs_wait("shaper read");
  reg_read(REG_CBS_CREDIT, value);
  credit = int'(value);
  if (longint'(credit) > hi || longint'(credit) < lo)
    tb_error($sformatf("shaper %0d.%0d: credit %0d outside [%0d, %0d]", port, queue, credit, lo, hi));
  reg_read(REG_CBS_SLOPE, value);
  if (value != 32'(slope)) tb_error($sformatf("shaper %0d.%0d: CBS_SLOPE reads %0d", port, queue, value));
  reg_read(REG_CBS_HI, value);
  if (value != 32'(hi)) tb_error($sformatf("shaper %0d.%0d: CBS_HI reads %0d", port, queue, int'(value)));
  reg_read(REG_CBS_LO, value);
  if (value != 32'(lo)) tb_error($sformatf("shaper %0d.%0d: CBS_LO reads %0d", port, queue, int'(value)));
endtask

// sends one planned number per slot on a path, -1 for a silent slot
task automatic frer_path(int port, bit [47:0] da, bit [47:0] sa, int plan[$], int lengths[int], longint base,
                         int period, int offset);
  foreach (plan[j]) begin
    while (cycle < base + longint'(j) * period + offset) @(posedge clk);
    note_progress();
    if (plan[j] >= 0) send(tsn_frame(port, da, sa, lengths[plan[j] & 'hFFFF], 1, plan[j] & 'hFFFF, plan[j] & 'hFFFF));
  end
endtask

// numbers that left a port, in order, from the marked frames
task automatic frer_delivered(int port, bit [47:0] da, output int numbers[$]);
  int rtag;
  numbers.delete();
  foreach (tsn_tx[port][i]) if (tsn_da(tsn_tx[port][i]) == da) numbers.push_back(tsn_mark(tsn_tx[port][i], rtag));
endtask

// Two copies of one stream reach ports 3 and 4 with their own skew and
// losses, and recovery passes one of each number to port 5, which removes
// the R-TAG. Port 0 sends a generated stream to the path pair 1 and 2.
task automatic test_frer_two_paths();
  bit [47:0] gen_group = 48'h01_00_5E_40_00_01;
  bit [47:0] rcv_group = 48'h01_00_5E_40_00_02;
  bit [47:0] talker = 48'h02_00_00_00_20_01;
  int slots = 400;
  int period = 300;
  int first = 65400;
  int a_plan[$], b_plan[$];
  int lengths[int];
  bit on_a[int], on_b[int];
  int lag = 0, b_last;
  int delivered[$];
  int seen[int];
  int rtag;
  longint base;
  ol_frame gen_frames[$];

  tsn_stream(30, gen_group, 1, 9'b0_0000_0110, 5, .gen(1));
  tsn_stream(31, rcv_group, 1, 9'b0_0010_0000, 5, .rcv(1), .rm_ports(9'b0_0010_0000), .hist(8));
  for (int p = 0; p < NUM_LINE; p++) tsn_watch[p] = 1;
  idle(50);

  // path plans: B lags A by -3 to 3 frames, each path loses about 10%
  b_last = first - 4;
  for (int j = 0; j < slots; j++) begin
    int n = first + j;
    int want;
    lengths[n & 'hFFFF] = 64 + int'($urandom % 65);
    if (j % 25 == 0) lag = int'($urandom % 7) - 3;
    want = n - lag;
    a_plan.push_back($urandom % 10 == 0 ? -1 : n);
    if (want > b_last && want < first + slots) begin
      b_plan.push_back($urandom % 10 == 0 ? -1 : want);
      b_last = want;
    end else b_plan.push_back(-1);
  end
  foreach (b_plan[j]) if (b_plan[j] >= 0) on_b[b_plan[j]] = 1;
  foreach (a_plan[j]) begin
    if (a_plan[j] < 0 && !on_b.exists(first + j)) a_plan[j] = first + j;
    if (a_plan[j] >= 0) on_a[a_plan[j]] = 1;
  end
  $display("frer_two_paths: %0d numbers, %0d sent on path A, %0d on path B", slots, on_a.size(), on_b.size());

  for (int i = 0; i < 120; i++) begin
    int length = $urandom % 3 == 0 ? 64 : 64 + int'($urandom % 400);
    ol_frame f = tsn_frame(0, gen_group, talker, length, 1, $urandom % 4 == 0 ? int'($urandom % 65536) : -1, i);
    f.extra_gap = int'($urandom % 200);
    gen_frames.push_back(f);
    send(f);
  end
  base = cycle + 100;
  fork
    frer_path(3, rcv_group, talker, a_plan, lengths, base, period, 0);
    frer_path(4, rcv_group, talker, b_plan, lengths, base, period, period / 2);
  join
  drain();

  frer_no_ambiguity("frer_two_paths");
  frer_check(31, "frer_two_paths");
  frer_check(30, "frer_two_paths generation");
  irq_expect(IRQ_FRER, 0, "frer_two_paths");

  // each number once at the listener, in the model's order, without R-TAG
  frer_delivered(5, rcv_group, delivered);
  foreach (delivered[i]) begin
    seen[delivered[i]] = seen.exists(delivered[i]) ? seen[delivered[i]] + 1 : 1;
    tsn_expect(5, -1, delivered[i]);
  end
  for (int j = 0; j < slots; j++) begin
    int n = (first + j) & 'hFFFF;
    if (!seen.exists(n)) tb_error($sformatf("frer_two_paths: number %0d never reached port 5", n));
    else if (seen[n] != 1) tb_error($sformatf("frer_two_paths: number %0d reached port 5 %0d times", n, seen[n]));
  end
  if (delivered.size() != model.frer.pass_order[31].size())
    tb_error($sformatf("frer_two_paths: %0d frames on port 5, model passed %0d", delivered.size(),
                       model.frer.pass_order[31].size()));
  else
    foreach (delivered[i])
      if (delivered[i] != model.frer.pass_order[31][i]) begin
        tb_error($sformatf("frer_two_paths: frame %0d on port 5 is number %0d, model passed %0d", i, delivered[i],
                           model.frer.pass_order[31][i]));
        break;
      end
  foreach (tsn_tx[5][i]) begin
    void'(tsn_mark(tsn_tx[5][i], rtag));
    if (rtag >= 0) tb_error($sformatf("frer_two_paths: frame %0d on port 5 kept its R-TAG", i));
  end

  // generated numbers on both paths
  foreach (gen_frames[i]) begin
    if (gen_frames[i].gen_seq != i)
      tb_error($sformatf("frer_two_paths: model gave generated frame %0d number %0d", i, gen_frames[i].gen_seq));
    tsn_expect(1, i, i);
    tsn_expect(2, i, i);
  end
endtask

// R-TAG insertion, number replacement and removal with padding, on tagged
// and untagged frames, cut through and then stored and forwarded
task automatic test_rtag_edit();
  bit [47:0] group_tagged = 48'h01_00_5E_40_01_01;
  bit [47:0] group_untagged = 48'h01_00_5E_40_01_02;
  bit [47:0] group_removed = 48'h01_00_5E_40_01_03;
  bit [47:0] talker = 48'h02_00_00_00_20_02;
  ol_frame frames[$];
  int ct_starts[NUM_LINE];
  int rtag;

  tsn_stream(40, group_tagged, 1, 9'b1_0000_0110, 4, .gen(1), .rm_ports(9'b0_0000_0100));
  tsn_stream(41, group_untagged, 1, 9'b0_0000_0110, 4, .gen(1), .rm_ports(9'b0_0000_0100));
  tsn_stream(42, group_removed, 1, 9'b0_0001_1000, 4, .rm_ports(9'b0_0000_1000));
  for (int p = 1; p <= 4; p++) tsn_watch[p] = 1;

  for (int phase = 0; phase < 2; phase++) begin
    int first = frames.size();
    for (int p = 0; p <= 4; p++) set_port_ctrl_bit(p, 4, phase == 0);
    sb.sf_check[0] = phase == 1;
    idle(100);
    for (int i = 0; i < 90; i++) begin
      int pick = int'($urandom % 100);
      int which = i % 3;
      int length;
      bit with_vlan;
      bit [47:0] da;
      int tag_number;
      ol_frame f;
      if (pick < 40) length = 64;
      else if (pick < 60) length = 65 + int'($urandom % 7);
      else if (pick < 90) length = 72 + int'($urandom % 229);
      else length = 600 + int'($urandom % 900);
      with_vlan = which == 0 ? 1 : which == 1 ? 0 : $urandom % 2;
      da = which == 0 ? group_tagged : which == 1 ? group_untagged : group_removed;
      tag_number = ($urandom % 3 != 0) ? int'($urandom % 65536) : -1;
      f = tsn_frame(0, da, talker, length, with_vlan ? 1 : -1, tag_number, 1000 * phase + i, 4);
      f.extra_gap = int'($urandom % 40);
      frames.push_back(f);
      send(f);
    end
    drain();
    if (phase == 0) begin
      // copies that started before their frame had arrived
      for (int p = 1; p <= 4; p++) begin
        ct_starts[p] = 0;
        foreach (tsn_tx[p][k]) begin
          int mark = tsn_mark(tsn_tx[p][k], rtag);
          if (mark >= 0 && mark < 1000 && tsn_tx[p][k].start < frames[mark].end_cycle) ct_starts[p]++;
        end
        if (ct_starts[p] == 0) tb_error($sformatf("rtag_edit: no copy was cut through to port %0d", p));
      end
      $display("rtag_edit: cut-through starts on ports 1 to 4: %0d %0d %0d %0d", ct_starts[1], ct_starts[2],
               ct_starts[3], ct_starts[4]);
    end
  end
  sb.sf_check[0] = 0;
  check_underruns("rtag_edit");
  irq_expect(IRQ_UNDERRUN, 0, "rtag_edit");

  foreach (frames[i]) begin
    int mark = 1000 * (i / 90) + i % 90;
    int number = rtag_seq(frames[i].data);
    if (frames[i].stream == 42) begin
      tsn_expect(3, -1, mark);
      tsn_expect(4, number, mark);
    end else begin
      tsn_expect(1, frames[i].gen_seq, mark);
      tsn_expect(2, -1, mark);
    end
  end
endtask

// A shaped stream and best-effort frames share egress port 1 at 10 Gb/s.
// Over 10,000 frames the stream's charged rate must be within 0.5% of its
// idle slope, and no run of its frames may exceed what hiCredit allows.
task automatic test_cbs_rate();
  bit [47:0] group = 48'h01_00_5E_40_03_01;
  bit [47:0] talker = 48'h02_00_00_00_20_03;
  int size = 64;
  int count = 10000;
  int warmup = 20;
  int queue = 5;
  longint slope = TSN_LINE_SLOPE * 3 / 4;
  longint hi, lo;
  int credit, lowest_credit, highest_credit;
  int stream_sent, be_sent;
  int be_max = 1522;
  longint deadline;
  bit done, stalled;
  ol_shaper_model shaper;
  real rate, error, excess, allowed, be_room;
  int first, last;

  void'($value$plusargs("cbs_size=%d", size));
  void'($value$plusargs("cbs_frames=%d", count));
  void'($value$plusargs("cbs_slope=%d", slope));
  void'($value$plusargs("cbs_be_max=%d", be_max));
  // hiCredit covers a full-size best-effort frame ahead of the stream, so credit is never clipped
  hi = slope * 800;
  lo = -longint'(4 * 1542) * 65536;
  learn_ports();
  tsn_stream(50, group, 1, 9'b0_0000_0010, 6, .sq_valid(1), .sq(queue));
  cbs_write(1, queue, slope, hi, lo, 1);
  idle(100);
  tsn_watch[1] = 1;
  // a quarter more than the idle slope needs, so that a slow shaper fails in bounded time
  deadline = cycle + 5 * longint'(count + warmup + 1) * (size + CHARGE_OVERHEAD) * 65536 / slope / 4 + 20000;
  lowest_credit = int'(hi);
  highest_credit = int'(lo);

  fork
    begin
      // the stream queue stays backlogged: at most 24 frames outstanding
      longint last_seen = cycle;
      int seen = 0;
      for (int i = 0; i < count + warmup + 1 && !stalled; i++) begin
        while (stream_sent - tsn_count(1, group) >= 24 && !stalled) begin
          @(posedge clk);
          if (tsn_count(1, group) != seen) begin
            seen = tsn_count(1, group);
            last_seen = cycle;
          end
          stalled = cycle - last_seen > 100000 || cycle > deadline;
        end
        send(tsn_frame(0, group, talker, size, 1, -1, i));
        stream_sent++;
      end
      while (tsn_count(1, group) < stream_sent && !stalled) begin
        @(posedge clk);
        if (tsn_count(1, group) != seen) begin
          seen = tsn_count(1, group);
          last_seen = cycle;
        end
        stalled = cycle - last_seen > 100000 || cycle > deadline;
      end
      if (stalled)
        tb_error($sformatf("cbs_rate: %0d of %0d stream frames out by cycle %0d, 5/4 of the time the idle slope needs",
                           tsn_count(1, group), count + warmup + 1, cycle));
      done = 1;
    end
    begin
      while (!done && be_max >= 64) begin
        if (be_sent - tsn_count(1, port_mac[1]) < 6) begin
          send(frame_to(2, port_mac[1], 64 + int'($urandom % (be_max - 63))));
          be_sent++;
        end
        @(posedge clk);
      end
    end
    begin
      while (!done) begin
        repeat (20000) @(posedge clk);
        cbs_check(1, queue, slope, hi, lo, credit);
        if (credit < lowest_credit) lowest_credit = credit;
        if (credit > highest_credit) highest_credit = credit;
      end
    end
  join
  shaper = new(slope, hi, lo);
  foreach (tsn_tx[1][i]) if (tsn_da(tsn_tx[1][i]) == group) shaper.add(tsn_tx[1][i].start, tsn_tx[1][i].bytes);
  if (stalled) begin
    if (shaper.starts.size() > warmup + 1)
      $display("cbs_rate: %0.5f bytes/cycle charged over the %0d frames out, slope %0.5f",
               shaper.rate(warmup, shaper.starts.size() - warmup - 1), shaper.starts.size() - warmup - 1,
               shaper.slope_bytes());
    return;
  end
  drain();
  if (shaper.starts.size() < count + warmup + 1) begin
    tb_error($sformatf("cbs_rate: %0d stream frames left port 1, %0d sent", shaper.starts.size(), stream_sent));
    return;
  end
  rate = shaper.rate(warmup, count);
  error = (rate - shaper.slope_bytes()) / shaper.slope_bytes();
  excess = shaper.burst_excess(first, last);
  allowed = real'(hi) / 65536.0 + shaper.slope_bytes() * TSN_BURST_JITTER;
  $display("cbs_rate: %0d-byte frames, %0d frames, %0.5f bytes/cycle charged against slope %0.5f (%0.3f%%), %0d best-effort frames",
           size, count, rate, shaper.slope_bytes(), 100.0 * error, be_sent);
  $display("cbs_rate: largest burst excess %0.1f bytes from frame %0d to %0d, hiCredit %0.1f bytes, allowed %0.1f",
           excess, first, last, real'(hi) / 65536.0, allowed);
  $display("cbs_rate: credit read between %0d and %0d, range [%0d, %0d]", lowest_credit, highest_credit, lo, hi);
  if (error > 0.005 || error < -0.005)
    tb_error($sformatf("cbs_rate: rate off the idle slope by %0.3f%%", 100.0 * error));
  if (excess > allowed) tb_error($sformatf("cbs_rate: burst of %0.1f bytes over the slope, hiCredit allows %0.1f",
                                           excess, allowed));
  // best-effort frames must have used at least half of the line the stream leaves
  be_room = real'(TSN_LINE_SLOPE - slope) / 65536.0 * real'(shaper.starts[warmup+count] - shaper.starts[warmup]) /
      (real'(64 + be_max) / 2.0 + real'(CHARGE_OVERHEAD));
  if (be_max >= 64 && real'(be_sent) < be_room / 2.0)
    tb_error($sformatf("cbs_rate: only %0d best-effort frames interfered, the line left room for %0.0f", be_sent,
                       be_room));
endtask

// back-to-back 65-byte frames on one line port: a quarter stream frames, and
// over a third best-effort frames to port 0, so that port loses best-effort copies
ol_frame loss_stream_frames[$];
int loss_finished;


// Every line port receives back-to-back 65-byte frames at 10 Gb/s and the
// host port is saturated. Stream frames, shaped or in class 7, are never
// lost, and every best-effort loss is counted.
task automatic test_loss_b2b65();
  int per_port = 1500;
  bit [31:0] value;
  int missing = 0, refused = 0;
  int host_next = 0;

  void'($value$plusargs("loss_frames=%d", per_port));
  sb.lossy = 1;
  host_ready_percent = 50;
  learn_ports();
  for (int p = 0; p < NUM_LINE; p++) begin
    bit [47:0] group = {40'h01_00_5E_40_02, 8'(p)};
    if (p < 4) begin
      tsn_stream(60 + p, group, 1, 9'(1 << ((p + 1) % 8)), 6, .sq_valid(1), .sq(p));
      cbs_write((p + 1) % 8, p, TSN_LINE_SLOPE / 2, TSN_LINE_SLOPE / 2 * 800, -longint'(4 * 1542) * 65536, 1);
    end else tsn_stream(60 + p, group, 1, 9'(1 << ((p + 1) % 8)), 7);
  end
  idle(100);

  for (int p = 0; p < NUM_LINE; p++) begin
    automatic int port = p;
    fork
      begin
        bit [47:0] talker = {40'h02_00_00_00_21, 8'(port)};
        for (int i = 0; i < per_port; i++) begin
          int pick = int'($urandom % 100);
          ol_frame f;
          while (talker_queue[port].size() >= 2) @(posedge clk);
          if (pick < 25) begin
            f = tsn_frame(port, {40'h01_00_5E_40_02, 8'(port)}, talker, 65, -1, -1, i);
            loss_stream_frames.push_back(f);
          end else if (pick < 60) f = frame_to(port, port_mac[(port+1)%8], 65);
          else if (pick < 95) f = frame_to(port, port_mac[port == 0 ? 1 : 0], 65);
          else f = frame_to(port, host_mac, 65);
          send(f);
        end
        loss_finished++;
      end
    join_none
  end
  while (loss_finished < NUM_LINE) begin
    if (host_queue.size() < 2) send(frame_to(HOST, port_mac[host_next++ % 8], 61));
    @(posedge clk);
  end
  drain();

  foreach (loss_stream_frames[i])
    if (good_copies(loss_stream_frames[i]) != 1)
      tb_error($sformatf("loss_b2b65: stream frame %0d from port %0d left %0d times", loss_stream_frames[i].id,
                         loss_stream_frames[i].ingress, good_copies(loss_stream_frames[i])));
  for (int p = 0; p < NUM_PORTS; p++) begin
    reg_read(port_reg(p, PREG_ADM_DROP), value);
    refused += int'(value);
    missing += sb.missing[p];
    foreach (sb.pending[p][i]) if (!sb.pending[p][i].optional) missing++;
  end
  $display("loss_b2b65: %0d stream frames, %0d best-effort copies missing, %0d refused in ADM_DROP",
           loss_stream_frames.size(), missing, refused);
  if (missing == 0) tb_error("loss_b2b65: no best-effort copy was lost, so the load proves nothing");
  irq_expect(IRQ_STREAM_REFUSED, 0, "loss_b2b65");
  host_ready_percent = 100;
endtask

// predicted stomped copies of a passed copy that ends bad after it started on egress
function automatic void expect_stomped(ol_frame f, bit [8:0] ports, int cls);
  for (int e = 0; e < NUM_PORTS; e++) begin
    if (!ports[e]) continue;
    sb.add(e, f, cls, 0, model.egress_bytes(f, e));
    sb.pending[e][sb.pending[e].size()-1].end_bad = 1;
  end
endfunction

// the bad copy started on every egress port before its ingress end
task automatic check_started_early(ol_frame f, bit [8:0] ports, string what);
  int rtag;
  for (int e = 0; e < NUM_LINE; e++) begin
    bit found = 0;
    if (!ports[e]) continue;
    foreach (tsn_tx[e][i])
      if (tsn_mark(tsn_tx[e][i], rtag) == (rtag_seq(f.data) & 'hFFFF) && tsn_tx[e][i].start < f.end_cycle) found = 1;
    if (!found) tb_error($sformatf("%s: bad copy %0d had not started on port %0d before its end", what, f.id, e));
  end
endtask

// A passed copy ends bad after it started on three egress ports. Without a
// held duplicate the number is rolled back and a later good copy passes;
// with one, the duplicate's fate follows the first copy's ending.
task automatic test_frer_rollback();
  bit [47:0] group = 48'h01_00_5E_40_04_01;
  bit [47:0] talker = 48'h02_00_00_00_20_05;
  bit [8:0] ports = 9'b0_0000_1110;
  int stream = 70;
  int a = 4, b = 5;
  int good_order[$];
  ol_frame f, g;

  tsn_stream(stream, group, 1, ports, 5, .rcv(1), .hist(4));
  for (int p = 1; p <= 5; p++) set_port_ctrl_bit(p, 4, 1);
  for (int p = 1; p <= 3; p++) tsn_watch[p] = 1;
  idle(100);

  // window filled from both paths
  for (int n = 10; n < 14; n++) begin
    send(tsn_frame(a, group, talker, 64, 1, n, n));
    idle(300);
    send(tsn_frame(b, group, talker, 64, 1, n, n));
    idle(300);
  end
  drain();
  frer_check(stream, "frer_rollback window");

  // bad after start, rolled back, good copy later
  f = tsn_bad(tsn_frame(a, group, talker, 1000, 1, 14, 14));
  send(f);
  wait_started(f);
  expect_stomped(f, ports, 5);
  wait_ended(f);
  idle(300);
  send(tsn_frame(b, group, talker, 1000, 1, 14, 14));
  drain();
  check_started_early(f, ports, "frer_rollback");
  if (bad_copies(f) != 3) tb_error($sformatf("frer_rollback: %0d stomped copies of 3", bad_copies(f)));
  frer_check(stream, "frer_rollback rollback");

  // held duplicate, first copy bad: the duplicate goes in its place
  f = tsn_bad(tsn_frame(a, group, talker, 1000, 1, 15, 15));
  g = tsn_frame(b, group, talker, 1000, 1, 15, 15);
  send(f);
  wait_started(f);
  expect_stomped(f, ports, 5);
  idle(100);
  send(g);
  drain();
  if (good_copies(g) != 3) tb_error($sformatf("frer_rollback: held copy left %0d times of 3", good_copies(g)));
  frer_check(stream, "frer_rollback held, first bad");

  // held duplicate, first copy good: the duplicate is discarded
  f = tsn_frame(a, group, talker, 1000, 1, 16, 16);
  g = tsn_frame(b, group, talker, 1000, 1, 16, 16);
  send(f);
  wait_started(f);
  idle(100);
  send(g);
  drain();
  if (good_copies(g) != 0) tb_error("frer_rollback: held copy left although the first copy was good");
  frer_check(stream, "frer_rollback held, first good");

  // the held port's next frame forces the duplicate out, then the bad first copy rolls back
  f = tsn_bad(tsn_frame(a, group, talker, 1500, 1, 17, 17));
  send(f);
  wait_started(f);
  expect_stomped(f, ports, 5);
  idle(100);
  send(tsn_frame(b, group, talker, 64, 1, 17, 17));
  send(tsn_frame(b, group, talker, 64, 1, 18, 18));
  wait_ended(f);
  idle(300);
  send(tsn_frame(a, group, talker, 64, 1, 17, 17));
  drain();
  frer_check(stream, "frer_rollback held, forced out");

  // a corrupted first frame after a commit returns the stream to take-any
  tsn_stream(stream, group, 1, ports, 5, .rcv(1), .hist(4));
  idle(100);
  f = tsn_bad(tsn_frame(a, group, talker, 1000, 1, 5000, 5000));
  send(f);
  wait_started(f);
  expect_stomped(f, ports, 5);
  wait_ended(f);
  idle(300);
  for (int n = 19; n < 23; n++) begin
    send(tsn_frame(b, group, talker, 64, 1, n, n));
    idle(300);
    send(tsn_frame(a, group, talker, 64, 1, n, n));
    idle(300);
  end
  drain();
  frer_check(stream, "frer_rollback take-any");
  frer_no_ambiguity("frer_rollback");
  // good copies on each port, stomped ones left out
  good_order = {10, 11, 12, 13, 14, 15, 16, 18, 17, 19, 20, 21, 22};
  for (int p = 1; p <= 3; p++) foreach (good_order[i]) tsn_expect(p, good_order[i], good_order[i]);
endtask

// sends numbers on one path, one frame per period
task automatic frer_send_list(int port, bit [47:0] da, bit [47:0] sa, int numbers[$], int period);
  foreach (numbers[i]) begin
    send(tsn_frame(port, da, sa, 64 + int'($urandom % 37), 1, numbers[i] & 'hFFFF, numbers[i] & 'hFFFF));
    idle(period);
  end
endtask

// Numbers wrap on path A while path B is silent, then the reset timer
// fires on a silent stream, and B's late frames are taken after the reset.
task automatic test_frer_wrap_timer();
  bit [47:0] group = 48'h01_00_5E_40_05_01;
  bit [47:0] talker = 48'h02_00_00_00_20_06;
  int stream = 80;
  int reset_ticks = 2;
  int a = 0, b = 1;
  int wrap_numbers[$], stale[$], leap[$], late[$], resumed[$];

  tsn_stream(stream, group, 1, 9'b0_1100_0000, 5, .rcv(1), .rm_ports(9'b0_1000_0000), .hist(8),
             .reset_time(reset_ticks));
  tsn_watch[6] = 1;
  idle(100);

  // both paths, B a frame behind
  for (int n = 65528; n < 65536; n++) begin
    send(tsn_frame(a, group, talker, 64, 1, n, n));
    idle(150);
    if (n > 65528) send(tsn_frame(b, group, talker, 64, 1, n - 1, n - 1));
    idle(150);
  end
  drain(300);

  // A alone across the wrap, with number 3 lost
  for (int n = 0; n < 15; n++) if (n != 3) wrap_numbers.push_back(n);
  frer_send_list(a, group, talker, wrap_numbers, 300);
  drain(300);
  irq_expect(IRQ_FRER, 0, "frer_wrap_timer before the timer");
  idle(6000);
  frer_check(stream, "frer_wrap_timer before the timer");

  // silent past the reset window, short of twice the reset time
  while (cycle < model.frer.last_pass[stream] + 30000) @(posedge clk);
  frer_check(stream, "frer_wrap_timer after the timer");
  irq_expect(IRQ_FRER, 1, "frer_wrap_timer after the timer");
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_FRER);

  // B's stale numbers are taken after the reset, A's leap is rogue until the window reaches it
  stale = {65534, 65535, 0};
  frer_send_list(b, group, talker, stale, 300);
  leap = {15};
  frer_send_list(a, group, talker, leap, 300);
  late = {5};
  frer_send_list(b, group, talker, late, 300);
  resumed = {12, 13, 14, 15, 16};
  frer_send_list(a, group, talker, resumed, 300);
  drain(300);
  frer_check(stream, "frer_wrap_timer after the reset");
  irq_expect(IRQ_FRER, 1, "frer_wrap_timer rogue");
  frer_no_ambiguity("frer_wrap_timer");
  foreach (model.frer.pass_order[stream][i]) tsn_expect(6, model.frer.pass_order[stream][i],
                                                        model.frer.pass_order[stream][i]);
endtask

task automatic frer_reset_streams();
  tsn_stream(90, 48'h01_00_5E_40_06_01, 1, 9'b0_0000_0110, 5, .gen(1));
  tsn_stream(91, 48'h01_00_5E_40_06_02, 1, 9'b0_0010_0000, 5, .rcv(1), .rm_ports(9'b0_0010_0000), .hist(8));
endtask

task automatic frer_reset_load(int numbers, int first);
  bit [47:0] talker = 48'h02_00_00_00_20_07;
  for (int j = 0; j < numbers; j++) begin
    send(tsn_frame(0, 48'h01_00_5E_40_06_01, talker, 64 + int'($urandom % 200), 1, -1, j));
    send(tsn_frame(3, 48'h01_00_5E_40_06_02, talker, 80, 1, first + j, first + j));
    idle(150);
    if (j > 0) send(tsn_frame(4, 48'h01_00_5E_40_06_02, talker, 80, 1, first + j - 1, first + j - 1));
    idle(150);
  end
endtask

// Reset in the middle of generated and recovered traffic: counters,
// generation counters and recovery state start again from zero.
task automatic test_frer_reset_traffic();
  bit [31:0] value, values[7];
  ol_frame probe;

  frer_reset_streams();
  idle(50);
  fork
    frer_reset_load(200, 300);
  join_none
  idle(20000 + int'($urandom % 3000));
  disable fork;

  for (int p = 0; p < NUM_LINE; p++) talker_queue[p].delete();
  host_queue.delete();
  for (int p = 0; p < NUM_LINE; p++) talker_abort[p] = 1;
  rst <= 1;
  model.reset();
  model.hold_off();
  sb.clear();
  repeat (6) @(posedge clk);
  rst <= 0;
  repeat (3) @(posedge clk);

  // an access in the first cycle after reset
  u_axil.read(REG_FRER_PASSED, value, 1);
  if (value !== 0) tb_error($sformatf("frer_reset_traffic: FRER_PASSED in the first cycle after reset 0x%08x", value));
  wait_ready();

  // counters cleared, and the stream table empty: the group is flooded
  frer_read(91, values);
  foreach (values[k]) if (values[k] != 0) tb_error($sformatf("frer_reset_traffic: counter %0d of stream 91 reads %0d after reset", k, values[k]));
  probe = tsn_frame(3, 48'h01_00_5E_40_06_02, 48'h02_00_00_00_20_07, 90, 1, 7, 7);
  send(probe);
  drain();

  // generation starts again at 0 and recovery takes any first number
  frer_reset_streams();
  idle(50);
  frer_reset_load(40, 150);
  drain();
  frer_check(91, "frer_reset_traffic");
  frer_check(90, "frer_reset_traffic generation");
  frer_no_ambiguity("frer_reset_traffic");
endtask

task automatic run_tsn_test(string name, output bit found);
  found = 1;
  case (name)
    "frer_two_paths": fork test_frer_two_paths(); join
    "rtag_edit": fork test_rtag_edit(); join
    "cbs_rate": fork test_cbs_rate(); join
    "loss_b2b65": fork test_loss_b2b65(); join
    "frer_rollback": fork test_frer_rollback(); join
    "frer_wrap_timer": fork test_frer_wrap_timer(); join
    "frer_reset_traffic": fork test_frer_reset_traffic(); join
    default: found = 0;
  endcase
endtask
