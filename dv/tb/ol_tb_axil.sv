`timescale 1ns / 1ps

module ol_tb_axil (
    input  logic        clk,
    output logic [15:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [15:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);
  import ol_tb_pkg::*;

  int delay_percent = 30;
  bit protocol_check;
  bit locked;
  longint last_issue;
  longint last_read_accept;

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = 0;
    araddr = 0;
    wdata = 0;
    wstrb = 0;
    awprot = 0;
    arprot = 0;
    locked = 0;
  end

  // the block resets under a transaction: drop every valid and ready and free the bus
  function automatic void abort();
    awvalid <= 0;
    wvalid <= 0;
    bready <= 0;
    arvalid <= 0;
    rready <= 0;
    locked = 0;
  endfunction

  // a response stays valid and unchanged until it is taken
  logic bvalid_held;
  logic rvalid_held;
  logic [1:0] bresp_held;
  logic [1:0] rresp_held;
  logic [31:0] rdata_held;

  always @(posedge clk) begin
    if (protocol_check) begin
      if (bvalid_held && (!bvalid || bresp !== bresp_held))
        tb_error($sformatf("axi4-lite: write response changed or dropped before bready (bvalid %b bresp %0d)", bvalid,
                           bresp));
      if (rvalid_held && (!rvalid || rresp !== rresp_held || rdata !== rdata_held))
        tb_error($sformatf("axi4-lite: read response changed or dropped before rready (rvalid %b rdata 0x%08x)", rvalid,
                           rdata));
    end
    bvalid_held <= bvalid === 1'b1 && !bready;
    rvalid_held <= rvalid === 1'b1 && !rready;
    bresp_held  <= bresp;
    rresp_held  <= rresp;
    rdata_held  <= rdata;
  end

  task automatic random_wait();
    while (($urandom % 100) < delay_percent) @(posedge clk);
  endtask

  task automatic acquire();
    while (locked) @(posedge clk);
    locked = 1;
  endtask

  task automatic write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                       input bit quick = 0);
    bit aw_done, w_done;
    acquire();
    fork
      begin
        if (!quick) random_wait();
        awaddr  <= addr;
        awprot  <= 3'($urandom);
        awvalid <= 1;
        do @(posedge clk); while (!awready);
        awvalid <= 0;
      end
      begin
        if (!quick) random_wait();
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1;
        do @(posedge clk); while (!wready);
        wvalid <= 0;
      end
    join
    last_issue = cycle;
    if (!quick) random_wait();
    bready <= 1;
    do @(posedge clk); while (!bvalid);
    bready <= 0;
    if (bresp != 2'b00) tb_error($sformatf("write 0x%04x: bresp %0d", addr, bresp));
    model.write_reg(addr, data, strb);
    note_progress();
    locked = 0;
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, input bit quick = 0);
    acquire();
    if (!quick) random_wait();
    araddr  <= addr;
    arprot  <= 3'($urandom);
    arvalid <= 1;
    do @(posedge clk); while (!arready);
    last_read_accept = cycle;
    arvalid <= 0;
    if (!quick) random_wait();
    rready <= 1;
    do @(posedge clk); while (!rvalid);
    rready <= 0;
    data = rdata;
    if (rresp != 2'b00) tb_error($sformatf("read 0x%04x: rresp %0d", addr, rresp));
    note_progress();
    locked = 0;
  endtask
endmodule
