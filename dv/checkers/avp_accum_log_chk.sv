// Schedule checks of the accumulators and the log unit
module avp_accum_log_chk #(
  parameter int ROWS    = 16,
  parameter int GROUPS  = 3,
  parameter int TAG_W   = 3,
  parameter int SUM_W   = 40,
  parameter int ALPHA_W = 16,
  parameter int GROUP_W = 2,
  parameter int PAIR_W  = 3
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  sq_acc_v,
  input logic [     TAG_W-1:0] sq_acc_tag,
  input logic                  ar_v,
  input logic [     TAG_W-1:0] ar_tag,
  input logic [   GROUP_W-1:0] ar_group,
  input logic                  ar_first,
  input logic                  ar_last,
  input logic [ROWS*SUM_W-1:0] ar_row_sum,
  input logic [      ROWS-1:0] ar_row_incone,
  input logic                  al_v,
  input logic [     TAG_W-1:0] al_tag,
  input logic [   GROUP_W-1:0] al_group,
  input logic [    PAIR_W-1:0] al_pair,
  input logic [ 2*ALPHA_W-1:0] al_alpha,
  input logic [           1:0] al_incone,
  input logic                  al_v_s1,
  input logic [     TAG_W-1:0] al_tag_s1,
  input logic [   GROUP_W-1:0] al_group_s1,
  input logic [    PAIR_W-1:0] al_pair_s1
);

  localparam logic [PAIR_W-1:0] LAST_PAIR = PAIR_W'(ROWS / 2 - 1);
  localparam logic [GROUP_W-1:0] GROUP_LIMIT = GROUP_W'(GROUPS);
  localparam int LOG_LAT = 6;  // last beat to pair 0
  localparam int GROUP_READ = 8;  // cycles of a group read

  wire beat_last = ar_v && ar_last;

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = GROUP_READ > LOG_LAT ? GROUP_READ : LOG_LAT;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // INPUT BEATS

  a_acc_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_acc_v |-> ar_v && ar_first && ar_group == 0 && ar_tag == sq_acc_tag);

  a_acc_origin :
  assert property (@(posedge clk) disable iff (!rst_n) ar_v && ar_first && ar_group == 0 |-> sq_acc_v);

  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n) ar_v |-> ar_group < GROUP_LIMIT);

  a_beats_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) ar_v && !ar_last |=> ar_v && !ar_first && ar_group == $past(
    ar_group
  ) && ar_tag == $past(
    ar_tag
  ));

  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) ar_v && ar_first |-> !$past(ar_v) || $past(ar_last));

  // The read of a group takes eight cycles and must not be restarted
  a_last_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= GROUP_READ && beat_last |-> !$past(
    beat_last, 1
  ) && !$past(
    beat_last, 2
  ) && !$past(
    beat_last, 3
  ) && !$past(
    beat_last, 4
  ) && !$past(
    beat_last, 5
  ) && !$past(
    beat_last, 6
  ) && !$past(
    beat_last, 7
  ) && !$past(
    beat_last, GROUP_READ
  ));

  // ALPHA SCHEDULE

  a_alpha_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_last |-> ##LOG_LAT (out_of_reset < LOG_LAT || al_v && al_pair == 0 && al_tag == $past(
    ar_tag, LOG_LAT
  ) && al_group == $past(
    ar_group, LOG_LAT
  )));

  a_alpha_origin :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= LOG_LAT && al_v && al_pair == 0 |-> $past(
    beat_last, LOG_LAT
  ));

  a_alpha_next :
  assert property (@(posedge clk) disable iff (!rst_n) al_v && al_pair != LAST_PAIR |=> al_v && al_pair == $past(
    al_pair
  ) + 1'b1 && $stable(
    al_tag
  ) && $stable(
    al_group
  ));

  a_alpha_end :
  assert property (@(posedge clk) disable iff (!rst_n) al_v && al_pair == LAST_PAIR |=> !al_v);

  a_alpha_known :
  assert property (@(posedge clk) disable iff (!rst_n) al_v |-> !$isunknown(
    {al_tag, al_group, al_pair, al_alpha, al_incone}
  ));

  // CONTROL REGISTERS IN RESET
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_stage1 :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    al_v_s1 == 1'b0 && al_tag_s1 == '0 && al_group_s1 == '0 && al_pair_s1 == '0)
  else $error("stage 1 control not reset (group %0d, pair %0d)", al_group_s1, al_pair_s1);

endmodule

bind avp_accum_log avp_accum_log_chk #(
  .ROWS   (ROWS),
  .GROUPS (GROUPS),
  .TAG_W  (TAG_W),
  .SUM_W  (SUM_W),
  .ALPHA_W(ALPHA_W),
  .GROUP_W(GROUP_W),
  .PAIR_W (PAIR_W)
) u_chk (.*);
