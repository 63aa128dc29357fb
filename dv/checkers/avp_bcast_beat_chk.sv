// Beat sequencer registers in reset
module avp_bcast_beat_chk #(
  parameter int TAG_W   = 3,
  parameter int GROUP_W = 2,
  parameter int BEAT_W  = 4
) (
  input wire               clk,
  input wire               rst_n,
  input wire               beat_busy,
  input wire [GROUP_W-1:0] beat_group,
  input wire [ BEAT_W-1:0] beat_beat,
  input wire [  TAG_W-1:0] beat_tag
);

  // RESET RELEASE
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_beat :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    !beat_busy && beat_group == '0 && beat_beat == '0 && beat_tag == '0)
  else $error("beat sequencer not reset (group %0d, beat %0d, tag %0d)", beat_group, beat_beat, beat_tag);

endmodule

bind avp_bcast_beat avp_bcast_beat_chk #(
  .TAG_W  (TAG_W),
  .GROUP_W(GROUP_W),
  .BEAT_W (BEAT_W)
) u_chk (.*);
