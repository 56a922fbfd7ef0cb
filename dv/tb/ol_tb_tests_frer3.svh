// held recovery duplicates and the next frame of their port on either MAC merge context

localparam int HELD_SOURCE = 0;
localparam int HELD_PATH = 1;
localparam int HELD_EGRESS = 2;
localparam int HELD_STREAM = 93;
localparam int HELD_CLASS = 3;
localparam int HELD_HISTORY = 4;
localparam bit [47:0] HELD_GROUP = 48'h01_00_5E_40_35_01;
localparam bit [47:0] HELD_TALKER = 48'h02_00_00_00_20_35;
localparam int HELD_DUPLICATE_BYTES = 300;
localparam int HELD_NEXT_BYTES = 64;
// A receive word takes 34.1 cycles at 1 Gb/s, so the passed copy's R-TAG is
// in about 140 cycles after its start and the copy ends about 6,400 cycles
// after it. The duplicate starts at least this long after the passed copy.
localparam int HELD_LEAD = 600;
// MM_CTRL reset value with rx_en set
localparam bit [31:0] HELD_MM_RX = 32'h28AA0302;

int held_number;
int held_mark = 1;
int held_smd_count;
int held_mark_of[int];
int held_bad_rounds;

// a frame of the stream, sent as a one-fragment SMD-S mPacket when preemptable
function automatic ol_frame held_frame(int ingress, int length, int number, bit preemptable);
  ol_frame f = tsn_frame(ingress, HELD_GROUP, HELD_TALKER, length, 1, number & 'hFFFF, held_mark);
  held_mark_of[f.id] = held_mark;
  held_mark++;
  if (preemptable) begin
    f.smd = SMD_S[held_smd_count%4];
    held_smd_count++;
  end
  return f;
endfunction

// egress starts of a frame on the watched port, from its marker
function automatic void held_starts(ol_frame f, output longint starts[$]);
  int rtag;
  starts.delete();
  foreach (tsn_tx[HELD_EGRESS][i])
    if (tsn_mark(tsn_tx[HELD_EGRESS][i], rtag) == held_mark_of[f.id]) starts.push_back(tsn_tx[HELD_EGRESS][i].start);
endfunction

function automatic string context_name(bit preemptable);
  return preemptable ? "preemptable" : "express";
endfunction

// recovery counter differences, -1 where the check is left to the model
task automatic held_deltas(bit [31:0] earlier[7], int expected[7], string what);
  bit [31:0] after[7];
  frer_counter_e name;
  frer_read(HELD_STREAM, after);
  for (int k = 0; k < 7; k++) begin
    name = frer_counter_e'(k);
    if (expected[k] >= 0 && after[k] - earlier[k] != 32'(expected[k]))
      tb_error($sformatf("%s: %s went up by %0d, expected %0d", what, name.name(), after[k] - earlier[k],
                         expected[k]));
  end
endtask

// one number from both paths while no other copy of it is under way
task automatic held_pair(int number);
  ol_frame first = held_frame(HELD_SOURCE, 64, number, 0);
  ol_frame second = held_frame(HELD_PATH, 64, number, 0);
  send(first);
  idle(300);
  send(second);
  wait_ended(second);
  idle(300);
  tsn_expect(HELD_EGRESS, number & 'hFFFF, held_mark_of[first.id]);
endtask

// The passed copy P of number n arrives at 1 Gb/s on the path port. While
// it still arrives, the duplicate B of n and the next number C follow back
// to back on the source port, B on one context and C on the given one. B is
// held at its decision and discarded at C's, and P then ends bad or good.
// B must never leave, and the recovery counters must show B discarded once.
task automatic held_round(bit b_preemptable, bit c_preemptable, bit p_good, string what);
  int n = held_number;
  int outcomes[5];
  bit [31:0] earlier[7];
  longint b_starts[$], c_starts[$], since;
  ol_frame p, b, c;
  string name = $sformatf("%s (B %s, C %s, P ends %s)", what, context_name(b_preemptable),
                          context_name(c_preemptable), p_good ? "good" : "bad");

  frer_read(HELD_STREAM, earlier);
  outcomes = model.frer.outcomes;
  p = held_frame(HELD_PATH, 1490 + int'($urandom % 29), n, 0);
  if (!p_good) p = tsn_bad(p);
  b = held_frame(HELD_SOURCE, HELD_DUPLICATE_BYTES, n, b_preemptable);
  c = held_frame(HELD_SOURCE, HELD_NEXT_BYTES, n + 1, c_preemptable);
  held_number += 2;

  send(p);
  wait_started(p);
  idle(HELD_LEAD + int'($urandom % 300));
  send(b);
  send(c);
  wait_ended(c);
  if (p.end_cycle >= 0)
    tb_error($sformatf("%s: P ended at %0d before C ended, the case was not reached", name, p.end_cycle));
  if (model.frer.outcomes[0] != outcomes[0] + 1 || model.frer.outcomes[3] != outcomes[3] + 1)
    tb_error($sformatf("%s: the model held %0d and forced out %0d duplicates, expected one each", name,
                       model.frer.outcomes[0] - outcomes[0], model.frer.outcomes[3] - outcomes[3]));

  // C leaves before P ends, which fixes the order of the two on the egress
  since = cycle;
  while (good_copies(c) == 0 && p.end_cycle < 0 && cycle - since < 4000) @(posedge clk);
  if (good_copies(c) == 0)
    tb_error($sformatf("%s: C had not left %0d cycles after its end, P still arriving", name, cycle - c.end_cycle));
  tsn_expect(HELD_EGRESS, (n + 1) & 'hFFFF, held_mark_of[c.id]);
  if (p_good) tsn_expect(HELD_EGRESS, n & 'hFFFF, held_mark_of[p.id]);
  wait_ended(p);
  rx_settle(name, 2000);

  // B never leaves, in particular not after C
  held_starts(b, b_starts);
  held_starts(c, c_starts);
  if (b_starts.size() != 0)
    tb_error($sformatf("%s: the held duplicate B left port %0d %0d times, first at %0d, C left at %0d%s", name,
                       HELD_EGRESS, b_starts.size(), b_starts[0], c_starts.size() != 0 ? c_starts[0] : -1,
                       c_starts.size() != 0 && b_starts[0] > c_starts[0] ? ", after C" : ""));
  if (c_starts.size() != 1 || good_copies(c) != 1 || bad_copies(c) != 0)
    tb_error($sformatf("%s: C left %0d times (%0d good, %0d bad), expected once good", name, c_starts.size(),
                       good_copies(c), bad_copies(c)));
  if (good_copies(p) != (p_good ? 1 : 0) || bad_copies(p) != 0)
    tb_error($sformatf("%s: P left %0d good and %0d bad copies, expected %0d and 0", name, good_copies(p),
                       bad_copies(p), p_good ? 1 : 0));

  // P and C passed and B discarded once, with lost checked at the end
  held_deltas(earlier, '{2, 1, 0, 0, -1, 0, 0}, name);
  frer_check(HELD_STREAM, name);
  if (!p_good) held_bad_rounds++;
endtask

task automatic held_case(string which);
  case (which)
    "pre_express": begin
      held_round(1, 0, 0, which);
      held_round(1, 0, 1, which);
    end
    "express_pre": begin
      held_round(0, 1, 0, which);
      held_round(0, 1, 1, which);
    end
    "same_context": begin
      held_round(1, 1, 0, which);
      held_round(1, 1, 1, which);
      held_round(0, 0, 0, which);
      held_round(0, 0, 1, which);
    end
    default: $fatal(1, "frer_held_port: unknown +held_case=%s", which);
  endcase
endtask

// A held duplicate is discarded when the next frame of its own ingress port
// is decided before its passed copy ends, whichever MAC merge context each
// of the two arrived on. +held_case picks pre_express (B preemptable, C
// express), express_pre (the mirror) or same_context (both preemptable, then
// both express); without it all three run.
task automatic test_frer_held_port();
  string which = "";
  string every_case[3] = '{"pre_express", "express_pre", "same_context"};
  bit [31:0] earlier[7], values[7];

  tsn_stream(HELD_STREAM, HELD_GROUP, 1, 9'(1 << HELD_EGRESS), HELD_CLASS, .rcv(1), .hist(HELD_HISTORY));
  set_port_ctrl_bit(HELD_SOURCE, 4, 1);
  set_port_ctrl_bit(HELD_EGRESS, 4, 1);
  set_rate(HELD_PATH, RATE_1G);
  reg_write(mm_register(HELD_SOURCE, MM_REG_CTRL), HELD_MM_RX);
  tsn_watch[HELD_EGRESS] = 1;
  idle(200);

  // Window from both paths. The first number is taken as any, with only
  // itself marked, so the H - 1 numbers below it leave the window as lost.
  held_number = int'($urandom % 65536);
  frer_read(HELD_STREAM, earlier);
  for (int i = 0; i < HELD_HISTORY; i++) held_pair(held_number++);
  held_deltas(earlier, '{HELD_HISTORY, HELD_HISTORY, 0, 0, HELD_HISTORY - 1, 0, 0}, "frer_held_port window");
  frer_check(HELD_STREAM, "frer_held_port window");

  if ($value$plusargs("held_case=%s", which)) held_case(which);
  else foreach (every_case[i]) held_case(every_case[i]);

  // each number of a bad P is unmarked and counted lost once it leaves the window
  for (int i = 0; i < HELD_HISTORY; i++) held_pair(held_number++);
  frer_check(HELD_STREAM, "frer_held_port window moved");
  frer_read(HELD_STREAM, values);
  if (values[FRER_LOST] != 32'(HELD_HISTORY - 1 + held_bad_rounds))
    tb_error($sformatf("frer_held_port: FRER_LOST reads %0d, expected %0d below the first number and %0d %s",
                       values[FRER_LOST], HELD_HISTORY - 1, held_bad_rounds, "whose P ended bad"));
  frer_no_ambiguity("frer_held_port");
  irq_expect(IRQ_FRER, 0, "frer_held_port no rogue");

  // every frame of the source port was taken whole on its own context
  expect_reg(mm_register(HELD_SOURCE, MM_REG_ASSY_ERR), 0, "frer_held_port: MM_ASSY_ERR[0]");
  expect_reg(mm_register(HELD_SOURCE, MM_REG_SMD_ERR), 0, "frer_held_port: MM_SMD_ERR[0]");
  expect_reg(mm_register(HELD_SOURCE, MM_REG_RX_DROP), 0, "frer_held_port: MM_RX_DROP[0]");
  expect_reg(mm_register(HELD_SOURCE, MM_REG_ASSY_OK), 0, "frer_held_port: MM_ASSY_OK[0]");
  rx_check_receive(HELD_SOURCE, "frer_held_port");
  rx_check_receive(HELD_PATH, "frer_held_port");
  rx_check_idle("frer_held_port");
endtask

task automatic run_frer3_test(string name, output bit found);
  found = 1;
  case (name)
    "frer_held_port": fork test_frer_held_port(); join
    default: found = 0;
  endcase
endtask
