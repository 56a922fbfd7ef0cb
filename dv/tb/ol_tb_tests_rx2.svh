// receive decoder: junk between strobes, continuations of another frame

// Ports are paired at equal rates (0 and 1 at 10 Gb/s, 2 and 3 at 5 Gb/s,
// 4 and 5 at 2.5 Gb/s, 6 and 7 at 1 Gb/s), so no egress is oversubscribed.
function automatic int gap_noise_rate(int port);
  case (port / 2)
    0: return RATE_10G;
    1: return RATE_5G;
    2: return RATE_2G5;
    default: return RATE_1G;
  endcase
endfunction

task automatic test_rx_gap_noise();
  mm_counts_t earlier[NUM_LINE];
  int expected[13];
  int assembled[NUM_LINE];
  int continuations[NUM_LINE];
  int preemptable_ports[2] = '{0, 6};
  mm_frame keep[$];
  learn_ports();
  for (int p = 0; p < NUM_LINE; p++) begin
    set_rate(p, gap_noise_rate(p));
    pcs_rx_noise[p] = 1;
  end
  idle(300);

  // express frames both ways on every pair, tagged and untagged
  for (int i = 0; i < 12; i++) begin
    for (int p = 0; p < NUM_LINE; p++) begin
      int length = 64 + int'($urandom % (p >= 6 ? 300 : 700));
      ol_frame f = i % 3 == 0 ? frame_to(p, port_mac[p^1], length) : frame_to(p, port_mac[p^1], length, 1, i % 8);
      f.extra_gap = int'($urandom % 9);
      send(f);
    end
  end
  drain();

  // preemptable frames split by the partner, between express frames
  mm_partners_on();
  foreach (preemptable_ports[k]) begin
    int p = preemptable_ports[k];
    set_port_ctrl_bit(p, 4, 1);
    set_port_ctrl_bit(p ^ 1, 4, 1);
    mm_partner_active[p] = 1;
    mm_partner_auto[p] = 0;
    mm_write_ctrl(p, 0, 1, 0, 0);
  end
  idle(100);
  foreach (preemptable_ports[k]) begin
    int p = preemptable_ports[k];
    mm_snapshot(p, earlier[p]);
    assembled[p] = 0;
    continuations[p] = 0;
    for (int i = 0; i < 6; i++) begin
      mm_frame m = mm_to(p, p ^ 1, 200 + 97 * i, i % 7, 1);
      split_every(m, 60 + 28 * i);
      if (m.splits.size() > 0) assembled[p]++;
      continuations[p] += m.splits.size();
      mm_send(m);
      keep.push_back(m);
      mm_send(mm_to(p, p ^ 1, 64 + 5 * i, 7));
    end
  end
  mm_drain();
  foreach (keep[i]) check_store_and_forward(keep[i], keep[i].frame.ingress ^ 1, "gap noise");
  foreach (preemptable_ports[k]) begin
    int p = preemptable_ports[k];
    expected = '{0, 0, assembled[p], continuations[p], 0, 0, 0, 0, 0, 0, 0, 0, 0};
    mm_check_deltas("gap noise", p, earlier[p], expected);
  end
endtask

// A continuation whose SMD-C carries another frame count ends the open
// frame bad and is discarded, and the later continuations of that frame find
// no open frame. The next preemptable frame must start a reassembly of its own.
task automatic test_mm_frame_count();
  mm_counts_t earlier;
  int expected[13];
  learn_ports();
  mm_partners_on();
  set_port_ctrl_bit(0, 4, 1);
  set_port_ctrl_bit(1, 4, 1);
  mm_partner_active[0] = 1;
  mm_partner_auto[0] = 0;
  mm_write_ctrl(0, 0, 1, 0, 0);
  idle(100);

  for (int bad = 1; bad <= 3; bad++) begin
    mm_frame m = mm_to(0, 1, 800, 3, 1);
    mm_frame next = mm_to(0, 1, 300 + 100 * bad, 3, 1);
    mm_snapshot(0, earlier);
    m.splits = '{100, 300, 500};
    m.bad_frame_fragment = bad;
    m.forward = 0;
    next.splits = '{150};
    mm_send(m);
    mm_send(next);
    mm_send(mm_to(0, 1, 90, 7));
    mm_drain();
    check_store_and_forward(next, 1, $sformatf("frame count, continuation %0d", bad));
    expected = '{1, 1 + 3 - bad, 1, bad, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    mm_check_deltas($sformatf("frame count, continuation %0d", bad), 0, earlier, expected);
  end
endtask

task automatic run_rx2_test(string name, output bit known);
  known = 1;
  case (name)
    "rx_gap_noise": fork test_rx_gap_noise(); join
    "mm_frame_count": fork test_mm_frame_count(); join
    default: known = 0;
  endcase
endtask
