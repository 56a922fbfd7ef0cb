`timescale 1ns / 1ps

package ol_tb_mm_pkg;
  import ol_tb_pkg::*;

  // smd and fragment count codes of ieee 802.3br
  localparam bit [7:0] SMD_E = 8'hD5;
  localparam bit [7:0] SMD_V = 8'h07;
  localparam bit [7:0] SMD_R = 8'h19;
  localparam bit [7:0] SMD_S[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam bit [7:0] SMD_C[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam bit [7:0] FRAG_COUNT[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

  // partner receive states
  localparam int RX_IDLE = 0;
  localparam int RX_HEADER = 1;
  localparam int RX_BODY = 2;

  // mpacket kinds
  localparam int MP_E = 0;
  localparam int MP_S = 1;
  localparam int MP_C = 2;
  localparam int MP_V = 3;
  localparam int MP_R = 4;
  localparam int MP_BAD = 5;

  // MAC merge registers, offsets from 0x0800 + 0x40*p
  localparam bit [7:0] MM_REG_CTRL = 8'h00;
  localparam bit [7:0] MM_REG_PRE_MASK = 8'h04;
  localparam bit [7:0] MM_REG_STATUS = 8'h08;
  localparam bit [7:0] MM_REG_ASSY_ERR = 8'h10;
  localparam bit [7:0] MM_REG_SMD_ERR = 8'h14;
  localparam bit [7:0] MM_REG_ASSY_OK = 8'h18;
  localparam bit [7:0] MM_REG_FRAG_RX = 8'h1C;
  localparam bit [7:0] MM_REG_FRAG_TX = 8'h20;
  localparam bit [7:0] MM_REG_HOLD = 8'h24;
  localparam bit [7:0] MM_REG_RX_DROP = 8'h28;
  localparam bit [7:0] MM_REG_TX_DROP = 8'h2C;
  localparam bit [7:0] MM_REG_TX_UNDERRUN = 8'h30;

  function automatic bit [15:0] mm_register(int port, bit [7:0] offset);
    return 16'h0800 + 16'(port * 'h40) + 16'(offset);
  endfunction

  // The standard XORs x15..x0 of the CRC with ones. Those are the last two
  // octets on the wire, bits 31:16 of the zlib-ordered value.
  localparam bit [31:0] MCRC_XOR_WIRE = 32'hFFFF0000;
  localparam bit [31:0] MCRC_XOR_FIRST = 32'h0000FFFF;

  // +mcrc_first_octets makes the partner use the other octet order, to look
  // past that difference when a design has it
  bit [31:0] mcrc_xor = MCRC_XOR_WIRE;

  function automatic bit [31:0] mcrc_value(bytes_t data, int first, int count);
    bytes_t part;
    for (int i = 0; i < count; i++) part.push_back(data[first+i]);
    return crc32(part, count) ^ mcrc_xor;
  endfunction

  function automatic string other_octets();
    return mcrc_xor == MCRC_XOR_WIRE ? "the first two octets inverted instead of the last two"
        : "the last two octets inverted instead of the first two";
  endfunction

  function automatic int min_fragment(int add_frag_size);
    return 64 * (1 + add_frag_size) - 4;
  endfunction

  // A frame is not preempted once fewer than 64 of its bytes, its FCS
  // included, remain (IEEE 802.3, clause 99), so a final fragment carries at
  // least 64 bytes after its fragment count.
  localparam int MIN_FINAL_FRAGMENT = 64;

  function automatic int smallest_split_frame(int add_frag_size);
    return min_fragment(add_frag_size) + MIN_FINAL_FRAGMENT;
  endfunction

  function automatic int frame_id_of(bytes_t data);
    int at = (data.size() >= 16 && data[12] == 8'h81 && data[13] == 8'h00) ? 18 : 14;
    if (data.size() < at + 4) return -1;
    return int'({data[at], data[at+1], data[at+2], data[at+3]});
  endfunction

  // a frame offered by the link partner, with its MAC merge handling
  class mm_frame;
    ol_frame frame;
    bit preemptable;
    longint start_at;
    // offsets of forced splits, in frame bytes before the split
    int splits[$];
    // fault injection by fragment index, -1 for none
    int bad_mcrc_fragment = -1;
    int bad_count_fragment = -1;
    int bad_frame_fragment = -1;
    int lost_fragment = -1;
    int pause_after_fragment = -1;
    // the switch is expected to forward it
    bit forward = 1;
    // held back until frame after has been put on the line whole, or with
    // after_mpackets nonzero, until that many of its mPackets have
    mm_frame after;
    int after_mpackets;
    // put on the line so far, with the lane positions of the start and of
    // the terminate of the last mPacket
    int mpackets_out;
    bit out_whole;
    longint start_position;
    longint end_position;
    // progress
    int fragments;
    bit aborted;
    bit done;
    longint first_start;
    longint last_end;

    function new(ol_frame f, bit is_preemptable);
      frame = f;
      preemptable = is_preemptable;
      start_at = 0;
      first_start = -1;
      last_end = -1;
      start_position = -1;
      end_position = -1;
    endfunction
  endclass

  // one mpacket seen from the switch
  typedef struct {
    int kind;
    int frame_count;
    int fragment_count;
    longint start_cycle;
    longint end_cycle;
    int bytes;
    bit final_fragment;
    bit error_end;
  } mpacket_t;

  // one frame passed to the listener
  typedef struct {
    bytes_t data;
    longint start_cycle;
    longint end_cycle;
    bit error_end;
    bit preemptable;
    int fragments;
    int id;
  } mm_delivery_t;

  // per-port switches of the partner
  bit mm_partner_on[NUM_LINE];
  bit mm_partner_active[NUM_LINE];
  bit mm_partner_respond[NUM_LINE] = '{default: 1};
  bit mm_partner_hold[NUM_LINE];
  bit mm_partner_auto[NUM_LINE] = '{default: 1};
  int mm_partner_add_frag[NUM_LINE];
  int mm_respond_pending[NUM_LINE];
  int mm_verify_pending[NUM_LINE];
  int mm_partner_frame_count[NUM_LINE];

  // what the switch is configured to do, for the receive checks
  int mm_switch_add_frag[NUM_LINE];
  bit mm_expect_express_only[NUM_LINE];

  mm_frame mm_tx_queue[NUM_LINE][$];

  // partner receive records
  mpacket_t mm_seen[NUM_LINE][$];
  mm_delivery_t mm_frames_seen[NUM_LINE][$];
  int mm_verify_seen[NUM_LINE];
  int mm_respond_seen[NUM_LINE];
  int mm_pre_seen[NUM_LINE];
  int mm_pre_bytes_now[NUM_LINE];
  bit mm_in_pre[NUM_LINE];

  function automatic void mm_send(mm_frame m);
    mm_tx_queue[m.frame.ingress].push_back(m);
    talker_busy[m.frame.ingress]++;
  endfunction

  // partner receive side of one port
  class mm_receiver;
    int port;
    int state;
    int header_count;
    bit [7:0] smd;
    bit continuation;
    bytes_t body;
    longint start_cycle;
    int gap;
    int deficit;
    bit seen_end;
    bit lane_warned;
    int last_frame_count;
    // open reassembly
    bit open;
    int open_frame_count;
    int expected_fragment;
    bytes_t assembly;
    int split_points[$];
    int fragment_lengths[$];
    longint assembly_start;

    function new(int p);
      port = p;
      state = RX_IDLE;
      last_frame_count = -1;
    endfunction

    function void fail(string msg);
      tb_error($sformatf("mm port %0d: %s", port, msg));
    endfunction

    function int smd_index(bit [7:0] value, bit [7:0] codes[4]);
      for (int i = 0; i < 4; i++) if (codes[i] == value) return i;
      return -1;
    endfunction

    function void record(int kind, int fc, int frag, bit final_fragment, bit error_end);
      mpacket_t m;
      m.kind = kind;
      m.frame_count = fc;
      m.fragment_count = frag;
      m.start_cycle = start_cycle;
      m.end_cycle = cycle;
      m.bytes = body.size();
      m.final_fragment = final_fragment;
      m.error_end = error_end;
      mm_seen[port].push_back(m);
    endfunction

    function void deliver(bytes_t data, longint start, bit error_end, bit preemptable, int fragments,
                          ref mm_delivery_t out[$]);
      mm_delivery_t d;
      d.data = data;
      d.start_cycle = start;
      d.end_cycle = cycle;
      d.error_end = error_end;
      d.preemptable = preemptable;
      d.fragments = fragments;
      d.id = frame_id_of(data);
      out.push_back(d);
      mm_frames_seen[port].push_back(d);
    endfunction

    bit order_reported;

    // An mCRC with the other two octets inverted is reported once and then
    // taken as an mCRC, so that the rest of the test still checks something.
    function int check_fragment(bytes_t data);
      int check = check_kind(data);
      if (check != 3) return check;
      if (!order_reported) fail({"mCRC has ", other_octets()});
      order_reported = 1;
      return 2;
    endfunction

    // 0 neither, 1 fcs, 2 mcrc, 3 mcrc with the other octet order
    function int check_kind(bytes_t data);
      int n = data.size();
      bit [31:0] c, seen;
      if (n < 5) return 0;
      c = crc32(data, n - 4);
      seen = {data[n-1], data[n-2], data[n-3], data[n-4]};
      if (seen == c) return 1;
      if (seen == (c ^ mcrc_xor)) return 2;
      if (seen == (c ^ (mcrc_xor ^ MCRC_XOR_WIRE ^ MCRC_XOR_FIRST))) return 3;
      return 0;
    endfunction

    function void close_assembly(bit error_end, ref mm_delivery_t out[$]);
      int total = assembly.size();
      int minimum = min_fragment(mm_switch_add_frag[port]);
      if (!error_end) begin
        foreach (fragment_lengths[i])
          if (fragment_lengths[i] < minimum)
            fail($sformatf("fragment %0d of a preempted frame holds %0d bytes, minimum %0d", i,
                           fragment_lengths[i], minimum));
        foreach (split_points[i])
          if (total - split_points[i] < MIN_FINAL_FRAGMENT)
            fail($sformatf("preempted after %0d bytes with %0d bytes of a %0d-byte frame left, at least %0d must remain",
                           split_points[i], total - split_points[i], total, MIN_FINAL_FRAGMENT));
        if (split_points.size() > 0 && total < smallest_split_frame(0))
          fail($sformatf("a %0d-byte frame was split, the smallest preemptable frame is %0d bytes", total,
                         smallest_split_frame(0)));
      end
      deliver(assembly, assembly_start, error_end, 1, split_points.size() + 1, out);
      open = 0;
      assembly.delete();
      split_points.delete();
      fragment_lengths.delete();
    endfunction

    int capture_fd;

    // every mpacket as it arrived, for the zlib check of its mCRC or FCS
    function void capture(bit error_end);
      if (capture_fd == 0) capture_fd = $fopen($sformatf("%s/mpk_tx_port%0d.txt", out_dir, port), "w");
      if (capture_fd != 0)
        $fdisplay(capture_fd, "%0d %02x %s %s", start_cycle, smd, error_end ? "err" : "end", hex_string(body));
    endfunction

    function void end_mpacket(bit error_end, ref mm_delivery_t out[$]);
      int index, check;
      capture(error_end);
      mm_in_pre[port] = 0;
      if (continuation) begin
        index = smd_index(smd, SMD_C);
        record(MP_C, index, -1, 0, error_end);
        mm_pre_seen[port]++;
        if (mm_expect_express_only[port]) fail("continuation mPacket while MAC merge must be inactive");
        if (body.size() < 1) begin
          fail("continuation without a fragment count");
          return;
        end
        if (!open) begin
          fail("continuation without an open frame");
          return;
        end
        if (index != open_frame_count)
          fail($sformatf("continuation with frame count %0d, open frame has %0d", index, open_frame_count));
        if (smd_index(body[0], FRAG_COUNT) != expected_fragment)
          fail($sformatf("fragment count code 0x%02x, expected count %0d", body[0], expected_fragment));
        mm_seen[port][$].fragment_count = smd_index(body[0], FRAG_COUNT);
        expected_fragment = (expected_fragment + 1) % 4;
        void'(body.pop_front());
        mm_seen[port][$].bytes = body.size();
        // the mCRC covers the fragment, the FCS the whole frame
        check = check_fragment(body);
        if (!error_end && check == 2) begin
          split_points.push_back(assembly.size() + body.size() - 4);
          fragment_lengths.push_back(body.size() - 4);
          for (int i = 0; i < body.size() - 4; i++) assembly.push_back(body[i]);
          return;
        end
        foreach (body[i]) assembly.push_back(body[i]);
        check = check_kind(assembly);
        if (error_end || check != 1) begin
          fail($sformatf("final fragment ends with %s", error_end ? "an error character" : "a bad frame FCS"));
          close_assembly(1, out);
          return;
        end
        mm_seen[port][$].final_fragment = 1;
        close_assembly(0, out);
        return;
      end

      if (smd == SMD_E) begin
        record(MP_E, -1, -1, 1, error_end);
        deliver(body, start_cycle, error_end, 0, 1, out);
        return;
      end

      if (smd == SMD_V || smd == SMD_R) begin
        record(smd == SMD_V ? MP_V : MP_R, -1, -1, 1, error_end);
        if (smd == SMD_V) mm_verify_seen[port]++;
        check = check_fragment(body);
        if (error_end || body.size() != 64 || check != 2) begin
          fail($sformatf("%s mPacket of %0d bytes with a bad mCRC or ending", smd == SMD_V ? "verify" : "respond",
                         body.size()));
          return;
        end
        for (int i = 0; i < 60; i++)
          if (body[i] != 0) begin
            fail("verify or respond mPacket with nonzero data");
            return;
          end
        if (smd == SMD_V) begin
          if (open) begin
            fail("verify mPacket while a preempted frame is open");
            close_assembly(1, out);
          end
          if (mm_partner_respond[port]) mm_respond_pending[port]++;
        end else mm_respond_seen[port]++;
        return;
      end

      index = smd_index(smd, SMD_S);
      if (index < 0) begin
        record(MP_BAD, -1, -1, 1, error_end);
        fail($sformatf("unknown SMD 0x%02x", smd));
        return;
      end
      record(MP_S, index, -1, 0, error_end);
      mm_pre_seen[port]++;
      if (mm_expect_express_only[port]) fail("SMD-S mPacket while MAC merge must be inactive");
      if (open) begin
        fail("SMD-S while the previous preempted frame is still open");
        close_assembly(1, out);
      end
      if (last_frame_count >= 0 && index != (last_frame_count + 1) % 4)
        fail($sformatf("SMD-S frame count %0d after %0d", index, last_frame_count));
      last_frame_count = index;
      check = check_fragment(body);
      assembly_start = start_cycle;
      if (check == 2) begin
        open = 1;
        open_frame_count = index;
        expected_fragment = 0;
        split_points.push_back(body.size() - 4);
        fragment_lengths.push_back(body.size() - 4);
        for (int i = 0; i < body.size() - 4; i++) assembly.push_back(body[i]);
        return;
      end
      mm_seen[port][$].final_fragment = 1;
      deliver(body, start_cycle, error_end, 1, 1, out);
    endfunction

    function void lane(int i, bit is_ctrl, bit [7:0] value, ref mm_delivery_t out[$]);
      case (state)
        RX_IDLE: begin
          if (is_ctrl && value == 8'hFB) begin
            if (i != 0 && i != 4 && !lane_warned) begin
              fail($sformatf("start in lane %0d", i));
              lane_warned = 1;
            end
            if (seen_end) begin
              if (gap < 9 + deficit)
                fail($sformatf("gap of %0d bytes with deficit %0d breaks the deficit idle count", gap, deficit));
              deficit = deficit + 12 - gap > 0 ? deficit + 12 - gap : 0;
            end
            state = RX_HEADER;
            header_count = 0;
            continuation = 0;
            start_cycle = cycle;
            body.delete();
          end else if (!is_ctrl || value != 8'h07) begin
            fail($sformatf("%s 0x%02x between mPackets", is_ctrl ? "control" : "data", value));
          end else gap++;
        end
        RX_HEADER: begin
          header_count++;
          if (is_ctrl) fail($sformatf("control 0x%02x in a preamble", value));
          if (header_count <= 5) begin
            if (value != 8'h55) fail($sformatf("preamble byte %0d is 0x%02x", header_count, value));
          end else if (header_count == 6) begin
            if (smd_index(value, SMD_C) >= 0) begin
              continuation = 1;
              smd = value;
              state = RX_BODY;
              body.delete();
            end else if (value != 8'h55) fail($sformatf("preamble byte 6 is 0x%02x", value));
          end else begin
            smd = value;
            state = RX_BODY;
            if (smd_index(value, SMD_S) >= 0) begin
              mm_in_pre[port] = 1;
              mm_pre_bytes_now[port] = 0;
            end
          end
          if (continuation && !mm_in_pre[port]) begin
            mm_in_pre[port] = 1;
            mm_pre_bytes_now[port] = 0;
          end
        end
        RX_BODY: begin
          if (!is_ctrl) begin
            body.push_back(value);
            if (mm_in_pre[port]) mm_pre_bytes_now[port] = continuation ? body.size() - 1 : body.size();
          end else if (value == 8'hFD || value == 8'hFE) begin
            seen_end = 1;
            gap = 1;
            state = RX_IDLE;
            end_mpacket(value == 8'hFE, out);
          end else fail($sformatf("control 0x%02x inside an mPacket", value));
        end
        default: ;
      endcase
    endfunction
  endclass

  mm_receiver mm_rx[NUM_LINE];

  function automatic void mm_rx_word(int port, bit [63:0] data, bit [7:0] ctrl, ref mm_delivery_t out[$]);
    out.delete();
    if (mm_rx[port] == null) mm_rx[port] = new(port);
    for (int i = 0; i < 8; i++) mm_rx[port].lane(i, ctrl[i], data[8*i+:8], out);
  endfunction

  function automatic void mm_clear_records(int port);
    mm_seen[port].delete();
    mm_frames_seen[port].delete();
    mm_verify_seen[port] = 0;
    mm_respond_seen[port] = 0;
    mm_pre_seen[port] = 0;
  endfunction

endpackage

module ol_tb_mm_tx #(
    parameter int PORT = 0
) (
    input  logic        clk,
    input  logic        rx_valid,
    input  logic        link_up,
    output logic [63:0] data,
    output logic [ 7:0] ctrl
);
  import ol_tb_pkg::*;
  import ol_tb_mm_pkg::*;

  typedef struct {
    bit is_ctrl;
    bit [7:0] value;
    mm_frame owner;
    bit first;
    bit last;
    bit corrupt;
  } lane_t;

  int capture_fd;
  bytes_t captured;
  bit [7:0] captured_smd;
  int captured_count;
  longint captured_start;

  lane_t lanes[$];
  longint position;
  longint next_start;
  int deficit;

  // preemptable frame under way or held
  mm_frame current;
  bit in_body;
  int offset;
  int fragment_start;
  int fragment_index;
  int frame_count;
  int current_count;
  bit current_started;

  function automatic void push(bit is_ctrl, bit [7:0] value, mm_frame owner = null, bit first = 0,
                               bit last = 0);
    lane_t l;
    l.is_ctrl = is_ctrl;
    l.value = value;
    l.owner = owner;
    l.first = first;
    l.last = last;
    l.corrupt = 0;
    lanes.push_back(l);
    position++;
  endfunction

  // deficit idle count after a terminate at lane position term
  function automatic void schedule_gap(longint term, int extra);
    longint earliest, down, up;
    earliest = term + 12 + extra;
    down = earliest & ~longint'(3);
    up = (earliest + 3) & ~longint'(3);
    if (deficit + (earliest - down) <= 3) begin
      deficit += int'(earliest - down);
      next_start = down;
    end else begin
      deficit -= int'(up - earliest);
      if (deficit < 0) deficit = 0;
      next_start = up;
    end
  endfunction

  function automatic void terminate(mm_frame owner, bit last, int extra = 0);
    longint term = position;
    push(1, 8'hFD, owner, 0, last);
    schedule_gap(term, extra);
  endfunction

  function automatic void preamble(mm_frame owner, bit first, int count);
    push(1, 8'hFB, owner, first);
    repeat (count) push(0, 8'h55, owner);
  endfunction

  function automatic void send_whole(mm_frame m);
    m.start_position = position;
    preamble(m, 1, 6);
    push(0, SMD_E, m);
    foreach (m.frame.data[i]) push(0, m.frame.data[i], m);
    m.end_position = position;
    terminate(m, 1, m.frame.extra_gap);
    m.mpackets_out = 1;
    m.out_whole = 1;
  endfunction

  function automatic void send_check_mpacket(bit [7:0] code);
    bytes_t zeros;
    bit [31:0] c;
    repeat (60) zeros.push_back(8'h00);
    c = mcrc_value(zeros, 0, 60);
    preamble(null, 0, 6);
    push(0, code);
    foreach (zeros[i]) push(0, zeros[i]);
    for (int i = 0; i < 4; i++) push(0, c[8*i+:8]);
    terminate(null, 0);
  endfunction

  function automatic bit held_back(mm_frame m);
    if (m.after == null) return 0;
    if (m.after_mpackets == 0) return !m.after.out_whole;
    return m.after.mpackets_out < m.after_mpackets;
  endfunction

  function automatic bit express_ready();
    for (int i = 0; i < mm_tx_queue[PORT].size(); i++)
      if (!mm_tx_queue[PORT][i].preemptable)
        return mm_tx_queue[PORT][i].start_at <= longint'(cycle) && !held_back(mm_tx_queue[PORT][i]);
    return 0;
  endfunction

  function automatic int first_of_kind(bit preemptable);
    for (int i = 0; i < mm_tx_queue[PORT].size(); i++) if (mm_tx_queue[PORT][i].preemptable == preemptable) return i;
    return -1;
  endfunction

  function automatic bit forced_split(int at);
    foreach (current.splits[i]) if (current.splits[i] == at) return 1;
    return 0;
  endfunction

  function automatic int next_split(int after);
    int best = current.frame.data.size();
    foreach (current.splits[i]) if (current.splits[i] > after && current.splits[i] < best) best = current.splits[i];
    return best;
  endfunction

  // frame done at generation time when its last fragments are lost
  function automatic void finish_silently(mm_frame m);
    m.done = 1;
    m.out_whole = 1;
    talker_busy[PORT]--;
  endfunction

  // start the fragment fragment_index of current at offset
  function automatic void start_fragment();
    int n = current.frame.data.size();
    if (fragment_index == 0) begin
      current_count = frame_count;
      current_started = 0;
      frame_count = (frame_count + 1) % 4;
    end
    while (fragment_index == current.lost_fragment) begin
      offset = next_split(offset);
      fragment_index++;
      if (offset >= n) begin
        finish_silently(current);
        current = null;
        return;
      end
    end
    if (fragment_index == 0) begin
      current.start_position = position;
      preamble(current, 1, 6);
      push(0, SMD_S[current_count], current);
    end else begin
      int count = (fragment_index - 1) % 4;
      int frame = current_count;
      if (fragment_index == current.bad_count_fragment) count = (count + 2) % 4;
      if (fragment_index == current.bad_frame_fragment) frame = (frame + 2) % 4;
      preamble(current, !current_started, 5);
      push(0, SMD_C[frame], current);
      push(0, FRAG_COUNT[count], current);
    end
    fragment_start = offset;
    current_started = 1;
    in_body = 1;
  endfunction

  function automatic void end_fragment(bit final_fragment);
    mm_frame m = current;
    if (!final_fragment) begin
      bit [31:0] c = mcrc_value(m.frame.data, fragment_start, offset - fragment_start);
      if (fragment_index == m.bad_mcrc_fragment) c = c ^ 32'h0000_0100;
      for (int i = 0; i < 4; i++) push(0, c[8*i+:8], m);
    end
    if (final_fragment) m.end_position = position;
    terminate(m, final_fragment, final_fragment ? m.frame.extra_gap : 0);
    m.mpackets_out++;
    if (final_fragment) m.out_whole = 1;
    if (m.bad_mcrc_fragment >= 0 || m.bad_count_fragment >= 0 || m.bad_frame_fragment >= 0 || m.lost_fragment >= 0)
      lanes[$].corrupt = 1;
    in_body = 0;
    if (fragment_index == m.pause_after_fragment) mm_partner_hold[PORT] = 1;
    fragment_index++;
    if (final_fragment) current = null;
  endfunction

  function automatic bit want_split();
    int n = current.frame.data.size();
    bit legal;
    if (offset == fragment_start) return 0;
    if (forced_split(offset)) return 1;
    if (!mm_partner_auto[PORT]) return 0;
    legal = offset - fragment_start >= min_fragment(mm_partner_add_frag[PORT]) && n - offset >= MIN_FINAL_FRAGMENT;
    return legal && (mm_partner_hold[PORT] || express_ready());
  endfunction

  function automatic void step();
    int index;
    if (in_body) begin
      if (offset == current.frame.data.size()) begin
        end_fragment(1);
        return;
      end
      if (want_split()) begin
        end_fragment(0);
        return;
      end
      push(0, current.frame.data[offset], current);
      offset++;
      return;
    end

    if (position % 4 != 0 || position < next_start || !link_up) begin
      push(1, 8'h07);
      return;
    end

    index = first_of_kind(0);
    if (index >= 0 && express_ready()) begin
      mm_frame m = mm_tx_queue[PORT][index];
      mm_tx_queue[PORT].delete(index);
      send_whole(m);
      return;
    end
    if (mm_respond_pending[PORT] > 0) begin
      mm_respond_pending[PORT]--;
      send_check_mpacket(SMD_R);
      return;
    end
    if (mm_verify_pending[PORT] > 0) begin
      mm_verify_pending[PORT]--;
      send_check_mpacket(SMD_V);
      return;
    end
    if (current != null && !mm_partner_hold[PORT]) begin
      start_fragment();
      if (current == null) push(1, 8'h07);
      return;
    end
    index = first_of_kind(1);
    if (current == null && index >= 0 && !mm_partner_hold[PORT] && !held_back(mm_tx_queue[PORT][index])) begin
      mm_frame m = mm_tx_queue[PORT][index];
      mm_tx_queue[PORT].delete(index);
      if (!mm_partner_active[PORT]) begin
        send_whole(m);
        return;
      end
      current = m;
      offset = 0;
      fragment_index = 0;
      start_fragment();
      if (current == null) push(1, 8'h07);
      return;
    end
    push(1, 8'h07);
  endfunction

  // the link went down: the partner drops its preemptable frame
  function automatic void link_lost();
    if (current == null) return;
    if (in_body) begin
      push(1, 8'hFE, current);
      schedule_gap(position - 1, 0);
    end
    current.aborted = 1;
    current.done = 1;
    current.out_whole = 1;
    talker_busy[PORT]--;
    current = null;
    in_body = 0;
  endfunction

  function automatic void fill_word();
    if (!link_up && current != null) link_lost();
    while (lanes.size() < 8) step();
  endfunction

  function automatic void present();
    fill_word();
    for (int i = 0; i < 8; i++) begin
      data[8*i+:8] <= lanes[i].value;
      ctrl[i] <= lanes[i].is_ctrl;
    end
  endfunction

  // mpackets as sent, marked bad where a fault was put in
  function automatic void capture(lane_t l);
    if (l.is_ctrl && l.value == 8'hFB) begin
      captured.delete();
      captured_count = 0;
      captured_start = cycle;
      return;
    end
    if (captured_count < 0) return;
    captured_count++;
    if (captured_count < 6) return;
    // byte 6 is the SMD-C of a continuation, else byte 7 is the SMD
    if (captured_count == 6 || (captured_count == 7 && captured_smd == 8'h55)) begin
      captured_smd = l.value;
      return;
    end
    if (!l.is_ctrl) begin
      captured.push_back(l.value);
      return;
    end
    if (capture_fd == 0) capture_fd = $fopen($sformatf("%s/mpk_rx_port%0d.txt", out_dir, PORT), "w");
    if (capture_fd != 0)
      $fdisplay(capture_fd, "%0d %02x %s %s", captured_start, captured_smd, l.corrupt ? "bad" : l.value == 8'hFE ? "err" : "end",
                hex_string(captured));
    captured_count = -1;
  endfunction

  function automatic void consume();
    lane_t l;
    for (int i = 0; i < 8; i++) begin
      l = lanes.pop_front();
      capture(l);
      if (l.owner == null) continue;
      if (l.first) begin
        l.owner.first_start = cycle;
        l.owner.frame.start_cycle = cycle;
        log_ingress(l.owner.frame);
        if (l.owner.forward) model.frame_start(l.owner.frame);
        note_progress();
      end
      if (l.last) begin
        l.owner.last_end = cycle;
        l.owner.frame.end_cycle = cycle;
        if (l.owner.forward) begin
          model.frame_end(l.owner.frame);
          sb.frame_ended(l.owner.frame);
        end
        l.owner.done = 1;
        talker_busy[PORT]--;
        note_progress();
      end
    end
  endfunction

  initial begin
    data = {8{8'h07}};
    ctrl = 8'hFF;
    position = 0;
    next_start = 0;
    deficit = 0;
    frame_count = 0;
    captured_count = -1;
  end

  always @(posedge clk) begin
    if (rx_valid && lanes.size() >= 8) consume();
    if (rx_valid || lanes.size() < 8) present();
  end
endmodule
