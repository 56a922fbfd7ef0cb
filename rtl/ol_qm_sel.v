`include "ol_defs.vh"

module ol_qm_sel (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [         `OL_QUEUES-1:0] eligible,
    input  wire [         `OL_QUEUES-1:0] waiting,
    input  wire [`OL_SQS*`OL_CLASS_W-1:0] sq_class,
    output wire [         `OL_QUEUES-1:0] request
);

  localparam integer QUEUES = `OL_QUEUES;
  localparam integer CLASSES = `OL_CLASSES;
  localparam integer CLASS_W = `OL_CLASS_W;

  genvar q;
  genvar k;
  integer level;

  // class of each queue, one-hot
  wire [QUEUES*CLASSES-1:0] class_hot;

  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      if (q < CLASSES) begin : g_class_queue
        localparam [CLASSES-1:0] HOT = 1 << q;
        assign class_hot[q*CLASSES+:CLASSES] = HOT;
      end else begin : g_stream_queue
        wire [CLASS_W-1:0] queue_class = sq_class[(q-CLASSES)*CLASS_W+:CLASS_W];
        for (k = 0; k < CLASSES; k = k + 1) begin : g_decode
          assign class_hot[q*CLASSES+k] = queue_class == k;
        end
      end
    end
  endgenerate

  // Classes with an eligible or a waiting queue. A waiting queue is never
  // granted, but its class still shuts out the lower ones.
  wire [CLASSES-1:0] class_any;

  generate
    for (k = 0; k < CLASSES; k = k + 1) begin : g_any
      wire [QUEUES-1:0] member;
      for (q = 0; q < QUEUES; q = q + 1) begin : g_member
        assign member[q] = class_hot[q*CLASSES+k];
      end
      assign class_any[k] = |((eligible | waiting) & member);
    end
  endgenerate

  // highest class wins
  reg [CLASSES-1:0] top_class;

  always @(*) begin
    top_class = {CLASSES{1'b0}};
    for (level = 0; level < CLASSES; level = level + 1) begin
      if (class_any[level]) begin
        top_class = {CLASSES{1'b0}};
        top_class[level] = 1'b1;
      end
    end
  end

  // eligible queues of that class
  wire [QUEUES-1:0] request_next;
  reg  [QUEUES-1:0] request_reg;

  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_request
      assign request_next[q] = eligible[q] && |(class_hot[q*CLASSES+:CLASSES] & top_class);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      request_reg <= {QUEUES{1'b0}};
    end else begin
      request_reg <= request_next;
    end
  end

  assign request = request_reg;

endmodule
