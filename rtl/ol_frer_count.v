`include "ol_defs.vh"

module ol_frer_count (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    clear_valid,
    input  wire [`OL_STREAM_W-1:0] clear_stream,
    input  wire                    s_event_valid,
    output wire                    s_event_ready,
    input  wire [  `OL_FREV_W-1:0] s_event,
    input  wire                    s_cnt_valid,
    output wire                    s_cnt_ready,
    input  wire [`OL_STREAM_W-1:0] s_cnt_stream,
    output wire                    m_cnt_valid,
    output wire [ `OL_FRCNT_W-1:0] m_cnt_data
);

  localparam integer STREAMS = `OL_STREAMS;
  localparam integer STREAM_W = `OL_STREAM_W;
  localparam integer CNT_W = `OL_FRCNT_W;
  localparam integer LOST_LSB = 14;
  localparam [1:0] PHASE_READ_FIRST = 2'd0;
  localparam [1:0] PHASE_READ_SECOND = 2'd1;
  localparam [1:0] PHASE_WRITE_FIRST = 2'd2;
  localparam [1:0] PHASE_WRITE_SECOND = 2'd3;

  integer bit_index;

  // phases of a group: two reads, then their two writes
  reg [1:0] phase_reg;

  always @(posedge clk) begin
    if (rst || clear_valid) begin
      phase_reg <= PHASE_READ_FIRST;
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  wire read_first = phase_reg == PHASE_READ_FIRST && !clear_valid;
  wire read_second = phase_reg == PHASE_READ_SECOND && !clear_valid;

  assign s_cnt_ready = read_first && !rst;
  wire host_take = s_cnt_valid && s_cnt_ready;
  wire event_first = read_first && !s_cnt_valid && s_event_valid;
  wire event_second = read_second && s_event_valid;
  assign s_event_ready = !rst && (event_first || event_second);

  // increments of the event at the head
  reg [5:0] lost_count;

  always @(*) begin
    lost_count = 6'd0;
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
      lost_count = lost_count + {5'd0, s_event[LOST_LSB+bit_index]};
    end
  end

  wire [CNT_W-1:0] event_add = {
    31'd0,
    s_event[`OL_FREV_RESET],
    31'd0,
    s_event[`OL_FREV_TAGLESS],
    26'd0,
    lost_count,
    31'd0,
    s_event[`OL_FREV_ROGUE],
    31'd0,
    s_event[`OL_FREV_OOO],
    31'd0,
    s_event[`OL_FREV_DISCARDED],
    31'd0,
    s_event[`OL_FREV_PASSED]
  };

  // slots of the group
  reg first_event_reg;
  reg first_host_reg;
  reg [STREAM_W-1:0] first_stream_reg;
  reg [CNT_W-1:0] first_add_reg;
  reg second_event_reg;
  reg [STREAM_W-1:0] second_stream_reg;
  reg [CNT_W-1:0] second_add_reg;
  reg same_stream_reg;
  reg [CNT_W-1:0] first_sum_reg;
  reg [CNT_W-1:0] second_sum_reg;
  reg host_valid_reg;
  reg [CNT_W-1:0] host_data_reg;

  wire [CNT_W-1:0] read_data;

  always @(posedge clk) begin
    if (rst) begin
      first_event_reg  <= 1'b0;
      first_host_reg   <= 1'b0;
      second_event_reg <= 1'b0;
      host_valid_reg   <= 1'b0;
    end else begin
      if (read_first) begin
        first_event_reg <= event_first;
        first_host_reg  <= host_take;
      end
      if (read_second) begin
        second_event_reg <= event_second;
      end
      host_valid_reg <= phase_reg == PHASE_READ_SECOND && first_host_reg && !clear_valid;
    end
    if (read_first) begin
      first_stream_reg <= host_take ? s_cnt_stream : s_event[`OL_FREV_STREAM];
      first_add_reg <= event_add;
    end
    if (read_second) begin
      second_stream_reg <= s_event[`OL_FREV_STREAM];
      second_add_reg <= event_add;
      same_stream_reg <= first_event_reg && first_stream_reg == s_event[`OL_FREV_STREAM];
    end
    if (phase_reg == PHASE_READ_SECOND) begin
      first_sum_reg <= add_counts(read_data, first_add_reg);
      host_data_reg <= read_data;
    end
    if (phase_reg == PHASE_WRITE_FIRST) begin
      second_sum_reg <= add_counts(same_stream_reg ? first_sum_reg : read_data, second_add_reg);
    end
  end

  function [CNT_W-1:0] add_counts;
    input [CNT_W-1:0] base;
    input [CNT_W-1:0] increment;
    integer field;
    begin
      add_counts = {CNT_W{1'b0}};
      for (field = 0; field < CNT_W / 32; field = field + 1) begin
        add_counts[field*32+:32] = base[field*32+:32] + increment[field*32+:32];
      end
    end
  endfunction

  // counter RAM, one port
  wire write_first = phase_reg == PHASE_WRITE_FIRST && first_event_reg;
  wire write_second = phase_reg == PHASE_WRITE_SECOND && second_event_reg;
  wire ram_en = clear_valid || read_first || read_second || write_first || write_second;
  wire ram_we = clear_valid || write_first || write_second;

  reg [STREAM_W-1:0] ram_addr;
  reg [CNT_W-1:0] ram_wdata;

  always @(*) begin
    ram_addr  = clear_stream;
    ram_wdata = {CNT_W{1'b0}};
    if (!clear_valid) begin
      if (read_first) begin
        ram_addr = host_take ? s_cnt_stream : s_event[`OL_FREV_STREAM];
      end else if (read_second) begin
        ram_addr = s_event[`OL_FREV_STREAM];
      end else if (phase_reg == PHASE_WRITE_FIRST) begin
        ram_addr  = first_stream_reg;
        ram_wdata = first_sum_reg;
      end else begin
        ram_addr  = second_stream_reg;
        ram_wdata = second_sum_reg;
      end
    end
  end

  ol_ram_sp #(
      .DEPTH(STREAMS),
      .WIDTH(CNT_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(read_data)
  );

  assign m_cnt_valid = host_valid_reg;
  assign m_cnt_data  = host_data_reg;

endmodule
