// best-effort limit behind a stopped MAC merge channel

localparam int ADM2_SEND_CYCLES = 1500;
localparam int ADM2_RELEASE_LIMIT = 50000;
localparam int ADM2_QUIET = 2000;
localparam int ADM2_VID = 1;

typedef enum int {
  ADM2_HOLD,
  ADM2_EXPRESS,
  ADM2_PCS
} adm2_variant_e;

adm2_variant_e adm2_variant;
int adm2_egress;
int adm2_sources[3];
bit [47:0] adm2_da[3];

function automatic string adm2_variant_name();
  case (adm2_variant)
    ADM2_HOLD: return "preemptable held";
    ADM2_EXPRESS: return "express with the PCS stopped";
    default: return "preemptable with the PCS stopped";
  endcase
endfunction

// egress, sources and static entries, then MAC merge active on the egress
task automatic adm2_setup();
  string name;
  bit [31:0] result;
  bit reached;
  int others[$];
  if (!$value$plusargs("adm_variant=%s", name)) name = "hold";
  case (name)
    "hold": adm2_variant = ADM2_HOLD;
    "express": adm2_variant = ADM2_EXPRESS;
    "pcs": adm2_variant = ADM2_PCS;
    default: $fatal(1, "adm_be_limit_hold: unknown +adm_variant=%s (hold, express or pcs)", name);
  endcase
  adm2_egress = $urandom_range(NUM_LINE - 1, 0);
  for (int p = 0; p < NUM_LINE; p++) if (p != adm2_egress) others.push_back(p);
  others.shuffle();
  foreach (adm2_sources[i]) begin
    adm2_sources[i] = others[i];
    adm2_da[i] = {40'h02_00_00_00_A2, 8'(i)};
  end
  $display("adm_be_limit_hold: %s, egress %0d, sources %0d %0d %0d", adm2_variant_name(), adm2_egress,
           adm2_sources[0], adm2_sources[1], adm2_sources[2]);

  mm_partner_on[adm2_egress] = 1;
  mm_clear_records(adm2_egress);
  foreach (adm2_da[i]) begin
    fdb_command(adm2_da[i], ADM2_VID, adm2_egress, 1, 1, result);
    if (result[1:0] != 0)
      tb_error($sformatf("adm_be_limit_hold: static insert of %012x ended with result %0d", adm2_da[i], result[1:0]));
  end
  mm_write_ctrl(adm2_egress, 1, 1, 1, 0);
  reg_write(mm_register(adm2_egress, MM_REG_PRE_MASK), adm2_variant == ADM2_EXPRESS ? 32'h00 : 32'hFF);
  mm_wait_status(adm2_egress, 4'b1101, 2000, reached);
  idle(300);
endtask

task automatic adm2_stop(bit stopped);
  if (adm2_variant == ADM2_HOLD) mm_set_hold(adm2_egress, stopped);
  else pcs_tx_stop[adm2_egress] = stopped;
endtask

// every copy leaves whole, in one mPacket of its channel
task automatic adm2_check_mpackets(int first, int admitted, string what);
  int e = adm2_egress;
  int want = adm2_variant == ADM2_EXPRESS ? MP_E : MP_S;
  int count = 0;
  for (int i = first; i < mm_seen[e].size(); i++) begin
    mpacket_t m = mm_seen[e][i];
    count++;
    if (m.kind != want || !m.final_fragment || m.error_end)
      tb_error($sformatf("%s: mPacket of kind %0d at %0d (%0d bytes, final %0d, error %0d), expected one whole %s",
                         what, m.kind, m.start_cycle, m.bytes, m.final_fragment, m.error_end,
                         want == MP_E ? "express frame" : "SMD-S mPacket"));
  end
  if (count != admitted)
    tb_error($sformatf("%s: %0d mPackets left port %0d for %0d admitted copies", what, count, e, admitted));
endtask

// With nothing sent while the egress is stopped, its cells in use only grow
// and each admitted copy is seen by the next decision. One-cell copies
// therefore fill the limit exactly, and once one copy is refused every later
// copy is refused too.
task automatic adm2_round(int limit);
  string what = $sformatf("adm_be_limit_hold %s, limit %0d", adm2_variant_name(), limit);
  int e = adm2_egress;
  int pcp[3];
  int expected[13];
  int refused_count, drop_delta, admitted, seen, first_record, released_record;
  bit refused_seen[NUM_PORTS];
  bit [31:0] drop_prior, limit_prior;
  mm_counts_t earlier;
  ol_frame sent[$];
  longint stop, since;

  mm_snapshot(e, earlier);
  adm2_stop(1);
  reg_write(port_reg(e, PREG_BE_LIMIT), 32'(limit));
  idle(100);
  reg_read(cnt_address(e, CNT_ADM_DROP), drop_prior);
  reg_read(cnt_address(e, CNT_ADM_DROP_LIMIT), limit_prior);
  first_record = mm_seen[e].size();

  // back to back from each source, a random class per source
  foreach (pcp[i]) pcp[i] = $urandom_range(7, 0);
  stop = cycle + ADM2_SEND_CYCLES;
  while (cycle < stop) begin
    foreach (adm2_sources[i])
      if (talker_queue[adm2_sources[i]].size() == 0) begin
        ol_frame f = frame_to(adm2_sources[i], adm2_da[i], 64 + int'($urandom_range(3, 0)), ADM2_VID, pcp[i]);
        sent.push_back(f);
        cnt_send(f);
      end
    @(posedge clk);
  end
  wait_inputs();
  idle(300);
  if (mm_seen[e].size() != first_record)
    tb_error($sformatf("%s: %0d mPackets left port %0d while it was stopped", what, mm_seen[e].size() - first_record,
                       e));
  cnt_read_delta(e, CNT_ADM_DROP_LIMIT, limit_prior, refused_count);

  // release, then wait for every copy that was not refused
  foreach (sent[i]) cnt_copy_optional(sent[i], e);
  released_record = mm_seen[e].size();
  adm2_stop(0);
  since = cycle;
  forever begin
    idle(100);
    seen = 0;
    foreach (sent[i]) if (sb.seen_good.exists(sent[i].id)) seen++;
    if (seen >= sent.size() - refused_count && cycle - sb.last_observe >= ADM2_QUIET) break;
    if (cycle - since > ADM2_RELEASE_LIMIT) begin
      tb_error($sformatf("%s: %0d copies left of the %0d not refused after %0d cycles", what, seen,
                         sent.size() - refused_count, ADM2_RELEASE_LIMIT));
      break;
    end
  end

  // refused copies follow every admitted copy of their source
  admitted = 0;
  foreach (sent[i]) begin
    int p = sent[i].ingress;
    if (sb.seen_good.exists(sent[i].id)) begin
      admitted++;
      if (refused_seen[p])
        tb_error($sformatf("%s: frame %0d from port %0d admitted after a refused one of its port", what, sent[i].id,
                           p));
    end else begin
      refused_seen[p] = 1;
      cnt_forget_copy(sent[i], e);
      sb.missing[e]++;
      cnt.refused(e, CNT_ADM_DROP_LIMIT);
    end
  end
  $display("%s: %0d of %0d copies admitted, ADM_DROP_LIMIT rose by %0d", what, admitted, sent.size(), refused_count);

  if (sent.size() <= limit + 8)
    tb_error($sformatf("%s: only %0d copies sent, the stimulus must exceed the limit", what, sent.size()));
  if (admitted > limit) tb_error($sformatf("%s: %0d copies admitted, at most %0d allowed", what, admitted, limit));
  else if (admitted != limit)
    tb_error($sformatf("%s: %0d one-cell copies admitted, expected exactly %0d", what, admitted, limit));
  if (admitted + refused_count != sent.size())
    tb_error($sformatf("%s: %0d copies admitted and ADM_DROP_LIMIT rose by %0d, for %0d copies sent", what, admitted,
                       refused_count, sent.size()));
  cnt_read_delta(e, CNT_ADM_DROP, drop_prior, drop_delta);
  if (drop_delta != refused_count)
    tb_error($sformatf("%s: ADM_DROP rose by %0d and ADM_DROP_LIMIT by %0d", what, drop_delta, refused_count));
  adm2_check_mpackets(released_record, admitted, what);
  expected = '{0, 0, 0, 0, 0, adm2_variant == ADM2_HOLD ? 1 : 0, 0, 0, 0, 0, 0, 0, 0};
  mm_check_deltas(what, e, earlier, expected);
  cnt_check_all(what);
endtask

task automatic test_adm_be_limit_hold();
  int limits[$] = '{8, 14, 32, 40};
  bit [31:0] value;
  sb.lossy = 0;
  adm2_setup();
  limits.push_back($urandom_range(40, 8));
  foreach (limits[i]) adm2_round(limits[i]);
  reg_write(port_reg(adm2_egress, PREG_BE_LIMIT), 1024);
  idle(200);
  reg_read(REG_FREE_CELLS, value);
  if (value != TOTAL_CELLS) tb_error($sformatf("adm_be_limit_hold: FREE_CELLS %0d at the end", value));
  sb.lossy = 1;
endtask

task automatic run_adm2_test(string name, output bit found);
  found = 1;
  case (name)
    "adm_be_limit_hold": fork test_adm_be_limit_hold(); join
    default: found = 0;
  endcase
endtask
