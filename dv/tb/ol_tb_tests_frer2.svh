// recovery counters against values worked out by hand, in frer_counter_e order
task automatic frer_expect(int stream, int expected[7], string what);
  bit [31:0] values[7];
  frer_counter_e name;
  frer_read(stream, values);
  for (int k = 0; k < 7; k++) begin
    name = frer_counter_e'(k);
    if (values[k] != 32'(expected[k]))
      tb_error($sformatf("%s: stream %0d %s reads %0d, expected %0d", what, stream, name.name(), values[k],
                         expected[k]));
  end
endtask

// waits out the reset timer after the last passed frame, then clears IRQ_STATUS bit 4
task automatic frer_timer_reset(int stream, string what);
  while (cycle < model.frer.last_pass[stream] + 30000) idle(1);
  frer_check(stream, what);
  irq_expect(IRQ_FRER, 1, what);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_FRER);
  irq_expect(IRQ_FRER, 0, {what, " cleared"});
endtask

// one number on both paths, first on a; the copy from a must leave on every port, b's never
task automatic frer_pair(int a, int b, bit [47:0] group, bit [47:0] talker, int n, string what);
  ol_frame first, second;
  first = tsn_frame(a, group, talker, 64, 1, n, n);
  second = tsn_frame(b, group, talker, 64, 1, n, n);
  send(first);
  idle(300);
  send(second);
  idle(300);
  wait_ended(second);
  drain(200);
  if (good_copies(first) != 3)
    tb_error($sformatf("%s: number %0d left %0d times of 3", what, n, good_copies(first)));
  if (good_copies(second) != 0)
    tb_error($sformatf("%s: duplicate of %0d left %0d times", what, n, good_copies(second)));
endtask

// A far-off number that passes in the take-any state after a timer reset
// and then ends bad must return the stream to take-any, so the good frames
// that follow pass. When another frame of the stream passes while the bad
// one is still arriving, the rollback only unmarks its number.
task automatic test_frer_bad_after_reset();
  bit [47:0] group = 48'h01_00_5E_40_1B_01;
  bit [47:0] talker = 48'h02_00_00_00_20_1B;
  bit [8:0] ports = 9'b0_0000_1110;
  int stream = 127;
  int a = 4, b = 5;
  int good_order[$];
  ol_frame f, g, late;

  tsn_stream(stream, group, 1, ports, 5, .rcv(1), .hist(4), .reset_time(1));
  for (int p = 1; p <= 5; p++) set_port_ctrl_bit(p, 4, 1);
  for (int p = 1; p <= 3; p++) tsn_watch[p] = 1;
  idle(100);

  // window from both paths
  for (int n = 10; n < 14; n++) frer_pair(a, b, group, talker, n, "frer_bad_after_reset window");
  frer_check(stream, "frer_bad_after_reset window");
  frer_expect(stream, '{4, 4, 0, 0, 3, 0, 0}, "frer_bad_after_reset window");

  // silent past the reset time
  frer_timer_reset(stream, "frer_bad_after_reset first timer reset");
  frer_expect(stream, '{4, 4, 0, 0, 3, 0, 1}, "frer_bad_after_reset first timer reset");

  // far-off number taken, cut through, then ends bad
  f = tsn_bad(tsn_frame(a, group, talker, 1000, 1, 40000, 40000));
  send(f);
  wait_started(f);
  expect_stomped(f, ports, 5);
  wait_ended(f);
  idle(300);

  // normal numbers pass again from the first one
  for (int n = 14; n < 20; n++) frer_pair(a, b, group, talker, n, "frer_bad_after_reset after rollback");
  check_started_early(f, ports, "frer_bad_after_reset");
  if (bad_copies(f) != 3) tb_error($sformatf("frer_bad_after_reset: %0d stomped copies of 3", bad_copies(f)));
  frer_check(stream, "frer_bad_after_reset after rollback");
  frer_expect(stream, '{11, 10, 0, 0, 6, 0, 1}, "frer_bad_after_reset after rollback");
  irq_expect(IRQ_FRER, 0, "frer_bad_after_reset no rogue");

  // second timer reset, then a good frame passes while the bad one arrives
  frer_timer_reset(stream, "frer_bad_after_reset second timer reset");
  frer_expect(stream, '{11, 10, 0, 0, 6, 0, 2}, "frer_bad_after_reset second timer reset");
  f = tsn_bad(tsn_frame(a, group, talker, 1500, 1, 50000, 50000));
  send(f);
  wait_started(f);
  expect_stomped(f, ports, 5);
  idle(100);
  g = tsn_frame(b, group, talker, 64, 1, 50001, 50001);
  send(g);
  wait_ended(g);
  if (f.end_cycle >= 0) tb_error("frer_bad_after_reset: bad frame ended before the good one, stimulus too slow");
  wait_ended(f);
  idle(300);

  // take-any not restored, only 50000 unmarked
  late = tsn_frame(a, group, talker, 64, 1, 50001, 50001);
  send(late);
  wait_ended(late);
  drain(200);
  if (good_copies(late) != 0)
    tb_error($sformatf("frer_bad_after_reset: duplicate of 50001 left %0d times, take-any restored", good_copies(late)));
  frer_pair(b, a, group, talker, 50000, "frer_bad_after_reset unmarked");
  for (int n = 50002; n < 50006; n++) frer_pair(a, b, group, talker, n, "frer_bad_after_reset window kept");
  drain();
  if (good_copies(g) != 3)
    tb_error($sformatf("frer_bad_after_reset: 50001 passed during the bad frame left %0d times of 3", good_copies(g)));
  if (bad_copies(f) != 3) tb_error($sformatf("frer_bad_after_reset: %0d stomped copies of 3", bad_copies(f)));
  frer_check(stream, "frer_bad_after_reset window kept");
  frer_expect(stream, '{18, 16, 1, 0, 9, 0, 2}, "frer_bad_after_reset window kept");
  irq_expect(IRQ_FRER, 0, "frer_bad_after_reset no rogue after the second reset");
  frer_no_ambiguity("frer_bad_after_reset");

  // good copies on each port, stomped ones left out
  good_order = {10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 50001, 50000, 50002, 50003, 50004, 50005};
  for (int p = 1; p <= 3; p++) foreach (good_order[i]) tsn_expect(p, good_order[i], good_order[i]);
endtask

task automatic run_frer2_test(string name, output bit found);
  found = 1;
  case (name)
    "frer_bad_after_reset": fork test_frer_bad_after_reset(); join
    default: found = 0;
  endcase
endtask
