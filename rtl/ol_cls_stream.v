`include "ol_defs.vh"

module ol_cls_stream (
    input                     clk,
    input                     rst,
    input                     look_valid,
    input  [   `OL_MAC_W-1:0] look_da,
    input  [   `OL_VID_W-1:0] look_vid,
    output                    hit,
    output [`OL_STREAM_W-1:0] handle,
    output [  `OL_SCFG_W-1:0] cfg,
    output                    hold,
    input                     st_cmd_valid,
    output                    st_cmd_ready,
    input                     st_cmd_write,
    input  [`OL_STREAM_W-1:0] st_cmd_index,
    input  [  `OL_SKEY_W-1:0] st_cmd_key,
    input  [  `OL_SCFG_W-1:0] st_cmd_cfg,
    output                    st_rsp_valid,
    output [  `OL_SKEY_W-1:0] st_rsp_key,
    output [  `OL_SCFG_W-1:0] st_rsp_cfg
);

  localparam STREAMS = `OL_STREAMS;
  localparam MATCH_W = `OL_MAC_W + `OL_VID_W;

  // Host command steps, bit k of step_reg being cycle k+1 after the command
  // is taken. The arbiter grants nothing in cycle 1, so no header is
  // compared in cycle 2 when the key changes and none reads the
  // configuration in cycle 4 when the host does. Headers compared before
  // cycle 2 read the old configuration by cycle 3, later ones the new one
  // from cycle 5.
  localparam STEP_HOLD = 0;
  localparam STEP_KEY = 1;
  localparam STEP_RAM = 3;
  localparam STEP_RSP = 5;
  localparam STEPS = 6;

  // key store
  reg  [        STREAMS-1:0] key_valid_reg;
  wire [STREAMS*MATCH_W-1:0] key_match;
  wire                       key_write;

  // lookup pipeline
  wire [        STREAMS-1:0] match;
  reg  [        STREAMS-1:0] match_reg;
  reg                        match_valid_reg;
  wire                       match_any;
  wire [   `OL_STREAM_W-1:0] match_index;
  reg                        hit_reg;
  reg  [   `OL_STREAM_W-1:0] handle_reg;

  // host command
  reg  [          STEPS-1:0] step_reg;
  reg                        cmd_write_reg;
  reg  [   `OL_STREAM_W-1:0] cmd_index_reg;
  reg  [     `OL_SKEY_W-1:0] cmd_key_reg;
  reg  [     `OL_SCFG_W-1:0] cmd_cfg_reg;
  reg  [     `OL_SKEY_W-1:0] rsp_key_reg;
  reg                        rsp_written_reg;
  reg  [        STREAMS-1:0] written_reg;
  wire                       cmd_take;

  // configuration ram
  wire                       ram_host;
  wire                       ram_en;
  wire                       ram_we;
  wire [   `OL_STREAM_W-1:0] ram_addr;
  wire [     `OL_SCFG_W-1:0] ram_rdata;

  genvar entry;

  // key store in flops and parallel compare
  assign key_write = step_reg[STEP_KEY] && cmd_write_reg;

  generate
    for (entry = 0; entry < STREAMS; entry = entry + 1) begin : g_entry
      reg [MATCH_W-1:0] key_reg;

      always @(posedge clk) begin
        if (key_write && cmd_index_reg == entry) begin
          key_reg <= {cmd_key_reg[`OL_SKEY_VID], cmd_key_reg[`OL_SKEY_DA]};
        end
      end

      assign key_match[MATCH_W*entry+:MATCH_W] = key_reg;
      assign match[entry] = key_valid_reg[entry] && (key_reg == {look_vid, look_da});
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      match_valid_reg <= 1'b0;
      hit_reg <= 1'b0;
    end else begin
      match_valid_reg <= look_valid;
      hit_reg <= match_valid_reg && match_any;
    end
  end

  always @(posedge clk) begin
    match_reg  <= match;
    handle_reg <= match_index;
  end

  // lowest index wins
  ol_cls_penc #(
      .INDEX_W(`OL_STREAM_W)
  ) u_penc (
      .vector(match_reg),
      .any   (match_any),
      .index (match_index)
  );

  // host command steps
  assign cmd_take = st_cmd_valid && st_cmd_ready;
  assign st_cmd_ready = !rst && !(|step_reg);

  always @(posedge clk) begin
    if (rst) begin
      step_reg <= {STEPS{1'b0}};
    end else begin
      step_reg <= {step_reg[STEPS-2:0], cmd_take};
    end
  end

  always @(posedge clk) begin
    if (cmd_take) begin
      cmd_write_reg <= st_cmd_write;
      cmd_index_reg <= st_cmd_index;
      cmd_key_reg   <= st_cmd_key;
      cmd_cfg_reg   <= st_cmd_cfg;
    end
  end

  // key write, one cycle for the whole entry
  always @(posedge clk) begin
    if (rst) begin
      key_valid_reg <= {STREAMS{1'b0}};
      written_reg   <= {STREAMS{1'b0}};
    end else if (key_write) begin
      key_valid_reg[cmd_index_reg] <= cmd_key_reg[`OL_SKEY_VALID];
      written_reg[cmd_index_reg]   <= 1'b1;
    end
  end

  // key read
  always @(posedge clk) begin
    if (step_reg[STEP_RAM]) begin
      rsp_key_reg <= {key_valid_reg[cmd_index_reg], key_match[MATCH_W*cmd_index_reg+:MATCH_W]};
      rsp_written_reg <= written_reg[cmd_index_reg];
    end
  end

  // configuration by handle, host in its reserved cycle
  assign ram_host = step_reg[STEP_RAM];
  assign ram_en   = ram_host || hit_reg;
  assign ram_we   = ram_host && cmd_write_reg;
  assign ram_addr = ram_host ? cmd_index_reg : handle_reg;

  ol_ram_sp #(
      .DEPTH  (STREAMS),
      .WIDTH  (`OL_SCFG_W),
      .OUT_REG(1)
  ) u_cfg_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(cmd_cfg_reg),
      .rdata(ram_rdata)
  );

  assign hit = hit_reg;
  assign handle = handle_reg;
  assign cfg = ram_rdata;
  assign hold = step_reg[STEP_HOLD];
  assign st_rsp_valid = !rst && step_reg[STEP_RSP] && !cmd_write_reg;
  // neither the keys nor the ram are cleared at reset, so an entry never
  // committed reads as zero
  assign st_rsp_key = rsp_written_reg ? rsp_key_reg : {`OL_SKEY_W{1'b0}};
  assign st_rsp_cfg = rsp_written_reg ? ram_rdata : {`OL_SCFG_W{1'b0}};

endmodule
