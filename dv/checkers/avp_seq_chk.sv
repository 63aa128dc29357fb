// Sequencer strobes and tags in reset
module avp_seq_chk #(
  parameter int TAG_W = 3
) (
  input logic             clk,
  input logic             rst_n,
  input logic             sq_vtx_v,
  input logic             sq_cls_v,
  input logic             sq_bc_v,
  input logic             sq_acc_v,
  input logic             sq_alpha_v,
  input logic             sq_sort_v,
  input logic             sq_drain_v,
  input logic             sq_outrd_v,
  input logic [TAG_W-1:0] sq_vtx_tag,
  input logic [TAG_W-1:0] sq_cls_tag,
  input logic [TAG_W-1:0] sq_bc_tag,
  input logic [TAG_W-1:0] sq_acc_tag,
  input logic [TAG_W-1:0] sq_alpha_tag,
  input logic [TAG_W-1:0] sq_sort_tag,
  input logic [TAG_W-1:0] sq_drain_tag,
  input logic [TAG_W-1:0] sq_outrd_tag
);

  // RESET RELEASE
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_strobes : assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    {sq_vtx_v, sq_cls_v, sq_bc_v, sq_acc_v, sq_alpha_v, sq_sort_v, sq_drain_v, sq_outrd_v} == '0)
  else $error("sequencer strobe high when reset ends");

  a_reset_tags : assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    {sq_vtx_tag, sq_cls_tag, sq_bc_tag, sq_acc_tag, sq_alpha_tag, sq_sort_tag, sq_drain_tag, sq_outrd_tag} == '0)
  else $error("sequencer tag not reset when reset ends");

endmodule

bind avp_seq avp_seq_chk #(
  .TAG_W(TAG_W)
) u_chk (
  .*
);
