// Reference R and the pick of the region number
module avp_rx_regnum_chk (
  clk,
  rst_n,
  end_s1,
  ref_valid_q,
  ref_q,
  exp_q,
  hold_q,
  pick_q,
  voted_q,
  option_pick,
  rn_lane_options,
  rn_lane_mask,
  rn_aligned,
  rn_ref_valid,
  rn_settled_valid
);

  `include "avp_params.vh"

  parameter int LANES = AVP_LANES;
  parameter int REGNUM_W = AVP_REGNUM_W;
  localparam int OPTIONS = LANES + 1;

  input logic clk;
  input logic rst_n;
  input logic end_s1;  // cycle after T0
  input logic ref_valid_q;
  input logic [REGNUM_W-1:0] ref_q;
  input logic [REGNUM_W-1:0] exp_q;
  input logic [REGNUM_W-1:0] hold_q;
  input logic [LANES-1:0] pick_q;  // lane that gives the region number, registered at T0
  input logic [LANES-1:0] voted_q;  // clean frames that voted at T0
  input logic [OPTIONS-1:0] option_pick;  // option vector of R, formed in the cycle after T0
  input logic [LANES*OPTIONS-1:0] rn_lane_options;  // option vector of each lane, registered at T0
  input logic [LANES-1:0] rn_lane_mask;  // lane mask in force
  input logic [LANES-1:0] rn_aligned;
  input logic rn_ref_valid;  // R as the lanes judge with it
  input logic rn_settled_valid;

  // MASK CHANGE
  // The checker keeps its own copy of the mask, from the second cycle after
  // reset on. A change that leaves no aligned lane in the new mask drops R.
  logic [LANES-1:0] mask_before;
  logic             mask_known;
  logic             drop;

  always @(posedge clk) mask_before <= rn_lane_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_known <= 1'b0;
    else mask_known <= 1'b1;
  end

  assign drop = mask_known && rn_lane_mask != mask_before && (rn_lane_mask & rn_aligned) == '0;

  // REFERENCE
  // R changes only as a region completes, and it becomes invalid only by a
  // mask change that leaves no aligned lane
  a_ref_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ref_valid_q) || ref_q != $past(ref_q) |-> $past(end_s1))
  else $error("R changed outside a completion");

  a_ref_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> !ref_valid_q)
  else $error("R valid after a mask change to %b that left no aligned lane", $past(rn_lane_mask));

  a_ref_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(ref_valid_q) |-> $past(drop))
  else $error("R became invalid without a reset or a mask change that left no aligned lane");

  // The lanes judge the first cycle of such a mask without R
  a_drop_hides_ref :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !rn_ref_valid && !rn_settled_valid)
  else $error("lanes judge with R in the first cycle of the mask %b that left no aligned lane", rn_lane_mask);

  // A lane aligns only against a valid R, and R is dropped only when no
  // aligned lane is left, so an aligned lane in the mask always has R
  a_aligned_has_ref :
  assert property (@(posedge clk) disable iff (!rst_n) (rn_lane_mask & rn_aligned) != '0 |-> ref_valid_q)
  else $error("aligned lanes %b in the mask with R invalid", rn_lane_mask & rn_aligned);

  // A completion loads R, unless the mask change of that cycle drops it
  a_ref_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) end_s1 && (voted_q != '0 || ref_valid_q) && !drop |=> ref_valid_q)
  else $error("R invalid after a completion with a clean frame or a valid R");

  // The pick and the clean frames are taken together at T0, so a region with
  // a clean frame always has a lane to take its number from
  a_pick_from_votes :
  assert property (@(posedge clk) disable iff (!rst_n) end_s1 |-> $onehot0(
    pick_q
  ) && (pick_q & ~voted_q) == '0 && (pick_q == '0) == (voted_q == '0))
  else $error("pick %b for the clean frames %b", pick_q, voted_q);

  // E and R + 2 follow R
  a_ref_steps :
  assert property (@(posedge clk) disable iff (!rst_n) exp_q == REGNUM_W'(ref_q + 1'b1) && hold_q == REGNUM_W'(ref_q + 2'd2))
  else $error("R %0d with E %0d and R + 2 %0d", ref_q, exp_q, hold_q);

  // LANE OPTIONS
  // The option vector each lane registered at T0 is the one that selects R
  // in the next cycle, and it is clear in every other cycle
  a_lane_options :
  assert property (@(posedge clk) disable iff (!rst_n) rn_lane_options == {LANES{option_pick}})
  else $error("lane option vectors %b with the option vector %b of R", rn_lane_options, option_pick);

endmodule

bind avp_rx_regnum avp_rx_regnum_chk #(
  .LANES   (LANES),
  .REGNUM_W(REGNUM_W)
) u_chk (
  .end_s1(rn_region_end_s1),
  .*
);
