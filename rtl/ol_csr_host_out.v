`include "ol_defs.vh"

module ol_csr_host_out (
    input                     clk,
    input                     rst,
    input  [             1:0] s_rd_valid,
    input  [  2*`OL_DW_W-1:0] s_rd,
    input  [2*`OL_DESC_W-1:0] s_rd_desc,
    output [             1:0] s_rd_ready,
    input  [             1:0] s_rd_cell,
    output [2*`OL_DONE_W-1:0] cell_done,
    output [            63:0] m_axis_tdata,
    output [             7:0] m_axis_tkeep,
    output                    m_axis_tlast,
    output [  `OL_PORT_W-1:0] m_axis_tuser,
    output                    m_axis_tvalid,
    input                     m_axis_tready,
    output                    frame_event,
    output [   `OL_LEN_W-1:0] frame_bytes,
    output [ 2*`OL_CHG_W-1:0] tx_charge
);

  localparam QUEUE_W = `OL_QUEUE_W;
  localparam CHG_W = `OL_CHG_W;
  localparam BYTES_W = `OL_CHG_BYTES_W;
  localparam OUT_W = 64 + 8 + 1 + `OL_PORT_W + QUEUE_W + 2;
  localparam DONE_W = `OL_DONE_W;
  localparam [BYTES_W-1:0] OVERHEAD = `OL_CHG_OVERHEAD;

  wire [          63:0] in_data = s_rd[`OL_DW_DATA];
  wire [           3:0] in_count = s_rd[`OL_DW_CNT];
  wire                  in_start = s_rd[`OL_DW_START];
  wire                  in_end = s_rd[`OL_DW_END];
  wire [`OL_PORT_W-1:0] in_source = s_rd_desc[`OL_DESC_SRC];
  wire [   QUEUE_W-1:0] in_queue = s_rd_desc[`OL_DESC_QUEUE];
  wire                  in_empty_end = in_end && (in_count == 4'd0);

  // one word is held back so that an empty end word can close the word before it
  reg                   hold_valid_reg;
  reg  [          63:0] hold_data_reg;
  reg  [           3:0] hold_count_reg;
  reg                   hold_end_reg;
  reg  [`OL_PORT_W-1:0] hold_source_reg;
  reg  [`OL_PORT_W-1:0] source_reg;
  reg  [   QUEUE_W-1:0] hold_queue_reg;
  reg  [   QUEUE_W-1:0] queue_reg;
  reg                   hold_mark_reg;

  wire                  out_ready;
  wire                  take = s_rd_valid[0] && (!hold_valid_reg || out_ready);
  wire                  push = hold_valid_reg && out_ready && (hold_end_reg || take);
  wire                  push_last = hold_end_reg || (take && in_empty_end);
  wire [`OL_PORT_W-1:0] source = in_start ? in_source : source_reg;
  wire [   QUEUE_W-1:0] queue = in_start ? in_queue : queue_reg;
  reg  [           7:0] keep;

  always @(*) begin
    case (hold_count_reg)
      4'd0: keep = 8'h00;
      4'd1: keep = 8'h01;
      4'd2: keep = 8'h03;
      4'd3: keep = 8'h07;
      4'd4: keep = 8'h0F;
      4'd5: keep = 8'h1F;
      4'd6: keep = 8'h3F;
      4'd7: keep = 8'h7F;
      default: keep = 8'hFF;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else if (take) begin
      // an empty end word merges into the held word or, alone, is dropped
      hold_valid_reg <= !in_empty_end;
    end else if (push) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      hold_data_reg   <= in_data;
      hold_count_reg  <= in_count;
      hold_end_reg    <= in_end;
      hold_source_reg <= source;
      source_reg      <= source;
      hold_queue_reg  <= queue;
      queue_reg       <= queue;
    end
  end

  // Cell marks. An empty end word that closes the held word brings its mark
  // along, and one dropped alone is finished at once. A cell is finished when
  // the beat carrying its mark is taken on m_axis.
  wire       in_mark = s_rd_cell[0];
  wire [1:0] push_marks = {1'b0, hold_mark_reg} + {1'b0, take && in_empty_end && in_mark};
  wire       drop_mark = take && in_empty_end && in_mark && !hold_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_mark_reg <= 1'b0;
    end else if (take) begin
      hold_mark_reg <= in_mark && !in_empty_end;
    end else if (push) begin
      hold_mark_reg <= 1'b0;
    end
  end

  // output stage
  wire [OUT_W-1:0] out_data;
  wire [      1:0] out_level;

  ol_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(out_ready),
      .s_data ({push_marks, hold_queue_reg, hold_source_reg, push_last, keep, hold_data_reg}),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign m_axis_tdata = out_data[63:0];
  assign m_axis_tkeep = out_data[71:64];
  assign m_axis_tlast = out_data[72];
  assign m_axis_tuser = out_data[73+:`OL_PORT_W];
  assign frame_event  = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  // charge report of channel 0, one cycle after each beat taken on m_axis
  wire               beat = m_axis_tvalid && m_axis_tready;
  wire [QUEUE_W-1:0] out_queue = out_data[OUT_W-3-:QUEUE_W];
  wire [        1:0] out_marks = out_data[OUT_W-1-:2];
  reg  [BYTES_W-1:0] beat_bytes;
  reg                open_reg;
  reg                charge_busy_reg;
  reg                charge_done_reg;
  reg  [BYTES_W-1:0] charge_bytes_reg;
  reg  [QUEUE_W-1:0] charge_queue_reg;

  always @(*) begin
    case (m_axis_tkeep)
      8'h01:   beat_bytes = 5'd1;
      8'h03:   beat_bytes = 5'd2;
      8'h07:   beat_bytes = 5'd3;
      8'h0F:   beat_bytes = 5'd4;
      8'h1F:   beat_bytes = 5'd5;
      8'h3F:   beat_bytes = 5'd6;
      8'h7F:   beat_bytes = 5'd7;
      8'hFF:   beat_bytes = 5'd8;
      default: beat_bytes = 5'd0;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      open_reg         <= 1'b0;
      charge_busy_reg  <= 1'b0;
      charge_done_reg  <= 1'b0;
      charge_bytes_reg <= {BYTES_W{1'b0}};
      charge_queue_reg <= {QUEUE_W{1'b0}};
    end else begin
      if (beat) begin
        open_reg <= !m_axis_tlast;
      end
      charge_busy_reg <= beat || open_reg;
      charge_done_reg <= beat && m_axis_tlast;
      if (beat) begin
        charge_bytes_reg <= beat_bytes + (m_axis_tlast ? OVERHEAD : {BYTES_W{1'b0}});
        charge_queue_reg <= out_queue;
      end else begin
        charge_bytes_reg <= {BYTES_W{1'b0}};
      end
    end
  end

  // frame bytes sent on m_axis
  reg  [`OL_LEN_W-1:0] sent_reg;
  wire [`OL_LEN_W-1:0] sent = sent_reg + {{(`OL_LEN_W - BYTES_W) {1'b0}}, beat_bytes};

  always @(posedge clk) begin
    if (rst) begin
      sent_reg <= {`OL_LEN_W{1'b0}};
    end else if (beat) begin
      sent_reg <= m_axis_tlast ? {`OL_LEN_W{1'b0}} : sent;
    end
  end

  assign frame_bytes = sent;

  reg [CHG_W-1:0] charge;

  always @(*) begin
    charge = {CHG_W{1'b0}};
    charge[`OL_CHG_BUSY] = charge_busy_reg;
    charge[`OL_CHG_DONE] = charge_done_reg;
    charge[`OL_CHG_BYTES] = charge_bytes_reg;
    charge[`OL_CHG_QUEUE] = charge_queue_reg;
  end

  // the host port has one channel and never holds a frame
  assign tx_charge = {{CHG_W{1'b0}}, charge};

  // cells finished, registered toward the buffer
  reg [DONE_W-1:0] cell_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      cell_done_reg <= {DONE_W{1'b0}};
    end else begin
      cell_done_reg <= (beat ? {{(DONE_W - 2) {1'b0}}, out_marks} : {DONE_W{1'b0}}) +
          {{(DONE_W - 1) {1'b0}}, drop_mark};
    end
  end

  assign cell_done  = {{DONE_W{1'b0}}, cell_done_reg};

  // the host port has no preemptable channel
  assign s_rd_ready = {1'b0, take};

endmodule
