// Lane frame registers in reset and the local recovery rules
module avp_lane_rx_chk #(
  parameter int REGNUM_W = 14,
  parameter int WORD_W   = 64,
  parameter int LATE_W   = 7
) (
  input logic                clk,
  input logic                rst_n,
  input logic                clean_q,
  input logic                crc_err_q,
  input logic                ln_hdr_seen,
  input logic [REGNUM_W-1:0] ln_hdr_num,
  input logic [  WORD_W-1:0] ln_tdata,
  input logic                ln_tvalid,
  input logic                ln_tready,
  input logic                ln_ref_valid,
  input logic [REGNUM_W-1:0] ln_ref_num,
  input logic                hold,
  input logic                stale_header,
  input logic                stale_single,
  input logic [  LATE_W-1:0] late_q
);

  localparam int LATE_MAX = 126;

  // RESET RELEASE
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_frame :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    !clean_q && !crc_err_q && !ln_hdr_seen && ln_hdr_num == '0 && late_q == '0)
  else $error("lane frame state not reset (header number %0d)", ln_hdr_num);

  // DISTANCE FROM E
  // d = (n - R - 1) mod 256 read as signed, formed here apart from the lane
  logic signed [REGNUM_W-1:0] distance;

  assign distance = $signed(ln_tdata[REGNUM_W-1:0] - ln_ref_num - 1'b1);

  // A header is held only one ahead of E, and only once until it leaves
  logic held_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_before <= 1'b0;
    else if (ln_tvalid && ln_tready) held_before <= 1'b0;
    else if (hold) held_before <= 1'b1;
  end

  a_hold_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> ln_ref_valid && distance == 1)
  else $error("header held at distance %0d from E", distance);

  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !held_before)
  else $error("header held a second time");

  a_hold_waits :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !ln_tready)
  else $error("held header taken from the lane");

  // A frame is discarded as behind only for -1 - m <= d <= -1
  a_behind_window :
  assert property (@(posedge clk) disable iff (!rst_n) stale_header || stale_single |->
    ln_ref_valid && distance <= -1 && int'(distance) >= -1 - int'(late_q))
  else $error("frame discarded at distance %0d from E with m = %0d", distance, late_q);

  // LATENESS
  a_late_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(late_q) <= LATE_MAX)
  else $error("lateness count %0d above %0d", late_q, LATE_MAX);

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
  .REGNUM_W(REGNUM_W),
  .WORD_W  (WORD_W)
) u_chk (.*);
