// Sequencer strobes and tags in reset, and strobe offsets from H
module avp_seq_chk #(
  parameter int TAG_W     = 3,
  parameter int OFS_CLS   = 18,
  parameter int OFS_BC    = 44,
  parameter int OFS_ACC   = 58,
  parameter int OFS_ALPHA = 74,
  parameter int OFS_SORT  = 84,
  parameter int OFS_DRAIN = 120,
  parameter int OFS_OUTRD = 170
) (
  input logic             clk,
  input logic             rst_n,
  input logic             rx_stat_valid,
  input logic [TAG_W-1:0] rx_stat_tag,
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

  a_reset_strobes :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    {sq_vtx_v, sq_cls_v, sq_bc_v, sq_acc_v, sq_alpha_v, sq_sort_v, sq_drain_v, sq_outrd_v} == '0)
  else $error("sequencer strobe high when reset ends");

  a_reset_tags :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    {sq_vtx_tag, sq_cls_tag, sq_bc_tag, sq_acc_tag, sq_alpha_tag, sq_sort_tag, sq_drain_tag, sq_outrd_tag} == '0)
  else $error("sequencer tag not reset when reset ends");

  // STROBE OFFSETS
  /* verilator lint_off TICKCOUNT */
  a_vtx_offset :
  assert property (@(posedge clk) disable iff (!rst_n) rx_stat_valid |-> ##1 sq_vtx_v && sq_vtx_tag == $past(
    rx_stat_tag, 1
  ));

  a_cls_offset :
  assert property (@(posedge clk) disable iff (!rst_n) rx_stat_valid |-> ##OFS_CLS sq_cls_v && sq_cls_tag == $past(
    rx_stat_tag, OFS_CLS
  ));

  a_bc_offset :
  assert property (@(posedge clk) disable iff (!rst_n) rx_stat_valid |-> ##OFS_BC sq_bc_v && sq_bc_tag == $past(
    rx_stat_tag, OFS_BC
  ));

  a_acc_offset :
  assert property (@(posedge clk) disable iff (!rst_n) rx_stat_valid |-> ##OFS_ACC sq_acc_v && sq_acc_tag == $past(
    rx_stat_tag, OFS_ACC
  ));

  a_alpha_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_ALPHA sq_alpha_v && sq_alpha_tag == $past(
    rx_stat_tag, OFS_ALPHA
  ));

  a_sort_offset :
  assert property (@(posedge clk) disable iff (!rst_n) rx_stat_valid |-> ##OFS_SORT sq_sort_v && sq_sort_tag == $past(
    rx_stat_tag, OFS_SORT
  ));

  a_drain_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_DRAIN sq_drain_v && sq_drain_tag == $past(
    rx_stat_tag, OFS_DRAIN
  ));

  a_outrd_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_OUTRD sq_outrd_v && sq_outrd_tag == $past(
    rx_stat_tag, OFS_OUTRD
  ));
  /* verilator lint_on TICKCOUNT */

endmodule

bind avp_seq avp_seq_chk #(
  .TAG_W    (TAG_W),
  .OFS_CLS  (OFS_CLS),
  .OFS_BC   (OFS_BC),
  .OFS_ACC  (OFS_ACC),
  .OFS_ALPHA(OFS_ALPHA),
  .OFS_SORT (OFS_SORT),
  .OFS_DRAIN(OFS_DRAIN),
  .OFS_OUTRD(OFS_OUTRD)
) u_chk (.*);
