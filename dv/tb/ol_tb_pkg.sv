`timescale 1ns / 1ps

package ol_tb_pkg;

  localparam int NUM_PORTS = 9;
  localparam int NUM_LINE = 8;
  localparam int HOST = 8;
  localparam int TOTAL_CELLS = 4096;

  // global registers
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_STATUS = 16'h0004;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0008;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h000C;
  localparam bit [15:0] REG_AGE_PERIOD = 16'h0010;
  localparam bit [15:0] REG_ADM_CELL_RESERVE = 16'h0014;
  localparam bit [15:0] REG_ADM_DESC_RESERVE = 16'h0018;
  localparam bit [15:0] REG_LEARN_FAIL = 16'h001C;
  localparam bit [15:0] REG_FREE_CELLS = 16'h0020;
  localparam bit [15:0] REG_FDB_MAC_LO = 16'h0040;
  localparam bit [15:0] REG_FDB_MAC_HI = 16'h0044;
  localparam bit [15:0] REG_FDB_DATA = 16'h0048;
  localparam bit [15:0] REG_FDB_CMD = 16'h004C;
  localparam bit [15:0] REG_ST_INDEX = 16'h0080;
  localparam bit [15:0] REG_ST_DA_LO = 16'h0084;
  localparam bit [15:0] REG_ST_DA_HI = 16'h0088;
  localparam bit [15:0] REG_ST_CFG0 = 16'h008C;
  localparam bit [15:0] REG_ST_CFG1 = 16'h0090;
  localparam bit [15:0] REG_ST_CMD = 16'h0094;
  localparam bit [15:0] REG_FRER_INDEX = 16'h0A00;
  localparam bit [15:0] REG_FRER_CMD = 16'h0A04;
  localparam bit [15:0] REG_FRER_PASSED = 16'h0A08;
  localparam bit [15:0] REG_CBS_INDEX = 16'h0C00;
  localparam bit [15:0] REG_CBS_SLOPE = 16'h0C04;
  localparam bit [15:0] REG_CBS_HI = 16'h0C08;
  localparam bit [15:0] REG_CBS_LO = 16'h0C0C;
  localparam bit [15:0] REG_CBS_CTRL = 16'h0C10;
  localparam bit [15:0] REG_CBS_CMD = 16'h0C14;
  localparam bit [15:0] REG_CBS_CREDIT = 16'h0C18;

  // port registers, offsets from the port base
  localparam bit [7:0] PREG_CTRL = 8'h00;
  localparam bit [7:0] PREG_VLAN = 8'h04;
  localparam bit [7:0] PREG_PCP_MAP = 8'h08;
  localparam bit [7:0] PREG_FLOOD = 8'h0C;
  localparam bit [7:0] PREG_MAX_LEN = 8'h10;
  localparam bit [7:0] PREG_BE_LIMIT = 8'h14;
  localparam bit [7:0] PREG_STATUS = 8'h18;
  localparam bit [7:0] PREG_RX_FRAMES = 8'h20;
  localparam bit [7:0] PREG_RX_FCS_ERR = 8'h24;
  localparam bit [7:0] PREG_RX_RUNT = 8'h28;
  localparam bit [7:0] PREG_RX_OVERSIZE = 8'h2C;
  localparam bit [7:0] PREG_RX_CODE_ERR = 8'h30;
  localparam bit [7:0] PREG_RX_DROP = 8'h34;
  localparam bit [7:0] PREG_TX_FRAMES = 8'h38;
  localparam bit [7:0] PREG_ADM_DROP = 8'h3C;

  localparam bit [31:0] ID_VALUE = 32'h4F4C0100;

  function automatic bit [15:0] port_reg(int port, bit [7:0] offset);
    return 16'h0100 + 16'(port * 'h40) + 16'(offset);
  endfunction

  // rates as PORT_CTRL.rate codes
  localparam int RATE_1G = 0;
  localparam int RATE_2G5 = 1;
  localparam int RATE_5G = 2;
  localparam int RATE_10G = 3;

  // word strobes per 1,024 core cycles at 1600/3 MHz
  function automatic int rate_increment(int rate);
    case (rate)
      RATE_1G: return 30;
      RATE_2G5: return 75;
      RATE_5G: return 150;
      default: return 300;
    endcase
  endfunction

  // shared state of the testbench
  longint unsigned cycle;
  longint unsigned progress_cycle;
  int error_count;
  int max_errors = 20;
  string test_name = "none";
  string out_dir = "out";

  function automatic void tb_error(string msg);
    error_count++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (error_count >= max_errors) $fatal(1, "too many errors");
  endfunction

  function automatic void note_progress();
    progress_cycle = cycle;
  endfunction

  // crc-32 of ieee 802.3, reflected
  bit [31:0] crc_table[256];
  bit crc_table_ready;

  function automatic void crc_init();
    bit [31:0] c;
    for (int n = 0; n < 256; n++) begin
      c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? (32'hEDB88320 ^ (c >> 1)) : (c >> 1);
      crc_table[n] = c;
    end
    crc_table_ready = 1;
  endfunction

  typedef byte unsigned bytes_t[$];

  function automatic bit [31:0] crc32(bytes_t data, int length);
    bit [31:0] c = 32'hFFFFFFFF;
    if (!crc_table_ready) crc_init();
    for (int i = 0; i < length; i++) c = crc_table[(c ^ 32'(data[i])) & 32'hFF] ^ (c >> 8);
    return ~c;
  endfunction

  function automatic bytes_t with_fcs(bytes_t data);
    bit [31:0] c = crc32(data, data.size());
    for (int i = 0; i < 4; i++) data.push_back(c[8*i+:8]);
    return data;
  endfunction

  // 0 good, 1 stomped (inverted), 2 other mismatch
  function automatic int fcs_state(bytes_t data);
    bit [31:0] c, seen;
    int n = data.size();
    if (n < 5) return 2;
    c = crc32(data, n - 4);
    seen = {data[n-1], data[n-2], data[n-3], data[n-4]};
    if (seen == c) return 0;
    if (seen == ~c) return 1;
    return 2;
  endfunction

  function automatic bit same_bytes(bytes_t a, bytes_t b);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  function automatic string hex_string(bytes_t data);
    string s = "";
    foreach (data[i]) s = {s, $sformatf("%02x", data[i])};
    return s;
  endfunction

  typedef enum int {
    KIND_GOOD,
    KIND_BADFCS,
    KIND_RUNT,
    KIND_OVERSIZE,
    KIND_CODEERR
  } kind_e;

  function automatic bit kind_from_string(string s, output kind_e kind);
    kind = KIND_GOOD;
    case (s)
      "good": kind = KIND_GOOD;
      "badfcs": kind = KIND_BADFCS;
      "runt": kind = KIND_RUNT;
      "oversize": kind = KIND_OVERSIZE;
      "codeerr": kind = KIND_CODEERR;
      default: return 0;
    endcase
    return 1;
  endfunction

  class ol_frame;
    static int next_id;
    int id;
    int ingress;
    kind_e kind;
    int extra_gap;
    bit code_error;
    int error_position;
    // no terminate: the next frame's start, in the first lane 0 or 4 after the last byte, ends it
    bit cut_short;
    // lane of the start character, 0 or 4, or -1 for the first the gap allows
    int start_lane = -1;
    bit [7:0] smd = 8'hD5;
    // lane of the last frame byte, set by the talker
    int last_lane = -1;
    bit discard;
    bytes_t data;
    bit [8:0] directed;
    longint start_cycle;
    longint end_cycle;
    longint last_word_cycle;
    // stream table hit and generated sequence number, set by the model
    int stream = -1;
    int gen_seq = -1;

    function new();
      id = next_id++;
      start_cycle = -1;
      end_cycle = -1;
    endfunction

    function automatic bit [47:0] da();
      return {data[0], data[1], data[2], data[3], data[4], data[5]};
    endfunction

    function automatic bit [47:0] sa();
      return {data[6], data[7], data[8], data[9], data[10], data[11]};
    endfunction

    function automatic bit has_tag();
      return data.size() >= 16 && data[12] == 8'h81 && data[13] == 8'h00;
    endfunction
  endclass

  // frame builder
  function automatic ol_frame build_frame(int ingress, bit [47:0] da, bit [47:0] sa, int length,
                                          int vid = -1, int pcp = 0, int fill = -1);
    ol_frame f = new();
    int body;
    bit has_fcs = ingress != HOST;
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
    f.data.push_back(8'h88);
    f.data.push_back(8'hB5);
    body = length - f.data.size() - (has_fcs ? 4 : 0);
    f.data.push_back(8'(f.id >> 24));
    f.data.push_back(8'(f.id >> 16));
    f.data.push_back(8'(f.id >> 8));
    f.data.push_back(8'(f.id));
    for (int i = 4; i < body; i++) f.data.push_back(fill >= 0 ? 8'(fill) : 8'($urandom));
    while (f.data.size() > length - (has_fcs ? 4 : 0)) void'(f.data.pop_back());
    if (has_fcs) f.data = with_fcs(f.data);
    return f;
  endfunction

  typedef struct {
    int frame_id;
    int ingress;
    int cls;
    bit optional;
    // 0 good, 1 stomped, 2 ended by the error character, 3 either bad ending
    int end_bad;
    bytes_t data;
    longint ingress_start;
    longint ingress_end;
  } expect_t;

  class ol_scoreboard;
    expect_t pending[NUM_PORTS][$];
    int delivered[NUM_PORTS];
    int missing[NUM_PORTS];
    int predicted[NUM_PORTS];
    bit lossy;
    // an express frame that started inside a preemptable frame of its port
    // may leave before or after it
    bit overlap_free;
    bit sf_check[NUM_PORTS];
    longint last_start[NUM_PORTS];
    longint last_observe;
    // egress start and ingress end of the last delivered copy per port
    longint seen_ingress_end[NUM_PORTS];
    // copies seen per frame id, and the egress start of the latest one
    int seen_good[int];
    int seen_bad[int];
    longint seen_start[int];
    // copies that matched no prediction, and the size and status of the last one
    int unexpected[NUM_PORTS];
    string last_unexpected[NUM_PORTS];

    // A copy expected bad leaves a prefix of the good bytes before its stomped
    // FCS or error character. A stomped copy shorter than 60 bytes is padded
    // with zeros to 60, as every short frame is.
    function bit copy_matches(expect_t e, bytes_t data, string status);
      int n;
      if (e.end_bad == 0) return same_bytes(e.data, data);
      if (status == "ok" || (e.end_bad == 1 && status != "stomp") || (e.end_bad == 2 && status != "err")) return 0;
      n = status == "stomp" ? data.size() - 4 : data.size();
      if (n < 0) return 0;
      for (int i = 0; i < n; i++) begin
        if (i < e.data.size() && data[i] == e.data[i]) continue;
        if (status != "stomp" || n != 60) return 0;
        for (int j = i; j < n; j++) if (data[j] != 0) return 0;
        return 1;
      end
      return 1;
    endfunction

    function void clear();
      for (int p = 0; p < NUM_PORTS; p++) begin
        pending[p].delete();
        delivered[p] = 0;
        missing[p] = 0;
        predicted[p] = 0;
      end
    endfunction

    function void add(int egress, ol_frame f, int cls, bit optional, bytes_t data);
      expect_t e;
      e.frame_id = f.id;
      e.ingress = f.ingress;
      e.cls = cls;
      e.optional = optional;
      e.data = data;
      e.ingress_start = f.start_cycle;
      e.ingress_end = -1;
      pending[egress].push_back(e);
      if (!optional) predicted[egress]++;
    endfunction

    function void frame_ended(ol_frame f);
      for (int p = 0; p < NUM_PORTS; p++)
        for (int i = 0; i < pending[p].size(); i++) if (pending[p][i].frame_id == f.id) pending[p][i].ingress_end = f.end_cycle;
    endfunction

    function int outstanding();
      int n = 0;
      for (int p = 0; p < NUM_PORTS; p++) for (int i = 0; i < pending[p].size(); i++) if (!pending[p][i].optional) n++;
      return n;
    endfunction

    // match an egress frame against the oldest predicted copy with the same bytes
    function void observe(int egress, bytes_t data, string status, longint start_cycle, int tuser);
      int hit = -1;
      note_progress();
      last_observe = cycle;
      for (int i = 0; i < pending[egress].size(); i++) begin
        if (copy_matches(pending[egress][i], data, status) && (egress != HOST || pending[egress][i].ingress == tuser)) begin
          hit = i;
          break;
        end
      end
      if (hit < 0) begin
        unexpected[egress]++;
        last_unexpected[egress] = $sformatf("%0d bytes ended %s at %0d", data.size(), status, cycle);
        tb_error($sformatf("port %0d: unexpected frame (%0d bytes, %s, tuser %0d) %s", egress, data.size(),
                           status, tuser, hex_string(data)));
        return;
      end
      if (status != "ok" && pending[egress][hit].end_bad == 0)
        tb_error($sformatf("port %0d: frame %0d left with status %s", egress, pending[egress][hit].frame_id,
                           status));
      if (pending[egress][hit].end_bad == 0) seen_good[pending[egress][hit].frame_id]++;
      else seen_bad[pending[egress][hit].frame_id]++;
      seen_start[pending[egress][hit].frame_id] = start_cycle;
      seen_ingress_end[egress] = pending[egress][hit].ingress_end;
      if (sf_check[pending[egress][hit].ingress] && (pending[egress][hit].ingress_end < 0
          || start_cycle <= pending[egress][hit].ingress_end))
        tb_error($sformatf("port %0d: frame %0d started at %0d before its ingress end at %0d", egress,
                           pending[egress][hit].frame_id, start_cycle, pending[egress][hit].ingress_end));
      for (int i = hit - 1; i >= 0; i--) begin
        if (pending[egress][i].ingress == pending[egress][hit].ingress && pending[egress][i].cls == pending[egress][hit].cls) begin
          if (pending[egress][i].optional) begin
            pending[egress].delete(i);
            hit--;
          end else if (overlap_free && (pending[egress][i].ingress_end < 0
                       || pending[egress][i].ingress_end >= pending[egress][hit].ingress_start)) begin
            continue;
          end else if (lossy) begin
            missing[egress]++;
            $display("port %0d: frame %0d from port %0d missing, overtaken by frame %0d", egress,
                     pending[egress][i].frame_id, pending[egress][i].ingress, pending[egress][hit].frame_id);
            pending[egress].delete(i);
            hit--;
          end else begin
            tb_error($sformatf("port %0d: frame %0d overtook frame %0d of stream (ingress %0d, class %0d)",
                               egress, pending[egress][hit].frame_id, pending[egress][i].frame_id,
                               pending[egress][hit].ingress, pending[egress][hit].cls));
          end
        end
      end
      if (pending[egress][hit].end_bad == 0) delivered[egress]++;
      pending[egress].delete(hit);
    endfunction

    function void finish_check();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < pending[p].size(); i++) begin
          if (pending[p][i].optional) continue;
          if (lossy) begin
            missing[p]++;
            $display("port %0d: frame %0d from port %0d missing at the end", p, pending[p][i].frame_id,
                     pending[p][i].ingress);
          end else
            tb_error($sformatf("port %0d: frame %0d from port %0d (class %0d) never left", p,
                               pending[p][i].frame_id, pending[p][i].ingress, pending[p][i].cls));
        end
        pending[p].delete();
      end
    endfunction
  endclass

  typedef struct {
    bit valid;
    bit [47:0] da;
    bit [11:0] vid;
    bit [8:0] bitmap;
    int cls;
    bit sq_valid;
    int sq;
    bit gen;
    bit rcv;
    bit [8:0] rm_ports;
    int hist;
    int reset_time;
  } stream_t;

  typedef struct {
    int port;
    bit is_static;
    longint written;
    longint hit;
    // state before the last write, kept while the write may still be in flight
    bit prev_valid;
    int prev_port;
  } fdb_entry_t;

  // R-TAG of IEEE 802.1CB: EtherType, two reserved bytes, sequence number
  localparam int RTAG_BYTES = 6;
  localparam int FRER_TICK = 8192;
  localparam int FRER_SWEEP = 4096;
  localparam int CHARGE_OVERHEAD = 20;

  typedef enum int {
    FRER_PASSED,
    FRER_DISCARDED,
    FRER_OOO,
    FRER_ROGUE,
    FRER_LOST,
    FRER_TAGLESS,
    FRER_RESETS
  } frer_counter_e;

  typedef enum int {
    VERDICT_PASS,
    VERDICT_DROP,
    VERDICT_HELD
  } verdict_e;

  function automatic int rtag_offset(bytes_t data);
    return (data.size() >= 16 && data[12] == 8'h81 && data[13] == 8'h00) ? 16 : 12;
  endfunction

  // sequence number of the frame's R-TAG, -1 without one
  function automatic int rtag_seq(bytes_t data);
    int at = rtag_offset(data);
    if (data.size() < at + RTAG_BYTES || data[at] != 8'hF1 || data[at+1] != 8'hC1) return -1;
    return int'({data[at+4], data[at+5]});
  endfunction

  // frame bytes without FCS as they leave a line port
  function automatic bytes_t rtag_edit(bytes_t body, bit remove, bit add, int seq);
    int at = rtag_offset(body);
    bit present = rtag_seq(body) >= 0;
    bit [7:0] tag[RTAG_BYTES];
    if (remove) begin
      if (present) repeat (RTAG_BYTES) body.delete(at);
    end else if (add) begin
      if (present) begin
        body[at+4] = 8'(seq >> 8);
        body[at+5] = 8'(seq);
      end else begin
        tag = '{8'hF1, 8'hC1, 8'h00, 8'h00, 8'(seq >> 8), 8'(seq)};
        for (int i = RTAG_BYTES - 1; i >= 0; i--) body.insert(at, tag[i]);
      end
    end
    return body;
  endfunction

  typedef struct {
    bit valid;
    int stream;
    int seq;
    int frame_id;
    bit take_any;
    int serial;
  } frer_pass_t;

  typedef struct {
    bit valid;
    int stream;
    int seq;
    int frame_id;
    int owner;
    longint decided;
  } frer_held_t;

  // sequence generation and vector recovery per stream
  class ol_frer_model;
    bit take_any[256];
    bit [15:0] recov_seq[256];
    bit [31:0] history[256];
    int hist_len[256];
    int reset_time[256];
    longint last_pass[256];
    int serial[256];
    bit [15:0] gen_next[256];
    int unsigned counters[256][7];
    // numbers let through per stream, in order
    int pass_order[256][$];
    // passed copy still arriving, and a duplicate held for it, per ingress port
    frer_pass_t open_pass[NUM_PORTS];
    frer_held_t held[NUM_PORTS];
    longint closed_end[256];
    int closed_seq[256];
    // held, held forwarded, held discarded, forced out and rolled back, for the cover points
    int outcomes[5];
    // decision and end events closer than this are taken as unordered
    int guard = 64;
    int ambiguous;
    bit trace;
    ol_scoreboard sb;

    function new(ol_scoreboard scoreboard);
      sb = scoreboard;
      reset();
    endfunction

    function void reset_state(int s);
      take_any[s] = 1;
      recov_seq[s] = 0;
      history[s] = 0;
    endfunction

    function void reset();
      for (int s = 0; s < 256; s++) begin
        reset_state(s);
        hist_len[s] = 1;
        reset_time[s] = 0;
        last_pass[s] = 0;
        serial[s] = 0;
        gen_next[s] = 0;
        closed_end[s] = -1000000;
        closed_seq[s] = -1;
        pass_order[s].delete();
        for (int k = 0; k < 7; k++) counters[s][k] = 0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        open_pass[p].valid = 0;
        held[p].valid = 0;
      end
      ambiguous = 0;
    endfunction

    function void commit(int s, int hist, int ticks);
      hist_len[s] = hist;
      reset_time[s] = ticks;
      reset_state(s);
    endfunction

    function void note_ambiguous(string what);
      ambiguous++;
      $display("frer model @%0d: %s, outcome not predictable", cycle, what);
    endfunction

    // reset timer, checked before each decision and before counters are read
    function void expire(int s, longint now);
      longint age, low, high;
      if (reset_time[s] == 0 || take_any[s]) return;
      age = now - last_pass[s];
      low = longint'(reset_time[s]) * FRER_TICK;
      high = low + FRER_TICK + FRER_SWEEP;
      if (age > high + guard) begin
        reset_state(s);
        counters[s][FRER_RESETS]++;
        if (trace) $display("frer model @%0d: stream %0d reset by its timer", cycle, s);
      end else if (age >= low - guard) begin
        note_ambiguous($sformatf("stream %0d at %0d cycles inside its reset window", s, age));
      end
    endfunction

    function void sync(longint now);
      for (int s = 0; s < 256; s++) expire(s, now);
    endfunction

    function void keep_copies(int frame_id, bit keep);
      for (int e = 0; e < NUM_PORTS; e++)
        for (int i = sb.pending[e].size() - 1; i >= 0; i--) begin
          if (sb.pending[e][i].frame_id != frame_id) continue;
          if (keep) begin
            sb.pending[e][i].optional = 0;
            sb.predicted[e]++;
          end else sb.pending[e].delete(i);
        end
    endfunction

    function void pass(ol_frame f, int s, int n, bit first, longint now);
      counters[s][FRER_PASSED]++;
      serial[s]++;
      last_pass[s] = now;
      pass_order[s].push_back(n);
      open_pass[f.ingress] = '{1, s, n, f.id, first, serial[s]};
    endfunction

    // the next decided frame of a port drops the duplicate that port holds
    function void forced_out(int p);
      if (!held[p].valid) return;
      outcomes[3]++;
      counters[held[p].stream][FRER_DISCARDED]++;
      keep_copies(held[p].frame_id, 0);
      held[p].valid = 0;
    endfunction

    function verdict_e decide(ol_frame f, int s, longint now);
      int n = rtag_seq(f.data);
      int h = hist_len[s];
      int d;
      bit [15:0] diff;
      expire(s, now);
      if (n < 0) begin
        counters[s][FRER_TAGLESS]++;
        return VERDICT_DROP;
      end
      if (take_any[s]) begin
        take_any[s] = 0;
        recov_seq[s] = 16'(n);
        history[s] = 1;
        pass(f, s, n, 1, now);
        return VERDICT_PASS;
      end
      // IEEE 802.1CB-2017, 7.4.3.4: a delta of H or more either way is out of range
      diff = 16'(n) - recov_seq[s];
      d = diff[15] ? int'(diff) - 65536 : int'(diff);
      if (d >= 1 && d <= h - 1) begin
        for (int i = h - d; i < h; i++) if (!history[s][i]) counters[s][FRER_LOST]++;
        history[s] = (history[s] << d) | 32'h1;
        if (h < 32) history[s] &= (32'h1 << h) - 1;
        recov_seq[s] = 16'(n);
        if (d != 1) counters[s][FRER_OOO]++;
        pass(f, s, n, 0, now);
        return VERDICT_PASS;
      end
      if (d <= 0 && d >= 1 - h) begin
        if (!history[s][-d]) begin
          history[s][-d] = 1;
          counters[s][FRER_OOO]++;
          pass(f, s, n, 0, now);
          return VERDICT_PASS;
        end
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (q == f.ingress || !open_pass[q].valid || open_pass[q].stream != s || open_pass[q].seq != n) continue;
          for (int r = 0; r < NUM_PORTS; r++)
            if (held[r].valid && held[r].owner == q) begin
              counters[s][FRER_DISCARDED]++;
              return VERDICT_DROP;
            end
          held[f.ingress] = '{1, s, n, f.id, q, now};
          outcomes[0]++;
          return VERDICT_HELD;
        end
        if (closed_seq[s] == n && now - closed_end[s] < guard)
          note_ambiguous($sformatf("duplicate %0d of stream %0d decided as its passed copy ended", n, s));
        counters[s][FRER_DISCARDED]++;
        return VERDICT_DROP;
      end
      counters[s][FRER_ROGUE]++;
      return VERDICT_DROP;
    endfunction

    // end of a frame that may be a passed copy: the held duplicate's verdict or the rollback
    function void frame_end(ol_frame f, bit good, longint now);
      int p = f.ingress;
      int s, n, d, hq = -1;
      bit [15:0] diff;
      if (!open_pass[p].valid || open_pass[p].frame_id != f.id) return;
      s = open_pass[p].stream;
      n = open_pass[p].seq;
      open_pass[p].valid = 0;
      closed_end[s] = now;
      closed_seq[s] = n;
      for (int q = 0; q < NUM_PORTS; q++) if (held[q].valid && held[q].owner == p) hq = q;
      if (hq >= 0) begin
        if (now - held[hq].decided < guard)
          note_ambiguous($sformatf("duplicate %0d of stream %0d held just before its passed copy ended", n, s));
        if (good) begin
          outcomes[2]++;
          counters[s][FRER_DISCARDED]++;
          keep_copies(held[hq].frame_id, 0);
        end else begin
          outcomes[1]++;
          counters[s][FRER_PASSED]++;
          serial[s]++;
          last_pass[s] = now;
          pass_order[s].push_back(n);
          keep_copies(held[hq].frame_id, 1);
        end
        held[hq].valid = 0;
        return;
      end
      if (good) return;
      outcomes[4]++;
      if (open_pass[p].take_any && serial[s] == open_pass[p].serial) begin
        reset_state(s);
        return;
      end
      diff = 16'(n) - recov_seq[s];
      d = diff[15] ? int'(diff) - 65536 : int'(diff);
      if (d <= 0 && d >= 1 - hist_len[s]) history[s][-d] = 0;
    endfunction
  endclass

  // credit-based shaper checks on the frames of one stream queue
  class ol_shaper_model;
    longint slope;
    longint hi;
    longint lo;
    longint starts[$];
    int charged[$];

    function new(longint idle_slope, longint hi_credit, longint lo_credit);
      slope = idle_slope;
      hi = hi_credit;
      lo = lo_credit;
    endfunction

    function void add(longint start, int frame_bytes);
      starts.push_back(start);
      charged.push_back(frame_bytes + CHARGE_OVERHEAD);
    endfunction

    function real slope_bytes();
      return real'(slope) / 65536.0;
    endfunction

    // bytes charged per cycle by frames first to first + count - 1, up to the start of the next
    function real rate(int first, int count);
      longint sum = 0;
      for (int i = first; i < first + count; i++) sum += charged[i];
      return real'(sum) / real'(starts[first+count] - starts[first]);
    endfunction

    // Largest excess, in bytes, of what the frames between two starts were
    // charged over what the idle slope earned in that time. Credit is at most
    // hiCredit when the first starts and at least zero when the last starts,
    // so the excess cannot pass hiCredit.
    function real burst_excess(output int first, output int last);
      real value, lowest = 0.0, best = -1.0e30;
      real sum = 0.0;
      int lowest_at = 0;
      first = 0;
      last = 0;
      foreach (starts[k]) begin
        value = sum - slope_bytes() * real'(starts[k] - starts[0]);
        if (k > 0 && value - lowest > best) begin
          best = value - lowest;
          first = lowest_at;
          last = k;
        end
        if (k == 0 || value < lowest) begin
          lowest = value;
          lowest_at = k;
        end
        sum += real'(charged[k]);
      end
      return best;
    endfunction
  endclass

`include "ol_tb_model_cbs.svh"

  class ol_model;
    // configuration mirror
    bit [31:0] port_ctrl[NUM_PORTS];
    bit [31:0] port_vlan[NUM_PORTS];
    bit [31:0] pcp_map[NUM_PORTS];
    bit [31:0] port_flood[NUM_PORTS];
    bit [31:0] port_max_len[NUM_PORTS];
    bit [31:0] port_be_limit[NUM_PORTS];
    bit [31:0] age_period;
    bit link[NUM_LINE];
    bit [31:0] fdb_mac_lo, fdb_mac_hi, fdb_data;
    bit [31:0] st_index, st_da_lo, st_da_hi, st_cfg0, st_cfg1;
    stream_t streams[256];
    fdb_entry_t fdb[bit [59:0]];
    // learns of frames still arriving, by key, with the port they will write
    int learn_pending[bit [59:0]];
    longint aging_since;
    bit accepting = 1;
    // set by a test that knows fewer than 32 cells are free
    bit rx_full;
    // set by a test whose bad frames may be cut through: their copies are predicted optional and stomped
    bit bad_copies;
    bit trace;

    // window in which a learn or host command may not yet be visible to lookups
    int learn_window = 256;
    int age_margin = 2048;

    // expected counters
    int rx_frames[NUM_PORTS];
    int rx_fcs_err[NUM_PORTS];
    int rx_runt[NUM_PORTS];
    int rx_oversize[NUM_PORTS];
    int rx_code_err[NUM_PORTS];
    int rx_drop[NUM_PORTS];
    int learn_fail;
    int ambiguous;

    ol_scoreboard sb;
    ol_frer_model frer;

    function new(ol_scoreboard scoreboard);
      sb = scoreboard;
      frer = new(scoreboard);
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_ctrl[p] = 32'h2F;
        port_vlan[p] = 32'h001;
        pcp_map[p] = 32'hFAC688;
        port_flood[p] = 32'h1FF;
        port_max_len[p] = 1522;
        port_be_limit[p] = 1024;
        rx_frames[p] = 0;
        rx_fcs_err[p] = 0;
        rx_runt[p] = 0;
        rx_oversize[p] = 0;
        rx_code_err[p] = 0;
        rx_drop[p] = 0;
      end
      age_period = 0;
      fdb_mac_lo = 0;
      fdb_mac_hi = 0;
      fdb_data = 0;
      st_index = 0;
      st_da_lo = 0;
      st_da_hi = 0;
      st_cfg0 = 0;
      st_cfg1 = 0;
      foreach (streams[i]) streams[i].valid = 0;
      fdb.delete();
      learn_pending.delete();
      learn_fail = 0;
      ambiguous = 0;
      frer.reset();
    endfunction

    // frames whose start comes before STATUS.ready are discarded
    function void hold_off();
      accepting = 0;
    endfunction

    function void ready_seen(longint now);
      accepting = 1;
    endfunction

    // the entry is known to be written, as after a host lookup
    function void settle(bit [59:0] key);
      if (fdb.exists(key)) begin
        fdb[key].written = -longint'(learn_window);
        fdb[key].prev_valid = fdb.exists(key);
        fdb[key].prev_port = fdb[key].port;
      end
    endfunction

    function int port_rate(int p);
      return int'(port_ctrl[p][3:2]);
    endfunction

    // Latest start of an express frame behind a saturated preemptable
    // channel, in cycles after it would have started on an idle port. The
    // worst case is an mPacket that has just started (8 bytes of preamble and
    // SMD) and cannot be split before its end. Splits fall on multiples of 8
    // frame bytes, so a fragment holds at least the minimum fragment rounded
    // up to 64 * (1 + add_frag_size) bytes, and an mPacket with fewer than
    // that plus 64 bytes of the frame runs whole, for up to that plus 63. A
    // split frame gives the line back sooner, after the rounded fragment and
    // a 4-byte mCRC. The gap follows, at most 12 bytes under the deficit idle
    // count and 3 more to reach lane 0 or 4.
    function int mm_express_bound(int add_frag_size, int rate);
      int fragment = 64 * (1 + add_frag_size);
      int unsplit = 8 + fragment + 63;
      int split = 8 + fragment + 4;
      int line_bytes = (unsplit > split ? unsplit : split) + 12 + 3;
      int per_byte_x1024 = 1024 / 8;
      return (line_bytes * per_byte_x1024 + rate_increment(rate) - 1) / rate_increment(rate);
    endfunction

    // register writes seen by the block, applied to the mirror
    function void write_reg(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      int p;
      bit [7:0] off;
      if (addr >= 16'h0100 && addr < 16'h0100 + 16'(NUM_PORTS * 'h40)) begin
        p = (addr - 16'h0100) / 'h40;
        off = 8'((addr - 16'h0100) % 'h40);
        case (off)
          PREG_CTRL: port_ctrl[p] = ((port_ctrl[p] & ~mask) | (data & mask)) & 32'h3F;
          PREG_VLAN: port_vlan[p] = ((port_vlan[p] & ~mask) | (data & mask)) & 32'h7FFF;
          PREG_PCP_MAP: pcp_map[p] = ((pcp_map[p] & ~mask) | (data & mask)) & 32'hFFFFFF;
          PREG_FLOOD: port_flood[p] = ((port_flood[p] & ~mask) | (data & mask)) & 32'h1FF;
          PREG_MAX_LEN: port_max_len[p] = ((port_max_len[p] & ~mask) | (data & mask)) & 32'h3FFF;
          PREG_BE_LIMIT: port_be_limit[p] = ((port_be_limit[p] & ~mask) | (data & mask)) & 32'h1FFF;
          default: ;
        endcase
        return;
      end
      case (addr)
        REG_AGE_PERIOD: begin
          age_period = ((age_period & ~mask) | (data & mask)) & 32'hFFFF;
          aging_since = cycle;
        end
        REG_FDB_MAC_LO: fdb_mac_lo = (fdb_mac_lo & ~mask) | (data & mask);
        REG_FDB_MAC_HI: fdb_mac_hi = ((fdb_mac_hi & ~mask) | (data & mask)) & 32'h0FFFFFFF;
        REG_FDB_DATA: fdb_data = ((fdb_data & ~mask) | (data & mask)) & 32'h30F;
        REG_FDB_CMD:
        if (strb[0]) begin
          case (data[1:0])
            2'd1: fdb_write({fdb_mac_hi[27:16], fdb_mac_hi[15:0], fdb_mac_lo}, int'(fdb_data[3:0]), fdb_data[8], 1);
            2'd2: fdb_remove({fdb_mac_hi[27:16], fdb_mac_hi[15:0], fdb_mac_lo});
            default: ;
          endcase
        end
        REG_ST_INDEX: st_index = ((st_index & ~mask) | (data & mask)) & 32'hFF;
        REG_ST_DA_LO: st_da_lo = (st_da_lo & ~mask) | (data & mask);
        REG_ST_DA_HI: st_da_hi = ((st_da_hi & ~mask) | (data & mask)) & 32'h8FFFFFFF;
        REG_ST_CFG0: st_cfg0 = ((st_cfg0 & ~mask) | (data & mask)) & 32'h1FFFFFFF;
        REG_ST_CFG1: st_cfg1 = ((st_cfg1 & ~mask) | (data & mask)) & 32'hFFFF001F;
        REG_ST_CMD:
        if (strb[0] && data[0]) begin
          streams[st_index].valid = st_da_hi[31];
          streams[st_index].da = {st_da_hi[15:0], st_da_lo};
          streams[st_index].vid = st_da_hi[27:16];
          streams[st_index].bitmap = st_cfg0[8:0];
          streams[st_index].cls = int'(st_cfg0[11:9]);
          streams[st_index].sq_valid = st_cfg0[12];
          streams[st_index].sq = int'(st_cfg0[17:13]);
          streams[st_index].gen = st_cfg0[18];
          streams[st_index].rcv = st_cfg0[19];
          streams[st_index].rm_ports = st_cfg0[28:20];
          streams[st_index].hist = int'(st_cfg1[4:0]) + 1;
          streams[st_index].reset_time = int'(st_cfg1[31:16]);
          frer.commit(int'(st_index), int'(st_cfg1[4:0]) + 1, int'(st_cfg1[31:16]));
        end
        default: ;
      endcase
    endfunction

    // crc-9, x^9 + x^4 + 1, over {VID, MAC} from VID bit 11, zero start
    function automatic bit [8:0] fdb_bucket(bit [59:0] key);
      bit [8:0] c = 0;
      bit feedback;
      for (int i = 59; i >= 0; i--) begin
        feedback = c[8] ^ key[i];
        c = {c[7:0], 1'b0};
        if (feedback) c ^= 9'h011;
      end
      return c;
    endfunction

    function int bucket_used(bit [8:0] bucket);
      bit [59:0] k;
      int n = 0;
      if (fdb.first(k))
        do if (fdb_bucket(k) == bucket) n++; while (fdb.next(k));
      return n;
    endfunction

    function void fdb_write(bit [59:0] key, int port, bit is_static, bit host);
      fdb_entry_t e;
      bit present = fdb.exists(key);
      if (present) e = fdb[key];
      if (present && e.is_static && !host) begin
        fdb[key].hit = cycle;
        return;
      end
      // four ways a bucket
      if (!present && bucket_used(fdb_bucket(key)) >= 4) begin
        if (!host) learn_fail++;
        return;
      end
      e.prev_valid = present;
      e.prev_port = present ? e.port : 0;
      e.port = port;
      e.is_static = host ? is_static : 0;
      e.written = cycle;
      e.hit = cycle;
      fdb[key] = e;
    endfunction

    function void fdb_remove(bit [59:0] key);
      if (fdb.exists(key)) fdb.delete(key);
    endfunction

    // returns 0 miss, 1 hit, 2 either; port of the hit in port and, when 2, other_port of the alternative
    function int fdb_lookup(bit [59:0] key, output int port, output int alt_state, output int alt_port);
      fdb_entry_t e;
      longint p = longint'(age_period) * 1024;
      int state;
      alt_state = -1;
      alt_port = 0;
      port = 0;
      if (learn_pending.exists(key)) begin
        if (!fdb.exists(key)) begin
          alt_state = 1;
          alt_port = learn_pending[key];
          return 0;
        end
        if (!fdb[key].is_static && fdb[key].port != learn_pending[key]) begin
          alt_state = 1;
          alt_port = learn_pending[key];
        end
      end
      if (!fdb.exists(key)) return 0;
      e = fdb[key];
      port = e.port;
      state = 1;
      if (!e.is_static && age_period != 0) begin
        longint since = e.hit > aging_since ? e.hit : aging_since;
        if (cycle - since > 2 * p + age_margin) begin
          fdb.delete(key);
          return 0;
        end
        if (cycle - since > p) alt_state = 0;
      end
      if (cycle - e.written < learn_window && alt_state < 0) begin
        alt_state = e.prev_valid ? 1 : 0;
        alt_port = e.prev_port;
      end
      fdb[key].hit = cycle;
      return state;
    endfunction

    function bit [8:0] allowed(int ingress);
      bit [8:0] m = '1;
      m[ingress] = 0;
      for (int p = 0; p < NUM_PORTS; p++) if (!port_ctrl[p][1]) m[p] = 0;
      for (int p = 0; p < NUM_LINE; p++) if (!link[p]) m[p] = 0;
      return m;
    endfunction

    function automatic void frame_vid_pcp(ol_frame f, output bit [11:0] vid, output bit [2:0] pcp);
      if (f.has_tag()) begin
        vid = {f.data[14][3:0], f.data[15]};
        pcp = f.data[14][7:5];
      end else begin
        vid = port_vlan[f.ingress][11:0];
        pcp = port_vlan[f.ingress][14:12];
      end
    endfunction

    // classification of the received bytes, 0 good
    function int classify(ol_frame f);
      int n = f.data.size();
      if (f.ingress == HOST) begin
        if (n < 14) return KIND_RUNT;
        if (n > int'(port_max_len[HOST]) - 4) return KIND_OVERSIZE;
        return KIND_GOOD;
      end
      if (f.code_error || f.cut_short) return KIND_CODEERR;
      if (n < 64) return KIND_RUNT;
      if (n > int'(port_max_len[f.ingress])) return KIND_OVERSIZE;
      if (fcs_state(f.data) != 0) return KIND_BADFCS;
      return KIND_GOOD;
    endfunction

    function bytes_t egress_bytes(ol_frame f, int egress);
      bytes_t out = f.data;
      if (f.ingress != HOST) repeat (4) void'(out.pop_back());
      if (egress != HOST) begin
        if (f.stream >= 0)
          out = rtag_edit(out, streams[f.stream].rm_ports[egress], streams[f.stream].gen, f.gen_seq);
        while (out.size() < 60) out.push_back(8'h00);
        out = with_fcs(out);
      end
      return out;
    endfunction

    // called when the frame start is taken by the block
    function void frame_start(ol_frame f);
      int kind;
      kind_e seen;
      bit [11:0] vid;
      bit [2:0] pcp;
      bit [8:0] must, may;
      int cls;
      bytes_t out;
      verdict_e verdict;
      kind = classify(f);
      seen = kind_e'(kind);
      if (!accepting && f.ingress != HOST) begin
        f.discard = 1;
        return;
      end
      // a frame that starts while fewer than 32 cells are free is discarded whole, on port 8 too
      if (rx_full) begin
        f.discard = 1;
        return;
      end
      if (kind != int'(f.kind) && f.kind != KIND_GOOD)
        tb_error($sformatf("frame %0d: declared %s but its bytes make it %s", f.id, f.kind.name(),
                           seen.name()));
      if (!port_ctrl[f.ingress][0]) return;
      frame_vid_pcp(f, vid, pcp);
      verdict = stream_stage(f, kind, vid);
      cls = int'(pcp_map[f.ingress][3*pcp+:3]);
      if (bad_copies && f.ingress != HOST && (kind == KIND_OVERSIZE || kind == KIND_CODEERR)
          && verdict != VERDICT_DROP) begin
        predict_stomped(f, vid, cls);
        return;
      end
      if (kind != KIND_GOOD || verdict == VERDICT_DROP) return;

      // the learn of this frame may reach the table before frames now arriving on other ports are classified
      if (port_ctrl[f.ingress][5] && !f.data[6][0]) learn_pending[{vid, f.sa()}] = f.ingress;
      decide(f, vid, must, may, cls);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!must[p] && !may[p]) continue;
        out = egress_bytes(f, p);
        sb.add(p, f, cls, !must[p] || verdict == VERDICT_HELD, out);
      end
      if (may != 0) ambiguous++;
      if (trace)
        $display("model @%0d: frame %0d from %0d da %012x sa %012x vid %0d len %0d class %0d to %09b may %09b", cycle,
                 f.id, f.ingress, f.da(), f.sa(), vid, f.data.size(), cls, must, may);
    endfunction

    // Bytes that a copy of a bad frame may carry before its inverted FCS: an
    // oversize frame is truncated at PORT_MAX_LEN, and a code error holds what
    // came before the error character or the start that cut it short.
    function bytes_t bad_bytes(ol_frame f, int egress);
      bytes_t out = f.data;
      int keep = out.size();
      if (classify(f) == KIND_OVERSIZE && int'(port_max_len[f.ingress]) < keep) keep = int'(port_max_len[f.ingress]);
      if (f.code_error && f.error_position < keep) keep = f.error_position;
      while (out.size() > keep) void'(out.pop_back());
      if (egress != HOST && f.stream >= 0)
        out = rtag_edit(out, streams[f.stream].rm_ports[egress], streams[f.stream].gen, f.gen_seq);
      return out;
    endfunction

    // a copy taken before the frame turned out bad leaves stomped, a copy still
    // queued is dropped, and the host port gets none
    function void predict_stomped(ol_frame f, bit [11:0] vid, int cls);
      bit [8:0] must, may;
      decide(f, vid, must, may, cls);
      for (int p = 0; p < NUM_LINE; p++) begin
        if (!must[p] && !may[p]) continue;
        sb.add(p, f, cls, 1, bad_bytes(f, p));
        sb.pending[p][sb.pending[p].size()-1].end_bad = 1;
      end
      if (trace)
        $display("model @%0d: bad frame %0d from %0d len %0d may leave stomped on %09b", cycle, f.id, f.ingress,
                 f.data.size(), must | may);
    endfunction

    // stream table hit, sequence generation and recovery of a classified frame
    function verdict_e stream_stage(ol_frame f, int kind, bit [11:0] vid);
      int s = -1;
      if (kind == KIND_RUNT) return VERDICT_DROP;
      frer.forced_out(f.ingress);
      if (f.ingress == HOST && f.directed != 0) return VERDICT_PASS;
      foreach (streams[i])
        if (s < 0 && streams[i].valid && streams[i].da == f.da() && streams[i].vid == vid) s = i;
      if (s < 0) return VERDICT_PASS;
      f.stream = s;
      if (streams[s].gen) f.gen_seq = int'(frer.gen_next[s]++);
      if (!streams[s].rcv) return VERDICT_PASS;
      return frer.decide(f, s, cycle);
    endfunction

    function void decide(ol_frame f, bit [11:0] vid, output bit [8:0] must, output bit [8:0] may, inout int cls);
      bit [47:0] da = f.da();
      bit [8:0] allow = allowed(f.ingress);
      bit [8:0] first, second;
      int state, port, alt_state, alt_port;
      must = 0;
      may = 0;
      if (f.ingress == HOST && f.directed != 0) begin
        must = f.directed & allow;
        return;
      end
      foreach (streams[i]) begin
        if (streams[i].valid && streams[i].da == da && streams[i].vid == vid) begin
          must = streams[i].bitmap & allow;
          cls = streams[i].cls;
          return;
        end
      end
      state = 0;
      alt_state = -1;
      if (!da[40]) state = fdb_lookup({vid, da}, port, alt_state, alt_port);
      first = state == 1 ? 9'(1) << port : 9'(port_flood[f.ingress]);
      first &= allow;
      if (alt_state < 0) begin
        must = first;
        return;
      end
      second = alt_state == 1 ? 9'(1) << alt_port : 9'(port_flood[f.ingress]);
      second &= allow;
      must = first & second;
      may = first ^ second;
    endfunction

    // called when the frame end is taken by the block
    function void frame_end(ol_frame f);
      int kind = classify(f);
      bit [11:0] vid;
      bit [2:0] pcp;
      if (f.discard || !port_ctrl[f.ingress][0]) begin
        rx_drop[f.ingress]++;
        return;
      end
      case (kind)
        KIND_GOOD: rx_frames[f.ingress]++;
        KIND_BADFCS: rx_fcs_err[f.ingress]++;
        KIND_RUNT: rx_runt[f.ingress]++;
        KIND_OVERSIZE: rx_oversize[f.ingress]++;
        KIND_CODEERR: rx_code_err[f.ingress]++;
        default: ;
      endcase
      frer.frame_end(f, kind == KIND_GOOD, cycle);
      if (kind != KIND_GOOD) return;
      frame_vid_pcp(f, vid, pcp);
      if (learn_pending.exists({vid, f.sa()}) && learn_pending[{vid, f.sa()}] == f.ingress)
        learn_pending.delete({vid, f.sa()});
      if (port_ctrl[f.ingress][5] && !f.data[6][0]) begin
        fdb_write({vid, f.sa()}, f.ingress, 0, 0);
        if (trace) $display("model @%0d: learn %012x vid %0d on %0d", cycle, f.sa(), vid, f.ingress);
      end
    endfunction
  endclass

  `include "ol_tb_model_cnt.svh"

  // per-port stimulus and configuration shared with the port models
  ol_frame talker_queue[NUM_LINE][$];
  ol_frame host_queue[$];
  int pcs_rate[NUM_LINE];
  int pcs_rx_phase[NUM_LINE];
  int pcs_tx_phase[NUM_LINE];
  bit pcs_link[NUM_LINE];
  bit pcs_rx_noise[NUM_LINE];
  bit talker_abort[NUM_LINE];
  longint host_last_accept;
  int talker_busy[NUM_PORTS];
  int host_gap_percent;
  int host_ready_percent = 100;
  int min_gap_seen[NUM_LINE] = '{default: 1000};
  longint tx_words[NUM_LINE];
  longint tx_frame_words[NUM_LINE][$];
  longint tx_frame_cycles[NUM_LINE][$];
  int rx_log_fd;

  ol_scoreboard sb;
  ol_model model;

  function automatic bit idle_inputs();
    for (int p = 0; p < NUM_LINE; p++) if (talker_queue[p].size() != 0 || talker_busy[p] != 0) return 0;
    return host_queue.size() == 0 && talker_busy[HOST] == 0;
  endfunction

  function automatic void log_ingress(ol_frame f);
    if (rx_log_fd != 0) $fdisplay(rx_log_fd, "%0d %0d %s", f.start_cycle, f.ingress, hex_string(f.data));
  endfunction

  `include "ol_tb_model_regs.svh"
endpackage
