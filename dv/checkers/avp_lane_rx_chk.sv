// Lane frame registers in reset and the local recovery rules
module avp_lane_rx_chk #(
  parameter int REGNUM_W   = 14,
  parameter int WORD_W     = 64,
  parameter int CRC_W      = 32,
  parameter int LATE_W     = 7,
  parameter int BEHIND_MAX = 8,
  parameter int LOSS_MAX   = 8
) (
  input logic                clk,
  input logic                rst_n,
  input logic                clean_q,
  input logic                crc_err_q,
  input logic                ln_hdr_seen,
  input logic [REGNUM_W-1:0] ln_hdr_num,
  input logic [  WORD_W-1:0] ln_tdata,
  input logic [   CRC_W-1:0] ln_tcrc,
  input logic                ln_tvalid,
  input logic                ln_tready,
  input logic                ln_enable,
  input logic                ln_ref_valid,
  input logic [REGNUM_W-1:0] ln_ref_num,
  input logic                hold,
  input logic                header,
  input logic                single_word,
  input logic                stale_header,
  input logic                stale_single,
  input logic                held_once_q,
  input logic                held_confirmed_q,
  input logic                record_valid_q,
  input logic [REGNUM_W-1:0] record_step_q,
  input logic [  LATE_W-1:0] late_q,
  input logic [REGNUM_W-1:0] behind_q
);

  localparam int LATE_FIELD_MAX = (1 << LATE_W) - 1;
  localparam int LATE_ROOM = (1 << (REGNUM_W - 1)) - BEHIND_MAX;
  localparam int LATE_MAX = LATE_ROOM < LATE_FIELD_MAX ? LATE_ROOM : LATE_FIELD_MAX;

  // RESET RELEASE
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_frame :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    !clean_q && !crc_err_q && !ln_hdr_seen && ln_hdr_num == '0 && late_q == '0 && !record_valid_q &&
      !held_once_q && !held_confirmed_q)
  else $error("lane frame state not reset (header number %0d)", ln_hdr_num);

  // DISTANCE FROM E
  // d = (n - R - 1) mod 256 read as signed, formed here apart from the lane
  logic signed [REGNUM_W-1:0] distance;
  int                         recorded;  // a

  assign distance = $signed(ln_tdata[REGNUM_W-1:0] - ln_ref_num - 1'b1);
  assign recorded = int'(record_step_q) - 1;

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

  a_hold_in_loss_window :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> ln_ref_valid && distance >= 1 && int'(distance) <= LOSS_MAX)
  else $error("header held at distance %0d from E", distance);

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

  // A frame is discarded as behind only for -BEHIND_MAX - m <= d <= -1
  a_behind_window :
  assert property (@(posedge clk) disable iff (!rst_n) stale_header || stale_single |->
    ln_ref_valid && distance <= -1 && int'(distance) >= -BEHIND_MAX - int'(late_q))
  else $error("frame discarded at distance %0d from E with m = %0d", distance, late_q);

  // A header taken as a frame is neither behind nor meant for a hold
  a_taken_outside :
  assert property (@(posedge clk) disable iff (!rst_n) (header || single_word) && ln_ref_valid |->
    !(distance <= -1 && int'(distance) >= -BEHIND_MAX - int'(late_q)) &&
      !(held_sure && distance >= 1 && int'(distance) <= LOSS_MAX) &&
      !(!held_before && (distance == 1 || (record_valid_q && int'(distance) == recorded))))
  else $error("header taken at distance %0d from E", distance);

  // RECORDED DISTANCE
  a_record_range :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid_q |-> recorded >= 1 && recorded <= LOSS_MAX)
  else $error("recorded distance %0d outside 1 to %0d", recorded, LOSS_MAX);

  a_record_set :
  assert property (@(posedge clk) disable iff (!rst_n) (header || single_word) && ln_enable |=> record_valid_q == $past(
    ln_ref_valid && distance >= 1 && int'(distance) <= LOSS_MAX
  ))
  else $error("recorded distance does not follow the frame taken at distance %0d", $past(distance));

  a_record_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (stale_header || stale_single || hold) || !ln_enable |=> !record_valid_q)
  else $error("recorded distance kept past a judgement or a mask change");

  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ln_enable && !(header || single_word || stale_header || stale_single || hold) |=> $stable(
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

  // The count steps by one at a watchdog close, and a taken frame or a held
  // header clears it, in the closing cycle too
  a_late_step :
  assert property (@(posedge clk) disable iff (!rst_n) late_q == '0 || late_q == 1 || late_q == $past(
    late_q
  ) || int'(late_q) == int'($past(
    late_q
  )) + 1)
  else $error("lateness count moved from %0d to %0d", $past(late_q), late_q);

endmodule

bind avp_lane_rx avp_lane_rx_chk #(
  .REGNUM_W  (REGNUM_W),
  .WORD_W    (WORD_W),
  .CRC_W     (CRC_W),
  .LATE_W    (LATE_W),
  .BEHIND_MAX(BEHIND_MAX),
  .LOSS_MAX  (LOSS_MAX)
) u_chk (.*);
