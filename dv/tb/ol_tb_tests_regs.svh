// register and reset tests

localparam int REGS_STREAMS = 256;
localparam int REGS_QUEUES = 32;
localparam int REGS_POLL_LIMIT = 5000;
localparam int REGS_MONITOR_REPORTS = 8;

ol_regs_model regs_model;
bit regs_monitor_on;
bit [2:0] regs_rst_history;
int regs_monitor_reports;
bit [59:0] regs_fdb_keys[$];
bit [31:0] regs_access_value;
bit regs_access_done;
bit regs_traffic_on;
bit regs_traffic_done;

// Outputs while the block is in reset. The cycle that ends at edge e holds
// reset values when rst was sampled high at edges e - 2 and e - 3, and the
// transmit words are valid once rst was low at edges e - 1 and e - 2.
function automatic void regs_monitor_error(string msg);
  if (regs_monitor_reports < REGS_MONITOR_REPORTS) tb_error(msg);
  else if (regs_monitor_reports == REGS_MONITOR_REPORTS) tb_error("reset monitor: further reports dropped");
  regs_monitor_reports++;
endfunction

always @(posedge clk) begin
  if (regs_monitor_on) begin
    if (regs_rst_history[1] && regs_rst_history[2]) begin
      if ({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid} !== 5'b0)
        regs_monitor_error($sformatf("reset: AXI4-Lite awready %b wready %b arready %b bvalid %b rvalid %b in reset",
                                     s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid));
      if (s_axis_tready !== 1'b0) regs_monitor_error("reset: s_axis_tready high in reset");
      if (m_axis_tvalid !== 1'b0) regs_monitor_error("reset: m_axis_tvalid high in reset");
      if (m_tx_valid !== 8'h00) regs_monitor_error($sformatf("reset: m_tx_valid 0x%02x in reset", m_tx_valid));
      if (irq !== 1'b0) regs_monitor_error("reset: irq high in reset");
    end else if (!regs_rst_history[0] && !regs_rst_history[1] && m_tx_valid !== 8'hFF) begin
      regs_monitor_error($sformatf("reset: m_tx_valid 0x%02x out of reset", m_tx_valid));
    end
  end
  regs_rst_history <= {regs_rst_history[1:0], rst};
end

// helpers

task automatic regs_setup();
  if (regs_model == null) regs_model = new();
  u_axil.delay_percent = 50;
  u_axil.protocol_check = 1;
endtask

function automatic bit [7:0] regs_links();
  bit [7:0] links;
  for (int p = 0; p < NUM_LINE; p++) links[p] = pcs_link[p];
  return links;
endfunction

function automatic bit [15:0] regs_at(string name, int slot = 0);
  return regs_model.address(regs_model.find(name), slot);
endfunction

task automatic regs_expect(bit [15:0] addr, bit [31:0] expected, string what, input bit quick = 0);
  bit [31:0] value;
  u_axil.read(addr, value, quick);
  if (value !== expected)
    tb_error($sformatf("%s: %s (0x%04x) reads 0x%08x, expected 0x%08x", what,
                       regs_model.used(addr) ? regs_model.name_at[addr] : "unused address", addr, value, expected));
endtask

task automatic regs_poll(bit [15:0] addr, string what, output bit [31:0] value, input int bit_index = 31);
  longint start = cycle;
  do begin
    u_axil.read(addr, value, 1);
    if (cycle - start > REGS_POLL_LIMIT) begin
      tb_error($sformatf("%s: %s bit %0d still set after %0d cycles", what, regs_model.name_at[addr], bit_index,
                         REGS_POLL_LIMIT));
      return;
    end
  end while (value[bit_index]);
endtask

// every register of the table against its value after reset
task automatic regs_check_all(string what, bit quick = 0);
  bit [7:0] links = regs_links();
  int reads;
  foreach (regs_model.regs[i])
    for (int n = 0; n < regs_model.regs[i].count; n++) begin
      regs_expect(regs_model.address(i, n), regs_model.settled_value(i, n, links), what, quick);
      reads++;
    end
  $display("%s: %0d registers read", what, reads);
endtask

// unused addresses read zero, below 0x1400 every one and above it a sample
task automatic regs_check_unused(string what);
  bit [15:0] addresses[$];
  for (int a = 0; a < 'h1400; a += 4) if (!regs_model.used(16'(a))) addresses.push_back(16'(a));
  addresses.push_back(16'hFFFC);
  addresses.push_back(16'h8000);
  for (int i = 0; i < 64; i++) addresses.push_back(16'h1400 + 16'(($urandom % ('hEC00 / 4)) * 4));
  foreach (addresses[i]) regs_expect(addresses[i], 0, what);
  $display("%s: %0d unused addresses read", what, addresses.size());
endtask

task automatic regs_stream_read(int index, output bit [31:0] values[4]);
  bit [31:0] cmd;
  u_axil.write(REG_ST_INDEX, 32'(index), 4'hF, 1);
  u_axil.write(REG_ST_CMD, 2, 4'hF, 1);
  regs_poll(REG_ST_CMD, "stream read", cmd);
  u_axil.read(REG_ST_DA_LO, values[0], 1);
  u_axil.read(REG_ST_DA_HI, values[1], 1);
  u_axil.read(REG_ST_CFG0, values[2], 1);
  u_axil.read(REG_ST_CFG1, values[3], 1);
endtask

task automatic regs_shaper_read(int port, int queue, output bit [31:0] values[5]);
  bit [31:0] cmd;
  u_axil.write(REG_CBS_INDEX, {20'b0, 4'(port), 3'b0, 5'(queue)}, 4'hF, 1);
  u_axil.write(REG_CBS_CMD, 2, 4'hF, 1);
  regs_poll(REG_CBS_CMD, "shaper read", cmd);
  u_axil.read(REG_CBS_SLOPE, values[0], 1);
  u_axil.read(REG_CBS_HI, values[1], 1);
  u_axil.read(REG_CBS_LO, values[2], 1);
  u_axil.read(REG_CBS_CTRL, values[3], 1);
  u_axil.read(REG_CBS_CREDIT, values[4], 1);
endtask

// stream table, recovery counters, shapers and the listed FDB keys after reset
task automatic regs_check_tables(string what, bit [59:0] keys[$]);
  bit [31:0] entry[4], counters[7], shaper[5], data;
  int result, bad;
  for (int s = 0; s < REGS_STREAMS; s++) begin
    regs_stream_read(s, entry);
    if ((entry[0] | entry[1] | entry[2] | entry[3]) != 0 && bad++ < 8)
      tb_error($sformatf("%s: stream entry %0d reads %08x %08x %08x %08x, expected zero", what, s, entry[0],
                         entry[1], entry[2], entry[3]));
  end
  for (int s = 0; s < REGS_STREAMS; s++) begin
    frer_read(s, counters);
    foreach (counters[k])
      if (counters[k] != 0 && bad++ < 16)
        tb_error($sformatf("%s: recovery counter %0d of stream %0d reads %0d, expected 0", what, k, s, counters[k]));
  end
  for (int p = 0; p < NUM_PORTS; p++)
    for (int q = 0; q < REGS_QUEUES; q++) begin
      regs_shaper_read(p, q, shaper);
      if ((shaper[0] | shaper[1] | shaper[2] | shaper[3] | shaper[4]) != 0 && bad++ < 24)
        tb_error($sformatf("%s: shaper %0d.%0d reads slope %0d hi %0d lo %0d ctrl %0d credit %0d, expected zero",
                           what, p, q, shaper[0], int'(shaper[1]), int'(shaper[2]), shaper[3], int'(shaper[4])));
    end
  foreach (keys[i]) begin
    fdb_lookup(keys[i][47:0], int'(keys[i][59:48]), result, data);
    if (result != 1 && bad++ < 32)
      tb_error($sformatf("%s: FDB lookup of %012x vid %0d gives result %0d data 0x%03x, expected not found", what,
                         keys[i][47:0], keys[i][59:48], result, data));
  end
  $display("%s: %0d stream entries, %0d counter sets, %0d shapers and %0d FDB keys read", what, REGS_STREAMS,
           REGS_STREAMS, NUM_PORTS * REGS_QUEUES, keys.size());
endtask

// index and staging registers back to their reset values
task automatic regs_restore_staging();
  foreach (regs_model.regs[i]) begin
    if (regs_model.regs[i].access != REGS_RW || regs_model.regs[i].block inside {"port", "mac_merge"}) continue;
    u_axil.write(regs_model.regs[i].address, regs_model.regs[i].reset, 4'hF, 1);
  end
endtask

// reset in the middle of whatever runs: the host master and the port models let go
task automatic regs_reset_now();
  u_axil.abort();
  u_axil.protocol_check = 0;
  for (int p = 0; p < NUM_LINE; p++) talker_queue[p].delete();
  host_queue.delete();
  for (int p = 0; p < NUM_LINE; p++) talker_abort[p] = 1;
  rst <= 1;
  model.reset();
  model.hold_off();
  sb.clear();
  sent_count = 0;
endtask

// tests

// every register after reset and STATUS.ready, under backpressure
task automatic test_regs_reset();
  regs_setup();
  regs_check_all("regs_reset");
  regs_check_unused("regs_reset");
  regs_check_tables("regs_reset", regs_fdb_keys);
  regs_restore_staging();
  regs_check_all("regs_reset after the table reads", 1);
  learn_ports();
  for (int p = 0; p < NUM_PORTS; p++) send(frame_to(p, port_mac[(p + 3) % NUM_PORTS], 64 + 40 * p));
endtask

// writable bits follow each write and the others keep their value
task automatic regs_rw_pattern(int index, int slot);
  bit [15:0] addr = regs_model.address(index, slot);
  bit [31:0] mask = regs_model.regs[index].mask;
  bit [31:0] expected = regs_model.regs[index].reset;
  bit [31:0] data[$] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A, $urandom, $urandom, $urandom};
  bit [3:0] strobes[$] = '{4'hF, 4'hF, 4'($urandom), 4'($urandom), 4'($urandom), 4'($urandom), 4'h0};
  foreach (data[k]) begin
    u_axil.write(addr, data[k], strobes[k]);
    expected = regs_model.after_write(expected, data[k], strobes[k], mask);
    regs_expect(addr, expected, $sformatf("regs_rw write 0x%08x strobe %b", data[k], strobes[k]));
  end
  u_axil.write(addr, regs_model.regs[index].reset);
  regs_expect(addr, regs_model.regs[index].reset, "regs_rw restore");
endtask

// read-only registers ignore writes
task automatic regs_ro_pattern(int index, int slot);
  bit [15:0] addr = regs_model.address(index, slot);
  bit [31:0] previous;
  u_axil.read(addr, previous);
  u_axil.write(addr, 32'hFFFF_FFFF);
  u_axil.write(addr, ~previous, 4'($urandom));
  regs_expect(addr, previous, "regs_rw after writes to a read-only register");
endtask

task automatic regs_irq_expect(bit [31:0] status, bit level, string what);
  idle(4);
  regs_expect(REG_IRQ_STATUS, status, what);
  if (irq !== level) tb_error($sformatf("%s: irq is %b, expected %b", what, irq, level));
endtask

// IRQ_STATUS bit 0 from a link change
task automatic regs_w1c();
  u_axil.write(REG_IRQ_STATUS, 32'h3F);
  regs_irq_expect(0, 0, "IRQ_STATUS cleared");
  u_axil.write(REG_IRQ_ENABLE, 32'h1);
  pcs_link[3] = 0;
  model.link[3] = 0;
  idle(100);
  regs_expect(port_reg(3, PREG_STATUS), 0, "PORT_STATUS with the link down");
  regs_irq_expect(1, 1, "link down");
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFE);
  regs_irq_expect(1, 1, "write of zero to a set bit");
  u_axil.write(REG_IRQ_STATUS, 32'h1, 4'b1110);
  regs_irq_expect(1, 1, "write of one without its byte strobe");
  u_axil.write(REG_IRQ_STATUS, 32'h1, 4'b0001);
  regs_irq_expect(0, 0, "write of one");
  u_axil.write(REG_IRQ_ENABLE, 32'h0);
  pcs_link[3] = 1;
  model.link[3] = 1;
  idle(100);
  regs_irq_expect(1, 0, "link up, interrupt disabled");
  u_axil.write(REG_IRQ_ENABLE, 32'h3E);
  regs_irq_expect(1, 0, "other causes enabled");
  u_axil.write(REG_IRQ_ENABLE, 32'h1);
  regs_irq_expect(1, 1, "cause enabled while set");
  u_axil.write(REG_IRQ_STATUS, 32'h3F);
  regs_irq_expect(0, 0, "cleared while enabled");
  u_axil.write(REG_IRQ_ENABLE, 32'h0);
endtask

function automatic bit [47:0] regs_bucket_mate(bit [8:0] bucket, int salt);
  bit [47:0] mac;
  do mac = {16'h0266, 16'(salt), 16'($urandom)}; while (model.fdb_bucket({12'd1, mac}) != bucket);
  return mac;
endfunction

// FDB insert, lookup, delete, bucket full and the command strobe
task automatic regs_fdb_commands();
  bit [47:0] macs[5];
  bit [31:0] cmd, data;
  int result;
  macs[0] = 48'h02_66_00_00_00_01;
  for (int i = 1; i < 5; i++) macs[i] = regs_bucket_mate(model.fdb_bucket({12'd1, macs[0]}), i);

  fdb_command(macs[0], 1, 5, 1, 1, cmd);
  if (cmd != 0) tb_error($sformatf("FDB insert: FDB_CMD reads 0x%08x, expected done", cmd));
  fdb_lookup(macs[0], 1, result, data);
  if (result != 0 || data[9:0] != 10'h305)
    tb_error($sformatf("FDB lookup: result %0d FDB_DATA 0x%03x, expected done and 0x305", result, data));

  // a command byte without its strobe, and a zero command, start nothing
  u_axil.write(REG_FDB_CMD, 32'h0000_0002, 4'b1110);
  fdb_wait(cmd);
  if (cmd != 0) tb_error($sformatf("FDB_CMD without its byte strobe: reads 0x%08x", cmd));
  u_axil.write(REG_FDB_CMD, 32'h0);
  fdb_wait(cmd);
  if (cmd != 0) tb_error($sformatf("FDB_CMD zero command: reads 0x%08x", cmd));
  fdb_lookup(macs[0], 1, result, data);
  if (result != 0) tb_error("FDB entry lost to a write without its strobe");

  // four ways fill, the fifth finds the bucket full
  for (int i = 1; i < 5; i++) begin
    fdb_command(macs[i], 1, i, 0, 1, cmd);
    if (cmd[1:0] != (i < 4 ? 0 : 2))
      tb_error($sformatf("FDB insert %0d into one bucket: result %0d, expected %0d", i + 1, cmd[1:0], i < 4 ? 0 : 2));
  end
  for (int i = 0; i < 5; i++) begin
    fdb_command(macs[i], 1, 0, 0, 2, cmd);
    if (cmd[1:0] != (i < 4 ? 0 : 1))
      tb_error($sformatf("FDB delete %0d: result %0d, expected %0d", i + 1, cmd[1:0], i < 4 ? 0 : 1));
  end
  fdb_lookup(macs[0], 1, result, data);
  if (result != 1) tb_error($sformatf("FDB lookup after delete: result %0d", result));
endtask

task automatic regs_stream_stage(int index, bit [31:0] values[4]);
  u_axil.write(REG_ST_INDEX, 32'(index));
  u_axil.write(REG_ST_DA_LO, values[0]);
  u_axil.write(REG_ST_DA_HI, values[1]);
  u_axil.write(REG_ST_CFG0, values[2]);
  u_axil.write(REG_ST_CFG1, values[3]);
endtask

task automatic regs_stream_expect(int index, bit [31:0] expected[4], string what);
  bit [31:0] entry[4];
  bit differ;
  regs_stream_read(index, entry);
  foreach (entry[k]) if (entry[k] != expected[k]) differ = 1;
  if (differ)
    tb_error($sformatf("%s: entry %0d reads %08x %08x %08x %08x, expected %08x %08x %08x %08x", what, index,
                       entry[0], entry[1], entry[2], entry[3], expected[0], expected[1], expected[2], expected[3]));
endtask

// commit, read back, both bits, and an entry never committed
task automatic regs_stream_commands();
  bit [31:0] first[4] = '{32'h5E77_0011, 32'h8001_0100, 32'h1234_5A03, 32'h0040_0007};
  bit [31:0] second[4] = '{32'h5E77_0022, 32'h8001_0100, 32'h0000_0C05, 32'h0000_0003};
  bit [31:0] other[4] = '{32'h1111_1111, 32'h0222_2222, 32'h0333_3333, 32'h4444_0004};
  bit [31:0] zero[4] = '{0, 0, 0, 0};
  bit [31:0] cmd, value;
  regs_stream_stage(17, first);
  u_axil.write(REG_ST_CMD, 1);
  regs_poll(REG_ST_CMD, "stream commit", cmd);
  regs_stream_stage(17, other);
  regs_stream_expect(17, first, "ST_CMD read after a commit");

  // both bits commit only, and leave the staging registers as written
  regs_stream_stage(17, second);
  u_axil.write(REG_ST_CMD, 3);
  regs_poll(REG_ST_CMD, "stream commit and read", cmd);
  regs_expect(REG_ST_DA_LO, second[0], "ST_CMD with both bits");
  regs_expect(REG_ST_CFG0, second[2], "ST_CMD with both bits");
  regs_stream_expect(17, second, "ST_CMD read after a commit with both bits");
  regs_stream_expect(200, zero, "ST_CMD read of an entry never committed");

  regs_stream_stage(17, zero);
  u_axil.write(REG_ST_CMD, 1);
  regs_poll(REG_ST_CMD, "stream commit", cmd);
  regs_stream_expect(17, zero, "ST_CMD read after clearing the entry");

  u_axil.write(REG_FRER_INDEX, 17);
  u_axil.write(REG_FRER_CMD, 1);
  regs_poll(REG_FRER_CMD, "recovery counter copy", cmd);
  for (int k = 0; k < 7; k++) regs_expect(REG_FRER_PASSED + 16'(4 * k), 0, "FRER counters of an idle stream");
  u_axil.write(REG_FRER_CMD, 0);
  u_axil.read(REG_FRER_CMD, value);
  if (value[31]) tb_error("FRER_CMD: a write of zero started a copy");
endtask

task automatic regs_shaper_stage(int port, int queue, bit [31:0] values[4]);
  u_axil.write(REG_CBS_INDEX, {20'b0, 4'(port), 3'b0, 5'(queue)});
  u_axil.write(REG_CBS_SLOPE, values[0]);
  u_axil.write(REG_CBS_HI, values[1]);
  u_axil.write(REG_CBS_LO, values[2]);
  u_axil.write(REG_CBS_CTRL, values[3]);
endtask

task automatic regs_shaper_expect(int port, int queue, bit [31:0] expected[4], string what);
  bit [31:0] values[5];
  bit differ;
  regs_shaper_read(port, queue, values);
  differ = values[4] != 0;
  foreach (expected[k]) if (values[k] != expected[k]) differ = 1;
  if (differ)
    tb_error($sformatf("%s: shaper %0d.%0d reads %08x %08x %08x %08x credit %08x, expected %08x %08x %08x %08x and 0",
                       what, port, queue, values[0], values[1], values[2], values[3], values[4], expected[0],
                       expected[1], expected[2], expected[3]));
endtask

// commit, read back, both bits and a port number above 8
task automatic regs_shaper_commands();
  bit [31:0] first[4] = '{32'd1234, 32'd500_000, -32'sd300_000, 32'd1};
  bit [31:0] second[4] = '{32'd777, 32'd90_000, -32'sd45_000, 32'd1};
  bit [31:0] other[4] = '{32'hDEAD_BEEF, 32'h0BAD_F00D, 32'hFEED_0001, 32'h0};
  bit [31:0] zero[4] = '{0, 0, 0, 0};
  bit [31:0] cmd;
  regs_shaper_stage(2, 5, first);
  u_axil.write(REG_CBS_CMD, 1);
  regs_poll(REG_CBS_CMD, "shaper commit", cmd);
  regs_shaper_stage(2, 5, other);
  regs_shaper_expect(2, 5, first, "CBS_CMD read after a commit");

  regs_shaper_stage(2, 5, second);
  u_axil.write(REG_CBS_CMD, 3);
  regs_poll(REG_CBS_CMD, "shaper commit and read", cmd);
  regs_expect(REG_CBS_SLOPE, second[0], "CBS_CMD with both bits");
  regs_expect(REG_CBS_LO, second[2], "CBS_CMD with both bits");
  regs_shaper_expect(2, 5, second, "CBS_CMD read after a commit with both bits");

  // a port above 8 changes nothing and reads zero
  regs_shaper_stage(9, 5, other);
  u_axil.write(REG_CBS_CMD, 1);
  regs_poll(REG_CBS_CMD, "shaper commit to port 9", cmd);
  regs_shaper_expect(9, 5, zero, "CBS_CMD read of port 9");
  regs_shaper_expect(2, 5, second, "CBS_CMD read after a commit to port 9");
  regs_shaper_expect(1, 5, zero, "CBS_CMD read of another port's shaper");

  regs_shaper_stage(2, 5, zero);
  u_axil.write(REG_CBS_CMD, 1);
  regs_poll(REG_CBS_CMD, "shaper commit", cmd);
  regs_shaper_expect(2, 5, zero, "CBS_CMD read after clearing the shaper");
endtask

// a flush of an idle port, then of a 1 Gb/s port with frames queued
task automatic regs_flush();
  ol_frame frames[$];
  bit [31:0] value, flushed;
  bit running_seen;
  int sent_before, delivered;
  longint start;
  u_axil.write(regs_at("PORT_CMD", 6), 1);
  regs_poll(regs_at("PORT_CMD", 6), "flush of an idle port", value, 0);
  u_axil.write(regs_at("PORT_CMD", 6), 0);
  regs_expect(regs_at("PORT_CMD", 6), 0, "PORT_CMD after a write of zero");
  regs_expect(regs_at("TX_FLUSHED", 6), 0, "TX_FLUSHED of an idle port");

  set_rate(1, RATE_1G);
  idle(200);
  for (int i = 0; i < 12; i++) begin
    ol_frame f = frame_to(2, port_mac[1], 1000);
    frames.push_back(f);
    send(f);
  end
  wait_ended(frames[11]);

  // from here the flush decides which copies leave
  foreach (sb.pending[1][i])
    if (!sb.pending[1][i].optional) begin
      sb.pending[1][i].optional = 1;
      sb.predicted[1]--;
    end
  u_axil.write(regs_at("PORT_CMD", 1), 1, 4'hF, 1);
  start = cycle;
  do begin
    u_axil.read(regs_at("PORT_CMD", 1), value, 1);
    if (value[0]) running_seen = 1;
    if (cycle - start > 20000) begin
      tb_error("PORT_CMD: flush still running after 20000 cycles");
      break;
    end
  end while (value[0]);

  // a flushed copy never leaves, so wait until port 1 has been quiet for more than a frame time
  start = cycle;
  sent_before = tx_frame_cycles[1].size();
  while (cycle - start < 10000) begin
    @(posedge clk);
    note_progress();
    if (tx_frame_cycles[1].size() != sent_before) begin
      sent_before = tx_frame_cycles[1].size();
      start = cycle;
    end
  end
  drain();
  foreach (frames[i]) if (sb.seen_good.exists(frames[i].id)) delivered++;
  foreach (frames[i])
    if (sb.seen_good.exists(frames[i].id) != (i < delivered))
      tb_error($sformatf("flush: frame %0d of 12 left although an earlier one was flushed", i + 1));
  u_axil.read(regs_at("TX_FLUSHED", 1), flushed);
  $display("flush: %0d frames left, TX_FLUSHED %0d, running seen %0d", delivered, flushed, running_seen);
  if (delivered == 0 || delivered + int'(flushed) != 12 || delivered == 12)
    tb_error($sformatf("flush: %0d of 12 frames left and TX_FLUSHED reads %0d, expected the frame on the line sent, the queued ones flushed, 12 in all",
                       delivered, flushed));
  set_rate(1, RATE_10G);
  idle(200);
endtask

task automatic regs_byte_count(string name, int port, output longint value);
  bit [31:0] low, high;
  u_axil.read(regs_at({name, "_LO"}, port), low);
  u_axil.read(regs_at({name, "_HI"}, port), high);
  value = {high, low};
endtask

// byte counters by difference over frames of known length
task automatic regs_byte_counters();
  int lengths[$] = '{64, 100, 1518, 777};
  int host_lengths[$] = '{60, 200, 1000};
  int to_host[$] = '{64, 300};
  longint earlier[6], later[6], expected[6];
  regs_byte_count("RX_BYTES", 4, earlier[0]);
  regs_byte_count("TX_BYTES", 5, earlier[1]);
  regs_byte_count("RX_BYTES", HOST, earlier[2]);
  regs_byte_count("TX_BYTES", 6, earlier[3]);
  regs_byte_count("RX_BYTES", 7, earlier[4]);
  regs_byte_count("TX_BYTES", HOST, earlier[5]);
  expected = '{0, 0, 0, 0, 0, 0};
  foreach (lengths[i]) begin
    send(frame_to(4, port_mac[5], lengths[i]));
    expected[0] += lengths[i];
    expected[1] += lengths[i];
  end
  foreach (host_lengths[i]) begin
    send(frame_to(HOST, port_mac[6], host_lengths[i]));
    expected[2] += host_lengths[i];
    expected[3] += host_lengths[i] + 4;
  end
  foreach (to_host[i]) begin
    send(frame_to(7, host_mac, to_host[i]));
    expected[4] += to_host[i];
    expected[5] += to_host[i] - 4;
  end
  drain();
  regs_byte_count("RX_BYTES", 4, later[0]);
  regs_byte_count("TX_BYTES", 5, later[1]);
  regs_byte_count("RX_BYTES", HOST, later[2]);
  regs_byte_count("TX_BYTES", 6, later[3]);
  regs_byte_count("RX_BYTES", 7, later[4]);
  regs_byte_count("TX_BYTES", HOST, later[5]);
  foreach (later[i])
    if (later[i] - earlier[i] != expected[i])
      tb_error($sformatf("byte counter %0d (RX 4, TX 5, RX 8, TX 6, RX 7, TX 8): grew by %0d, expected %0d", i,
                         later[i] - earlier[i], expected[i]));
endtask

task automatic test_regs_rw();
  int mm_ctrl, unused_writes;
  regs_setup();
  mm_ctrl = regs_model.find("MM_CTRL");
  regs_w1c();

  // configuration registers, MAC merge with every link down so that no verify is sent
  foreach (regs_model.regs[i]) begin
    if (regs_model.regs[i].access != REGS_RW || i == mm_ctrl) continue;
    for (int n = 0; n < regs_model.regs[i].count; n++) regs_rw_pattern(i, n);
  end
  for (int p = 0; p < NUM_LINE; p++) begin
    pcs_link[p] = 0;
    model.link[p] = 0;
  end
  idle(100);
  for (int n = 0; n < NUM_LINE; n++) regs_rw_pattern(mm_ctrl, n);
  for (int p = 0; p < NUM_LINE; p++) begin
    pcs_link[p] = 1;
    model.link[p] = 1;
  end
  idle(100);
  u_axil.write(REG_IRQ_STATUS, 32'h3F);

  // read-only registers, and unused addresses that would alias registers if decoded short
  foreach (regs_model.regs[i]) begin
    if (regs_model.regs[i].access != REGS_RO) continue;
    for (int n = 0; n < regs_model.regs[i].count; n++) regs_ro_pattern(i, n);
  end
  foreach (regs_model.regs[i]) begin
    bit [15:0] alias_address = regs_model.regs[i].address | 16'h8000;
    if (regs_model.regs[i].access == REGS_RO || regs_model.used(alias_address)) continue;
    u_axil.write(alias_address, ~regs_model.regs[i].reset);
    unused_writes++;
  end
  for (int a = 'h24; a < 'h40; a += 4) u_axil.write(16'(a), 32'hFFFF_FFFF);
  $display("regs_rw: %0d writes to unused addresses", unused_writes + 7);
  regs_check_all("regs_rw after every pattern");

  // commands
  learn_ports();
  regs_fdb_commands();
  regs_stream_commands();
  regs_shaper_commands();
  regs_restore_staging();
  regs_flush();
  regs_byte_counters();
  for (int p = 0; p < NUM_PORTS; p++) send(frame_to(p, port_mac[(p + 1) % NUM_PORTS], 64 + 30 * p));
endtask

// accesses and frame starts in the first cycle after reset and after ready
task automatic reset_first_cycle_round(int round);
  ol_frame early[NUM_LINE], late[NUM_LINE], host_early, host_late;
  bit [31:0] value;
  longint strobe_next, release_edge, first_edge, ready_edge, not_ready_accept;
  bit [15:0] ctrl3 = port_reg(3, PREG_CTRL);
  host_gap_percent = 0;
  regs_monitor_on = 1;
  regs_reset_now();
  repeat (8) @(posedge clk);

  // the start word is taken at the second strobe after it is queued, so
  // queue it just after a strobe and release reset three edges before that
  while (!rx_strobe_in(longint'(cycle) - 1, 0)) @(posedge clk);
  for (int p = 0; p < NUM_LINE; p++) begin
    early[p] = frame_to(p, port_mac[(p + 2) % NUM_LINE], 64 + 8 * p);
    send(early[p]);
  end
  host_early = frame_to(HOST, port_mac[2], 60);
  send(host_early);
  strobe_next = longint'(cycle) + 1;
  while (!rx_strobe_in(strobe_next, 0)) strobe_next++;
  first_edge = strobe_next + 1;
  while (!rx_strobe_in(first_edge, 0)) first_edge++;
  release_edge = first_edge - 3;
  while (longint'(cycle) < release_edge) @(posedge clk);
  rst <= 0;
  while (longint'(cycle) < release_edge + 2) @(posedge clk);
  regs_access_done = 0;
  fork
    if (round == 0) begin
      u_axil.read(ctrl3, regs_access_value, 1);
      regs_access_done = 1;
    end else begin
      u_axil.write(REG_IRQ_ENABLE, 32'h15, 4'hF, 1);
      regs_access_done = 1;
    end
  join_none
  @(posedge clk);
  if (longint'(cycle) != first_edge) tb_error("reset_first_cycle: lost the first cycle after reset");
  if (!(round == 0 ? s_axil_arvalid : s_axil_awvalid && s_axil_wvalid))
    tb_error("reset_first_cycle: no AXI4-Lite request in the first cycle after reset");
  if (s_axis_tvalid !== 1'b1) tb_error("reset_first_cycle: no AXI4-Stream beat in the first cycle after reset");
  for (int p = 0; p < NUM_LINE; p++)
    if (!s_rx_valid[p] || !s_rx_ctrl[8*p] || s_rx_data[64*p+:8] != 8'hFB)
      tb_error($sformatf("reset_first_cycle: no start word on port %0d in the first cycle after reset", p));
  while (!regs_access_done) @(posedge clk);
  if (round == 0 && regs_access_value !== 32'h2F)
    tb_error($sformatf("reset_first_cycle: PORT_CTRL[3] read in the first cycle after reset gives 0x%08x, expected 0x2F",
                       regs_access_value));

  // poll ready, then act in the cycle after the read that shows it
  not_ready_accept = -1;
  do begin
    u_axil.read(REG_STATUS, value, 1);
    if (!value[0]) not_ready_accept = u_axil.last_read_accept;
    if (longint'(cycle) - release_edge > 6000) begin
      tb_error("reset_first_cycle: STATUS.ready not set within 6000 cycles");
      return;
    end
  end while (!value[0]);
  ready_edge = cycle;
  regs_access_done = 0;
  fork
    if (round == 0) begin
      u_axil.write(REG_IRQ_ENABLE, 32'h2A, 4'hF, 1);
      regs_access_done = 1;
    end else begin
      u_axil.read(ctrl3, regs_access_value, 1);
      regs_access_done = 1;
    end
  join_none
  host_late = frame_to(HOST, port_mac[5], 100);
  send(host_late);
  model.ready_seen(cycle);
  if (rx_strobe_in(cycle, 0)) @(posedge clk);
  for (int p = 0; p < NUM_LINE; p++) begin
    late[p] = frame_to(p, port_mac[(p + 3) % NUM_LINE], 80 + 8 * p);
    send(late[p]);
  end
  while (!regs_access_done) @(posedge clk);
  if (round == 1 && regs_access_value !== 32'h2F)
    tb_error($sformatf("reset_first_cycle: PORT_CTRL[3] read after ready gives 0x%08x, expected 0x2F", regs_access_value));
  regs_expect(REG_IRQ_ENABLE, round == 0 ? 32'h2A : 32'h15, "reset_first_cycle: IRQ_ENABLE written");

  // what each start became
  for (int p = 0; p < NUM_LINE; p++) begin
    if (early[p].start_cycle != first_edge)
      tb_error($sformatf("reset_first_cycle: the early frame of port %0d started at %0d, not in the first cycle %0d",
                         p, early[p].start_cycle, first_edge));
    wait_ended(late[p]);
    if (late[p].start_cycle > ready_edge + 12)
      tb_error($sformatf("reset_first_cycle: the late frame of port %0d started %0d cycles after ready was seen", p,
                         late[p].start_cycle - ready_edge));
  end
  wait_ended(host_early);
  if (not_ready_accept >= 0 && host_early.start_cycle <= not_ready_accept)
    tb_error($sformatf("reset_first_cycle: s_axis took a beat at %0d, before a read at %0d found STATUS.ready clear",
                       host_early.start_cycle, not_ready_accept));
  drain();
  for (int p = 0; p < NUM_LINE; p++)
    regs_expect(regs_at("RX_DROP_DIS", p), 1, "reset_first_cycle: frame started before ready");
  u_axil.write(REG_IRQ_ENABLE, 0);
  regs_monitor_on = 0;
  u_axil.protocol_check = 1;
  $display("reset_first_cycle round %0d: reset released at %0d, first cycle %0d, ready seen at %0d", round,
           release_edge, first_edge, ready_edge);
endtask

task automatic test_reset_first_cycle();
  regs_setup();
  regs_monitor_reports = 0;
  learn_ports();
  for (int round = 0; round < 2; round++) reset_first_cycle_round(round);
  host_gap_percent = 0;
  learn_ports();
  for (int p = 0; p < NUM_PORTS; p++) send(frame_to(p, port_mac[(p + 5) % NUM_PORTS], 64 + 20 * p));
endtask

// table commands in a loop, on entries and addresses that the traffic does not use
task automatic regs_table_load();
  bit [31:0] cmd;
  forever begin
    int index = 2 + int'($urandom % 254);
    bit [47:0] mac = {16'h0299, 32'($urandom)};
    tsn_stream(index, {32'h01_00_5E_33, 16'(index)}, 1, 9'($urandom), int'($urandom % 8), 1'($urandom),
               1'($urandom), 9'($urandom), 1 + int'($urandom % 32), int'($urandom % 100), 1'($urandom),
               int'($urandom % 32));
    fdb_command(mac, 1, int'($urandom % 9), 1, 1, cmd);
    regs_fdb_keys.push_back({12'd1, mac});
    cbs_write(int'($urandom % 9), int'($urandom % 32), $urandom % 5000, $urandom % 100000, -($urandom % 100000),
              1'($urandom));
  end
endtask

task automatic test_reset_tables();
  int busy_ports;
  longint start;
  bit response_waiting;
  host_ready_percent = 80;
  regs_setup();
  random_setup(0);
  for (int p = 0; p < NUM_PORTS; p++) regs_fdb_keys.push_back({12'd1, port_mac[p]});
  regs_traffic_on = 1;
  fork
    begin
      while (regs_traffic_on) random_frames(10, 3);
      regs_traffic_done = 1;
    end
    regs_table_load();
  join_none
  idle(4000 + int'($urandom % 3000));

  // long frames behind the random ones on every port, and reset while all are arriving
  regs_traffic_on = 0;
  while (!regs_traffic_done) @(posedge clk);
  while (host_queue.size() != 0 || talker_queue[0].size() + talker_queue[1].size() + talker_queue[2].size()
         + talker_queue[3].size() + talker_queue[4].size() + talker_queue[5].size() + talker_queue[6].size()
         + talker_queue[7].size() != 0)
    @(posedge clk);
  for (int p = 0; p < NUM_PORTS; p++)
    repeat (4) send(frame_to(p, random_unicast(), p == HOST ? 1514 : 1518));
  start = cycle;
  do begin
    @(posedge clk);
    busy_ports = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (talker_busy[p] != 0) busy_ports++;
    response_waiting = s_axil_rvalid && !s_axil_rready || s_axil_bvalid && !s_axil_bready;
  end while ((busy_ports < NUM_PORTS || !response_waiting) && cycle - start < 20000);
  disable fork;
  $display("reset_tables: reset at %0d with %0d ports receiving, a host access waiting for its response %0d", cycle,
           busy_ports, response_waiting);
  if (busy_ports < NUM_PORTS || !response_waiting)
    tb_error("reset_tables: the reset did not find every port receiving and a host access under way");
  regs_monitor_reports = 0;
  regs_monitor_on = 1;
  regs_reset_now();
  repeat (6) @(posedge clk);
  rst <= 0;
  repeat (3) @(posedge clk);
  wait_ready();
  regs_monitor_on = 0;
  u_axil.protocol_check = 1;

  regs_check_all("reset_tables");
  regs_check_tables("reset_tables", regs_fdb_keys);
  regs_restore_staging();

  // tables are empty, so the old stream and FDB addresses flood
  fast_ports = 9'h1FF;
  learn_ports();
  for (int i = 0; i < 8; i++) begin
    send(frame_to(i % NUM_LINE, {32'h01_00_5E_33, 16'(2 + 31 * i)}, 100, 1));
    send(frame_to(HOST, regs_fdb_keys[regs_fdb_keys.size()-1-i][47:0], 90, 1));
  end
  drain();
  random_frames(200, 0);
endtask

task automatic run_regs_test(string name, output bit found);
  found = 1;
  case (name)
    "regs_reset": fork test_regs_reset(); join
    "regs_rw": fork test_regs_rw(); join
    "reset_first_cycle": fork test_reset_first_cycle(); join
    "reset_tables": fork test_reset_tables(); join
    default: found = 0;
  endcase
endtask
