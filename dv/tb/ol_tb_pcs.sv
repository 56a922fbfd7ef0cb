`timescale 1ns / 1ps

module ol_tb_pcs #(
    parameter int PORT = 0
) (
    input  logic clk,
    output logic rx_valid,
    output logic tx_ready,
    output logic link_up,
    output logic [63:0] gap_data,
    output logic [7:0] gap_ctrl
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
    gap_data = {8{8'h07}};
    gap_ctrl = 8'hFF;
  end

  // junk for the cycles without a strobe, which the block must ignore
  function automatic void gap_word(output logic [63:0] data, output logic [7:0] ctrl);
    int lane = int'($urandom % 8);
    case ($urandom % 6)
      0, 1: begin
        // start in lane 4 with a broken preamble
        data = {8'h00, 8'h55, 8'hAA, 8'hFB, {4{8'h07}}};
        ctrl = 8'h1F;
      end
      2: begin
        // start in lane 4 with a good preamble, after data
        data = {8'h55, 8'h55, 8'h55, 8'hFB, 32'($urandom)};
        ctrl = 8'h10;
      end
      3: begin
        // express start in lane 0
        data = {8'hD5, {6{8'h55}}, 8'hFB};
        ctrl = 8'h01;
      end
      4: begin
        // terminate
        data = {8{8'h07}};
        data[8*lane+:8] = 8'hFD;
        ctrl = 8'hFF;
      end
      default: begin
        data = {$urandom, $urandom};
        ctrl = 8'($urandom);
      end
    endcase
  endfunction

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

    if (pcs_rx_noise[PORT]) begin
      logic [63:0] data;
      logic [7:0] ctrl;
      gap_word(data, ctrl);
      gap_data <= data;
      gap_ctrl <= ctrl;
    end
  end
endmodule
