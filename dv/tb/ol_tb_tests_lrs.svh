// least-recently-served order among the queues of one class

localparam int LRS_EGRESS = 3;
localparam int LRS_CLASS = 3;
localparam int LRS_TOP_CLASS = 7;
localparam int LRS_TOP_PORT = 5;
// queue keys: class queue c is c, stream queue s is 8 + s
localparam int LRS_STREAM_BASE = 8;
localparam int LRS_QUEUES = 40;

// A frame is taken as queued only this many cycles after its ingress end,
// and a selection only after the egress start of the frame this many places
// before it, so a queue counts as holding a frame only when it surely did.
localparam int LRS_QUEUE_MARGIN = 512;
localparam int LRS_SELECT_DEPTH = 4;

ol_frame lrs_sent[int];

// queue and class of a frame, from the model's configuration mirror
function automatic int lrs_queue_of(ol_frame f, output int cls);
  bit [11:0] vid;
  bit [2:0] pcp;
  if (f.stream >= 0) begin
    cls = model.streams[f.stream].cls;
    if (model.streams[f.stream].sq_valid) return LRS_STREAM_BASE + model.streams[f.stream].sq;
    return cls;
  end
  model.frame_vid_pcp(f, vid, pcp);
  cls = int'(model.pcp_map[f.ingress][3*pcp+:3]);
  return cls;
endfunction

function automatic string lrs_label(int queue);
  if (queue >= LRS_STREAM_BASE) return $sformatf("s%0d", queue - LRS_STREAM_BASE);
  return $sformatf("c%0d", queue);
endfunction

