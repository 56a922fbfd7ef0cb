// helpers

bit [47:0] port_mac[NUM_PORTS];
bit [47:0] host_mac = 48'h02_00_00_00_00_88;
int sent_count;
bit [8:0] fast_ports = 9'h1FF;
bit [47:0] random_group = 48'h01_00_5E_00_00_07;
longint last_not_ready;
longint host_first_accept;

task automatic idle(int cycles);
  repeat (cycles) begin
    @(posedge clk);
    note_progress();
  end
endtask

task automatic reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
  u_axil.write(addr, data, strb);
endtask

task automatic reg_read(bit [15:0] addr, output bit [31:0] data);
  u_axil.read(addr, data);
endtask

task automatic expect_reg(bit [15:0] addr, bit [31:0] expected, string what);
  bit [31:0] value;
  u_axil.read(addr, value);
  if (value !== expected) tb_error($sformatf("%s (0x%04x): read 0x%08x, expected 0x%08x", what, addr, value, expected));
endtask

task automatic set_rate(int port, int rate);
  bit [31:0] ctrl = model.port_ctrl[port];
  ctrl[3:2] = 2'(rate);
  reg_write(port_reg(port, PREG_CTRL), ctrl);
  pcs_rate[port] = rate;
endtask

task automatic set_port_ctrl_bit(int port, int bit_index, bit value);
  bit [31:0] ctrl = model.port_ctrl[port];
  ctrl[bit_index] = value;
  reg_write(port_reg(port, PREG_CTRL), ctrl);
endtask

function automatic void send(ol_frame f);
  if (f.ingress == HOST) host_queue.push_back(f);
  else talker_queue[f.ingress].push_back(f);
  sent_count++;
endfunction

function automatic ol_frame frame_to(int ingress, bit [47:0] da, int length, int vid = -1, int pcp = 0);
  return build_frame(ingress, da, ingress == HOST ? host_mac : port_mac[ingress], length, vid, pcp);
endfunction

task automatic wait_inputs();
  while (!idle_inputs()) @(posedge clk);
endtask

task automatic wait_ended(ol_frame f);
  while (f.end_cycle < 0) @(posedge clk);
endtask

// with refused copies expected, the ports are drained once they fall silent
task automatic drain(int quiet = 3000);
  wait_inputs();
  if (sb.lossy) while (cycle - sb.last_observe < 20000) @(posedge clk);
  else while (sb.outstanding() != 0) @(posedge clk);
  idle(quiet);
endtask

task automatic wait_ready();
  bit [31:0] status;
  longint start = cycle;
  do begin
    u_axil.read(REG_STATUS, status, 1);
    if (!status[0]) last_not_ready = cycle;
    if (cycle - start > 6000) begin
      tb_error("STATUS.ready not set within 6000 cycles of reset");
      return;
    end
  end while (!status[0]);
  model.ready_seen(cycle);
endtask

task automatic do_reset(int cycles = 8);
  rst <= 1;
  repeat (cycles) @(posedge clk);
  rst <= 0;
endtask

task automatic fdb_wait(output bit [31:0] cmd);
  longint start = cycle;
  do begin
    u_axil.read(REG_FDB_CMD, cmd);
    if (cycle - start > 5000) begin
      tb_error("FDB_CMD.busy stuck");
      return;
    end
  end while (cmd[31]);
endtask

