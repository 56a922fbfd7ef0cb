`timescale 1ns / 1ps

module ol_tb_pcs #(
    parameter int PORT = 0
) (
    input  logic clk,
    output logic rx_valid,
    output logic tx_ready,
    output logic link_up
);
  import ol_tb_pkg::*;

  function automatic bit strobe_at(longint unsigned now, int phase, int increment);
    longint n = longint'(now) - longint'(phase);
    if (n < 0) return 0;
    return (((n + 1) * increment) >> 10) != ((n * increment) >> 10);
  endfunction

  initial begin
    rx_valid = 0;
    tx_ready = 0;
    link_up  = 0;
  end

  int rx_phase = 0;
  int tx_phase = 0;
  int rate = RATE_10G;
  int hold = 0;

  // strobes follow the core cycle count, so a phase change moves them by whole cycles
  always @(posedge clk) begin
    if (pcs_rx_phase[PORT] != rx_phase || pcs_tx_phase[PORT] != tx_phase || pcs_rate[PORT] != rate) begin
      rx_phase = pcs_rx_phase[PORT];
      tx_phase = pcs_tx_phase[PORT];
      rate = pcs_rate[PORT];
      hold = 40;
    end

    // a quiet spell after a change keeps strobes one word time apart
    if (hold != 0) begin
      hold--;
      rx_valid <= 0;
      tx_ready <= 0;
    end else begin
      rx_valid <= strobe_at(cycle + 1, rx_phase, rate_increment(rate));
      tx_ready <= strobe_at(cycle + 1, tx_phase, rate_increment(rate)) && !pcs_tx_stop[PORT];
    end
    link_up <= pcs_link[PORT];
  end
endmodule
