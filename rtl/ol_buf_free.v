`include "ol_defs.vh"

module ol_buf_free (
    input                           clk,
    input                           rst,
    input                           free0_valid,
    input      [    `OL_CELL_W-1:0] free0_cell,
    input                           free1_valid,
    input      [    `OL_CELL_W-1:0] free1_cell,
    output     [               1:0] avail,
    output     [    `OL_CELL_W-1:0] avail_cell0,
    output     [    `OL_CELL_W-1:0] avail_cell1,
    output                          avail_spare,
    input      [               1:0] take,
    output reg [`OL_CELL_CNT_W-1:0] free_cells
);

  localparam CELLS = `OL_CELLS;
  localparam GROUPS = 64;
  localparam GROUP_BITS = 64;
  localparam READY_DEPTH = 8;

  // lowest set bit, by bytes to keep the priority chains short
  function [5:0] first_set;
    input [63:0] bits;
    reg [7:0] byte_any;
    reg [23:0] byte_low;
    reg [2:0] byte_index;
    integer j;
    integer k;
    begin
      byte_any = 8'd0;
      byte_low = 24'd0;
      for (j = 0; j < 8; j = j + 1) begin
        byte_any[j] = |bits[8*j+:8];
        for (k = 7; k >= 0; k = k - 1) begin
          if (bits[8*j+k]) begin
            byte_low[3*j+:3] = k[2:0];
          end
        end
      end
      byte_index = 3'd0;
      for (j = 7; j >= 0; j = j - 1) begin
        if (byte_any[j]) begin
          byte_index = j[2:0];
        end
      end
      first_set = {byte_index, byte_low[3*byte_index+:3]};
    end
  endfunction

  reg [CELLS-1:0] map_reg;
  reg [GROUPS-1:0] group_reg;
  reg group_valid_reg;
  reg [5:0] group_index_reg;
  reg bits_valid_reg;
  reg [5:0] bits_index_reg;
  reg [GROUP_BITS-1:0] bits_reg;
  reg same_pick_reg;
  reg same_last_reg;
  reg pick_valid_reg;
  reg [`OL_CELL_W-1:0] pick_cell_reg;
  reg [GROUP_BITS-1:0] pick_onehot_reg;
  reg [GROUP_BITS-1:0] last_onehot_reg;

  // ready cells
  reg [`OL_CELL_W-1:0] ready_cell_reg[0:READY_DEPTH-1];
  reg [2:0] ready_rd_reg;
  reg [2:0] ready_wr_reg;
  reg [3:0] ready_count_reg;

  wire [3:0] in_flight = {3'd0, group_valid_reg} + {3'd0, bits_valid_reg} + {3'd0, pick_valid_reg};
  wire search = (ready_count_reg + in_flight) < READY_DEPTH;

  // group summary
  integer g;
  always @(posedge clk) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_reg[g] <= |map_reg[g*GROUP_BITS+:GROUP_BITS];
    end
  end

  // Searches alternate between the two halves of the groups. A search skips
  // the groups of the searches still in flight, whose picks the summary does
  // not show yet, so that a group with one free cell costs no empty search.
  reg half_reg;
  reg [GROUPS-1:0] flight1_reg;
  reg [GROUPS-1:0] flight2_reg;
  reg [GROUPS-1:0] flight3_reg;
  wire [GROUPS-1:0] half_mask = {{(GROUPS / 2) {half_reg}}, {(GROUPS / 2) {!half_reg}}};
  wire [GROUPS-1:0] group_open = group_reg & half_mask & ~(flight1_reg | flight2_reg | flight3_reg);

  always @(posedge clk) begin
    if (rst) begin
      half_reg    <= 1'b0;
      flight1_reg <= {GROUPS{1'b0}};
      flight2_reg <= {GROUPS{1'b0}};
      flight3_reg <= {GROUPS{1'b0}};
    end else begin
      half_reg <= !half_reg;
      flight1_reg <= group_valid_reg ? {{(GROUPS - 1) {1'b0}}, 1'b1} << group_index_reg :
          {GROUPS{1'b0}};
      flight2_reg <= flight1_reg;
      flight3_reg <= flight2_reg;
    end
  end

  // first group with a free cell
  always @(posedge clk) begin
    if (rst) begin
      group_valid_reg <= 1'b0;
      group_index_reg <= 6'd0;
    end else begin
      group_valid_reg <= search && (group_open != {GROUPS{1'b0}});
      group_index_reg <= first_set(group_open);
    end
  end

  // Bits of that group. Whether the picks to be masked fall in the same group
  // is found here, a cycle ahead of the search.
  wire pick_next_valid;

  always @(posedge clk) begin
    if (rst) begin
      bits_valid_reg <= 1'b0;
      bits_index_reg <= 6'd0;
      same_pick_reg  <= 1'b0;
      same_last_reg  <= 1'b0;
    end else begin
      bits_valid_reg <= group_valid_reg;
      bits_index_reg <= group_index_reg;
      same_pick_reg  <= pick_next_valid && (bits_index_reg == group_index_reg);
      same_last_reg  <= pick_valid_reg && (pick_cell_reg[11:6] == group_index_reg);
    end
    bits_reg <= map_reg[group_index_reg*GROUP_BITS+:GROUP_BITS];
  end

  // First free cell of that group. The bits were read before the two latest
  // picks cleared their cells in the map, so both are masked here.
  wire same_pick = same_pick_reg;
  wire same_last = same_last_reg;
  wire [GROUP_BITS-1:0] search_bits = bits_reg &
      ~(same_pick ? pick_onehot_reg : {GROUP_BITS{1'b0}}) &
      ~(same_last ? last_onehot_reg : {GROUP_BITS{1'b0}});
  wire [5:0] bit_index = first_set(search_bits);
  assign pick_next_valid = bits_valid_reg && (search_bits != {GROUP_BITS{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg  <= 1'b0;
      pick_cell_reg   <= {`OL_CELL_W{1'b0}};
      pick_onehot_reg <= {GROUP_BITS{1'b0}};
      last_onehot_reg <= {GROUP_BITS{1'b0}};
    end else begin
      pick_valid_reg  <= pick_next_valid;
      pick_cell_reg   <= {bits_index_reg, bit_index};
      pick_onehot_reg <= {{(GROUP_BITS - 1) {1'b0}}, 1'b1} << bit_index;
      last_onehot_reg <= pick_onehot_reg;
    end
  end

  // bitmap
  integer c;
  always @(posedge clk) begin
    if (rst) begin
      map_reg <= {CELLS{1'b1}};
    end else begin
      for (c = 0; c < CELLS; c = c + 1) begin
        if ((free0_valid && free0_cell == c[`OL_CELL_W-1:0]) ||
            (free1_valid && free1_cell == c[`OL_CELL_W-1:0])) begin
          map_reg[c] <= 1'b1;
        end else if (pick_valid_reg && pick_cell_reg == c[`OL_CELL_W-1:0]) begin
          map_reg[c] <= 1'b0;
        end
      end
    end
  end

  // ready cells, one push and up to two pops a cycle
  // The take comes late from the commit decision, so every outcome is
  // formed ahead and the take only selects one.
  wire [2:0] rd_after[0:3];
  wire [3:0] count_after[0:3];
  wire [3:0] count_pushed = ready_count_reg + {3'd0, pick_valid_reg};

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_take
      localparam [2:0] TAKE_RD = t;
      localparam [3:0] TAKE_COUNT = t;
      assign rd_after[t] = ready_rd_reg + TAKE_RD;
      assign count_after[t] = count_pushed - TAKE_COUNT;
    end
  endgenerate

  always @(posedge clk) begin
    if (pick_valid_reg) begin
      ready_cell_reg[ready_wr_reg] <= pick_cell_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ready_rd_reg <= 3'd0;
      ready_wr_reg <= 3'd0;
      ready_count_reg <= 4'd0;
    end else begin
      if (pick_valid_reg) begin
        ready_wr_reg <= ready_wr_reg + 3'd1;
      end
      ready_rd_reg <= rd_after[take];
      ready_count_reg <= count_after[take];
    end
  end

  assign avail = (ready_count_reg >= 4'd2) ? 2'd2 : ready_count_reg[1:0];
  assign avail_cell0 = ready_cell_reg[ready_rd_reg];
  assign avail_cell1 = ready_cell_reg[ready_rd_reg+3'd1];
  // a cell can be taken ahead of a commit and still leave two for it
  assign avail_spare = ready_count_reg >= 4'd3;

  // free count, with the take selecting among counts formed ahead
  // Each count is kept as a net of its own, because synthesis would
  // otherwise fold the four differences into one subtractor behind the take.
  wire [`OL_CELL_CNT_W-1:0] freed = free_cells + {{(`OL_CELL_CNT_W - 1) {1'b0}}, free0_valid} +
      {{(`OL_CELL_CNT_W - 1) {1'b0}}, free1_valid};
  wire [`OL_CELL_CNT_W-1:0] free_after[0:3];

  generate
    for (t = 0; t < 4; t = t + 1) begin : g_free_take
      localparam [`OL_CELL_CNT_W-1:0] TAKE_CELLS = t;
      (* keep *) wire [`OL_CELL_CNT_W-1:0] count = freed - TAKE_CELLS;
      assign free_after[t] = count;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      free_cells <= CELLS[`OL_CELL_CNT_W-1:0];
    end else begin
      free_cells <= free_after[take];
    end
  end

endmodule
