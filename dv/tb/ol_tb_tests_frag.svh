// preemption points of frames edited by R-TAG insertion and removal

localparam int FRAG_EGRESS = 4;
localparam int FRAG_SOURCE = 6;
localparam bit [47:0] FRAG_DA_INSERT = 48'h02_00_00_00_41_01;
localparam bit [47:0] FRAG_DA_KEEP = 48'h02_00_00_00_41_02;
localparam bit [47:0] FRAG_DA_REMOVE = 48'h02_00_00_00_41_03;
localparam int FRAG_LIMIT = 20000;
localparam int FRAG_PHASES = 256;

// The transmitter may decide a point some words ahead of the line. A split
// point is only checked when hold was in effect this many frame bytes before
// it on the line.
localparam int FRAG_HOLD_LEAD = 24;

// kinds of frame, by the R-TAG editing on the egress
localparam int FRAG_PLAIN = 0;
localparam int FRAG_INSERT = 1;
localparam int FRAG_KEEP = 2;
localparam int FRAG_REMOVE = 3;
localparam int FRAG_KINDS = 4;

bit frag_trace;

// Frame bytes of the SMD-S mPacket on the egress in words taken by the PCS,
// and their count in the cycle in which an AXI4-Lite write response rises.
// A word taken in that cycle is counted as sent.
int frag_lanes = -1;
bit frag_continuation;
bit frag_in_start;
int frag_start_bytes;
int frag_starts;
longint frag_rise_cycle = -1;
int frag_rise_bytes;
int frag_rise_starts;
bit frag_rise_open;
bit frag_bvalid_before;