function automatic void lrs_burst(int port, bit [47:0] da, int pcp, int count, int min_length, int max_length);
  for (int i = 0; i < count; i++) begin
    ol_frame f = frame_to(port, da, min_length + int'($urandom % (max_length - min_length + 1)), 1, pcp);
    lrs_sent[f.id] = f;
    send(f);
  end
endfunction

// Replays the egress order of a port. At each selection no queue that
// surely held a frame may be passed over for one of a lower class, or for
// one of the same class that was served more recently. Never-served queues
// count as least recently served, in any order among themselves.
function automatic void lrs_check(int port, output int decisive, output int three_way);
  longint ready[LRS_QUEUES][$];
  int queue_class[LRS_QUEUES];
  int available[LRS_QUEUES];
  int served[LRS_QUEUES];
  int last[LRS_QUEUES];
  int order[$];
  longint starts[$];
  string trace = "";
  decisive = 0;
  three_way = 0;
  for (int q = 0; q < LRS_QUEUES; q++) begin
    queue_class[q] = -1;
    available[q] = 0;
    served[q] = 0;
    last[q] = -1;
  end

  // when each frame is surely queued
  foreach (lrs_sent[id]) begin
    int cls;
    int q = lrs_queue_of(lrs_sent[id], cls);
    if (lrs_sent[id].end_cycle < 0) begin
      tb_error($sformatf("lrs_order: frame %0d never ended on port %0d", id, lrs_sent[id].ingress));
      continue;
    end
    queue_class[q] = cls;
    ready[q].push_back(lrs_sent[id].end_cycle + LRS_QUEUE_MARGIN);
  end
  for (int q = 0; q < LRS_QUEUES; q++) ready[q].sort();

  // queue of each frame in egress order, from the frame number after the EtherType
  foreach (tsn_tx[port][i]) begin
    int cls;
    int id;
    tsn_tx_t t = tsn_tx[port][i];
    id = int'({tsn_byte(t, 18), tsn_byte(t, 19), tsn_byte(t, 20), tsn_byte(t, 21)});
    if ({tsn_byte(t, 12), tsn_byte(t, 13)} != 16'h8100 || {tsn_byte(t, 16), tsn_byte(t, 17)} != 16'h88B5
        || !lrs_sent.exists(id)) begin
      tb_error($sformatf("lrs_order: frame at %0d on port %0d was not sent by the test", t.start, port));
      continue;
    end
    order.push_back(lrs_queue_of(lrs_sent[id], cls));
    starts.push_back(t.start);
  end

  foreach (order[k]) begin
    int winner = order[k];
    int competitors = 0;
    bit ordered = 0;
    longint bound = k >= LRS_SELECT_DEPTH ? starts[k-LRS_SELECT_DEPTH] : 0;
    for (int q = 0; q < LRS_QUEUES; q++)
      while (available[q] < ready[q].size() && ready[q][available[q]] < bound) available[q]++;
    for (int q = 0; q < LRS_QUEUES; q++) begin
      if (q == winner || available[q] <= served[q]) continue;
      if (queue_class[q] > queue_class[winner])
        tb_error($sformatf("lrs_order: selection %0d at %0d took %s of class %0d while %s of class %0d held a frame",
                           k, starts[k], lrs_label(winner), queue_class[winner], lrs_label(q), queue_class[q]));
      if (queue_class[q] != queue_class[winner]) continue;
      competitors++;
      if (last[q] != last[winner]) ordered = 1;
      if (last[q] < last[winner])
        tb_error($sformatf("lrs_order: selection %0d at %0d took %s (last served at selection %0d) before %s (last served at %0d)",
                           k, starts[k], lrs_label(winner), last[winner], lrs_label(q), last[q]));
    end
    if (ordered) decisive++;
    if (ordered && competitors >= 2) three_way++;
    if (k < 160) trace = {trace, " ", lrs_label(winner)};
    served[winner]++;
    last[winner] = k;
  end
  $display("lrs_order: first selections on port %0d:%s", port, trace);
  for (int q = 0; q < LRS_QUEUES; q++)
    if (served[q] != ready[q].size())
      tb_error($sformatf("lrs_order: %0d frames of %s left port %0d, %0d sent", served[q], lrs_label(q), port,
                         ready[q].size()));
endfunction

// A 1 Gb/s port takes frames of one class from a class queue fed by two
// ports and from three stream queues. Bursts of the top class hold the port
// while the class-3 queues fill in random amounts, so they compete many
// times in a row, drop out and come back.
task automatic test_lrs_order();
  bit [47:0] group[3] = '{48'h01_00_5E_40_07_01, 48'h01_00_5E_40_07_02, 48'h01_00_5E_40_07_03};
  int stream_port[3] = '{1, 2, 6};
  int stream_queue[3] = '{9, 4, 20};
  int class_port[2] = '{0, 4};
  int rounds = 24;
  int decisive, three_way;
  void'($value$plusargs("lrs_rounds=%d", rounds));

  learn_ports();
  set_rate(LRS_EGRESS, RATE_1G);
  for (int s = 0; s < 3; s++)
    tsn_stream(70 + s, group[s], 1, 9'(1) << LRS_EGRESS, LRS_CLASS, .sq_valid(1), .sq(stream_queue[s]));
  idle(200);
  tsn_watch[LRS_EGRESS] = 1;

  for (int round = 0; round < rounds; round++) begin
    int top = round % 4 == 3 ? 0 : 6 + int'($urandom % 5);
    int backlog = int'($urandom % 4);

    // top class first, then the class-3 frames while it holds the port
    if (top != 0) begin
      ol_frame first = frame_to(LRS_TOP_PORT, port_mac[LRS_EGRESS], 64 + int'($urandom % 97), 1, LRS_TOP_CLASS);
      lrs_sent[first.id] = first;
      send(first);
      lrs_burst(LRS_TOP_PORT, port_mac[LRS_EGRESS], LRS_TOP_CLASS, top - 1, 64, 160);
      wait_ended(first);
      idle(50);
    end
    foreach (class_port[i]) lrs_burst(class_port[i], port_mac[LRS_EGRESS], LRS_CLASS, int'($urandom % 3), 64, 256);
    foreach (stream_port[s]) lrs_burst(stream_port[s], group[s], 0, int'($urandom % 4), 64, 256);

    wait_inputs();
    while (sb.pending[LRS_EGRESS].size() > backlog) @(posedge clk);
  end
  drain();

  lrs_check(LRS_EGRESS, decisive, three_way);
  $display("lrs_order: %0d frames out, %0d selections decided by the order, %0d of them among three or more queues",
           tsn_tx[LRS_EGRESS].size(), decisive, three_way);
  if (decisive < 2 * rounds)
    tb_error($sformatf("lrs_order: only %0d selections were decided by the order, the stimulus needs more backlog",
                       decisive));
  if (three_way < rounds)
    tb_error($sformatf("lrs_order: only %0d selections among three or more queues", three_way));
  set_rate(LRS_EGRESS, RATE_10G);
endtask

task automatic run_lrs_test(string name, output bit found);
  found = 1;
  case (name)
    "lrs_order": fork test_lrs_order(); join
    default: found = 0;
  endcase
endtask
