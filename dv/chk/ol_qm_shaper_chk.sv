`include "ol_defs.vh"

module ol_qm_shaper_chk #(
    parameter int SQS = 32,
    parameter int SQ_W = 5,
    parameter int CHG_W = 14,
    parameter int SHP_W = 97,
    parameter int CREDIT_W = 32,
    parameter int OUTSTANDING_MAX = 31
) (
    input logic                    clk,
    input logic                    rst,
    input logic [     2*CHG_W-1:0] charge,
    input logic [         SQS-1:0] queued,
    input logic                    take_valid,
    input logic                    drain_valid,
    input logic [         SQS-1:0] deq_hot,
    input logic                    cmd_valid,
    input logic                    cmd_write,
    input logic [        SQ_W-1:0] cmd_sq,
    input logic [       SHP_W-1:0] cmd_cfg,
    input logic [   SQS*SHP_W-1:0] cfg_all,
    input logic [SQS*CREDIT_W-1:0] credit_all,
    input logic [         SQS-1:0] eligible
);

  localparam int SQ_BASE = `OL_CLASSES;

  function automatic logic signed [CREDIT_W-1:0] credit_of(int sq);
    return credit_all[sq*CREDIT_W+:CREDIT_W];
  endfunction

  function automatic logic [SHP_W-1:0] cfg_of(int sq);
    return cfg_all[sq*SHP_W+:SHP_W];
  endfunction

  // reports of one cycle for a stream queue
  function automatic int dones_for(int sq);
    int n = 0;
    for (int ch = 0; ch < 2; ch++) begin
      automatic logic [CHG_W-1:0] report = charge[ch*CHG_W+:CHG_W];
      if (int'(report[`OL_CHG_QUEUE]) == SQ_BASE + sq && report[`OL_CHG_DONE]) n++;
    end
    return n;
  endfunction

  function automatic bit charged(int sq);
    for (int ch = 0; ch < 2; ch++) begin
      automatic logic [CHG_W-1:0] report = charge[ch*CHG_W+:CHG_W];
      if (int'(report[`OL_CHG_QUEUE]) == SQ_BASE + sq && report[`OL_CHG_BYTES] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // frames taken and not yet done, counted here from the shaper inputs
  int outstanding[SQS];
  int outstanding_last[SQS];
  logic [SQS*SHP_W-1:0] cfg_last;
  logic [SQS*CREDIT_W-1:0] credit_last;
  logic started;

  always @(posedge clk) begin
    if (rst) begin
      started <= 1'b0;
      for (int sq = 0; sq < SQS; sq++) begin
        outstanding[sq] = 0;
        outstanding_last[sq] = 0;
      end
    end else begin
      started <= 1'b1;
      for (int sq = 0; sq < SQS; sq++) begin
        automatic int dones = dones_for(sq);
        automatic bit taking = take_valid && deq_hot[sq];
        automatic bit draining = drain_valid && deq_hot[sq];

        // one done per outstanding frame, and charges only for them
        a_done_outstanding :
        assert (dones + int'(draining) <= outstanding[sq])
        else
          $error(
              "ol_qm_shaper: stream queue %0d has %0d done and %0d drained with %0d outstanding",
              sq,
              dones,
              draining,
              outstanding[sq]
          );
        a_charge_outstanding :
        assert (!charged(sq) || outstanding[sq] > 0)
        else $error("ol_qm_shaper: stream queue %0d charged with no frame outstanding", sq);

        // a shaped queue is taken in the cycle after its selection
        if (taking && started && cfg_last[sq*SHP_W+`OL_SHP_EN]) begin
          a_take_no_outstanding :
          assert (outstanding_last[sq] == 0)
          else
            $error(
                "ol_qm_shaper: stream queue %0d selected with %0d frames outstanding",
                sq,
                outstanding_last[sq]
            );
          a_take_credit :
          assert ($signed(credit_last[sq*CREDIT_W+:CREDIT_W]) >= 0 && credit_of(sq) >= 0)
          else
            $error(
                "ol_qm_shaper: stream queue %0d selected with credit %0d",
                sq,
                $signed(
                    credit_last[sq*CREDIT_W+:CREDIT_W]
                )
            );
        end

        outstanding_last[sq] = outstanding[sq];
        outstanding[sq] = outstanding[sq] + int'(taking) - int'(draining) - dones;
        a_outstanding_range :
        assert (outstanding[sq] <= OUTSTANDING_MAX)
        else
          $error("ol_qm_shaper: stream queue %0d has %0d frames outstanding", sq, outstanding[sq]);
      end
    end
    cfg_last <= cfg_all;
    credit_last <= credit_all;
  end

  // Credit of every enabled shaper stays between the limits that its last
  // update used, and a disabled shaper keeps zero.
  always @(posedge clk) begin
    if (!rst && started) begin
      for (int sq = 0; sq < SQS; sq++) begin
        automatic logic [SHP_W-1:0] used = cfg_last[sq*SHP_W+:SHP_W];
        automatic logic signed [CREDIT_W-1:0] hi = used[`OL_SHP_HI];
        automatic logic signed [CREDIT_W-1:0] lo = used[`OL_SHP_LO];
        automatic logic signed [CREDIT_W-1:0] credit = credit_of(sq);
        if (used[`OL_SHP_EN]) begin
          a_credit_range :
          assert (credit <= hi && credit >= lo)
          else
            $error(
                "ol_qm_shaper: stream queue %0d credit %0d outside [%0d, %0d]", sq, credit, lo, hi
            );
        end else begin
          a_credit_zero :
          assert (credit == 0)
          else $error("ol_qm_shaper: disabled stream queue %0d has credit %0d", sq, credit);
        end
      end
    end
  end

  // an unshaped queue is never held back, except while a write enables it
  always @(posedge clk) begin
    if (!rst && started) begin
      for (int sq = 0; sq < SQS; sq++) begin
        automatic bit enabling = cmd_valid && cmd_write && cmd_sq == sq && cmd_cfg[`OL_SHP_EN];
        a_unshaped_eligible :
        assert (cfg_last[sq*SHP_W+`OL_SHP_EN] || cfg_of(
            sq
        ) [`OL_SHP_EN] || enabling || eligible[sq])
        else $error("ol_qm_shaper: unshaped stream queue %0d not eligible", sq);
      end
    end
  end

  // a write leaves the new parameters in the next cycle
  a_write_lands :
  assert property (@(posedge clk) disable iff (rst) cmd_valid && cmd_write |=> cfg_all[$past(
      cmd_sq
  )*SHP_W+:SHP_W] == $past(
      cmd_cfg
  ));

  logic [SQS-1:0] enabled;

  always_comb begin
    for (int sq = 0; sq < SQS; sq++) enabled[sq] = cfg_all[sq*SHP_W+`OL_SHP_EN];
  end

  c_shaped_take :
  cover property (@(posedge clk) disable iff (rst) take_valid && |(deq_hot & enabled));

  c_shaped_drain :
  cover property (@(posedge clk) disable iff (rst) drain_valid && |(deq_hot & enabled));

  c_shaped_waits :
  cover property (@(posedge clk) disable iff (rst) |(queued & enabled & ~eligible));

endmodule
