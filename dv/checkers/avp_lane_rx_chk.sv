// Lane frame registers in reset
module avp_lane_rx_chk #(
  parameter int REGNUM_W = 14
) (
  input logic                clk,
  input logic                rst_n,
  input logic                clean_q,
  input logic                crc_err_q,
  input logic                ln_hdr_seen,
  input logic [REGNUM_W-1:0] ln_hdr_num
);

  // RESET RELEASE
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_frame :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    !clean_q && !crc_err_q && !ln_hdr_seen && ln_hdr_num == '0)
  else $error("lane frame state not reset (header number %0d)", ln_hdr_num);

endmodule

bind avp_lane_rx avp_lane_rx_chk #(.REGNUM_W(REGNUM_W)) u_chk (.*);
