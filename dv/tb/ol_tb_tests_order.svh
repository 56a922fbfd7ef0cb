// arrival order across the express and preemptable receive channels

localparam int ORDER_GROUPS = 40;
// priorities 0 to 2 in class 2, the others as after reset
localparam bit [31:0] ORDER_PCP_MAP = 32'hFAC692;
// A 69-byte frame puts its terminate 77 lanes after a start in lane 0 or 4,
// so 11 bytes, the terminate included, is the shortest gap to the next start.
localparam int ORDER_SF_LENGTH = 69;
localparam int ORDER_SF_GAP = 11;
// idle bytes after each B with C inside, so that B has left its egress
// port before the next C comes
localparam int ORDER_PREEMPT_PAUSE = 600;

typedef enum int {
  ORDER_MAIN,
  ORDER_SF,
  ORDER_SPLIT,
  ORDER_PREEMPT
} order_mode_e;

// frames of each port in the order in which the partner starts them
mm_frame order_frames[NUM_LINE][$];
mm_frame order_by_id[int];
string order_letter[int];
int order_egress[int];

function automatic int order_pick(int low, int high);
  return low + int'($urandom % (high - low + 1));
endfunction

function automatic int order_most_mpackets(int length);
  int mpackets = 1 + (length - MIN_FINAL_FRAGMENT) / min_fragment(0);
  return mpackets > 3 ? 3 : mpackets;
endfunction

// untagged or priority 2, class 2 either way
function automatic mm_frame order_express(int ingress, int egress, int length, bit with_tag);
  ol_frame f = with_tag ? frame_to(ingress, port_mac[egress], length, 1, 2)
                        : frame_to(ingress, port_mac[egress], length);
  mm_frame m = new(f, 0);
  return m;
endfunction

// priority 1, split so that every fragment but the last holds at least 60
// bytes and the last at least 64
function automatic mm_frame order_preemptable(int ingress, int egress, int length, int mpackets);
  mm_frame m = new(frame_to(ingress, port_mac[egress], length, 1, 1), 1);
  int at = 0;
  for (int k = 1; k < mpackets; k++) begin
    int low = at + min_fragment(0);
    int high = length - MIN_FINAL_FRAGMENT - (mpackets - 1 - k) * min_fragment(0);
    at = order_pick(low, high);
    m.splits.push_back(at);
  end
  return m;
endfunction

function automatic void order_queue(mm_frame m, string letter, int egress, mm_frame after, int after_mpackets = 0);
  int id = m.frame.id;
  m.after = after;
  m.after_mpackets = after_mpackets;
  order_by_id[id] = m;
  order_letter[id] = letter;
  order_egress[id] = egress;
  rx_role[id] = $sformatf("%s (frame %0d, %0d bytes %s)", letter, id, m.frame.data.size(),
                          m.preemptable ? "preemptable" : "express");
  order_frames[m.frame.ingress].push_back(m);
  mm_send(m);
endfunction

function automatic string order_describe(mm_frame m);
  string kind;
  if (m.preemptable) kind = $sformatf("preemptable in %0d mPacket%s", m.mpackets_out, m.mpackets_out == 1 ? "" : "s");
  else if (m.frame.has_tag()) kind = $sformatf("express priority %0d", m.frame.data[14][7:5]);
  else kind = "express untagged";
  return $sformatf("%s %0d bytes %s %0d-%0d", order_letter[m.frame.id], m.frame.data.size(), kind, m.first_start,
                   m.last_end);
endfunction

