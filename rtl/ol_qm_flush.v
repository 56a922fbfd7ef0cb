`include "ol_defs.vh"

module ol_qm_flush (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   cfg_flush,
    input  wire [ `OL_QUEUES-1:0] nonempty,
    input  wire                   port_empty,
    input  wire                   deq_busy,
    input  wire                   deq_start,
    input  wire [            1:0] desc_ready,
    input  wire                   read_valid,
    input  wire                   read_open,
    input  wire [ `OL_QUEUES-1:0] read_hot,
    input  wire                   frame_end,
    output wire                   active,
    output wire                   take,
    output wire                   take_pch,
    output wire [ `OL_QUEUES-1:0] take_hot,
    output wire [`OL_QUEUE_W-1:0] take_index,
    output wire                   mark,
    output wire                   retry,
    output wire                   flush_event,
    output wire                   flush_done
);

  localparam integer QUEUES = `OL_QUEUES;
  localparam integer QUEUE_W = `OL_QUEUE_W;

  integer q;
  integer step;

  reg active_reg;
  reg mark_reg;
  reg [QUEUES-1:0] blocked_reg;
  reg pick_valid_reg;
  reg [QUEUES-1:0] pick_hot_reg;
  reg [QUEUE_W-1:0] pick_index_reg;
  reg event_reg;
  reg done_reg;
  reg ended_reg;

  // a cut-through copy read before its frame ended stays queued
  assign retry = read_valid && mark_reg && read_open;

  // lowest waiting queue first
  // A queue whose head copy is still arriving sits out until the next end
  // record, so the flush moves on to the other queues meanwhile. The queue
  // of a dequeue in flight sits out too, which keeps the read response off
  // this path.
  wire [ QUEUES-1:0] candidates = nonempty & ~blocked_reg & ~({QUEUES{deq_busy}} & read_hot);
  reg  [ QUEUES-1:0] lower;
  reg  [ QUEUES-1:0] first;
  reg  [QUEUE_W-1:0] first_index;

  always @(*) begin
    lower = {candidates[QUEUES-2:0], 1'b0};
    for (step = 1; step < QUEUES; step = step * 2) begin
      lower = lower | (lower << step);
    end
    first = candidates & ~lower;
    first_index = {QUEUE_W{1'b0}};
    for (q = 0; q < QUEUES; q = q + 1) begin
      first_index = first_index | ({QUEUE_W{first[q]}} & q[QUEUE_W-1:0]);
    end
  end

  always @(posedge clk) begin
    pick_hot_reg   <= first;
    pick_index_reg <= first_index;
  end

  // flush dequeues
  // A flushed copy goes to whichever read engine of the port is free,
  // express first. An engine can hold a frame taken before the link went
  // down, and the flush must not wait for the link.
  wire take_now = active_reg && !deq_busy && |desc_ready && pick_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      active_reg     <= 1'b0;
      mark_reg       <= 1'b0;
      blocked_reg    <= {QUEUES{1'b0}};
      pick_valid_reg <= 1'b0;
      event_reg      <= 1'b0;
      done_reg       <= 1'b0;
      ended_reg      <= 1'b0;
    end else begin
      active_reg     <= cfg_flush;
      pick_valid_reg <= |candidates;
      if (deq_start) begin
        mark_reg <= take_now;
      end
      if (!active_reg) begin
        blocked_reg <= {QUEUES{1'b0}};
      end else begin
        blocked_reg <= (frame_end ? {QUEUES{1'b0}} : blocked_reg) | ({QUEUES{retry}} & read_hot);
      end
      event_reg <= read_valid && mark_reg && !read_open;
      // one strobe per command, however late the command is released
      done_reg  <= cfg_flush && active_reg && port_empty && !deq_busy && !take_now &&
          !done_reg && !ended_reg;
      ended_reg <= cfg_flush && (ended_reg || done_reg);
    end
  end

  assign active      = active_reg;
  assign take        = take_now;
  assign take_pch    = !desc_ready[0];
  assign take_hot    = pick_hot_reg;
  assign take_index  = pick_index_reg;
  assign mark        = mark_reg;
  assign flush_event = event_reg;
  assign flush_done  = done_reg;

endmodule