task automatic fdb_command(bit [47:0] mac, int vid, int port, bit is_static, int command, output bit [31:0] result);
  reg_write(REG_FDB_MAC_LO, mac[31:0]);
  reg_write(REG_FDB_MAC_HI, {4'h0, 12'(vid), mac[47:32]});
  reg_write(REG_FDB_DATA, {22'h0, 1'b0, is_static, 4'h0, 4'(port)});
  reg_write(REG_FDB_CMD, 32'(command));
  fdb_wait(result);
endtask

task automatic fdb_lookup(bit [47:0] mac, int vid, output int result, output bit [31:0] data);
  bit [31:0] cmd;
  reg_write(REG_FDB_MAC_LO, mac[31:0]);
  reg_write(REG_FDB_MAC_HI, {4'h0, 12'(vid), mac[47:32]});
  reg_write(REG_FDB_CMD, 32'd3);
  fdb_wait(cmd);
  result = int'(cmd[1:0]);
  reg_read(REG_FDB_DATA, data);
endtask

task automatic stream_write(int index, bit [47:0] da, int vid, bit [8:0] bitmap, int cls);
  bit [31:0] cmd;
  longint start = cycle;
  reg_write(REG_ST_INDEX, 32'(index));
  reg_write(REG_ST_DA_LO, da[31:0]);
  reg_write(REG_ST_DA_HI, {1'b1, 3'b0, 12'(vid), da[47:32]});
  reg_write(REG_ST_CFG0, {20'h0, 3'(cls), bitmap});
  reg_write(REG_ST_CFG1, 0);
  reg_write(REG_ST_CMD, 1);
  do begin
    u_axil.read(REG_ST_CMD, cmd);
    if (cycle - start > 5000) begin
      tb_error("ST_CMD.busy stuck");
      return;
    end
  end while (cmd[31]);
endtask

// every port sends one frame so that its address is learned
task automatic learn_ports(int vid = -1);
  for (int p = 0; p < NUM_PORTS; p++) send(frame_to(p, 48'hFF_FF_FF_FF_FF_FF, 64, vid));
  drain();
endtask

task automatic check_runts_and_drops(int p);
  bit [31:0] runts, drops;
  u_axil.read(port_reg(p, PREG_RX_RUNT), runts);
  u_axil.read(port_reg(p, PREG_RX_DROP), drops);
  if (runts > model.rx_runt[p] || drops < model.rx_drop[p]
      || runts + drops != model.rx_runt[p] + model.rx_drop[p])
    tb_error($sformatf("port %0d: RX_RUNT %0d and RX_DROP %0d, expected %0d and %0d (runts may move to drops)",
                       p, runts, drops, model.rx_runt[p], model.rx_drop[p]));
endtask

task automatic check_counters();
  bit [31:0] value;
  int expected;
  for (int p = 0; p < NUM_PORTS; p++) begin
    expect_reg(port_reg(p, PREG_RX_FRAMES), model.rx_frames[p], $sformatf("RX_FRAMES[%0d]", p));
    expect_reg(port_reg(p, PREG_RX_FCS_ERR), model.rx_fcs_err[p], $sformatf("RX_FCS_ERR[%0d]", p));
    // a runt that closely follows another runt may be refused at its start
    // and counted in RX_DROP instead (interface specification, line ports)
    check_runts_and_drops(p);
    expect_reg(port_reg(p, PREG_RX_OVERSIZE), model.rx_oversize[p], $sformatf("RX_OVERSIZE[%0d]", p));
    expect_reg(port_reg(p, PREG_RX_CODE_ERR), model.rx_code_err[p], $sformatf("RX_CODE_ERR[%0d]", p));
    expect_reg(port_reg(p, PREG_TX_FRAMES), sb.delivered[p], $sformatf("TX_FRAMES[%0d]", p));
    expect_reg(port_reg(p, PREG_ADM_DROP), sb.lossy ? sb.missing[p] : 0, $sformatf("ADM_DROP[%0d]", p));
  end
  expect_reg(REG_LEARN_FAIL, model.learn_fail, "LEARN_FAIL");
  expect_reg(REG_FREE_CELLS, TOTAL_CELLS, "FREE_CELLS when idle");
endtask

// every address the model holds must be found by a host lookup
task automatic check_fdb();
  bit [59:0] key;
  int result;
  bit [31:0] data;
  if (model.age_period != 0 || !model.fdb.first(key)) return;
  do begin
    if (model.learn_pending.exists(key)) continue;
    fdb_lookup(key[47:0], int'(key[59:48]), result, data);
    if (result != 0 || !data[9] || int'(data[3:0]) != model.fdb[key].port || data[8] != model.fdb[key].is_static)
      tb_error($sformatf("FDB entry %012x vid %0d: lookup result %0d data 0x%03x, expected port %0d static %0d",
                         key[47:0], key[59:48], result, data, model.fdb[key].port, model.fdb[key].is_static));
  end while (model.fdb.next(key));
endtask

task automatic finish_test();
  drain();
  sb.finish_check();
  check_counters();
  check_fdb();
  cover_dump();
  $display("frames sent %0d, delivered per port %p, ambiguous predictions %0d", sent_count, sb.delivered,
           model.ambiguous);
  if (error_count == 0) begin
    $display("TEST PASSED %s", test_name);
    $finish;
  end else begin
    $fatal(1, "TEST FAILED %s with %0d errors", test_name, error_count);
  end
endtask

task automatic start_block();
  for (int p = 0; p < NUM_LINE; p++) begin
    pcs_rate[p] = RATE_10G;
    pcs_rx_phase[p] = 0;
    pcs_tx_phase[p] = int'($urandom % 18);
    pcs_link[p] = 1;
    model.link[p] = 1;
    port_mac[p] = {40'h02_00_00_00_10, 8'(p)};
  end
  port_mac[HOST] = host_mac;
  do_reset(8);
  repeat (3) @(posedge clk);
  wait_ready();
endtask

function automatic bit [47:0] random_unicast();
  return {8'h06, 8'hAA, 32'($urandom)};
endfunction

// tests

task automatic test_smoke();
  ol_frame f;
  send(frame_to(1, 48'h02_00_00_00_00_77, 64));
  drain();
  f = frame_to(0, port_mac[1], 64);
  send(f);
  drain();
  if (sb.delivered[1] != 1 || sb.delivered[2] != 1) tb_error("smoke: the learned frame was not unicast to port 1");
endtask

task automatic test_unicast();
  learn_ports();
  for (int round = 0; round < 3; round++)
    for (int src = 0; src < NUM_PORTS; src++)
      for (int dst = 0; dst < NUM_PORTS; dst++) begin
        if (src == dst) continue;
        send(frame_to(src, port_mac[dst], 64 + int'($urandom % 200), round == 1 ? 1 : -1, int'($urandom % 8)));
      end
  drain();
  // a frame to its own port is filtered
  send(frame_to(2, port_mac[2], 80));
  drain();
endtask

task automatic test_flood();
  // unknown unicast and broadcast from every port
  for (int p = 0; p < NUM_PORTS; p++) begin
    send(frame_to(p, random_unicast(), 64 + p));
    send(frame_to(p, 48'hFF_FF_FF_FF_FF_FF, 100 + p));
    send(frame_to(p, 48'h01_00_5E_00_00_42, 70 + p));
  end
  drain();

  // the flood map, the transmit enable and the link are honored
  reg_write(port_reg(0, PREG_FLOOD), 9'b1_0011_0110);
  set_port_ctrl_bit(6, 1, 0);
  pcs_link[7] = 0;
  model.link[7] = 0;
  idle(200);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p == 7) continue;
    send(frame_to(p, random_unicast(), 64 + 3 * p));
    send(frame_to(p, 48'hFF_FF_FF_FF_FF_FF, 90));
  end
  drain();
  pcs_link[7] = 1;
  model.link[7] = 1;
  set_port_ctrl_bit(6, 1, 1);
  reg_write(port_reg(0, PREG_FLOOD), 9'h1FF);
  idle(200);
  send(frame_to(3, random_unicast(), 64));
  drain();
endtask

task automatic test_multicast();
  bit [47:0] group = 48'h01_00_5E_01_02_03;
  learn_ports();
  stream_write(5, group, 1, 9'b1_0010_0101, 6);
  idle(50);
  for (int i = 0; i < 20; i++) send(frame_to(0, group, 64 + 50 * i));
  for (int i = 0; i < 5; i++) send(frame_to(2, group, 128));
  for (int i = 0; i < 5; i++) send(frame_to(HOST, group, 60));
  // another VID misses the entry and floods
  for (int i = 0; i < 3; i++) send(frame_to(1, group, 80, 7, 3));
  drain();
endtask

task automatic test_learn_age();
  bit [47:0] a = 48'h02_11_22_33_44_01;
  bit [47:0] b = 48'h02_11_22_33_44_02;
  bit [47:0] c = 48'h02_11_22_33_44_03;
  bit [47:0] d = 48'h02_11_22_33_44_04;
  bit [47:0] s = 48'h02_11_22_33_44_05;
  bit [31:0] data, cmd;
  int result;
  longint start;

  // learn, then forward to the learned port
  send(build_frame(1, 48'hFF_FF_FF_FF_FF_FF, a, 64));
  drain();
  send(frame_to(2, a, 64));
  drain();
  fdb_lookup(a, 1, result, data);
  if (result != 0 || data[3:0] != 1 || data[8] || !data[9])
    tb_error($sformatf("lookup of a learned address: result %0d data 0x%03x", result, data));

  // a learn moves a dynamic entry
  send(build_frame(3, 48'hFF_FF_FF_FF_FF_FF, a, 64));
  drain();
  send(frame_to(2, a, 64));
  drain();

  // a static entry does not move
  fdb_command(s, 1, 4, 1, 1, cmd);
  if (cmd[1:0] != 0) tb_error($sformatf("static insert: result %0d", cmd[1:0]));
  idle(300);
  send(build_frame(5, 48'hFF_FF_FF_FF_FF_FF, s, 64));
  drain();
  send(frame_to(2, s, 64));
  drain();
  fdb_lookup(s, 1, result, data);
  if (result != 0 || data[3:0] != 4 || !data[8] || !data[9])
    tb_error($sformatf("lookup of a static address: result %0d data 0x%03x", result, data));

  // no learning with learn_en clear, and none from bad frames
  set_port_ctrl_bit(6, 5, 0);
  send(build_frame(6, 48'hFF_FF_FF_FF_FF_FF, c, 64));
  drain();
  send(frame_to(2, c, 64));
  drain();
  set_port_ctrl_bit(6, 5, 1);
  begin
    ol_frame f = build_frame(7, 48'hFF_FF_FF_FF_FF_FF, c, 64);
    f.data[63] ^= 8'h01;
    f.kind = KIND_BADFCS;
    send(f);
  end
  drain();
  send(frame_to(2, c, 64));
  drain();

  // a host delete removes an entry
  fdb_command(a, 1, 0, 0, 2, cmd);
  idle(300);
  send(frame_to(2, a, 64));
  drain();
  fdb_lookup(a, 1, result, data);
  if (result != 1) tb_error($sformatf("lookup after delete: result %0d", result));

  // aging at 4 x 1024 cycles: b idles, d is kept in use, s is static
  reg_write(REG_AGE_PERIOD, 4);
  send(build_frame(1, 48'hFF_FF_FF_FF_FF_FF, b, 64));
  send(build_frame(6, 48'hFF_FF_FF_FF_FF_FF, d, 64));
  drain(300);
  start = cycle;
  while (cycle - start < 2 * 4096 + 4000) begin
    send(frame_to(0, d, 64));
    drain(1200);
    if (cycle - start < 3000) begin
      send(frame_to(2, b, 64));
      drain(300);
    end
  end
  send(frame_to(2, b, 64));
  send(frame_to(2, d, 64));
  send(frame_to(2, s, 64));
  drain();
  fdb_lookup(b, 1, result, data);
  if (result != 1) tb_error($sformatf("lookup of an aged address: result %0d", result));
  fdb_lookup(s, 1, result, data);
  if (result != 0) tb_error($sformatf("lookup of a static address after aging: result %0d", result));
  reg_write(REG_AGE_PERIOD, 0);
endtask

task automatic test_size_sweep();
  bit full = $test$plusargs("full_sweep");
  learn_ports();
  for (int phase = 0; phase < 18; phase++) begin
    pcs_rx_phase[0] = phase;
    pcs_tx_phase[1] = (phase * 7) % 18;
    idle(100);
    for (int length = 64 + (full ? 0 : phase); length <= 1522; length += full ? 1 : 18)
      send(frame_to(0, port_mac[1], length));
    drain(200);
  end
endtask

// two wheel turns
localparam int B2B_LAG_SPREAD = 36;

task automatic test_b2b64();
  int count = 2000;
  int first_word, last_word;
  longint in_first, in_last, out_first, out_last;
  ol_frame first, last;
  ol_frame sent[$];
  real in_rate, out_rate;
  int in_hist[int];
  int out_hist[int];
  int lag, lag_least, lag_most;
  void'($value$plusargs("b2b_frames=%d", count));
  learn_ports();
  idle(100);
  first_word = tx_frame_cycles[3].size();
  for (int i = 0; i < count; i++) begin
    ol_frame f = frame_to(2, port_mac[3], 64);
    if (i == 0) first = f;
    if (i == count - 1) last = f;
    sent.push_back(f);
    send(f);
  end
  drain();
  in_first = first.start_cycle;
  in_last = last.start_cycle;
  out_first = tx_frame_cycles[3][first_word];
  out_last = tx_frame_cycles[3][first_word+count-1];
  in_rate = real'(count - 1) / real'(in_last - in_first);
  out_rate = real'(count - 1) / real'(out_last - out_first);
  $display("b2b64: ingress %0.5f frames/cycle, egress %0.5f frames/cycle (%0.2f%%), least gap %0d bytes",
           in_rate, out_rate, 100.0 * out_rate / in_rate, min_gap_seen[3]);
  // start-to-start intervals on each side, and the lag of each egress start
  // behind its ingress start, to tell a slower egress from a longer window
  lag_least = 1 << 30;
  lag_most = 0;
  for (int i = 0; i < count; i++) begin
    lag = int'(tx_frame_cycles[3][first_word+i] - sent[i].start_cycle);
    if (lag < lag_least) lag_least = lag;
    if (lag > lag_most) lag_most = lag;
    if (i > 0) begin
      in_hist[int'(sent[i].start_cycle - sent[i-1].start_cycle)]++;
      out_hist[int'(tx_frame_cycles[3][first_word+i] - tx_frame_cycles[3][first_word+i-1])]++;
    end
  end
  $display("b2b64: %0d frames, ingress span %0d cycles, egress span %0d cycles, egress start lag %0d to %0d cycles (first %0d, last %0d)",
           count, in_last - in_first, out_last - out_first, lag_least, lag_most, out_first - in_first,
           out_last - in_last);
  foreach (in_hist[k]) $display("b2b64: ingress interval %0d cycles: %0d", k, in_hist[k]);
  foreach (out_hist[k]) $display("b2b64: egress interval %0d cycles: %0d", k, out_hist[k]);
  if (out_rate < 0.995 * in_rate)
    tb_error($sformatf("b2b64: egress ran at %0.2f%% of the ingress line rate", 100.0 * out_rate / in_rate));
  // An egress that keeps the rate holds each frame's lag within the spread
  // that start lanes and the wheel give it, for any length of run. Over a
  // short run the spans of first to last frame differ by as much as that
  // spread, which is what the rate figure then shows.
  if (lag_most - lag_least > B2B_LAG_SPREAD)
    tb_error($sformatf("b2b64: egress start lag ranged from %0d to %0d cycles, more than %0d apart", lag_least,
                       lag_most, B2B_LAG_SPREAD));
endtask

task automatic test_rate_1g();
  learn_ports();
  set_rate(4, RATE_1G);
  idle(200);
  sb.sf_check[4] = 1;
  for (int i = 0; i < 40; i++) begin
    ol_frame f = frame_to(4, port_mac[5], 64 + int'($urandom % 1459));
    send(f);
    if (i % 2 == 0) begin
      ol_frame g = frame_to(6, port_mac[5], 64 + int'($urandom % 1459), 1, 5);
      g.extra_gap = 400;
      send(g);
      g = frame_to(7, port_mac[5], 64 + int'($urandom % 600), 1, 2);
      g.extra_gap = 200;
      send(g);
    end
  end
  drain();
  sb.sf_check[4] = 0;
  set_rate(4, RATE_10G);
endtask

task automatic test_runts();
  learn_ports();
  for (int n = 1; n <= 21; n++) begin
    ol_frame r = frame_to(0, port_mac[1], 64);
    ol_frame g = frame_to(0, port_mac[1], 64 + n);
    while (r.data.size() > n) void'(r.data.pop_back());
    r.kind = KIND_RUNT;
    send(r);
    send(g);
  end
  drain();
endtask

task automatic test_fdb_race();
  bit [47:0] x = 48'h02_33_44_55_66_01;
  bit [31:0] cmd, data;
  int result;
  learn_ports();
  for (int offset = 0; offset < 64; offset++) begin
    bit is_static = offset % 2 == 0;
    ol_frame f;
    fdb_command(x, 1, 0, 0, 2, cmd);
    idle(300);
    reg_write(REG_FDB_MAC_LO, x[31:0]);
    reg_write(REG_FDB_MAC_HI, {4'h0, 12'd1, x[47:32]});
    reg_write(REG_FDB_DATA, {23'h0, is_static, 4'h0, 4'd5});
    f = build_frame(3, port_mac[1], x, 64);
    send(f);
    wait_ended(f);
    repeat (offset / 2) @(posedge clk);
    u_axil.write(REG_FDB_CMD, 1, 4'hF, 1);
    fdb_wait(cmd);
    idle(300);
    fdb_lookup(x, 1, result, data);
    if (result != 0 || !data[9]) tb_error($sformatf("race %0d: entry missing (result %0d)", offset, result));
    else if (is_static && (data[3:0] != 5 || !data[8]))
      tb_error($sformatf("race %0d: static insert lost to a learn, data 0x%03x", offset, data));
    else if (!is_static && data[3:0] != 5 && data[3:0] != 3)
      tb_error($sformatf("race %0d: entry points to port %0d", offset, data[3:0]));
    model.fdb_write({12'd1, x}, int'(data[3:0]), data[8], 1);
    model.settle({12'd1, x});
    send(frame_to(0, x, 64));
    drain(100);
  end
endtask

// a learn from the ingress port lands while the next frame from it is looked up
task automatic test_learn_lookup();
  int vid = 100;
  learn_ports();
  for (int gap = 0; gap < 48; gap++)
    for (int length = 64; length < 96; length += 4) begin
      ol_frame first = frame_to(5, port_mac[1], length, vid++);
      ol_frame second = frame_to(5, port_mac[0], 64 + gap);
      second.extra_gap = gap;
      send(first);
      send(second);
      if (talker_queue[5].size() > 8) wait_inputs();
    end
endtask

task automatic test_host_stream();
  host_gap_percent = 30;
  host_ready_percent = 40;
  learn_ports();
  for (int i = 0; i < 60; i++) begin
    ol_frame f;
    int dst = int'($urandom % 8);
    int kind = int'($urandom % 3);
    if (kind == 0) f = frame_to(HOST, port_mac[dst], 14 + int'($urandom % 200));
    else if (kind == 1) begin
      f = frame_to(HOST, random_unicast(), 60 + int'($urandom % 100));
      f.directed = 9'($urandom) | 9'h001;
    end else f = frame_to(HOST, 48'hFF_FF_FF_FF_FF_FF, 30 + int'($urandom % 1400));
    send(f);
    send(frame_to(i % 8, host_mac, 64 + int'($urandom % 1000)));
  end
  drain();
  host_gap_percent = 0;
  host_ready_percent = 100;
endtask

task automatic test_errors();
  bit [47:0] z = 48'h02_77_77_77_77_01;
  learn_ports();
  for (int p = 0; p < 4; p++) begin
    ol_frame f;
    int dst = (p + 1) % 8;
    send(frame_to(p, port_mac[dst], 100));

    f = frame_to(p, port_mac[dst], 200);
    f.data[f.data.size()-1] ^= 8'h80;
    f.kind = KIND_BADFCS;
    send(f);

    f = frame_to(p, port_mac[dst], 64);
    while (f.data.size() > 40 + p) void'(f.data.pop_back());
    f.kind = KIND_RUNT;
    send(f);

    f = frame_to(p, port_mac[dst], 1523 + 40 * p);
    f.kind = KIND_OVERSIZE;
    send(f);

    f = frame_to(p, port_mac[dst], 300);
    f.code_error = 1;
    f.error_position = 150;
    f.kind = KIND_CODEERR;
    send(f);

    // truncated frame
    f = frame_to(p, port_mac[dst], 500);
    while (f.data.size() > 333) void'(f.data.pop_back());
    f.kind = KIND_BADFCS;
    send(f);

    // a bad frame teaches nothing
    f = build_frame(p, 48'hFF_FF_FF_FF_FF_FF, z, 90);
    f.data[f.data.size()-2] ^= 8'h01;
    f.kind = KIND_BADFCS;
    send(f);
    send(frame_to(p, port_mac[dst], 1522));
  end
  drain();
  send(frame_to(5, z, 64));
  drain();

  // a lower limit and the frames on each side of it
  reg_write(port_reg(3, PREG_MAX_LEN), 1000);
  idle(50);
  send(frame_to(3, port_mac[4], 1000));
  begin
    ol_frame f = frame_to(3, port_mac[4], 1001);
    f.kind = KIND_OVERSIZE;
    send(f);
  end
  drain();
  reg_write(port_reg(3, PREG_MAX_LEN), 1522);

  // host runt and oversize
  begin
    ol_frame f = frame_to(HOST, port_mac[1], 64);
    while (f.data.size() > 10) void'(f.data.pop_back());
    f.kind = KIND_RUNT;
    send(f);
    f = frame_to(HOST, port_mac[1], 1519);
    f.kind = KIND_OVERSIZE;
    send(f);
    send(frame_to(HOST, port_mac[1], 1518));
  end
  drain();

  // a disabled receiver drops and counts
  set_port_ctrl_bit(2, 0, 0);
  idle(50);
  for (int i = 0; i < 3; i++) send(frame_to(2, port_mac[1], 64));
  drain();
  set_port_ctrl_bit(2, 0, 1);
  idle(50);
  send(frame_to(2, port_mac[1], 64));
endtask

task automatic test_mcast_all();
  bit [47:0] group = 48'h01_00_5E_7F_00_01;
  bit [31:0] free;
  stream_write(9, group, 1, 9'h1FF, 7);
  idle(50);
  for (int i = 0; i < 30; i++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      ol_frame f = frame_to(p, group, p == HOST ? 60 : 64);
      f.extra_gap = 600;
      send(f);
    end
  drain();
  reg_read(REG_FREE_CELLS, free);
  if (free != TOTAL_CELLS) tb_error($sformatf("FREE_CELLS %0d after multicast", free));
endtask

// random traffic, with slow ports kept as sources only
task automatic random_setup(int slow_ports);
  fast_ports = 9'h1FF;
  for (int i = 0; i < slow_ports; i++) begin
    int p = 4 + i;
    set_rate(p, RATE_1G + int'($urandom % 3));
    fast_ports[p] = 0;
  end
  for (int p = 0; p < NUM_PORTS; p++) reg_write(port_reg(p, PREG_FLOOD), 32'(fast_ports));
  stream_write(1, random_group, 1, fast_ports & 9'b1_0101_0011, 5);
  learn_ports();
endtask

task automatic random_frames(int frames, int error_percent);
  for (int i = 0; i < frames; i++) begin
    int src = int'($urandom % NUM_PORTS);
    int pick = int'($urandom % 100);
    int dst;
    bit [47:0] da;
    int length;
    int vid = -1;
    int pcp = 0;
    ol_frame f;
    do dst = int'($urandom % NUM_PORTS); while (!fast_ports[dst]);
    if (pick < 60) da = port_mac[dst];
    else if (pick < 70) da = random_unicast();
    else if (pick < 80) da = 48'hFF_FF_FF_FF_FF_FF;
    else if (pick < 90) da = random_group;
    else da = port_mac[src];
    length = ($urandom % 4 == 0) ? 64 + int'($urandom % 1459) : 64 + int'($urandom % 200);
    if ($urandom % 2) begin
      vid = ($urandom % 8 == 0) ? 2 : 1;
      pcp = int'($urandom % 8);
    end
    if (src == HOST) length -= 4;
    f = frame_to(src, da, length, vid, pcp);
    f.extra_gap = int'($urandom % 400) + (fast_ports[src] ? 200 : 0);
    if (src != HOST && int'($urandom % 100) < error_percent) begin
      case ($urandom % 3)
        0: begin
          f.data[f.data.size()-3] ^= 8'h10;
          f.kind = KIND_BADFCS;
        end
        1: begin
          while (f.data.size() > 30) void'(f.data.pop_back());
          f.kind = KIND_RUNT;
        end
        default: begin
          f.code_error = 1;
          f.error_position = f.data.size() / 2;
          f.kind = KIND_CODEERR;
        end
      endcase
    end
    send(f);
    while (talker_queue[src < NUM_LINE ? src : 0].size() > 4 || host_queue.size() > 4) @(posedge clk);
  end
endtask

task automatic test_random();
  host_gap_percent = 20;
  host_ready_percent = 70;
  random_setup(int'($urandom % 3));
  random_frames(600, 5);
endtask

task automatic test_reset_traffic();
  bit [31:0] value;
  ol_frame early;
  host_ready_percent = 80;
  random_setup(0);
  for (int round = 0; round < 2; round++) begin
    fork
      random_frames(1000, 3);
    join_none
    idle(3000 + int'($urandom % 2000));
    disable fork;

    // reset in mid-traffic
    for (int p = 0; p < NUM_LINE; p++) talker_queue[p].delete();
    host_queue.delete();
    for (int p = 0; p < NUM_LINE; p++) talker_abort[p] = 1;
    rst <= 1;
    model.reset();
    model.hold_off();
    sb.clear();
    sent_count = 0;
    repeat (6) @(posedge clk);
    rst <= 0;
    repeat (3) @(posedge clk);

    // an access in the first cycle after reset
    if (round == 0) begin
      u_axil.read(REG_STATUS, value, 1);
      if (value !== 0) tb_error($sformatf("STATUS in the first cycle after reset: 0x%08x", value));
    end else begin
      u_axil.write(REG_IRQ_ENABLE, 3, 4'hF, 1);
    end
    last_not_ready = cycle;

    // frames offered before ready
    early = frame_to(0, port_mac[1], 64);
    send(early);
    host_last_accept = -1;
    send(frame_to(HOST, port_mac[2], 60));
    do begin
      u_axil.read(REG_STATUS, value, 1);
      if (!value[0]) begin
        last_not_ready = cycle;
        if (host_last_accept >= 0 && host_last_accept < u_axil.last_read_accept)
          tb_error("reset: s_axis accepted a beat before STATUS.ready");
      end
    end while (!value[0]);
    model.ready_seen(cycle);
    if (early.start_cycle < 0 || early.start_cycle > last_not_ready)
      tb_error("reset: the early frame did not start before STATUS.ready, so the test proves nothing");

    // registers hold their reset values
    expect_reg(REG_ID, ID_VALUE, "ID");
    expect_reg(REG_IRQ_ENABLE, round == 0 ? 0 : 3, "IRQ_ENABLE");
    expect_reg(REG_AGE_PERIOD, 0, "AGE_PERIOD");
    expect_reg(REG_ADM_CELL_RESERVE, 512, "ADM_CELL_RESERVE");
    expect_reg(REG_ADM_DESC_RESERVE, 64, "ADM_DESC_RESERVE");
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_reg(port_reg(p, PREG_CTRL), 32'h2F, "PORT_CTRL");
      expect_reg(port_reg(p, PREG_FLOOD), 32'h1FF, "PORT_FLOOD");
      expect_reg(port_reg(p, PREG_PCP_MAP), 32'hFAC688, "PCP_MAP");
    end
    if (round == 1) reg_write(REG_IRQ_ENABLE, 0);
    drain();
    if (round == 0) check_counters();
    fast_ports = 9'h1FF;
    learn_ports();
  end
  random_frames(100, 0);
endtask

task automatic test_overload();
  sb.lossy = 1;
  learn_ports();
  reg_write(port_reg(1, PREG_BE_LIMIT), 40);
  for (int i = 0; i < 300; i++)
    for (int p = 2; p < 6; p++) send(frame_to(p, port_mac[1], 64 + int'($urandom % 1000)));
  drain();
  if (sb.missing[1] == 0) tb_error("overload: no copy was refused, so the test proves nothing");
  reg_write(port_reg(1, PREG_BE_LIMIT), 1024);
endtask

// best-effort cell reserve: with the reserve just below an empty buffer, a
// second full-size frame arriving while the first still holds its cells is
// refused, and only that copy
task automatic test_adm_reserve();
  sb.lossy = 1;
  learn_ports();
  reg_write(REG_ADM_CELL_RESERVE, 4090);
  send(frame_to(0, port_mac[1], 1522));
  send(frame_to(0, port_mac[1], 1522));
  drain();
  // a later frame, admitted once the first has left, shows the refused one missing
  send(frame_to(0, port_mac[1], 64));
  drain();
  if (sb.missing[1] != 1)
    tb_error($sformatf("adm_reserve: %0d copies refused to port 1, expected the second frame only",
                       sb.missing[1]));
  reg_write(REG_ADM_CELL_RESERVE, 512);
endtask

// frames from a case file: F <port> <extra gap> <kind> <hex>
task automatic test_replay();
  string path, line, kind_text, hex;
  int fd, port, gap, count, line_number;
  kind_e kind;
  if (!$value$plusargs("case=%s", path)) $fatal(1, "replay needs +case=FILE");
  sb.lossy = $test$plusargs("lossy");
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  while ($fgets(line, fd)) begin
    ol_frame f;
    line_number++;
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    if (line[0] != "F") $fatal(1, "%s:%0d: unknown line", path, line_number);
    if ($sscanf(line, "F %d %d %s %s", port, gap, kind_text, hex) != 4)
      $fatal(1, "%s:%0d: unparsed line", path, line_number);
    if (port < 0 || port > HOST || !kind_from_string(kind_text, kind) || hex.len() % 2 != 0)
      $fatal(1, "%s:%0d: bad fields", path, line_number);
    f = new();
    f.ingress = port;
    f.extra_gap = gap;
    f.kind = kind;
    for (int i = 0; i < hex.len(); i += 2) f.data.push_back(8'(hex.substr(i, i + 1).atohex()));
    if (kind == KIND_CODEERR) begin
      f.code_error = 1;
      f.error_position = f.data.size() / 2;
    end
    send(f);
    count++;
  end
  $fclose(fd);
  if (count == 0) $fatal(1, "%s holds no frame", path);
  $display("replay: %0d frames from %s", count, path);
endtask

task automatic run_test(string name);
  start_block();
  // each test is forked so that Verilator, which inlines every task, compiles
  // it as a function of its own instead of one function for all tests
  case (name)
    "smoke": fork test_smoke(); join
    "unicast": fork test_unicast(); join
    "flood": fork test_flood(); join
    "multicast": fork test_multicast(); join
    "learn_age": fork test_learn_age(); join
    "size_sweep": fork test_size_sweep(); join
    "b2b64": fork test_b2b64(); join
    "rate_1g": fork test_rate_1g(); join
    "runts": fork test_runts(); join
    "fdb_race": fork test_fdb_race(); join
    "host_stream": fork test_host_stream(); join
    "learn_lookup": fork test_learn_lookup(); join
    "errors": fork test_errors(); join
    "mcast_all": fork test_mcast_all(); join
    "reset_traffic": fork test_reset_traffic(); join
    "random": fork test_random(); join
    "overload": fork test_overload(); join
    "adm_reserve": fork test_adm_reserve(); join
    "replay": fork test_replay(); join
    default: begin
      bit found;
      run_edge_test(name, found);
      if (!found) run_mm_test(name, found);
      if (!found) run_tsn_test(name, found);
      if (!found) run_mm2_test(name, found);
      if (!found) run_cnt_test(name, found);
      if (!found) run_regs_test(name, found);
      if (!found) run_lrs_test(name, found);
      if (!found) run_cbs_test(name, found);
      if (!found) run_frer2_test(name, found);
      if (!found) run_adm_test(name, found);
      if (!found) run_close_test(name, found);
      if (!found) run_rx_test(name, found);
      if (!found) run_mm3_test(name, found);
      if (!found) run_frag_test(name, found);
      if (!found) run_frer3_test(name, found);
      if (!found) run_adm2_test(name, found);
      if (!found) run_order_test(name, found);
      if (!found) run_rx2_test(name, found);
      if (!found) $fatal(1, "unknown test %s", name);
    end
  endcase
endtask