// Groups of an optional express frame A, a preemptable frame B and an
// express frame C, back to back. B goes to the next port and A and C with it,
// or two ports on in ORDER_SPLIT. In ORDER_PREEMPT there is no A, C starts
// after one or two mPackets of B, and the next group waits for B and a pause.
function automatic void order_port_stimulus(order_mode_e mode, int p, int groups);
  int next = (p + 1) % NUM_LINE;
  int express_egress = mode == ORDER_SPLIT ? (p + 2) % NUM_LINE : next;
  mm_frame last = null;
  for (int g = 0; g < groups; g++) begin
    mm_frame b, c;
    int length;
    if ((mode == ORDER_MAIN || mode == ORDER_SPLIT) && $urandom % 2 == 1) begin
      mm_frame a = order_express(p, express_egress, order_pick(64, 300), $urandom % 2 == 1);
      order_queue(a, "A", express_egress, last);
      last = a;
    end

    case (mode)
      ORDER_SF: b = order_preemptable(p, next, ORDER_SF_LENGTH, 1);
      ORDER_SPLIT: begin
        // with 200 bytes of B in between, the express frame ahead of C has
        // left its port even if it started 64 cycles after its VLAN word
        length = order_pick(200, 300);
        b = order_preemptable(p, next, length, order_pick(1, order_most_mpackets(length)));
      end
      ORDER_PREEMPT: begin
        length = order_pick(min_fragment(0) + MIN_FINAL_FRAGMENT, 300);
        b = order_preemptable(p, next, length, order_pick(2, order_most_mpackets(length)));
        b.frame.extra_gap = ORDER_PREEMPT_PAUSE;
      end
      default: begin
        length = order_pick(64, 300);
        b = order_preemptable(p, next, length, order_pick(1, order_most_mpackets(length)));
      end
    endcase
    order_queue(b, "B", next, last);

    if (mode == ORDER_SF) begin
      c = order_express(p, next, 64, $urandom % 2 == 1);
      // A gap of 3 bytes more than a multiple of four after C keeps the
      // partner's deficit idle count below three, so that every B is followed
      // at the shortest gap. The multiple moves B across the wheel phases.
      c.frame.extra_gap = 3 + 4 * order_pick(0, 7);
    end else begin
      c = order_express(p, express_egress, order_pick(64, 300), mode != ORDER_MAIN || $urandom % 2 == 1);
    end
    if (mode == ORDER_PREEMPT) begin
      order_queue(c, "C", express_egress, b, order_pick(1, b.splits.size()));
      last = b;
    end else begin
      order_queue(c, "C", express_egress, b);
      last = c;
    end
  end
endfunction

// the partner put the frames on the line as planned
function automatic void order_check_line(order_mode_e mode, string what);
  for (int p = 0; p < NUM_LINE; p++) begin
    longint latest_end = -1;
    mm_frame b = null;
    foreach (order_frames[p][i]) begin
      mm_frame m = order_frames[p][i];
      string letter = order_letter[m.frame.id];
      if (!m.done || m.first_start < 0 || m.last_end < 0) begin
        tb_error($sformatf("%s: stimulus: port %0d did not send %s", what, p, rx_role[m.frame.id]));
        break;
      end
      if (m.preemptable && m.mpackets_out != m.splits.size() + 1)
        tb_error($sformatf("%s: stimulus: %s went in %0d mPackets, %0d planned", what, order_describe(m),
                           m.mpackets_out, m.splits.size() + 1));
      if (mode == ORDER_PREEMPT && letter == "C") begin
        if (b == null || m.first_start <= b.first_start || m.last_end >= b.last_end)
          tb_error($sformatf("%s: stimulus: %s did not start inside B", what, order_describe(m)));
        continue;
      end
      if (m.first_start <= latest_end)
        tb_error($sformatf("%s: stimulus: %s started on port %0d before the frame ahead of it ended at %0d", what,
                           order_describe(m), p, latest_end));
      if (mode == ORDER_SF && letter == "C" && m.start_position - b.end_position != ORDER_SF_GAP)
        tb_error($sformatf("%s: stimulus: %s followed B by a gap of %0d bytes, wanted %0d", what, order_describe(m),
                           m.start_position - b.end_position, ORDER_SF_GAP));
      if (letter == "B") b = m;
      latest_end = m.last_end;
    end
  end
endfunction

// every frame leaves once and intact, and every B after its ingress end
task automatic order_check_delivery(string what);
  for (int p = 0; p < NUM_LINE; p++) begin
    int failed = 0;
    string first = "";
    foreach (order_frames[p][i]) begin
      mm_frame m = order_frames[p][i];
      if (good_copies(m.frame) == 1 && bad_copies(m.frame) == 0) continue;
      if (failed == 0)
        first = $sformatf("%s left %0d good and %0d bad copies", order_describe(m), good_copies(m.frame),
                          bad_copies(m.frame));
      failed++;
    end
    if (failed != 0) tb_error($sformatf("%s: %0d frames from port %0d not delivered once intact, the first: %s", what,
                                        failed, p, first));
    foreach (order_frames[p][i])
      if (order_frames[p][i].preemptable && good_copies(order_frames[p][i].frame) == 1)
        check_store_and_forward(order_frames[p][i], order_egress[order_frames[p][i].frame.id], what);
  end
