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

  // port timing as in ol_qm_port: a queue is taken in the cycle after its
  // selection, its descriptor is read three cycles later, and the next
  // selection comes no sooner than six cycles after the last one
  localparam int RESP_DELAY = 3;
  localparam int BUSY_CYCLES = 6;
  localparam int READ_DELAY = 8;
  localparam int READ_ROOM = 10;

  // 10 Gb/s at 533 MHz is 1250/533 bytes a cycle
  localparam int WIRE_NUM = 1250;
  localparam int WIRE_DEN = 533;
  localparam real LINE_BYTES = 1250.0 / 533.0;

  localparam int RANDOM_CYCLES = 150000;
  localparam int RATE_FRAMES = 10000;
  localparam int WARM_FRAMES = 100;
  localparam int RATE_STREAMS = 6;
  localparam int BURST_SQ = RATE_STREAMS;
  localparam real RATE_TOLERANCE = 0.005;
  localparam int STALL_LIMIT = 40000000;

  typedef struct {
    longint slope;
    longint hi;
    longint lo;
    bit en;
  } params_t;

  typedef struct {
    int sq;
    int len;
    int due;
  } frame_t;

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
  logic cmd_valid = 1'b0;
  logic cmd_write = 1'b0;
  logic [SQ_W-1:0] cmd_sq = '0;
  logic [SHP_W-1:0] cmd_cfg = '0;
  logic [SHP_W-1:0] rsp_cfg;
  logic [CREDIT_W-1:0] rsp_credit;
  logic [SQS-1:0] eligible;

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
      .cmd_valid  (cmd_valid),
      .cmd_write  (cmd_write),
      .cmd_sq     (cmd_sq),
      .cmd_cfg    (cmd_cfg),
      .rsp_cfg    (rsp_cfg),
      .rsp_credit (rsp_credit),
      .eligible   (eligible)
  );

  int errors = 0;
  int cycle = 0;
  bit rate_phase = 1'b0;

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

  // reference model of the credit rules, one update per cycle of inputs
  params_t params[SQS];
  longint credit[SQS];
  longint credit_shown[SQS];
  int outstanding[SQS];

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

  function automatic void model_reset();
    for (int sq = 0; sq < SQS; sq++) begin
      params[sq] = '{slope: 0, hi: 0, lo: 0, en: 1'b0};
      credit[sq] = 0;
      credit_shown[sq] = 0;
      outstanding[sq] = 0;
    end
  endfunction

  function automatic void model_step();
    if (cmd_valid && cmd_write) begin
      params[cmd_sq].slope = longint'(cmd_cfg[`OL_SHP_SLOPE]);
      params[cmd_sq].hi = longint'($signed(cmd_cfg[`OL_SHP_HI]));
      params[cmd_sq].lo = longint'($signed(cmd_cfg[`OL_SHP_LO]));
      params[cmd_sq].en = cmd_cfg[`OL_SHP_EN];
    end
    for (int sq = 0; sq < SQS; sq++) begin
      automatic bit backlogged = queued[sq] || outstanding[sq] > 0;
      automatic bit stalled = !link_up || report_held(sq);
      automatic longint c = credit[sq];
      credit_shown[sq] = c;
      if (!params[sq].en) begin
        c = 0;
      end else begin
        if (!stalled) begin
          if (backlogged) c += params[sq].slope;
          else if (c > 0) c = 0;
          else c = (c + params[sq].slope > 0) ? 0 : c + params[sq].slope;
        end
        c -= report_bytes(sq) * UNIT;
        if (c > params[sq].hi) c = params[sq].hi;
        if (c < params[sq].lo) c = params[sq].lo;
      end
      credit[sq] = c;
      outstanding[sq] += int'(take_valid && deq_hot[sq]) - int'(drain_valid && deq_hot[sq]) -
          report_dones(
          sq
      );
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
  int waiting[SQS][$];
  logic [SQS-1:0] request = '0;
  logic [SQS-1:0] blocked = '0;
  int busy = 0;
  int served_at[SQS];
  int selected = -1;
  int taken_sq[RESP_DELAY+1];
  bit taken_valid[RESP_DELAY+1];
  frame_t reads[$];
  int drain_percent = 0;

  // transmitter model, two channels on one 10 Gb/s line in the rate phase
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

  function automatic void world_reset();
    for (int sq = 0; sq < SQS; sq++) begin
      waiting[sq].delete();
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
    busy = 0;
    selected = -1;
    read_pipe = '0;
  endfunction

  // one channel of the transmitter for the next cycle
  function automatic logic [CHG_W-1:0] channel_step(int ch);
    logic [CHG_W-1:0] report = '0;
    int avail;
    int bytes = 0;
    bit done = 1'b0;
    report[`OL_CHG_QUEUE] = channels[ch].last_queue[`OL_QUEUE_W-1:0];
    if (!channels[ch].active && channels[ch].gap == 0 && channel_fifo[ch].size() != 0 &&
        channel_fifo[ch][0].due <= cycle) begin
      automatic frame_t f = channel_fifo[ch].pop_front();
      channels[ch].active = 1'b1;
      channels[ch].sq = f.sq;
      channels[ch].left = f.len;
      channels[ch].last_queue = SQ_BASE + f.sq;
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
      report[`OL_CHG_QUEUE] = SQ_BASE + channels[ch].sq;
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
        end
      end
    end
    if (!channels[ch].active && channels[ch].gap == 0 && !random_bytes) channels[ch].budget = 0;
    report[`OL_CHG_DONE]  = done;
    report[`OL_CHG_BYTES] = bytes + (done ? OVERHEAD : 0);
    return report;
  endfunction

  // next cycle of every input
  function automatic void world_step();
    logic [2*CHG_W-1:0] next_charge;
    int choices[$];

    // take and descriptor read of the queue selected last cycle
    for (int k = RESP_DELAY; k > 0; k--) begin
      taken_valid[k] = taken_valid[k-1];
      taken_sq[k] = taken_sq[k-1];
    end
    taken_valid[0] = selected >= 0;
    taken_sq[0] = selected;
    take_valid <= selected >= 0;
    if (selected >= 0) deq_hot <= SQS'(1) << selected;
    drain_valid <= 1'b0;
    if (taken_valid[RESP_DELAY]) begin
      automatic int sq = taken_sq[RESP_DELAY];
      automatic int len = waiting[sq].pop_front();
      if ($urandom_range(0, 99) < drain_percent) begin
        drain_valid <= 1'b1;
      end else begin
        reads.push_back('{sq: sq, len: len, due: cycle + READ_DELAY});
      end
    end
    while (reads.size() != 0 && reads[0].due <= cycle) begin
      automatic frame_t f = reads.pop_front();
      automatic int ch = rate_phase ? 0 : $urandom_range(0, 1);
      channel_fifo[ch].push_back(f);
    end

    // selection of the next cycle from this cycle's eligibility, as the
    // class selector registers it; least recently served first in the rate
    // phase, random otherwise
    for (int sq = 0; sq < SQS; sq++) request[sq] = eligible[sq] && queued[sq] && !blocked[sq];
    selected = -1;
    if (busy > 0) busy--;
    // no selection while the link is down or the read engines are full
    if (busy == 0 && request != 0 && link_up &&
        reads.size() + channel_fifo[0].size() + channel_fifo[1].size() < READ_ROOM) begin
      for (int sq = 0; sq < SQS; sq++) if (request[sq]) choices.push_back(sq);
      if (rate_phase) begin
        selected = choices[0];
        foreach (choices[i]) if (served_at[choices[i]] < served_at[selected]) selected = choices[i];
      end else begin
        selected = choices[$urandom_range(0, choices.size()-1)];
      end
      served_at[selected] = cycle;
      busy = BUSY_CYCLES + (rate_phase ? 0 : $urandom_range(0, 3));
    end

    // queue contents after this cycle's descriptor read
    for (int sq = 0; sq < SQS; sq++) queued[sq] <= waiting[sq].size() > 0;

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
      check_read();
      measure();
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

  // commands
  // The command is staged in static variables first, because the simulators
  // differ on nonblocking writes from the arguments of a waiting task.
  logic cmd_write_staged;
  logic [SQ_W-1:0] cmd_sq_staged;
  logic [SHP_W-1:0] cmd_cfg_staged;

  task automatic command(bit write, int sq, params_t p);
    cmd_write_staged = write;
    cmd_sq_staged = sq[SQ_W-1:0];
    cmd_cfg_staged = pack(p);
    cmd_valid <= 1'b1;
    cmd_write <= cmd_write_staged;
    cmd_sq <= cmd_sq_staged;
    cmd_cfg <= cmd_cfg_staged;
    @(posedge clk);
    cmd_valid <= 1'b0;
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
    charge <= '0;
    queued <= '0;
    @(posedge clk);
    rst <= 1'b0;
    running = 1'b1;
  endtask

  // random traffic, holds, link drops, drains and parameter writes
  task automatic random_phase(int cycles);
    rate_phase = 1'b0;
    random_bytes = 1'b1;
    hold_percent = 2;
    abort_percent = 5;
    drain_percent = 10;
    blocked = '0;
    for (int n = 0; n < cycles; n++) begin
      for (int sq = 0; sq < SQS; sq++)
      if ($urandom_range(0, 999) < 8 && waiting[sq].size() < 6)
        waiting[sq].push_back($urandom_range(1, 120));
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

  task automatic rate_phase_run(real load);
    // one variable for every setup, because the writes wait for the clock
    params_t setup;
    int stream;
    real share = 0.0;
    int stalled_cycles = 0;
    bit finished = 1'b0;
    rate_phase = 1'b1;
    random_bytes = 1'b0;
    hold_percent = 0;
    abort_percent = 0;
    drain_percent = 0;
    blocked = '0;
    link_up <= 1'b1;

    // slopes in proportion to the frame sizes, so every stream takes about
    // as long for its frames; the burst stream is held off in long spells
    for (int i = 0; i < RATE_STREAMS; i++) share += real'(rate_len[i] + OVERHEAD);
    for (stream = 0; stream < RATE_STREAMS; stream++) begin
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
      for (int sq = 0; sq <= BURST_SQ; sq++)
      while (waiting[sq].size() < 3) waiting[sq].push_back(sq == BURST_SQ ? 200 : rate_len[sq]);
      if (cycle % 30000 == 0) blocked[BURST_SQ] = 1'b1;
      if (cycle % 30000 == 25000) blocked[BURST_SQ] = 1'b0;
      @(posedge clk);
      finished = 1'b1;
      for (int i = 0; i < RATE_STREAMS; i++) if (end_cycle[i] < 0) finished = 1'b0;
      if (++stalled_cycles > STALL_LIMIT)
        $fatal(1, "tb_ol_qm_shaper: FAIL, rate phase did not finish");
    end

    for (int i = 0; i < RATE_STREAMS; i++) begin
      automatic
      real
      rate = real'(end_bytes[i] - start_bytes[i]) / real'(end_cycle[i] - start_cycle[i]);
      automatic real slope = real'(rate_slope[i]) / real'(UNIT);
      automatic real error = (rate - slope) / slope;
      automatic real bound = real'(params[i].hi) / real'(UNIT) + real'(rate_len[i] + OVERHEAD);
      $display(
          "tb_ol_qm_shaper: %0d-byte frames, slope %0d (%.2f%% of line), rate error %.4f%%, burst %.1f of %.1f bytes",
          rate_len[i], rate_slope[i], 100.0 * slope / LINE_BYTES, 100.0 * error, burst_peak[i],
          bound);
      if (error > RATE_TOLERANCE || error < -RATE_TOLERANCE)
        fail($sformatf("%0d-byte stream rate %f, slope %f", rate_len[i], rate, slope));
      if (burst_peak[i] > bound)
        fail($sformatf("%0d-byte stream burst %f over %f", rate_len[i], burst_peak[i], bound));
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
  endtask

  int  seed;
  real load;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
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
    $display("tb_ol_qm_shaper: random phase done, %0d reads checked", reads_checked);

    // long-run rate and bursts at 10 Gb/s, the load set by the seed
    reset_all(3);
    case (seed % 3)
      0: load = 0.45;
      1: load = 0.6;
      default: load = 0.8;
    endcase
    rate_phase_run(load);

    if (errors != 0) $fatal(1, "tb_ol_qm_shaper: FAIL, %0d errors", errors);
    $display("tb_ol_qm_shaper: PASS");
    $finish;
  end

endmodule
