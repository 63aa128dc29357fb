// Schedule and tag consistency checks on the charged classifier
module avp_classify_chk #(
  parameter int WORDS    = 8,
  parameter int TAG_W    = 3,
  parameter int BEAT_W   = 4,
  parameter int CH_BEATS = 12,
  parameter int CLS_LAT  = 3
) (
  input logic              clk,
  input logic              rst_n,
  input logic              sq_cls_v,
  input logic [ TAG_W-1:0] sq_cls_tag,
  input logic              vx_valid,
  input logic [ TAG_W-1:0] vx_tag,
  input logic              cl_rd_busy,
  input logic              cs_rd_en,
  input logic [BEAT_W-1:0] cs_rd_beat,
  input logic              cl_valid,
  input logic [ TAG_W-1:0] cl_tag,
  input logic [BEAT_W-1:0] cl_beat,
  input logic [ WORDS-1:0] cl_kept,
  input logic [ WORDS-1:0] cl_pv,
  input logic [ WORDS-1:0] cl_pu,
  input logic [ WORDS-1:0] cl_pass,
  input logic              cl_v_s2,
  input logic [BEAT_W-1:0] cl_beat_s2,
  input logic [ TAG_W-1:0] cl_tag_s2
);

  // RESET VALUES
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_stage2 :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |-> !cl_v_s2 && cl_beat_s2 == '0 && cl_tag_s2 == '0)
  else $error("stage 2 beat control not reset (beat %0d, tag %0d)", cl_beat_s2, cl_tag_s2);

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = CLS_LAT;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // STROBES
  a_vertex_before_reads :
  assert property (@(posedge clk) disable iff (!rst_n) sq_cls_v |-> $past(vx_valid) && $past(vx_tag) == sq_cls_tag);

  a_strobe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sq_cls_v |-> !cl_rd_busy && cs_rd_en && cs_rd_beat == 0);

  // OUTPUT BEATS
  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_cls_v |-> ##CLS_LAT (out_of_reset < CLS_LAT || cl_valid && cl_beat == 0 && cl_tag == $past(
    sq_cls_tag, CLS_LAT
  )));

  a_next_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cl_valid && int'(cl_beat) != CH_BEATS - 1)
    |=> cl_valid && cl_beat == $past(
    cl_beat
  ) + 1 && $stable(
    cl_tag
  ));

  a_beat_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cl_valid && int'(cl_beat) == CH_BEATS - 1) |=> !cl_valid || cl_beat == 0);

  // FLAG CONSISTENCY
  a_flags_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !cl_valid |-> (cl_kept | cl_pv | cl_pu | cl_pass) == '0);

  a_pv_pu_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (cl_pv & cl_pu) == '0);

  a_flags_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ((cl_pv | cl_pu | cl_pass) & ~cl_kept) == '0);

  a_pv_passes :
  assert property (@(posedge clk) disable iff (!rst_n) (cl_pv & ~cl_pass) == '0);

endmodule

bind avp_classify avp_classify_chk #(
  .WORDS   (WORDS),
  .TAG_W   (TAG_W),
  .BEAT_W  (BEAT_W),
  .CH_BEATS(CH_BEATS),
  .CLS_LAT (AVP_SCH_CLS_OUT - AVP_SCH_CH_RD)
) u_chk (.*);
