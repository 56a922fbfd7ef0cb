`include "ol_defs.vh"

module ol_csr_stats (
    input                               clk,
    input                               rst,
    input  [             `OL_PORTS-1:0] rx_good,
    input  [   `OL_PORTS*`OL_LEN_W-1:0] rx_len,
    input  [             `OL_PORTS-1:0] tx_frame,
    input  [   `OL_PORTS*`OL_LEN_W-1:0] tx_len,
    input  [             `OL_PORTS-1:0] rx_drop,
    input  [`OL_PORTS*`OL_RXDROP_W-1:0] rx_drop_cause,
    input  [             `OL_PORTS-1:0] adm_drop,
    input  [  `OL_PORTS*`OL_ADMK_W-1:0] adm_drop_kind,
    input  [             `OL_PORTS-1:0] flush_event,
    input  [            `OL_PORT_W-1:0] rd_port,
    input  [                       3:0] rd_offset,
    input                               rd_sample,
    output [                      31:0] rd_data
);

  localparam PORTS = `OL_PORTS;
  localparam LEN_W = `OL_LEN_W;
  localparam PER_PORT = 8;

  // word offsets in a port's page
  localparam [3:0] S_RX_LO = 4'h0;
  localparam [3:0] S_RX_HI = 4'h1;
  localparam [3:0] S_TX_LO = 4'h2;
  localparam [3:0] S_TX_HI = 4'h3;
  localparam [3:0] S_FIRST_COUNTER = 4'h4;
  localparam [3:0] S_LAST_COUNTER = 4'hB;

  // event counters, at the index of word offset bits 2:0
  wire [PORTS*PER_PORT-1:0] events;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_events
      wire [`OL_RXDROP_W-1:0] cause = rx_drop_cause[`OL_RXDROP_W*p+:`OL_RXDROP_W];
      wire [  `OL_ADMK_W-1:0] kind = adm_drop_kind[`OL_ADMK_W*p+:`OL_ADMK_W];

      // a cause outside the three known ones is counted as backlog
      wire                    drop_dis = rx_drop[p] && (cause == `OL_RXDROP_DIS);
      wire                    drop_full = rx_drop[p] && (cause == `OL_RXDROP_FULL);
      wire                    drop_backlog = rx_drop[p] && !drop_dis && !drop_full;

      assign events[PER_PORT*p+:PER_PORT] = {
        adm_drop[p] && (kind == `OL_ADMK_LINK),
        drop_backlog,
        drop_full,
        drop_dis,
        flush_event[p],
        adm_drop[p] && (kind == `OL_ADMK_LIMIT),
        adm_drop[p] && (kind == `OL_ADMK_CELL),
        adm_drop[p] && (kind == `OL_ADMK_DESC)
      };
    end
  endgenerate

  wire [31:0] count_data;

  ol_csr_counters #(
      .PORTS   (PORTS),
      .PER_PORT(PER_PORT),
      .INDEX_W (3)
  ) u_counters (
      .clk     (clk),
      .rst     (rst),
      .events  (events),
      .rd_port (rd_port),
      .rd_index(rd_offset[2:0]),
      .rd_data (count_data)
  );

  // byte counters, registered events as in the event counters
  reg [      PORTS-1:0] rx_add_reg;
  reg [PORTS*LEN_W-1:0] rx_len_reg;
  reg [      PORTS-1:0] tx_add_reg;
  reg [PORTS*LEN_W-1:0] tx_len_reg;

  always @(posedge clk) begin
    if (rst) begin
      rx_add_reg <= {PORTS{1'b0}};
      tx_add_reg <= {PORTS{1'b0}};
    end else begin
      rx_add_reg <= rx_good;
      tx_add_reg <= tx_frame;
    end
  end

  always @(posedge clk) begin
    rx_len_reg <= rx_len;
    tx_len_reg <= tx_len;
  end

  // The high half takes the carry of the low half one cycle late. The exact
  // count is high plus pending carry, which is what the low read latches.
  wire [PORTS*32-1:0] rx_lo;
  wire [PORTS*32-1:0] rx_hi_now;
  wire [PORTS*32-1:0] tx_lo;
  wire [PORTS*32-1:0] tx_hi_now;
  wire [   PORTS-1:0] rx_latch;
  wire [   PORTS-1:0] tx_latch;
  reg  [PORTS*32-1:0] rx_hi_latch_reg;
  reg  [PORTS*32-1:0] tx_hi_latch_reg;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_bytes
      assign rx_latch[p] = rd_sample && (rd_offset == S_RX_LO) && (rd_port == p[`OL_PORT_W-1:0]);
      assign tx_latch[p] = rd_sample && (rd_offset == S_TX_LO) && (rd_port == p[`OL_PORT_W-1:0]);

      ol_csr_bytes u_rx_bytes (
          .clk   (clk),
          .rst   (rst),
          .add   (rx_add_reg[p]),
          .len   (rx_len_reg[LEN_W*p+:LEN_W]),
          .lo    (rx_lo[32*p+:32]),
          .hi_now(rx_hi_now[32*p+:32])
      );

      ol_csr_bytes u_tx_bytes (
          .clk   (clk),
          .rst   (rst),
          .add   (tx_add_reg[p]),
          .len   (tx_len_reg[LEN_W*p+:LEN_W]),
          .lo    (tx_lo[32*p+:32]),
          .hi_now(tx_hi_now[32*p+:32])
      );
    end
  endgenerate

  integer port;

  always @(posedge clk) begin
    if (rst) begin
      rx_hi_latch_reg <= {(PORTS * 32) {1'b0}};
      tx_hi_latch_reg <= {(PORTS * 32) {1'b0}};
    end else begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (rx_latch[port]) begin
          rx_hi_latch_reg[32*port+:32] <= rx_hi_now[32*port+:32];
        end
        if (tx_latch[port]) begin
          tx_hi_latch_reg[32*port+:32] <= tx_hi_now[32*port+:32];
        end
      end
    end
  end

  // read: byte words per port, then the port, in step with the counters
  reg [PORTS*32-1:0] port_word_reg;
  reg [        31:0] bytes_data_reg;
  reg [        31:0] port_select;
  reg                count_sel_reg;
  reg                bytes_sel_reg;

  always @(posedge clk) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      case (rd_offset)
        S_RX_LO: port_word_reg[32*port+:32] <= rx_lo[32*port+:32];
        S_RX_HI: port_word_reg[32*port+:32] <= rx_hi_latch_reg[32*port+:32];
        S_TX_LO: port_word_reg[32*port+:32] <= tx_lo[32*port+:32];
        S_TX_HI: port_word_reg[32*port+:32] <= tx_hi_latch_reg[32*port+:32];
        default: port_word_reg[32*port+:32] <= 32'd0;
      endcase
    end
    bytes_data_reg <= port_select;
  end

  always @(*) begin
    port_select = 32'd0;
    for (port = 0; port < PORTS; port = port + 1) begin
      if ({{(32 - `OL_PORT_W) {1'b0}}, rd_port} == port) begin
        port_select = port_word_reg[32*port+:32];
      end
    end
  end

  always @(posedge clk) begin
    if (rd_sample) begin
      count_sel_reg <= (rd_offset >= S_FIRST_COUNTER) && (rd_offset <= S_LAST_COUNTER);
      bytes_sel_reg <= (rd_offset < S_FIRST_COUNTER);
    end
  end

  assign rd_data = count_sel_reg ? count_data : bytes_sel_reg ? bytes_data_reg : 32'd0;

endmodule