endtask

// A frame that ended on its ingress line before another one started leaves
// ahead of it when both go to one egress port in class 2. Frames that
// overlapped, an express frame inside a preemptable one, may leave in
// either order.
function automatic void order_check_order(order_mode_e mode, string what);
  int frames = 0, express_after_b = 0, overlapped = 0, express_first = 0;
  for (int e = 0; e < NUM_LINE; e++) begin
    mm_frame left[NUM_LINE][$];
    foreach (mm_frames_seen[e][k]) begin
      int id = mm_frames_seen[e][k].id;
      if (mm_frames_seen[e][k].error_end || !order_by_id.exists(id)) continue;
      left[order_by_id[id].frame.ingress].push_back(order_by_id[id]);
    end
    for (int p = 0; p < NUM_LINE; p++) begin
      int broken = 0;
      string first = "";
      frames += left[p].size();
      for (int i = 0; i < left[p].size(); i++) begin
        if (i > 0 && left[p][i-1].preemptable && !left[p][i].preemptable) express_after_b++;
        for (int j = i + 1; j < left[p].size(); j++) begin
          mm_frame early = left[p][i];
          mm_frame late = left[p][j];
          if (late.last_end < early.first_start) begin
            if (broken == 0)
              first = $sformatf("%s left port %0d before %s, which ended on the ingress line first",
                                order_describe(early), e, order_describe(late));
            broken++;
          end else if (early.last_end >= late.first_start) begin
            overlapped++;
            if (!early.preemptable) express_first++;
          end
        end
      end
      if (broken != 0)
        tb_error($sformatf("%s: %0d %s of frames from port %0d left port %0d out of arrival order, the first: %s",
                           what, broken, broken == 1 ? "pair" : "pairs", p, e, first));
    end
  end
  $display("%s: %0d frames in order checked, %0d times an express frame left right after a preemptable one, %0d pairs overlapped on the ingress line (%0d of these left express first)",
           what, frames, express_after_b, overlapped, express_first);
  if (mode != ORDER_SPLIT && express_after_b == 0)
    tb_error($sformatf("%s: no express frame left right after a preemptable one of its queue", what));
endfunction

// Cut-through latency of every C toward its idle egress port. Before a C the
// port sent an express frame at least 200 bytes earlier (ORDER_SPLIT), or a
// stored B, whose start the specification does not bound, followed by a
// pause (ORDER_PREEMPT).
function automatic void order_check_latency(order_mode_e mode, string what);
  int measured = 0, busy = 0, worst = 0;
  for (int p = 0; p < NUM_LINE; p++)
    foreach (order_frames[p][i]) begin
      mm_frame m = order_frames[p][i];
      int e = order_egress[m.frame.id];
      longint vlan = -1;
      int at = -1;
      int latency;
      if (order_letter[m.frame.id] != "C") continue;
      foreach (vlan_word_cycle[p][k])
        if (vlan_word_cycle[p][k] >= m.first_start && vlan_word_cycle[p][k] <= m.last_end) vlan = vlan_word_cycle[p][k];
      foreach (mm_frames_seen[e][k])
        if (mm_frames_seen[e][k].id == m.frame.id && !mm_frames_seen[e][k].error_end) at = k;
      if (vlan < 0) begin
        tb_error($sformatf("%s: no VLAN word seen for %s", what, order_describe(m)));
        continue;
      end
      if (at < 0) continue;
      if (at > 0 && mm_frames_seen[e][at-1].end_cycle >= vlan) begin
        busy++;
        if (mode == ORDER_SPLIT)
          tb_error($sformatf("%s: port %0d still sent frame %0d until %0d when the VLAN word of %s came at %0d", what,
                             e, mm_frames_seen[e][at-1].id, mm_frames_seen[e][at-1].end_cycle, order_describe(m),
                             vlan));
        continue;
      end
      latency = int'(mm_frames_seen[e][at].start_cycle - vlan);
      measured++;
      if (latency > worst) worst = latency;
      if (latency > CT_LATENCY_LIMIT)
        tb_error($sformatf("%s: %s from port %0d started on idle port %0d at %0d, %0d cycles after its VLAN word at %0d (limit %0d)",
                           what, order_describe(m), p, e, mm_frames_seen[e][at].start_cycle, latency, vlan,
                           CT_LATENCY_LIMIT));
    end
  $display("%s: %0d express frames C measured toward an idle egress port, worst %0d cycles (limit %0d), %0d found it busy",
           what, measured, worst, CT_LATENCY_LIMIT, busy);
  if (measured == 0) tb_error($sformatf("%s: no express frame C found its egress port idle", what));
