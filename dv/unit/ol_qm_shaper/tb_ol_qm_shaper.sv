`include "ol_defs.vh"

module tb_ol_qm_shaper;

  localparam int SQS = `OL_SQS;
  localparam int SQ_W = `OL_SQ_W;
  localparam int CHG_W = `OL_CHG_W;
  localparam int SHP_W = `OL_SHP_W;
  localparam int CREDIT_W = `OL_CREDIT_W;
  localparam int SQ_BASE = `OL_CLASSES;
  localparam longint UNIT = 64'd1 << `OL_CREDIT_FRAC;
  localparam int OVERHEAD = `OL_CHG_OVERHEAD;
  localparam int CLOCK_PERIOD = 2;

  localparam int DUE_W = `OL_LEN_W + 1;

  // port timing as in ol_qm_port: a queue is taken in the cycle after its
  // selection, its descriptor is read three cycles later, and the next
  // selection comes no sooner than six cycles after the last one
  localparam int RESP_DELAY = 3;
  localparam int BUSY_CYCLES = 6;
  localparam int READ_DELAY = 8;
  localparam int RANDOM_ROOM = 4;

  // The rate phases' channel holds one descriptor beside the frame on the
  // line, so it selects its next frame while the current one is leaving.
  localparam int RATE_ROOM = 1;

  // best-effort frames of the rate phases come from a class queue of a lower
  // class than the stream queues
  localparam int BE_QUEUE = 0;
  localparam int BE = -1;

  // 10 Gb/s at 533 MHz is 1250/533 bytes a cycle
  localparam int WIRE_NUM = 1250;
  localparam int WIRE_DEN = 533;
  localparam real LINE_BYTES = 1250.0 / 533.0;

  localparam int RANDOM_CYCLES = 150000;
  localparam int RATE_FRAMES = 10000;
  localparam int WARM_FRAMES = 100;
  localparam int RATE_STREAMS = 6;
  localparam int BURST_SQ = RATE_STREAMS;
  localparam int SOLO_LEN = 64;
  localparam real SOLO_LOAD = 0.75;
  localparam real RATE_TOLERANCE = 0.005;
  localparam int STALL_LIMIT = 40000000;

  typedef struct {
    longint slope;
    longint hi;
    longint lo;
    bit en;
  } params_t;

  // len is the bytes sent before the overhead, due the charge the port
  // expects from the descriptor, and a cut-through copy has no due
  typedef struct {
    int sq;
    int len;
    int due;
    bit cut;
    int ready_at;
  } frame_t;

  typedef struct {
    bit write;
    int sq;
    logic [`OL_SHP_W-1:0] cfg;
  } command_t;

  typedef struct {
    bit active;
    int sq;
    int left;
    int gap;
    int hold;
    int budget;
    int last_queue;
  } channel_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic link_up = 1'b1;
  logic [2*CHG_W-1:0] charge = '0;
  logic [SQS-1:0] queued = '0;
  logic take_valid = 1'b0;
  logic drain_valid = 1'b0;
  logic [SQS-1:0] deq_hot = '0;
  logic read_valid = 1'b0;
  logic read_cut = 1'b0;
  logic [DUE_W-1:0] read_due = '0;
  logic cmd_valid = 1'b0;
  logic cmd_write = 1'b0;
  logic [SQ_W-1:0] cmd_sq = '0;
  logic [SHP_W-1:0] cmd_cfg = '0;
  logic [SHP_W-1:0] rsp_cfg;
  logic [CREDIT_W-1:0] rsp_credit;
  logic [SQS-1:0] eligible;
  logic [SQS-1:0] waiting;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  ol_qm_shaper dut (
      .clk        (clk),
      .rst        (rst),
      .link_up    (link_up),
      .charge     (charge),
      .queued     (queued),
      .take_valid (take_valid),
      .drain_valid(drain_valid),
      .deq_hot    (deq_hot),
      .read_valid (read_valid),
      .read_cut   (read_cut),
      .read_due   (read_due),
      .cmd_valid  (cmd_valid),
      .cmd_write  (cmd_write),
      .cmd_sq     (cmd_sq),
      .cmd_cfg    (cmd_cfg),
      .rsp_cfg    (rsp_cfg),
      .rsp_credit (rsp_credit),
      .eligible   (eligible),
      .waiting    (waiting)
  );

  int errors = 0;
  int cycle = 0;
  bit rate_phase = 1'b0;
  bit progress = 1'b0;

  function automatic void fail(string text);
    errors++;
    $error("tb_ol_qm_shaper: cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "tb_ol_qm_shaper: FAIL, too many errors");
  endfunction

  function automatic logic [SHP_W-1:0] pack(params_t p);
    logic [SHP_W-1:0] cfg = '0;
    cfg[`OL_SHP_SLOPE] = p.slope[31:0];
    cfg[`OL_SHP_HI] = p.hi[31:0];
    cfg[`OL_SHP_LO] = p.lo[31:0];
    cfg[`OL_SHP_EN] = p.en;
    return cfg;
  endfunction

  // Reference model of the credit and selection rules, one update per cycle
  // of inputs. The credit, the charge due and the cut-through mark are seen
  // in the second cycle after their inputs. Due is in whole bytes.
  params_t params[SQS];
  longint credit[SQS];
  longint credit_shown[SQS];
  int outstanding[SQS];
  longint due[SQS];
  longint due_shown[SQS];
  bit cut[SQS];
  bit cut_shown[SQS];
  bit fetch_shown[SQS];
  bit read_last[SQS];
  bit eligible_expected[SQS];
  bit waiting_expected[SQS];
  bit expect_valid = 1'b0;
  int checks_eligible = 0;
  int checks_waiting = 0;

  function automatic longint report_bytes(int sq);
    longint total = 0;
    for (int ch = 0; ch < 2; ch++) begin
      automatic logic [CHG_W-1:0] report = charge[ch*CHG_W+:CHG_W];
      if (int'(report[`OL_CHG_QUEUE]) == SQ_BASE + sq) total += report[`OL_CHG_BYTES];
    end
    return total;
  endfunction

  function automatic bit report_held(int sq);
    for (int ch = 0; ch < 2; ch++) begin
      automatic logic [CHG_W-1:0] report = charge[ch*CHG_W+:CHG_W];
      if (int'(report[`OL_CHG_QUEUE]) == SQ_BASE + sq && report[`OL_CHG_BUSY] &&
          report[`OL_CHG_HELD])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int report_dones(int sq);
    int n = 0;
    for (int ch = 0; ch < 2; ch++) begin
      automatic logic [CHG_W-1:0] report = charge[ch*CHG_W+:CHG_W];
      if (int'(report[`OL_CHG_QUEUE]) == SQ_BASE + sq && report[`OL_CHG_DONE]) n++;
    end
    return n;
  endfunction

  function automatic bit enabling(int sq);
    return cmd_valid && cmd_write && int'(cmd_sq) == sq && cmd_cfg[`OL_SHP_EN];
  endfunction

  function automatic void model_reset();
    for (int sq = 0; sq < SQS; sq++) begin
      params[sq] = '{slope: 0, hi: 0, lo: 0, en: 1'b0};
      credit[sq] = 0;
      credit_shown[sq] = 0;
      outstanding[sq] = 0;
      due[sq] = 0;
      due_shown[sq] = 0;
      cut[sq] = 1'b0;
      cut_shown[sq] = 1'b0;
      fetch_shown[sq] = 1'b0;
      read_last[sq] = 1'b0;
    end
    expect_valid = 1'b0;
  endfunction

  // Eligibility and waiting of the next cycle, from the state seen in this
  // one: whole bytes of credit against the charge due, no descriptor being
  // read and no cut-through copy out.
  function automatic void model_select();
    for (int sq = 0; sq < SQS; sq++) begin
      automatic
      bit
      ready = !fetch_shown[sq] && !cut_shown[sq] &&
          (credit_shown[sq] >>> `OL_CREDIT_FRAC) >= due_shown[sq];
      eligible_expected[sq] = !enabling(sq) && (!params[sq].en || ready);
      waiting_expected[sq]  = !enabling(sq) && params[sq].en && !ready && credit_shown[sq] >= 0;
    end
    expect_valid = 1'b1;
  endfunction

  function automatic void check_select();
    if (!expect_valid) return;
    for (int sq = 0; sq < SQS; sq++) begin
      automatic bit expected = eligible_expected[sq] && !enabling(sq);
      if (eligible[sq] !== expected)
        fail($sformatf(
             "stream queue %0d eligible %b, model %b (credit %0d, due %0d)",
             sq,
             eligible[sq],
             expected,
             credit_shown[sq],
             due_shown[sq]
             ));
      if (waiting[sq] !== waiting_expected[sq])
        fail($sformatf(
             "stream queue %0d waiting %b, model %b (credit %0d, due %0d)",
             sq,
             waiting[sq],
             waiting_expected[sq],
             credit_shown[sq],
             due_shown[sq]
             ));
      if (params[sq].en && !expected) checks_eligible++;
      if (waiting[sq]) checks_waiting++;
    end
  endfunction

  // A write replaces the limits and en for the update of its own cycle, and
  // the slope from the next cycle on.
  function automatic void model_step();
    longint slope[SQS];
    for (int sq = 0; sq < SQS; sq++) slope[sq] = params[sq].slope;
    if (cmd_valid && cmd_write) begin
      params[cmd_sq].slope = longint'(cmd_cfg[`OL_SHP_SLOPE]);
      params[cmd_sq].hi = longint'($signed(cmd_cfg[`OL_SHP_HI]));
      params[cmd_sq].lo = longint'($signed(cmd_cfg[`OL_SHP_LO]));
      params[cmd_sq].en = cmd_cfg[`OL_SHP_EN];
    end
    for (int sq = 0; sq < SQS; sq++) begin
      automatic bit taking = take_valid && deq_hot[sq];
      automatic bit reading = read_valid && deq_hot[sq];
      automatic bit draining = drain_valid && deq_hot[sq];
      automatic bit backlogged = queued[sq] || outstanding[sq] > 0;
      automatic bit stalled = !link_up || report_held(sq);
      automatic longint bytes = report_bytes(sq);
      automatic longint c = credit[sq];
      credit_shown[sq] = c;
      if (!params[sq].en) begin
        c = 0;
      end else begin
        if (!stalled) begin
          if (backlogged) c += slope[sq];
          else if (c > 0) c = 0;
          else c = (c + slope[sq] > 0) ? 0 : c + slope[sq];
        end
        c -= bytes * UNIT;
        if (c > params[sq].hi) c = params[sq].hi;
        if (c < params[sq].lo) c = params[sq].lo;
      end
      credit[sq] = c;
      outstanding[sq] += int'(taking) - int'(draining) - report_dones(sq);

      // charge due: reports take off what they charge, a rest is dropped
      // once nothing is outstanding, and a read adds its frame
      due_shown[sq] = due[sq];
      cut_shown[sq] = cut[sq];
      if (outstanding[sq] == 0 || due[sq] < bytes) due[sq] = 0;
      else due[sq] -= bytes;
      if (reading && !draining && !read_cut) due[sq] += longint'(read_due);
      if (reading && !draining && read_cut) cut[sq] = 1'b1;
      else if (outstanding[sq] == 0) cut[sq] = 1'b0;

      // a take marks a read in the next cycle, a read clears it a cycle late
      if (taking) fetch_shown[sq] = 1'b1;
      else if (read_last[sq]) fetch_shown[sq] = 1'b0;
      read_last[sq] = reading;
    end
  endfunction

  // the credit register shows an update two cycles after its inputs
  function automatic void check_credit();
    for (int sq = 0; sq < SQS; sq++) begin
      automatic longint seen = longint'($signed(dut.credit_all[sq*CREDIT_W+:CREDIT_W]));
      if (seen != credit_shown[sq])
        fail($sformatf("stream queue %0d credit %0d, model %0d", sq, seen, credit_shown[sq]));
    end
  endfunction

  // read responses, two cycles after the command
  logic [1:0] read_pipe = '0;
  params_t read_params[2];
  longint read_credit[2];
  int reads_checked = 0;

  function automatic void check_read();
    if (read_pipe[1]) begin
      if (rsp_cfg !== pack(read_params[1]))
        fail($sformatf("read parameters %h, expected %h", rsp_cfg, pack(read_params[1])));
      if (longint'($signed(rsp_credit)) != read_credit[1])
        fail($sformatf("read credit %0d, expected %0d", $signed(rsp_credit), read_credit[1]));
      reads_checked++;
    end
  endfunction

  // port model: queues, selection, descriptor reads
  frame_t waiting_frames[SQS][$];
  logic [SQS-1:0] request = '0;
  logic [SQS-1:0] holding = '0;
  logic [SQS-1:0] blocked = '0;
  int busy = 0;
  int room = RANDOM_ROOM;
  int served_at[SQS];
  int selected = -1;
  bit select_valid = 1'b0;
  int taken_sq[RESP_DELAY+1];
  bit taken_valid[RESP_DELAY+1];
  frame_t reads[$];
  int drain_percent = 0;
  int cut_percent = 0;
  int short_percent = 0;
  bit best_effort = 1'b0;
  int held_back = 0;

  // transmitter model, two channels on one 10 Gb/s line in the rate phases
  channel_t channels[2];
  frame_t channel_fifo[2][$];
  bit random_bytes = 1'b1;
  int hold_percent = 0;
  int abort_percent = 0;

  // rate and burst measurement
  longint charged_bytes[SQS];
  int done_frames[SQS];
  longint start_bytes[SQS];
  int start_cycle[SQS];
  longint end_bytes[SQS];
  int end_cycle[SQS];
  real burst_floor[SQS];
  real burst_peak[SQS];
  int be_frames = 0;
  longint be_bytes = 0;
  int phase_start = 0;

  function automatic void world_reset();
    for (int sq = 0; sq < SQS; sq++) begin
      waiting_frames[sq].delete();
      served_at[sq] = -SQS + sq;
      charged_bytes[sq] = 0;
      done_frames[sq] = 0;
      start_cycle[sq] = -1;
      end_cycle[sq] = -1;
      burst_floor[sq] = 0.0;
      burst_peak[sq] = 0.0;
    end
    for (int k = 0; k <= RESP_DELAY; k++) taken_valid[k] = 1'b0;
    reads.delete();
    for (int ch = 0; ch < 2; ch++) begin
      channels[ch].active = 1'b0;
      channels[ch].gap = 0;
      channels[ch].hold = 0;
      channels[ch].budget = 0;
      channels[ch].last_queue = 0;
      channel_fifo[ch].delete();
    end
    request = '0;
    holding = '0;
    busy = 0;
    selected = -1;
    select_valid = 1'b0;
    read_pipe = '0;
    be_frames = 0;
    be_bytes = 0;
    held_back = 0;
  endfunction

  // one channel of the transmitter for the next cycle
  function automatic logic [CHG_W-1:0] channel_step(int ch);
    logic [CHG_W-1:0] report = '0;
    int avail;
    int bytes = 0;
    bit done = 1'b0;
    report[`OL_CHG_QUEUE] = channels[ch].last_queue[`OL_QUEUE_W-1:0];
    if (!channels[ch].active && channels[ch].gap == 0 && channel_fifo[ch].size() != 0 &&
        channel_fifo[ch][0].ready_at <= cycle) begin
      automatic frame_t f = channel_fifo[ch].pop_front();
      channels[ch].active = 1'b1;
      channels[ch].sq = f.sq;
      channels[ch].left = f.len;
      channels[ch].last_queue = f.sq == BE ? BE_QUEUE : SQ_BASE + f.sq;
    end
    if (random_bytes) begin
      avail = $urandom_range(0, 8);
      channels[ch].gap = 0;
    end else begin
      channels[ch].budget += WIRE_NUM;
      avail = channels[ch].budget / WIRE_DEN;
      if (channels[ch].gap > 0) begin
        automatic int used = avail < channels[ch].gap ? avail : channels[ch].gap;
        channels[ch].gap -= used;
        avail -= used;
        channels[ch].budget -= used * WIRE_DEN;
      end
    end
    if (channels[ch].active) begin
      report[`OL_CHG_BUSY]  = 1'b1;
      report[`OL_CHG_QUEUE] = channels[ch].last_queue[`OL_QUEUE_W-1:0];
      if (channels[ch].hold == 0 && $urandom_range(0, 999) < hold_percent * 10)
        channels[ch].hold = $urandom_range(1, 40);
      if (!link_up) begin
        avail = 0;
        if ($urandom_range(0, 99) < abort_percent) channels[ch].left = 0;
      end
      if (channels[ch].hold > 0) begin
        channels[ch].hold--;
        report[`OL_CHG_HELD] = 1'b1;
      end else begin
        bytes = avail < channels[ch].left ? avail : channels[ch].left;
        channels[ch].left -= bytes;
        if (!random_bytes) channels[ch].budget -= bytes * WIRE_DEN;
        if (channels[ch].left == 0) begin
          done = 1'b1;
          channels[ch].active = 1'b0;
          channels[ch].gap = OVERHEAD;
          if (channels[ch].sq == BE) be_frames++;
        end
      end
    end
    if (!channels[ch].active && channels[ch].gap == 0 && !random_bytes) channels[ch].budget = 0;
    if (channels[ch].sq == BE) be_bytes += bytes + (done ? OVERHEAD : 0);
    report[`OL_CHG_DONE]  = done;
    report[`OL_CHG_BYTES] = bytes + (done ? OVERHEAD : 0);
    return report;
  endfunction

  // frames selected and not yet on the line
  function automatic int frames_ahead();
    int n = reads.size() + channel_fifo[0].size() + channel_fifo[1].size();
    for (int k = 0; k <= RESP_DELAY; k++) n += int'(taken_valid[k]);
    return n + int'(select_valid);
  endfunction

  function automatic frame_t best_effort_frame();
    frame_t f;
    f.sq = BE;
    f.len = $urandom_range(64, 1522);
    f.due = f.len + OVERHEAD;
    f.cut = 1'b0;
    f.ready_at = 0;
    return f;
  endfunction

  // next cycle of every input
  function automatic void world_step();
    logic [2*CHG_W-1:0] next_charge;
    bit next_read = 1'b0;
    bit next_drain = 1'b0;
    bit next_cut = 1'b0;
    logic [DUE_W-1:0] next_due = '0;
    int choices[$];
    int top;

    // take of the queue selected last cycle, and the descriptor read three
    // cycles after a take
    for (int k = RESP_DELAY; k > 0; k--) begin
      taken_valid[k] = taken_valid[k-1];
      taken_sq[k] = taken_sq[k-1];
    end
    taken_valid[0] = select_valid;
    taken_sq[0] = selected;
    take_valid <= select_valid && selected != BE;
    if (select_valid && selected != BE) deq_hot <= SQS'(1) << selected;
    if (taken_valid[RESP_DELAY] && taken_sq[RESP_DELAY] == BE) begin
      automatic frame_t f = best_effort_frame();
      f.ready_at = cycle + READ_DELAY;
      reads.push_back(f);
    end else if (taken_valid[RESP_DELAY]) begin
      automatic int sq = taken_sq[RESP_DELAY];
      automatic frame_t f = waiting_frames[sq].pop_front();
      next_read = 1'b1;
      next_cut  = f.cut;
      next_due  = f.due[DUE_W-1:0];
      if ($urandom_range(0, 99) < drain_percent) begin
        next_drain = 1'b1;
      end else begin
        f.ready_at = cycle + READ_DELAY;
        reads.push_back(f);
      end
    end
    read_valid <= next_read;
    read_cut <= next_cut;
    read_due <= next_due;
    drain_valid <= next_drain;
    while (reads.size() != 0 && reads[0].ready_at <= cycle) begin
      automatic frame_t f = reads.pop_front();
      automatic int ch = (rate_phase || f.sq == BE) ? 0 : $urandom_range(0, 1);
      channel_fifo[ch].push_back(f);
    end

    // Selection of the next cycle from this cycle's outputs, as the class
    // selector registers them. In the rate phases every stream queue is of
    // one class above the best-effort frames: an eligible queue is served
    // least recently served first, a waiting one holds best effort back,
    // and best effort goes only when no stream queue is eligible or waits.
    // The random phase picks any eligible queue.
    for (int sq = 0; sq < SQS; sq++) begin
      request[sq] = eligible[sq] && queued[sq] && !blocked[sq];
      holding[sq] = waiting[sq] && queued[sq] && !blocked[sq];
    end
    selected = -1;
    select_valid = 1'b0;
    if (busy > 0) busy--;
    if (busy == 0 && link_up && frames_ahead() < room) begin
      for (int sq = 0; sq < SQS; sq++) if (request[sq]) choices.push_back(sq);
      if (choices.size() != 0) begin
        if (rate_phase) begin
          top = choices[0];
          foreach (choices[i]) if (served_at[choices[i]] < served_at[top]) top = choices[i];
        end else begin
          top = choices[$urandom_range(0, choices.size()-1)];
        end
        selected = top;
        select_valid = 1'b1;
        served_at[selected] = cycle;
      end else if (best_effort && holding != 0) begin
        held_back++;
      end else if (best_effort) begin
        selected = BE;
        select_valid = 1'b1;
      end
      if (select_valid) busy = BUSY_CYCLES + (rate_phase ? 0 : $urandom_range(0, 3));
    end

    // queue contents after this cycle's descriptor read
    for (int sq = 0; sq < SQS; sq++) queued[sq] <= waiting_frames[sq].size() > 0;

    for (int ch = 0; ch < 2; ch++) next_charge[ch*CHG_W+:CHG_W] = channel_step(ch);
    charge <= next_charge;
  endfunction

  // measurement of the charges seen in a cycle
  function automatic void measure();
    for (int sq = 0; sq < SQS; sq++) begin
      automatic longint bytes = report_bytes(sq);
      automatic int dones = report_dones(sq);
      charged_bytes[sq] += bytes;
      done_frames[sq] += dones;
      if (dones != 0 && done_frames[sq] == WARM_FRAMES) begin
        start_bytes[sq] = charged_bytes[sq];
        start_cycle[sq] = cycle;
      end
      if (dones != 0 && done_frames[sq] == WARM_FRAMES + RATE_FRAMES) begin
        end_bytes[sq] = charged_bytes[sq];
        end_cycle[sq] = cycle;
      end
      // the excess of bytes charged over the idle slope's share, since the
      // lowest point so far, bounds every burst
      if (params[sq].en && start_cycle[sq] >= 0) begin
        automatic
        real
        excess = real'(charged_bytes[sq]) - real'(params[sq].slope) * real'(cycle) / real'(UNIT);
        if (excess < burst_floor[sq] || start_cycle[sq] == cycle) burst_floor[sq] = excess;
        if (excess - burst_floor[sq] > burst_peak[sq]) burst_peak[sq] = excess - burst_floor[sq];
      end
    end
  endfunction

  bit running = 1'b0;

  always @(posedge clk) begin
    if (running) begin
      check_credit();
      check_select();
      check_read();
      measure();
      model_select();
      model_step();
      read_pipe = {read_pipe[0], cmd_valid};
      read_params[1] = read_params[0];
      read_credit[1] = read_credit[0];
      if (cmd_valid) begin
        read_params[0] = params[cmd_sq];
        read_credit[0] = credit_shown[cmd_sq];
      end
      world_step();
      cycle++;
    end
  end

  // Commands are driven on the falling edge from a queue, one a cycle. A
  // command issued from the stimulus right after a rising edge would meet
  // the release of the one before it in the same time step, and Verilator
  // commits those two writes of a waiting process in loop order rather than
  // execution order, which lost every command but the first of a loop.
  command_t commands[$];
  int commands_queued = 0;
  int commands_driven = 0;

  always @(negedge clk) begin
    if (commands.size() != 0) begin
      automatic command_t next = commands.pop_front();
      cmd_valid = 1'b1;
      cmd_write = next.write;
      cmd_sq = next.sq[SQ_W-1:0];
      cmd_cfg = next.cfg;
      commands_driven++;
    end else begin
      cmd_valid = 1'b0;
    end
  end

  // returns after the rising edge that takes the command
  task automatic command(bit write, int sq, params_t p);
    int ticket = commands_queued;
    commands.push_back('{write: write, sq: sq, cfg: pack(p)});
    commands_queued++;
    do @(posedge clk); while (commands_driven <= ticket);
  endtask

  function automatic params_t random_params();
    params_t p;
    case ($urandom_range(
        0, 3
    ))
      0: p.slope = $urandom_range(0, 1000);
      1: p.slope = $urandom_range(0, 200000);
      2: p.slope = longint'($urandom());
      default: p.slope = $urandom_range(0, 20000);
    endcase
    case ($urandom_range(
        0, 2
    ))
      0: p.hi = $urandom_range(0, 300) * UNIT;
      1: p.hi = longint'($urandom_range(0, 32'h7FFF_FFFF));
      default: p.hi = $urandom_range(0, 3000) * UNIT + $urandom_range(0, 65535);
    endcase
    case ($urandom_range(
        0, 2
    ))
      0: p.lo = -longint'($urandom_range(0, 300)) * UNIT;
      1: p.lo = -longint'($urandom_range(0, 32'h7FFF_FFFF)) - 1;
      default: p.lo = -longint'($urandom_range(0, 3000) * UNIT + $urandom_range(0, 65535));
    endcase
    p.en = $urandom_range(0, 9) < 7;
    return p;
  endfunction

  task automatic reset_all(int cycles);
    rst <= 1'b1;
    running = 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    world_reset();
    take_valid <= 1'b0;
    drain_valid <= 1'b0;
    read_valid <= 1'b0;
    charge <= '0;
    queued <= '0;
    @(posedge clk);
    rst <= 1'b0;
    running <= 1'b1;
  endtask

  // a frame of the random phase: some charged less than the port expects,
  // as an R-TAG insertion into a tagged frame is, and some cut through
  function automatic frame_t random_frame();
    frame_t f;
    f.sq  = 0;
    f.len = $urandom_range(1, 120);
    f.due = f.len + OVERHEAD;
    if ($urandom_range(0, 99) < short_percent) f.len = f.len > 6 ? f.len - 6 : 1;
    f.cut = $urandom_range(0, 99) < cut_percent;
    f.ready_at = 0;
    return f;
  endfunction

  function automatic frame_t stream_frame(int len);
    frame_t f;
    f.sq = 0;
    f.len = len;
    f.due = len + OVERHEAD;
    f.cut = 1'b0;
    f.ready_at = 0;
    return f;
  endfunction

  // random traffic, holds, link drops, drains and parameter writes
  task automatic random_phase(int cycles);
    rate_phase = 1'b0;
    random_bytes = 1'b1;
    room = RANDOM_ROOM;
    hold_percent = 2;
    abort_percent = 5;
    drain_percent = 10;
    cut_percent = 10;
    short_percent = 20;
    best_effort = 1'b0;
    blocked = '0;
    for (int n = 0; n < cycles; n++) begin
      for (int sq = 0; sq < SQS; sq++) begin
        if ($urandom_range(0, 999) < 8 && waiting_frames[sq].size() < 6) begin
          automatic frame_t f = random_frame();
          f.sq = sq;
          waiting_frames[sq].push_back(f);
        end
      end
      if ($urandom_range(0, 999) < 3) link_up <= 1'b0;
      else if ($urandom_range(0, 99) < 5) link_up <= 1'b1;
      if ($urandom_range(0, 99) < 3) begin
        command(1'b1, $urandom_range(0, SQS - 1), random_params());
      end else if ($urandom_range(0, 99) < 3) begin
        command(1'b0, $urandom_range(0, SQS - 1), random_params());
      end else begin
        @(posedge clk);
      end
    end
    link_up <= 1'b1;
  endtask

  // frame size and idle slope of each rate stream
  int rate_len[RATE_STREAMS] = '{64, 65, 71, 72, 512, 1522};
  longint rate_slope[SQS];

  task automatic rate_setup();
    rate_phase = 1'b1;
    random_bytes = 1'b0;
    room = RATE_ROOM;
    hold_percent = 0;
    abort_percent = 0;
    drain_percent = 0;
    cut_percent = 0;
    short_percent = 0;
    best_effort = 1'b1;
    blocked = '0;
    link_up <= 1'b1;
    phase_start = cycle;
  endtask

  // best effort must get at least half of the line that the streams leave
  function automatic void best_effort_check(real load);
    real rate = real'(be_bytes) / real'(cycle - phase_start);
    real least = 0.5 * (1.0 - load) * LINE_BYTES;
    $display("tb_ol_qm_shaper: %0d best-effort frames, %.3f bytes a cycle, held back %0d times",
             be_frames, rate, held_back);
    if (rate < least) fail($sformatf("best effort %f bytes a cycle, under %f", rate, least));
  endfunction

  function automatic void rate_check(int sq, int len);
    real rate = real'(end_bytes[sq] - start_bytes[sq]) / real'(end_cycle[sq] - start_cycle[sq]);
    real slope = real'(rate_slope[sq]) / real'(UNIT);
    real error = (rate - slope) / slope;
    real bound = real'(params[sq].hi) / real'(UNIT) + real'(len + OVERHEAD);
    $display(
        "tb_ol_qm_shaper: %0d-byte frames, slope %0d (%.2f%% of line), rate error %.4f%%, burst %.1f of %.1f bytes",
        len, rate_slope[sq], 100.0 * slope / LINE_BYTES, 100.0 * error, burst_peak[sq], bound);
    if (error > RATE_TOLERANCE || error < -RATE_TOLERANCE)
      fail($sformatf("%0d-byte stream rate %f, slope %f", len, rate, slope));
    if (burst_peak[sq] > bound)
      fail($sformatf("%0d-byte stream burst %f over %f", len, burst_peak[sq], bound));
  endfunction

  task automatic rate_phase_run(real load);
    // one variable for every setup, because the writes wait for the clock
    params_t setup;
    real share = 0.0;
    int stalled_cycles = 0;
    bit finished = 1'b0;
    rate_setup();

    // slopes in proportion to the frame sizes, so every stream takes about
    // as long for its frames; the burst stream is held off in long spells
    for (int i = 0; i < RATE_STREAMS; i++) share += real'(rate_len[i] + OVERHEAD);
    for (int stream = 0; stream < RATE_STREAMS; stream++) begin
      setup.slope = longint'(load * LINE_BYTES * real'(rate_len[stream] + OVERHEAD) / share *
                             real'(UNIT));
      setup.hi = setup.slope * 4000 + 64 * UNIT;
      setup.lo = -longint'(rate_len[stream] + OVERHEAD) * UNIT;
      setup.en = 1'b1;
      rate_slope[stream] = setup.slope;
      command(1'b1, stream, setup);
    end
    setup.slope = longint'(0.05 * LINE_BYTES * real'(UNIT));
    setup.hi = 1500 * UNIT;
    setup.lo = -2000 * UNIT;
    setup.en = 1'b1;
    command(1'b1, BURST_SQ, setup);

    while (!finished) begin
      for (int sq = 0; sq <= BURST_SQ; sq++) begin
        while (waiting_frames[sq].size() < 3) begin
          automatic frame_t f = stream_frame(sq == BURST_SQ ? 200 : rate_len[sq]);
          f.sq = sq;
          waiting_frames[sq].push_back(f);
        end
      end
      if (progress && cycle % 1000000 == 0)
        $display(
            "tb_ol_qm_shaper: cycle %0d, frames done %0d %0d %0d %0d %0d %0d, best effort %0d",
            cycle,
            done_frames[0],
            done_frames[1],
            done_frames[2],
            done_frames[3],
            done_frames[4],
            done_frames[5],
            be_frames
        );
      if (cycle % 30000 == 0) blocked[BURST_SQ] = 1'b1;
      if (cycle % 30000 == 25000) blocked[BURST_SQ] = 1'b0;
      @(posedge clk);
      finished = 1'b1;
      for (int i = 0; i < RATE_STREAMS; i++) if (end_cycle[i] < 0) finished = 1'b0;
      if (++stalled_cycles > STALL_LIMIT)
        $fatal(1, "tb_ol_qm_shaper: FAIL, rate phase did not finish");
    end

    for (int i = 0; i < RATE_STREAMS; i++) begin
      if (params[i].slope != rate_slope[i] || !params[i].en)
        fail($sformatf("stream queue %0d lost its setup", i));
      rate_check(i, rate_len[i]);
    end
    begin
      automatic real bound = real'(params[BURST_SQ].hi) / real'(UNIT) + 200.0 + OVERHEAD;
      $display("tb_ol_qm_shaper: held-off stream burst %.1f of %.1f bytes", burst_peak[BURST_SQ],
               bound);
      if (burst_peak[BURST_SQ] > bound)
        fail($sformatf("held-off stream burst %f over %f", burst_peak[BURST_SQ], bound));
      if (burst_peak[BURST_SQ] < 0.5 * bound)
        fail($sformatf(
             "held-off stream burst %f never near its bound %f", burst_peak[BURST_SQ], bound));
    end
    best_effort_check(load + 0.05);
  endtask

  // One stream of 64-byte frames at three quarters of the line against
  // best-effort frames, so that its next frame must be taken while its
  // current one is still leaving.
  task automatic solo_phase_run();
    params_t setup;
    int stalled_cycles = 0;
    rate_setup();
    setup.slope = longint'(SOLO_LOAD * LINE_BYTES * real'(UNIT));
    setup.hi = setup.slope * 800;
    setup.lo = -4 * 1542 * UNIT;
    setup.en = 1'b1;
    rate_slope[0] = setup.slope;
    command(1'b1, 0, setup);
    while (end_cycle[0] < 0) begin
      while (waiting_frames[0].size() < 3) waiting_frames[0].push_back(stream_frame(SOLO_LEN));
      @(posedge clk);
      if (++stalled_cycles > STALL_LIMIT)
        $fatal(1, "tb_ol_qm_shaper: FAIL, solo phase did not finish");
    end
    rate_check(0, SOLO_LEN);
    best_effort_check(SOLO_LOAD);
  endtask

  int  seed;
  real load;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    progress = $test$plusargs("progress");
    void'($urandom(seed));
    model_reset();
    world_reset();
    reset_all(4);

    // after reset every shaper reads back disabled with zero credit
    command(1'b0, 5, '{slope: 0, hi: 0, lo: 0, en: 1'b0});
    repeat (3) @(posedge clk);

    random_phase(RANDOM_CYCLES / 2);

    // reset in mid-traffic, then a command in the first cycle after it
    reset_all(3);
    command(1'b0, 0, '{slope: 0, hi: 0, lo: 0, en: 1'b0});
    random_phase(RANDOM_CYCLES / 2);
    $display(
        "tb_ol_qm_shaper: random phase done, %0d reads checked, %0d cycles held back, %0d waiting",
        reads_checked, checks_eligible, checks_waiting);
    if (checks_waiting == 0) fail("no stream queue ever waited");

    // long-run rate and bursts at 10 Gb/s, the load set by the seed
    reset_all(3);
    case (seed % 3)
      0: load = 0.45;
      1: load = 0.6;
      default: load = 0.8;
    endcase
    rate_phase_run(load);

    reset_all(3);
    solo_phase_run();

    if (errors != 0) $fatal(1, "tb_ol_qm_shaper: FAIL, %0d errors", errors);
    $display("tb_ol_qm_shaper: PASS");
    $finish;
  end

endmodule