always @(posedge clk) begin
  if (m_tx_valid[FRAG_EGRESS] && m_tx_ready[FRAG_EGRESS])
    for (int i = 0; i < 8; i++) begin
      bit is_ctrl;
      bit [7:0] value;
      is_ctrl = m_tx_ctrl[8*FRAG_EGRESS+i];
      value = m_tx_data[64*FRAG_EGRESS+8*i+:8];
      if (is_ctrl && value == 8'hFB) begin
        frag_lanes = 0;
        frag_continuation = 0;
        frag_in_start = 0;
        frag_start_bytes = 0;
        frag_starts++;
      end else if (frag_lanes >= 0) begin
        frag_lanes++;
        if (is_ctrl) frag_lanes = -1;
        else if (frag_lanes == 6) frag_continuation = value != 8'h55;
        else if (frag_lanes == 7) begin
          if (!frag_continuation) foreach (SMD_S[k]) if (value == SMD_S[k]) frag_in_start = 1;
        end else if (frag_in_start) frag_start_bytes++;
      end
    end
  if (s_axil_bvalid && !frag_bvalid_before) begin
    frag_rise_cycle = cycle;
    frag_rise_bytes = frag_start_bytes;
    frag_rise_starts = frag_starts;
    frag_rise_open = frag_lanes >= 0;
  end
  frag_bvalid_before = s_axil_bvalid;
end

typedef struct {
  int frames;
  int split;
  int whole;
  int skipped;
  int checked_split;
  int checked_whole;
  int wrong;
} frag_tally_t;

// checked and wrong outcomes per kind and length as sent
int frag_checked[FRAG_KINDS][int];
int frag_wrong[FRAG_KINDS][int];

function automatic string frag_kind_name(int kind);
  case (kind)
    FRAG_PLAIN: return "plain";
    FRAG_INSERT: return "R-TAG inserted";
    FRAG_KEEP: return "removal port, no R-TAG";
    default: return "R-TAG removed";
  endcase
endfunction

// first legal point of a frame of sent_length bytes as sent, FCS included,
// under a hold set before it, or 0 when the frame must leave whole
function automatic int frag_expected_point(int sent_length, int add_frag);
  int point = (min_fragment(add_frag) + 7) / 8 * 8;
  return sent_length - point >= MIN_FINAL_FRAGMENT ? point : 0;
endfunction

// Builds the frame as received and, in expected, the bytes that must leave
// the egress. An inserted R-TAG carries sequence_number.
function automatic ol_frame frag_frame(int kind, int sent_length, bit with_vlan, int pcp, int sequence_number,
                                       output bytes_t expected);
  ol_frame f = new();
  bit [47:0] da;
  bytes_t header, payload, received;
  int payload_length;
  case (kind)
    FRAG_PLAIN: da = port_mac[FRAG_EGRESS];
    FRAG_INSERT: da = FRAG_DA_INSERT;
    FRAG_KEEP: da = FRAG_DA_KEEP;
    default: da = FRAG_DA_REMOVE;
  endcase
  f.ingress = FRAG_SOURCE;
  f.kind = KIND_GOOD;

  for (int i = 5; i >= 0; i--) header.push_back(da[8*i+:8]);
  for (int i = 5; i >= 0; i--) header.push_back(port_mac[FRAG_SOURCE][8*i+:8]);
  if (with_vlan) begin
    header.push_back(8'h81);
    header.push_back(8'h00);
    header.push_back({3'(pcp), 1'b0, 4'h0});
    header.push_back(8'h01);
  end

  payload = '{8'h88, 8'hB5, 8'(f.id >> 24), 8'(f.id >> 16), 8'(f.id >> 8), 8'(f.id)};
  payload_length = sent_length - 4 - header.size() - (kind == FRAG_INSERT ? RTAG_BYTES : 0);
  while (payload.size() < payload_length) payload.push_back(8'($urandom));

  received = header;
  if (kind == FRAG_REMOVE) begin
    int carried = int'($urandom % 65536);
    received = {received, 8'hF1, 8'hC1, 8'h00, 8'h00, 8'(carried >> 8), 8'(carried)};
  end
  f.data = with_fcs({received, payload});

  expected = header;
  if (kind == FRAG_INSERT)
    expected = {expected, 8'hF1, 8'hC1, 8'h00, 8'h00, 8'(sequence_number >> 8), 8'(sequence_number)};
  expected = with_fcs({expected, payload});
  return f;
endfunction

// waits at most FRAG_LIMIT cycles for an mPacket on the egress after record first
task automatic frag_wait_records(int first, string what, output bit seen);
  longint since = cycle;
  seen = 1;
  while (mm_seen[FRAG_EGRESS].size() <= first) begin
    @(posedge clk);
    if (cycle - since > FRAG_LIMIT) begin
      tb_error($sformatf("frag_edited: %s: no mPacket on port %0d within %0d cycles", what, FRAG_EGRESS,
                         FRAG_LIMIT));
      seen = 0;
      return;
    end
  end
endtask

// One frame from the source, hold set as its start word is taken on the
// egress and cleared once its first mPacket has ended. The first fragment
// must end at the frame's first legal point as sent, or the frame must
// leave whole when it has none.
task automatic frag_one(int kind, int sent_length, int add_frag, inout int sequence_number,
                        inout frag_tally_t tally[FRAG_KINDS], inout int holds, inout int continuations);
  bit with_vlan = $urandom % 2;
  int pcp = int'($urandom % 8);
  bytes_t expected;
  ol_frame f = frag_frame(kind, sent_length, with_vlan, pcp, sequence_number, expected);
  mm_frame m = new(f, 0);
  int first_record = mm_seen[FRAG_EGRESS].size();
  int first_frame = mm_frames_seen[FRAG_EGRESS].size();
  int starts = frag_starts;
  int point = -1, total = 0, expected_point = frag_expected_point(sent_length, add_frag);
  int hold_bytes;
  longint since, issued, hold_cycle;
  bit seen, early;
  string what = $sformatf("add_frag_size %0d, %s frame %0d of %0d bytes as sent (%0d received, %s)", add_frag,
                          frag_kind_name(kind), f.id, sent_length, f.data.size(), with_vlan ? "VLAN tag" : "untagged");
  if (kind == FRAG_INSERT) sequence_number = (sequence_number + 1) % 65536;
  tally[kind].frames++;
  mm_send(m);

  since = cycle;
  while (frag_starts == starts) begin
    @(posedge clk);
    if (cycle - since > FRAG_LIMIT) begin
      tb_error($sformatf("frag_edited: %s: no start on port %0d within %0d cycles", what, FRAG_EGRESS, FRAG_LIMIT));
      return;
    end
  end
  issued = cycle;
  mm3_hold_now(FRAG_EGRESS, 1);
  holds++;
  @(posedge clk);
  hold_cycle = frag_rise_cycle;
  hold_bytes = frag_rise_bytes;
  if (hold_cycle < issued || frag_rise_starts != starts + 1 || !frag_rise_open) begin
    tb_error($sformatf("frag_edited: %s: hold write issued at %0d took effect at %0d outside the frame's first mPacket",
                       what, issued, hold_cycle));
    hold_bytes = sent_length;
  end

  frag_wait_records(first_record, what, seen);
  mm3_hold_now(FRAG_EGRESS, 0);
  if (!seen) return;
  since = cycle;
  while (mm_frames_seen[FRAG_EGRESS].size() <= first_frame) begin
    @(posedge clk);
    if (cycle - since > FRAG_LIMIT) begin
      tb_error($sformatf("frag_edited: %s: not delivered on port %0d within %0d cycles of its first mPacket; mPackets:%s",
                         what, FRAG_EGRESS, FRAG_LIMIT, mm3_mpackets(FRAG_EGRESS, first_record)));
      return;
    end
  end
  mm3_settle(what);

  // mPackets of the frame
  if (mm_seen[FRAG_EGRESS][first_record].kind != MP_S) begin
    tb_error($sformatf("frag_edited: %s: did not leave preemptable; mPackets:%s", what,
                       mm3_mpackets(FRAG_EGRESS, first_record)));
    return;
  end
  if (mm_seen[FRAG_EGRESS][first_record].final_fragment) begin
    point = 0;
    total = mm_seen[FRAG_EGRESS][first_record].bytes;
    if (mm_seen[FRAG_EGRESS].size() != first_record + 1)
      tb_error($sformatf("frag_edited: %s: mPackets after its last fragment:%s", what,
                         mm3_mpackets(FRAG_EGRESS, first_record)));
  end else begin
    point = mm_seen[FRAG_EGRESS][first_record].bytes - 4;
    total = point;
    if (mm_seen[FRAG_EGRESS].size() != first_record + 2 || mm_seen[FRAG_EGRESS][first_record+1].kind != MP_C
        || !mm_seen[FRAG_EGRESS][first_record+1].final_fragment)
      tb_error($sformatf("frag_edited: %s: expected one start and one final continuation; mPackets:%s", what,
                         mm3_mpackets(FRAG_EGRESS, first_record)));
    for (int i = first_record + 1; i < mm_seen[FRAG_EGRESS].size(); i++)
      if (mm_seen[FRAG_EGRESS][i].kind == MP_C) begin
        total += mm_seen[FRAG_EGRESS][i].bytes - (mm_seen[FRAG_EGRESS][i].final_fragment ? 0 : 4);
        continuations++;
      end
  end

  // frame as sent
  if (total != sent_length)
    tb_error($sformatf("frag_edited: %s: %0d bytes on the line", what, total));
  if (mm_frames_seen[FRAG_EGRESS][first_frame].error_end
      || !same_bytes(mm_frames_seen[FRAG_EGRESS][first_frame].data, expected))
    tb_error($sformatf("frag_edited: %s: reassembled as %s, expected %s", what,
                       hex_string(mm_frames_seen[FRAG_EGRESS][first_frame].data), hex_string(expected)));

  if (frag_trace)
    $display("frag_edited trace: %s: hold at %0d with %0d bytes sent, first fragment %0d, expected %0d", what,
             hold_cycle, hold_bytes, point, expected_point);

  // first fragment
  if (point > 0) tally[kind].split++;
  else tally[kind].whole++;
  early = hold_bytes + FRAG_HOLD_LEAD <= (min_fragment(add_frag) + 7) / 8 * 8;
  if (expected_point > 0 && !early) begin
    tally[kind].skipped++;
    $display("frag_edited: %s: hold took effect at %0d with %0d frame bytes sent, too late to check; first fragment %0d",
             what, hold_cycle, hold_bytes, point);
    return;
  end
  if (expected_point > 0) tally[kind].checked_split++;
  else tally[kind].checked_whole++;
  frag_checked[kind][sent_length]++;
  if (point != expected_point) begin
    tally[kind].wrong++;
    frag_wrong[kind][sent_length]++;
    tb_error($sformatf("frag_edited: %s: hold took effect at %0d with %0d frame bytes sent; %s, expected %s",
                       what, hold_cycle, hold_bytes,
                       point > 0 ? $sformatf("split after %0d bytes", point) : "sent whole",
                       expected_point > 0 ? $sformatf("a split after %0d bytes", expected_point) : "whole"));
  end
endtask

task automatic test_mm_frag_edited();
  int add_frag = 0, random_frames = 40, repeats = 3;
  int kinds[$], lengths[$];
  int sequence_number = 0, holds = 0, continuations = 0, first_record;
  frag_tally_t tally[FRAG_KINDS];
  mm_counts_t earlier;
  int expected[13];
  bit reached;
  void'($value$plusargs("add_frag_size=%d", add_frag));
  void'($value$plusargs("frag_random=%d", random_frames));
  void'($value$plusargs("frag_repeats=%d", repeats));
  frag_trace = $test$plusargs("frag_trace");
  if (add_frag < 0 || add_frag > 3) $fatal(1, "add_frag_size %0d out of range", add_frag);

  learn_ports();
  mm_partners_on();
  for (int p = 0; p < NUM_LINE; p++) set_port_ctrl_bit(p, 4, 0);
  tsn_stream(60, FRAG_DA_INSERT, 1, 9'(1 << FRAG_EGRESS), 2, .gen(1));
  tsn_stream(61, FRAG_DA_KEEP, 1, 9'(1 << FRAG_EGRESS), 3, .rm_ports(9'(1 << FRAG_EGRESS)));
  tsn_stream(62, FRAG_DA_REMOVE, 1, 9'(1 << FRAG_EGRESS), 5, .rm_ports(9'(1 << FRAG_EGRESS)));
  mm_write_ctrl(FRAG_EGRESS, 1, 1, 1, 0, add_frag);
  reg_write(mm_register(FRAG_EGRESS, MM_REG_PRE_MASK), 32'hFF);
  mm_wait_status(FRAG_EGRESS, 4'hD, 2000, reached);
  idle(100);
  mm_snapshot(FRAG_EGRESS, earlier);
  first_record = mm_seen[FRAG_EGRESS].size();

  // every kind at every length of the sweeps, repeated, in random order, then random lengths
  for (int length = 120; length <= 140; length++)
    for (int kind = 0; kind < FRAG_KINDS; kind++)
      for (int i = 0; i < repeats; i++) begin
        kinds.push_back(kind);
        lengths.push_back(length);
      end
  if (add_frag > 0)
    for (int length = smallest_split_frame(add_frag) - 7; length <= smallest_split_frame(add_frag) + 13; length++)
      for (int kind = 0; kind < FRAG_KINDS; kind++)
        for (int i = 0; i < repeats; i++) begin
          kinds.push_back(kind);
          lengths.push_back(length);
        end
  for (int i = kinds.size() - 1; i > 0; i--) begin
    int j = int'($urandom % (i + 1));
    int kind = kinds[i], length = lengths[i];
    kinds[i] = kinds[j];
    lengths[i] = lengths[j];
    kinds[j] = kind;
    lengths[j] = length;
  end
  for (int i = 0; i < random_frames; i++) begin
    kinds.push_back(int'($urandom % FRAG_KINDS));
    lengths.push_back(70 + int'($urandom % 331));
  end
  // The outcome on the egress depends on where its start falls in the
  // 256-cycle strobe pattern and the 18-slot wheel, so each frame is sent
  // after a random pause.
  foreach (kinds[i]) begin
    idle(int'($urandom % FRAG_PHASES));
    frag_one(kinds[i], lengths[i], add_frag, sequence_number, tally, holds, continuations);
  end

  for (int kind = 0; kind < FRAG_KINDS; kind++) begin
    string sizes = "";
    foreach (frag_wrong[kind][length])
      sizes = {sizes, $sformatf(" %0d:%0d/%0d", length, frag_wrong[kind][length], frag_checked[kind][length])};
    $display("frag_edited: add_frag_size %0d, %s: %0d frames, %0d split and %0d whole, checked %0d split and %0d whole, %0d not checked, %0d wrong%s",
             add_frag, frag_kind_name(kind), tally[kind].frames, tally[kind].split, tally[kind].whole,
             tally[kind].checked_split, tally[kind].checked_whole, tally[kind].skipped, tally[kind].wrong,
             tally[kind].wrong == 0 ? "" : {" (bytes as sent: wrong/checked)", sizes});
    if (tally[kind].checked_split == 0 || tally[kind].checked_whole == 0)
      tb_error($sformatf("frag_edited: add_frag_size %0d, %s: no frame checked %s", add_frag, frag_kind_name(kind),
                         tally[kind].checked_split == 0 ? "for a split" : "to leave whole"));
    if (tally[kind].skipped * 10 > tally[kind].frames)
      tb_error($sformatf("frag_edited: add_frag_size %0d, %s: hold came too late to check %0d of %0d frames",
                         add_frag, frag_kind_name(kind), tally[kind].skipped, tally[kind].frames));
  end

  expected = '{0, 0, 0, 0, continuations_seen(FRAG_EGRESS, first_record), holds, 0, 0, 0, 0, 0, 0, 0};
  mm_check_deltas("frag_edited", FRAG_EGRESS, earlier, expected);
  if (continuations != continuations_seen(FRAG_EGRESS, first_record))
    tb_error($sformatf("frag_edited: %0d continuations counted per frame, %0d seen on port %0d", continuations,
                       continuations_seen(FRAG_EGRESS, first_record), FRAG_EGRESS));
  mm_write_ctrl(FRAG_EGRESS, 1, 1, 1, 0, 0);
  check_underruns("frag_edited");
  mm2_expect_free("frag_edited");
endtask

task automatic run_frag_test(string name, output bit found);
  found = 1;
  case (name)
    "mm_frag_edited": fork test_mm_frag_edited(); join
    default: found = 0;
  endcase
endtask
