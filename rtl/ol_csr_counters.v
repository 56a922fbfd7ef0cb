`include "ol_defs.vh"

module ol_csr_counters #(
    parameter PORTS    = `OL_PORTS,
    parameter PER_PORT = 8,
    parameter INDEX_W  = 3
) (
    input                       clk,
    input                       rst,
    input  [PORTS*PER_PORT-1:0] events,
    input  [    `OL_PORT_W-1:0] rd_port,
    input  [       INDEX_W-1:0] rd_index,
    output [              31:0] rd_data
);

  localparam COUNTERS = PORTS * PER_PORT;

  reg     [PORTS*PER_PORT-1:0] events_reg;
  reg     [   COUNTERS*32-1:0] count_reg;
  reg     [              31:0] port_data_reg[0:PORTS-1];
  reg     [              31:0] rd_data_reg;
  reg     [              31:0] port_select;
  integer                      counter;
  integer                      port;

  // events are registered once to cut the paths from the units
  always @(posedge clk) begin
    if (rst) begin
      events_reg <= {(PORTS * PER_PORT) {1'b0}};
    end else begin
      events_reg <= events;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {(COUNTERS * 32) {1'b0}};
    end else begin
      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        if (events_reg[counter]) begin
          count_reg[32*counter+:32] <= count_reg[32*counter+:32] + 32'd1;
        end
      end
    end
  end

  // read: counter within each port, then the port
  always @(posedge clk) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      port_data_reg[port] <= count_reg[32*(port*PER_PORT+{{(32-INDEX_W) {1'b0}}, rd_index})+:32];
    end
    rd_data_reg <= port_select;
  end

  // port select, one-hot so that no read passes the last port
  always @(*) begin
    port_select = 32'd0;
    for (port = 0; port < PORTS; port = port + 1) begin
      if ({{(32 - `OL_PORT_W) {1'b0}}, rd_port} == port) begin
        port_select = port_data_reg[port];
      end
    end
  end

  assign rd_data = rd_data_reg;

endmodule
