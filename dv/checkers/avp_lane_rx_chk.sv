// Lane frame registers in reset and the local recovery rules
module avp_lane_rx_chk #(
  parameter int REGNUM_W    = 14,
  parameter int WORD_W      = 64,
  parameter int CRC_W       = 32,
  parameter int LATE_W      = 7,
  parameter int BEHIND_MAX  = 8,
  parameter int LOSS_MAX    = 8,
  parameter int BEHIND_WAYS = 4
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   clean_q,
  input logic                   crc_err_q,
  input logic                   ln_hdr_seen,
  input logic [   REGNUM_W-1:0] ln_hdr_num,
  input logic [     WORD_W-1:0] ln_tdata,
  input logic [      CRC_W-1:0] ln_tcrc,
  input logic                   ln_tvalid,
  input logic                   ln_tlast,
  input logic                   ln_tready,
  input logic                   ln_enable,
  input logic                   ln_ref_valid,
  input logic [   REGNUM_W-1:0] ln_ref_num,
  input logic                   ln_trailer_ok,
  input logic                   ln_region_end_s1,
  input logic                   ln_any_vouched,
  input logic                   ln_all_shown,
  input logic                   ln_first,
  input logic                   ln_done,
  input logic                   ln_vouched,
  input logic                   ln_shown,
  input logic                   in_idle,
  input logic                   hold,
  input logic                   header,
  input logic                   single_word,
  input logic                   stale_header,
  input logic                   stale_single,
  input logic                   defer,
  input logic                   held_once_q,
  input logic                   held_confirmed_q,
  input logic                   deferred_q,
  input logic                   record_valid_q,
  input logic [   REGNUM_W-1:0] record_step_q,
  input logic [     LATE_W-1:0] late_q,
  input logic [   REGNUM_W-1:0] behind_q,
  input logic [BEHIND_WAYS-1:0] behind_way_q,
  input logic [     REGNUM_W:0] settled_start_q,
  input logic [     REGNUM_W:0] settled_wide_q,
  input logic [   REGNUM_W-1:0] ln_settled_num,
  input logic                   body_q,
  input logic                   delivered_q,
  input logic                   trailer,
  input logic                   crc_match,
  input logic                   aligned_q,
  input logic                   frame_exp_q,
  input logic                   ln_aligned
);

  localparam int LATE_FIELD_MAX = (1 << LATE_W) - 1;
  localparam int LATE_ROOM = (1 << (REGNUM_W - 1)) - BEHIND_MAX;
  localparam int LATE_MAX = LATE_ROOM < LATE_FIELD_MAX ? LATE_ROOM : LATE_FIELD_MAX;
  localparam int WIDE_MAX = (1 << (REGNUM_W - 1)) - 1;  // loss window end of an unaligned lane, far test offset

  // RESET RELEASE
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_frame :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    !clean_q && !crc_err_q && !ln_hdr_seen && ln_hdr_num == '0 && late_q == '0 && !record_valid_q &&
      !held_once_q && !held_confirmed_q && !deferred_q && !aligned_q && !frame_exp_q && !ln_vouched &&
      !ln_shown)
  else $error("lane frame state not reset (header number %0d)", ln_hdr_num);

  // DISTANCE FROM E
  // d = (n - R - 1) mod 256 read as signed, formed here apart from the lane
  logic signed [REGNUM_W-1:0] distance;
  int                         recorded;  // a

  assign distance = $signed(ln_tdata[REGNUM_W-1:0] - ln_ref_num - 1'b1);
  assign recorded = int'(record_step_q) - 1;

  // WINDOWS
  // Every lane has the behind window of its lateness count. A header further
  // behind is far behind on an unaligned lane, whose loss window reaches the
  // largest positive distance.
  logic in_behind;
  logic in_far;
  logic in_loss;
  int   loss_end;

  assign loss_end  = aligned_q ? LOSS_MAX : WIDE_MAX;
  assign in_behind = distance <= -1 && int'(distance) >= -BEHIND_MAX - int'(late_q);
  assign in_far    = !aligned_q && int'(distance) < -BEHIND_MAX - int'(late_q);
  assign in_loss   = distance >= 1 && int'(distance) <= loss_end;

  // The receiver's decision bits of the cycle after T0 describe the closed
  // region, so no lane is counted there
  logic lanes_vouched;
  logic lanes_shown;

  assign lanes_vouched = ln_any_vouched && !ln_region_end_s1;
  assign lanes_shown   = ln_all_shown && !ln_region_end_s1;

  // CRC FIELD COPY
  // The CRC compare reads the CRC field from its copy
  a_crc_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ln_tvalid |-> ln_tcrc == ln_tdata[CRC_W-1:0])
  else $error("CRC field copy %08h differs from the word (%08h)", ln_tcrc, ln_tdata[CRC_W-1:0]);

  // HOLDS
  // The checker keeps its own account of the holds of the header at the head
  logic held_before;
  logic held_sure;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_before <= 1'b0;
      held_sure   <= 1'b0;
    end else if (ln_tvalid && ln_tready) begin
      held_before <= 1'b0;
      held_sure   <= 1'b0;
    end else if (hold) begin
      held_before <= 1'b1;
      held_sure   <= held_sure || (record_valid_q && int'(distance) == recorded);
    end
  end

  a_hold_flags :
  assert property (@(posedge clk) disable iff (!rst_n) held_once_q == held_before && held_confirmed_q == held_sure)
  else $error("hold flags %b %b, expected %b %b", held_once_q, held_confirmed_q, held_before, held_sure);

  // The deferral is the header's first judgement, so after it only a header
  // already held by confirmation is held again
  logic deferred_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) deferred_before <= 1'b0;
    else if (defer) deferred_before <= 1'b1;
    else if (ln_tvalid && ln_tready) deferred_before <= 1'b0;
  end

  a_deferred_flag :
  assert property (@(posedge clk) disable iff (!rst_n) deferred_q == deferred_before)
  else $error("deferral flag %0d, expected %0d", deferred_q, deferred_before);

  a_hold_after_deferral :
  assert property (@(posedge clk) disable iff (!rst_n) hold && deferred_before |-> held_sure)
  else $error("header held at distance %0d after it was deferred", distance);

  a_hold_in_loss_window :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> ln_ref_valid && in_loss)
  else $error("header held at distance %0d from E, aligned %0d", distance, aligned_q);

  // At its first judgement a header is held one ahead or at the recorded
  // distance. Once held, only a header held by confirmation is held again.
  a_hold_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold && !held_before |-> distance == 1 || (record_valid_q && int'(distance) == recorded))
  else $error("header held at distance %0d at its first judgement", distance);

  a_hold_again :
  assert property (@(posedge clk) disable iff (!rst_n) hold && held_before |-> held_sure)
  else $error("header held once held again");

  a_hold_waits :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !ln_tready)
  else $error("held header taken from the lane");

  // A frame is discarded as behind in the behind window of the lane, or far
  // behind once a lane of the mask took a frame at E or discarded one behind
  a_behind_window :
  assert property (@(posedge clk) disable iff (!rst_n) stale_header || stale_single |->
    ln_ref_valid && (in_behind || (in_far && lanes_vouched)))
  else $error("frame discarded at distance %0d from E with m = %0d, aligned %0d", distance, late_q, aligned_q);

  // FAR BEHIND
  a_far_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) in_idle && ln_ref_valid && in_far && lanes_vouched |->
    stale_header || stale_single)
  else $error("far-behind header at distance %0d kept after a lane vouched for R", distance);

  a_far_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (header || single_word) && ln_ref_valid && in_far |->
    lanes_shown && !lanes_vouched)
  else $error("far-behind header at distance %0d taken before every lane showed a header", distance);

  a_far_take_when_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_idle && ln_ref_valid && in_far && lanes_shown && !lanes_vouched && (!ln_tlast || ln_trailer_ok) |->
    header || single_word)
  else $error("far-behind header at distance %0d not taken after every lane showed a header", distance);

  a_far_deferred :
  assert property (@(posedge clk) disable iff (!rst_n) in_idle && ln_ref_valid && in_far && !lanes_vouched && !lanes_shown
    |-> defer)
  else $error("far-behind header at distance %0d not deferred", distance);

  a_defer_far :
  assert property (@(posedge clk) disable iff (!rst_n) defer |-> ln_ref_valid && in_far && !lanes_vouched && !lanes_shown)
  else $error("header deferred at distance %0d with m = %0d, aligned %0d", distance, late_q, aligned_q);

  // A deferred header stays in the buffer and is not a delivery
  a_defer_waits :
  assert property (@(posedge clk) disable iff (!rst_n) defer |-> !ln_tready && !ln_first && !ln_done && !hold)
  else $error("deferred header taken, held or delivered");

  a_defer_keeps_late :
  assert property (@(posedge clk) disable iff (!rst_n) defer |=> int'(late_q) >= int'($past(late_q)))
  else $error("lateness count fell to %0d at a deferral", late_q);

  // REGION FLAGS
  // The checker keeps its own account of the flags since T0, which the cycle
  // after T0 clears unless the lane acts in it
  logic vouched;
  logic shown;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vouched <= 1'b0;
      shown   <= 1'b0;
    end else begin
      if (((header || single_word) && ln_ref_valid && distance == 0) || stale_header || stale_single) vouched <= 1'b1;
      else if (ln_region_end_s1) vouched <= 1'b0;
      if (header || single_word || hold || defer) shown <= 1'b1;
      else if (ln_region_end_s1) shown <= 1'b0;
    end
  end

  a_region_flags :
  assert property (@(posedge clk) disable iff (!rst_n) ln_vouched == vouched && ln_shown == shown)
  else $error("region flags %0d %0d, expected %0d %0d", ln_vouched, ln_shown, vouched, shown);

  // A header taken as a frame is neither behind nor meant for a hold
  a_taken_outside :
  assert property (@(posedge clk) disable iff (!rst_n) (header || single_word) && ln_ref_valid |->
    !in_behind && !(held_sure && in_loss) &&
      !(!held_before && !deferred_before && (distance == 1 || (record_valid_q && int'(distance) == recorded))))
  else $error("header taken at distance %0d from E, aligned %0d", distance, aligned_q);

  // RECORDED DISTANCE
  // A distance recorded on an unaligned lane is cleared by the judgement of
  // the header at d = 0 that aligns it, so an aligned lane keeps only the
  // narrow range
  a_record_range :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid_q |-> recorded >= 1 && recorded <= loss_end)
  else $error("recorded distance %0d outside 1 to %0d", recorded, loss_end);

  a_record_set :
  assert property (@(posedge clk) disable iff (!rst_n) (header || single_word) && ln_enable |=> record_valid_q == $past(
    ln_ref_valid && in_loss
  ))
  else $error("recorded distance does not follow the frame taken at distance %0d", $past(distance));

  a_record_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stale_header || stale_single || hold || defer) || !ln_enable |=> !record_valid_q)
  else $error("recorded distance kept past a judgement or a mask change");

  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ln_enable && !(header || single_word || stale_header || stale_single || hold || defer) |=> $stable(
    record_valid_q
  ))
  else $error("recorded distance changed without a judgement");

  // LATENESS
  a_late_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(late_q) <= LATE_MAX)
  else $error("lateness count %0d above %0d", late_q, LATE_MAX);

  a_behind_offset :
  assert property (@(posedge clk) disable iff (!rst_n) int'(behind_q) == int'(late_q) + BEHIND_MAX - 1)
  else $error("window offset %0d for m = %0d", behind_q, late_q);

  // The settled window starts are R minus the offset of the lane on every
  // lane, and R - 127 for the far test
  a_window_way :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(behind_way_q))
  else $error("window update %b", behind_way_q);

  a_settled_start :
  assert property (@(posedge clk) disable iff (!rst_n) settled_start_q == {1'b0, ln_settled_num} - {1'b0, behind_q})
  else $error("settled window start %0d for R %0d and offset %0d", settled_start_q, ln_settled_num, behind_q);

  a_settled_wide :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled_wide_q == {1'b0, ln_settled_num} - (REGNUM_W + 1)'(WIDE_MAX))
  else $error("settled far test start %0d for R %0d", settled_wide_q, ln_settled_num);

  // ALIGNMENT
  // The checker keeps its own account of the frame in flight: taken with R
  // valid at d = 0
  logic taken_at_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_at_exp <= 1'b0;
    else if (header) taken_at_exp <= ln_ref_valid && distance == 0;
  end

  a_aligned_port :
  assert property (@(posedge clk) disable iff (!rst_n) ln_aligned == aligned_q)
  else $error("aligned output %0d with the state %0d", ln_aligned, aligned_q);

  a_aligned_rises :
  assert property (@(posedge clk) disable iff (!rst_n) !aligned_q ##1 aligned_q |-> $past(
    ln_enable && trailer && crc_match && taken_at_exp
  ))
  else $error("lane aligned without a CRC-clean trailer of a frame taken with R valid at d = 0");

  a_aligned_set :
  assert property (@(posedge clk) disable iff (!rst_n) ln_enable && trailer && crc_match && taken_at_exp |=> aligned_q)
  else $error("CRC-clean trailer of a frame taken at d = 0 left the lane unaligned");

  a_aligned_kept :
  assert property (@(posedge clk) disable iff (!rst_n) aligned_q && ln_enable |=> aligned_q)
  else $error("aligned lane inside the mask became unaligned");

  a_unaligned_outside_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !ln_enable |=> !aligned_q)
  else $error("lane outside the mask kept its aligned state");

  a_frame_exp_in_body :
  assert property (@(posedge clk) disable iff (!rst_n) frame_exp_q |-> body_q && taken_at_exp)
  else $error("frame taken at d = 0 marked outside the frame body");

  // The count steps by one at a watchdog close, and a taken frame or a held
  // header clears it, in the closing cycle too
  a_late_step :
  assert property (@(posedge clk) disable iff (!rst_n) late_q == '0 || late_q == 1 || late_q == $past(
    late_q
  ) || int'(late_q) == int'($past(
    late_q
  )) + 1)
  else $error("lateness count moved from %0d to %0d", $past(late_q), late_q);

  // A close cuts a frame in its body, so a lane inside a frame or done with
  // it has m = 0, also at the trailer that aligns it
  a_late_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) body_q || delivered_q |-> late_q == '0)
  else $error("lateness count %0d inside or after a frame", late_q);

endmodule

bind avp_lane_rx avp_lane_rx_chk #(
  .REGNUM_W   (REGNUM_W),
  .WORD_W     (WORD_W),
  .CRC_W      (CRC_W),
  .LATE_W     (LATE_W),
  .BEHIND_MAX (BEHIND_MAX),
  .LOSS_MAX   (LOSS_MAX),
  .BEHIND_WAYS(BEHIND_WAYS)
) u_chk (.*);