endfunction

// Every line port sends groups of frames in class 2 to one or two egress
// ports through static FDB entries, with MAC merge receive enabled on every
// port. +order_sf clears ct_en and sends 69-byte B and 64-byte C frames,
// +order_split sends from the even ports only, A and C two ports on,
// +order_preempt puts C inside B, and +order_groups sets the groups per port.
task automatic test_mm_rx_order();
  order_mode_e mode = ORDER_MAIN;
  int groups = ORDER_GROUPS;
  string what;
  if ($test$plusargs("order_sf")) mode = ORDER_SF;
  else if ($test$plusargs("order_split")) mode = ORDER_SPLIT;
  else if ($test$plusargs("order_preempt")) mode = ORDER_PREEMPT;
  void'($value$plusargs("order_groups=%d", groups));
  case (mode)
    ORDER_SF: what = "mm_rx_order, store and forward";
    ORDER_SPLIT: what = "mm_rx_order, C to another port";
    ORDER_PREEMPT: what = "mm_rx_order, C inside B";
    default: what = "mm_rx_order";
  endcase
  $display("%s: %0d groups per port", what, groups);

  // setup
  rx_static_fdb();
  mm_partners_on();
  for (int p = 0; p < NUM_LINE; p++) begin
    if (mode != ORDER_SF) set_port_ctrl_bit(p, 4, 1);
    reg_write(port_reg(p, PREG_PCP_MAP), ORDER_PCP_MAP);
    mm_write_ctrl(p, 0, 1, 0, 0, 0, 3, 16'h28AA);
    mm_partner_active[p] = 1;
    mm_partner_auto[p] = 0;
    mm_expect_express_only[p] = 1;
    sb.sf_check[p] = mode == ORDER_SF;
  end
  sb.overlap_free = mode == ORDER_PREEMPT;
  idle(200);

  // traffic
  for (int p = 0; p < NUM_LINE; p++) if (mode != ORDER_SPLIT || p % 2 == 0) order_port_stimulus(mode, p, groups);
  rx_settle(what, 2000);

  // checks
  order_check_line(mode, what);
  order_check_delivery(what);
  order_check_order(mode, what);
  if (mode == ORDER_SPLIT || mode == ORDER_PREEMPT) order_check_latency(mode, what);
  for (int p = 0; p < NUM_LINE; p++) begin
    int assembled = 0, continuations = 0;
    foreach (order_frames[p][i]) begin
      if (order_frames[p][i].splits.size() > 0) assembled++;
      continuations += order_frames[p][i].splits.size();
    end
    rx_check_receive(p, what);
    mm_expect(p, MM_REG_ASSY_OK, assembled, $sformatf("%s: MM_ASSY_OK", what));
    mm_expect(p, MM_REG_FRAG_RX, continuations, $sformatf("%s: MM_FRAG_RX", what));
    mm_expect(p, MM_REG_ASSY_ERR, 0, $sformatf("%s: MM_ASSY_ERR", what));
    mm_expect(p, MM_REG_SMD_ERR, 0, $sformatf("%s: MM_SMD_ERR", what));
    mm_expect(p, MM_REG_RX_DROP, 0, $sformatf("%s: MM_RX_DROP", what));
    mm_expect(p, MM_REG_FRAG_TX, 0, $sformatf("%s: MM_FRAG_TX", what));
    mm_expect(p, MM_REG_TX_DROP, 0, $sformatf("%s: MM_TX_DROP", what));
  end
  rx_check_idle(what);
endtask

task automatic run_order_test(string name, output bit found);
  found = 1;
  case (name)
    "mm_rx_order": fork test_mm_rx_order(); join
    default: found = 0;
  endcase
endtask
