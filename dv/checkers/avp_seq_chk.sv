// Sequencer strobes and tags in reset, and strobe offsets from H
module avp_seq_chk #(
  parameter int TAG_W = 3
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
  input logic             sq_fold_v,
  input logic             sq_walpha_v,
  input logic             sq_sort_v,
  input logic             sq_drain_v,
  input logic             sq_outrd_v,
  input logic [TAG_W-1:0] sq_vtx_tag,
  input logic [TAG_W-1:0] sq_cls_tag,
  input logic [TAG_W-1:0] sq_bc_tag,
  input logic [TAG_W-1:0] sq_acc_tag,
  input logic [TAG_W-1:0] sq_alpha_tag,
  input logic [TAG_W-1:0] sq_fold_tag,
  input logic [TAG_W-1:0] sq_walpha_tag,
  input logic [TAG_W-1:0] sq_sort_tag,
  input logic [TAG_W-1:0] sq_drain_tag,
  input logic [TAG_W-1:0] sq_outrd_tag
);

  `include "avp_sched.vh"

  // Offsets from the schedule, not from the sequencer's own parameters
  localparam int OFS_VTX = AVP_SCH_VTX_RD;
  localparam int OFS_CLS = AVP_SCH_CH_RD;
  localparam int OFS_BC = AVP_SCH_BC_START;
  localparam int OFS_ACC = AVP_SCH_ACC;
  localparam int OFS_ALPHA = AVP_SCH_ALPHA;
  localparam int OFS_FOLD = AVP_SCH_FOLD;
  localparam int OFS_WALPHA = AVP_SCH_WALPHA;
  localparam int OFS_SORT = AVP_SCH_SORT_OPEN;
  localparam int OFS_DRAIN = AVP_SCH_DRAIN;
  localparam int OFS_OUTRD = AVP_SCH_OUT_RD;

  // RESET RELEASE
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_strobes :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    {sq_vtx_v, sq_cls_v, sq_bc_v, sq_acc_v, sq_alpha_v, sq_fold_v, sq_walpha_v, sq_sort_v, sq_drain_v, sq_outrd_v}
    == '0)
  else $error("sequencer strobe high when reset ends");

  a_reset_tags :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    {sq_vtx_tag, sq_cls_tag, sq_bc_tag, sq_acc_tag, sq_alpha_tag, sq_fold_tag, sq_walpha_tag, sq_sort_tag, sq_drain_tag,
     sq_outrd_tag} == '0)
  else $error("sequencer tag not reset when reset ends");

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = OFS_OUTRD;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // STROBE OFFSETS
  /* verilator lint_off TICKCOUNT */
  a_vtx_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_VTX (out_of_reset < OFS_VTX || sq_vtx_v && sq_vtx_tag == $past(
    rx_stat_tag, OFS_VTX
  )));

  a_cls_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_CLS (out_of_reset < OFS_CLS || sq_cls_v && sq_cls_tag == $past(
    rx_stat_tag, OFS_CLS
  )));

  a_bc_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_BC (out_of_reset < OFS_BC || sq_bc_v && sq_bc_tag == $past(
    rx_stat_tag, OFS_BC
  )));

  a_acc_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_ACC (out_of_reset < OFS_ACC || sq_acc_v && sq_acc_tag == $past(
    rx_stat_tag, OFS_ACC
  )));

  a_alpha_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_ALPHA (out_of_reset < OFS_ALPHA || sq_alpha_v && sq_alpha_tag == $past(
    rx_stat_tag, OFS_ALPHA
  )));

  a_fold_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_FOLD (out_of_reset < OFS_FOLD || sq_fold_v && sq_fold_tag == $past(
    rx_stat_tag, OFS_FOLD
  )));

  a_walpha_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_WALPHA (out_of_reset < OFS_WALPHA || sq_walpha_v && sq_walpha_tag == $past(
    rx_stat_tag, OFS_WALPHA
  )));

  a_sort_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_SORT (out_of_reset < OFS_SORT || sq_sort_v && sq_sort_tag == $past(
    rx_stat_tag, OFS_SORT
  )));

  a_drain_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_DRAIN (out_of_reset < OFS_DRAIN || sq_drain_v && sq_drain_tag == $past(
    rx_stat_tag, OFS_DRAIN
  )));

  a_outrd_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid |-> ##OFS_OUTRD (out_of_reset < OFS_OUTRD || sq_outrd_v && sq_outrd_tag == $past(
    rx_stat_tag, OFS_OUTRD
  )));
  /* verilator lint_on TICKCOUNT */

  // STROBE CAUSES
  // Every strobe must have had its status OFS cycles earlier with the same
  // tag, so the status and its tag are delayed here in plain registers.
  logic [OFS_OUTRD:1]            stat_v_d;
  logic [OFS_OUTRD:1][TAG_W-1:0] stat_tag_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_v_d   <= '0;
      stat_tag_d <= '0;
    end else begin
      stat_v_d   <= {stat_v_d[OFS_OUTRD-1:1], rx_stat_valid};
      stat_tag_d <= {stat_tag_d[OFS_OUTRD-1:1], rx_stat_tag};
    end
  end

  a_vtx_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_vtx_v |-> stat_v_d[OFS_VTX] && sq_vtx_tag == stat_tag_d[OFS_VTX])
  else $error("vertex strobe with tag %0d and no status %0d cycles earlier", sq_vtx_tag, OFS_VTX);

  a_cls_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_cls_v |-> stat_v_d[OFS_CLS] && sq_cls_tag == stat_tag_d[OFS_CLS])
  else $error("classify strobe with tag %0d and no status %0d cycles earlier", sq_cls_tag, OFS_CLS);

  a_bc_cause :
  assert property (@(posedge clk) disable iff (!rst_n) sq_bc_v |-> stat_v_d[OFS_BC] && sq_bc_tag == stat_tag_d[OFS_BC])
  else $error("broadcast strobe with tag %0d and no status %0d cycles earlier", sq_bc_tag, OFS_BC);

  a_acc_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_acc_v |-> stat_v_d[OFS_ACC] && sq_acc_tag == stat_tag_d[OFS_ACC])
  else $error("accumulate strobe with tag %0d and no status %0d cycles earlier", sq_acc_tag, OFS_ACC);

  a_alpha_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_alpha_v |-> stat_v_d[OFS_ALPHA] && sq_alpha_tag == stat_tag_d[OFS_ALPHA])
  else $error("alpha strobe with tag %0d and no status %0d cycles earlier", sq_alpha_tag, OFS_ALPHA);

  a_fold_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_fold_v |-> stat_v_d[OFS_FOLD] && sq_fold_tag == stat_tag_d[OFS_FOLD])
  else $error("fold strobe with tag %0d and no status %0d cycles earlier", sq_fold_tag, OFS_FOLD);

  a_walpha_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_walpha_v |-> stat_v_d[OFS_WALPHA] && sq_walpha_tag == stat_tag_d[OFS_WALPHA])
  else $error("delayed alpha strobe with tag %0d and no status %0d cycles earlier", sq_walpha_tag, OFS_WALPHA);

  a_sort_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_sort_v |-> stat_v_d[OFS_SORT] && sq_sort_tag == stat_tag_d[OFS_SORT])
  else $error("sort strobe with tag %0d and no status %0d cycles earlier", sq_sort_tag, OFS_SORT);

  a_drain_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_drain_v |-> stat_v_d[OFS_DRAIN] && sq_drain_tag == stat_tag_d[OFS_DRAIN])
  else $error("drain strobe with tag %0d and no status %0d cycles earlier", sq_drain_tag, OFS_DRAIN);

  a_outrd_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_outrd_v |-> stat_v_d[OFS_OUTRD] && sq_outrd_tag == stat_tag_d[OFS_OUTRD])
  else $error("output read strobe with tag %0d and no status %0d cycles earlier", sq_outrd_tag, OFS_OUTRD);

endmodule

bind avp_seq avp_seq_chk #(.TAG_W(TAG_W)) u_chk (.*);
