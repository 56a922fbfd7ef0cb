  // port statistics, flush command and interrupt causes

  localparam bit [7:0] PREG_CMD = 8'h1C;
  localparam bit [7:0] SREG_RX_BYTES_LO = 8'h00;
  localparam bit [7:0] SREG_RX_BYTES_HI = 8'h04;
  localparam bit [7:0] SREG_TX_BYTES_LO = 8'h08;
  localparam bit [7:0] SREG_TX_BYTES_HI = 8'h0C;
  localparam bit [7:0] SREG_RX_DROP_DIS = 8'h10;
  localparam bit [7:0] SREG_RX_DROP_FULL = 8'h14;
  localparam bit [7:0] SREG_RX_DROP_BACKLOG = 8'h18;
  localparam bit [7:0] SREG_ADM_DROP_LINK = 8'h1C;
  localparam bit [7:0] SREG_ADM_DROP_DESC = 8'h20;
  localparam bit [7:0] SREG_ADM_DROP_CELL = 8'h24;
  localparam bit [7:0] SREG_ADM_DROP_LIMIT = 8'h28;
  localparam bit [7:0] SREG_TX_FLUSHED = 8'h2C;

  localparam int IRQ_CAUSES = 6;

  function automatic bit [15:0] stats_reg(int port, bit [7:0] offset);
    return 16'h1000 + 16'(port * 'h40) + 16'(offset);
  endfunction

  // transmit strobes of a line port held low while set
  bit pcs_tx_stop[NUM_LINE];

  typedef enum int {
    CNT_RX_FRAMES,
    CNT_RX_FCS_ERR,
    CNT_RX_RUNT,
    CNT_RX_OVERSIZE,
    CNT_RX_CODE_ERR,
    CNT_RX_DROP,
    CNT_TX_FRAMES,
    CNT_ADM_DROP,
    CNT_RX_DROP_DIS,
    CNT_RX_DROP_FULL,
    CNT_RX_DROP_BACKLOG,
    CNT_ADM_DROP_LINK,
    CNT_ADM_DROP_DESC,
    CNT_ADM_DROP_CELL,
    CNT_ADM_DROP_LIMIT,
    CNT_TX_FLUSHED,
    CNT_RX_BYTES,
    CNT_TX_BYTES
  } cnt_e;

  localparam int CNT_COUNT = 18;

  function automatic bit [15:0] cnt_address(int port, cnt_e which);
    case (which)
      CNT_RX_FRAMES: return port_reg(port, PREG_RX_FRAMES);
      CNT_RX_FCS_ERR: return port_reg(port, PREG_RX_FCS_ERR);
      CNT_RX_RUNT: return port_reg(port, PREG_RX_RUNT);
      CNT_RX_OVERSIZE: return port_reg(port, PREG_RX_OVERSIZE);
      CNT_RX_CODE_ERR: return port_reg(port, PREG_RX_CODE_ERR);
      CNT_RX_DROP: return port_reg(port, PREG_RX_DROP);
      CNT_TX_FRAMES: return port_reg(port, PREG_TX_FRAMES);
      CNT_ADM_DROP: return port_reg(port, PREG_ADM_DROP);
      CNT_RX_DROP_DIS: return stats_reg(port, SREG_RX_DROP_DIS);
      CNT_RX_DROP_FULL: return stats_reg(port, SREG_RX_DROP_FULL);
      CNT_RX_DROP_BACKLOG: return stats_reg(port, SREG_RX_DROP_BACKLOG);
      CNT_ADM_DROP_LINK: return stats_reg(port, SREG_ADM_DROP_LINK);
      CNT_ADM_DROP_DESC: return stats_reg(port, SREG_ADM_DROP_DESC);
      CNT_ADM_DROP_CELL: return stats_reg(port, SREG_ADM_DROP_CELL);
      CNT_ADM_DROP_LIMIT: return stats_reg(port, SREG_ADM_DROP_LIMIT);
      CNT_TX_FLUSHED: return stats_reg(port, SREG_TX_FLUSHED);
      CNT_RX_BYTES: return stats_reg(port, SREG_RX_BYTES_LO);
      default: return stats_reg(port, SREG_TX_BYTES_LO);
    endcase
  endfunction

  // expected port counters, kept as totals since reset
  class ol_cnt_model;
    longint unsigned value[NUM_PORTS][CNT_COUNT];
    // RX_BYTES_HI and TX_BYTES_HI latches
    bit [31:0] rx_latch[NUM_PORTS];
    bit [31:0] tx_latch[NUM_PORTS];

    function new();
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < CNT_COUNT; k++) value[p][k] = 0;
        rx_latch[p] = 0;
        tx_latch[p] = 0;
      end
    endfunction

    function void add(int port, cnt_e which, longint unsigned amount = 1);
      value[port][which] += amount;
    endfunction

    // a received frame that ended, by its bytes; dropped tells a receive discard
    function void received(ol_frame f, int kind, cnt_e drop_cause = CNT_RX_DROP_DIS, bit dropped = 0);
      int p = f.ingress;
      if (dropped) begin
        add(p, CNT_RX_DROP);
        add(p, drop_cause);
        return;
      end
      case (kind)
        KIND_GOOD: begin
          add(p, CNT_RX_FRAMES);
          add(p, CNT_RX_BYTES, f.data.size());
        end
        KIND_BADFCS: add(p, CNT_RX_FCS_ERR);
        KIND_RUNT: add(p, CNT_RX_RUNT);
        KIND_OVERSIZE: add(p, CNT_RX_OVERSIZE);
        default: add(p, CNT_RX_CODE_ERR);
      endcase
    endfunction

    // a refused copy and its cause
    function void refused(int port, cnt_e cause);
      add(port, CNT_ADM_DROP);
      add(port, cause);
    endfunction

    // the 32-bit register value of a counter
    function bit [31:0] low(int port, cnt_e which);
      return value[port][which][31:0];
    endfunction

    // a read of RX_BYTES_LO or TX_BYTES_LO latches the high half of that count
    function void latch(int port, cnt_e which, longint unsigned count);
      if (which == CNT_RX_BYTES) rx_latch[port] = count[63:32];
      else tx_latch[port] = count[63:32];
    endfunction
  endclass

  // A cause that reaches IRQ_STATUS in the cycle of a write-one-to-clear of
  // its bit, or later, is set after the write.
  function automatic bit irq_after_clear(longint cause_cycle, longint clear_cycle);
    return cause_cycle >= clear_cycle;
  endfunction
