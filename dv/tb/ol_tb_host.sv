`timescale 1ns / 1ps

module ol_tb_host (
    input  logic        clk,
    input  logic        rst,
    output logic [63:0] s_tdata,
    output logic [ 7:0] s_tkeep,
    output logic        s_tlast,
    output logic [ 8:0] s_tuser,
    output logic        s_tvalid,
    input  logic        s_tready,
    input  logic [63:0] m_tdata,
    input  logic [ 7:0] m_tkeep,
    input  logic        m_tlast,
    input  logic [ 3:0] m_tuser,
    input  logic        m_tvalid,
    output logic        m_tready
);
  import ol_tb_pkg::*;

  ol_frame current;
  int beat;
  int beats;
  byte unsigned received[$];
  longint receive_start;
  int receive_user;
  int capture_fd;
  logic rst_stage;

  function automatic void drive_beat();
    int n = current.data.size();
    for (int i = 0; i < 8; i++) begin
      s_tdata[8*i+:8] <= (beat * 8 + i < n) ? current.data[beat*8+i] : 8'h00;
      s_tkeep[i] <= beat * 8 + i < n;
    end
    s_tlast  <= beat == beats - 1;
    s_tuser  <= current.directed;
    s_tvalid <= 1;
  endfunction

  initial begin
    s_tvalid = 0;
    s_tdata = 0;
    s_tkeep = 0;
    s_tlast = 0;
    s_tuser = 0;
    m_tready = 0;
    current = null;
    capture_fd = 0;
    rst_stage = 1;
  end

  // The block takes rst through its two-stage synchronizer, so its last
  // reset edge is the one after rst_stage falls, and a beat driven then is
  // offered in the first cycle after reset. A beat taken after rst rises
  // belongs to a frame that the reset discards, so the model does not see it.
  always @(posedge clk) begin
    rst_stage <= rst;
  end

  // source
  always @(posedge clk) begin
    if (rst_stage) begin
      s_tvalid <= 0;
      if (current != null) talker_busy[HOST]--;
      current = null;
    end else if (rst) begin
      if (s_tready) s_tvalid <= 0;
    end else begin
      if (s_tvalid && s_tready) begin
        host_last_accept = cycle;
        if (beat == 0) begin
          current.start_cycle = cycle;
          log_ingress(current);
          model.frame_start(current);
        end
        beat++;
        note_progress();
        if (beat == beats) begin
          current.end_cycle = cycle;
          model.frame_end(current);
          sb.frame_ended(current);
          current = null;
          talker_busy[HOST]--;
        end
      end
      if (current == null && host_queue.size() != 0) begin
        current = host_queue.pop_front();
        talker_busy[HOST]++;
        beat = 0;
        beats = (current.data.size() + 7) / 8;
        if (beats == 0) beats = 1;
      end
      if (!(s_tvalid && !s_tready)) begin
        if (current != null && ($urandom % 100) >= host_gap_percent) drive_beat();
        else s_tvalid <= 0;
      end
    end
  end

  // sink
  always @(posedge clk) begin
    if (rst) begin
      m_tready <= 0;
      received.delete();
    end else begin
      if (m_tvalid && m_tready) begin
        if (capture_fd == 0) begin
          capture_fd = $fopen($sformatf("%s/tx_port%0d.txt", out_dir, HOST), "w");
          if (capture_fd == 0) $fatal(1, "cannot open host capture in %s", out_dir);
        end
        if (received.size() == 0) begin
          receive_start = cycle;
          receive_user  = m_tuser;
        end else if (m_tuser != receive_user) tb_error("host: m_axis_tuser changed inside a frame");
        if (!m_tlast && m_tkeep != 8'hFF) tb_error($sformatf("host: tkeep 0x%02x before the last beat", m_tkeep));
        if (m_tkeep == 0 || ((m_tkeep + 8'h01) & m_tkeep) != 0)
          tb_error($sformatf("host: tkeep 0x%02x not contiguous from bit 0", m_tkeep));
        for (int i = 0; i < 8; i++) if (m_tkeep[i]) received.push_back(m_tdata[8*i+:8]);
        if (m_tlast) begin
          $fdisplay(capture_fd, "%0d ok %s", receive_start, hex_string(received));
          sb.observe(HOST, received, "ok", receive_start, receive_user);
          received.delete();
        end
      end
      m_tready <= ($urandom % 100) < host_ready_percent;
    end
  end
endmodule
