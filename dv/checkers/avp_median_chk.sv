// Ownership of the median sets, array order, result and readback timing
module avp_median_chk #(
  parameter int ZONES     = 4,
  parameter int TAG_W     = 3,
  parameter int LANES     = 2,
  parameter int ALPHA_W   = 16,
  parameter int IVAR_W    = 16,
  parameter int N_W       = 6,
  parameter int SLOTS     = 48,
  parameter int KEY_W     = 18,
  parameter int STEP_W    = 6,
  parameter int LAST_STEP = 32,
  parameter int BACK_LAST = 15,
  parameter int PUB_STAGE = 14
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     sq_alpha_v,
  input logic [        TAG_W-1:0] sq_alpha_tag,
  input logic                     ps_v,
  input logic [        TAG_W-1:0] ps_tag,
  input logic                     fr_busy,
  input logic [       STEP_W-1:0] fr_step,
  input logic [        TAG_W-1:0] fr_tag,
  input logic                     fr_med,
  input logic                     start,
  input logic [        LANES-1:0] take_s1,
  input logic                     set_s1,
  input logic [        LANES-1:0] take_s2,
  input logic                     set_s2,
  input logic [        LANES-1:0] take_s3,
  input logic                     set_s3,
  input logic [        LANES-1:0] take_s4,
  input logic                     set_s4,
  input logic [      BACK_LAST:1] bk_pipe,
  input logic [        TAG_W-1:0] bk_tag,
  input logic                     bk_med,
  input logic [        SLOTS-1:0] arr_v,
  input logic [  SLOTS*KEY_W-1:0] arr_key,
  input logic                     md_run,
  input logic [ZONES*ALPHA_W-1:0] md_mean,
  input logic [ ZONES*IVAR_W-1:0] md_ivar,
  input logic [ZONES*ALPHA_W-1:0] md_rd_mean,
  input logic [ ZONES*IVAR_W-1:0] md_rd_ivar,
  input logic [        ZONES-1:0] md_rd_fall,
  input logic [    ZONES*N_W-1:0] md_rd_count,
  input logic                     md_ev_v,
  input logic [              2:0] md_ev_fall
);

  wire         [ZONES*(2*ALPHA_W+N_W+1)-1:0] readback = {md_rd_mean, md_rd_ivar, md_rd_fall, md_rd_count};

  // RESET VALUES
  /* verilator lint_off PROCASSINIT */
  int unsigned                               reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_values :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    !md_run && !md_ev_v && !fr_busy && bk_pipe == '0 && arr_v == '0
    && take_s1 == '0 && take_s2 == '0 && take_s3 == '0 && take_s4 == '0
    && !set_s1 && !set_s2 && !set_s3 && !set_s4
    && md_rd_mean == '0 && md_rd_ivar == '1 && md_rd_fall == '0 && md_rd_count == '0)
  else $error("median unit not at its reset values when reset ends");

  // FRONT AND BACK ARE FREE WHEN A REGION TAKES THEM
  a_front_free :
  assert property (@(posedge clk) disable iff (!rst_n) sq_alpha_v |-> !fr_busy)
  else $error("alpha strobe while the front still holds a region");

  a_back_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> bk_pipe == '0)
  else $error("index stage of a region while the back stages hold another");

  a_samples_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    ps_v |-> fr_busy && ps_tag == fr_tag && fr_step >= 1 && fr_step <= STEP_W'(LAST_STEP))
  else $error("pileup sample outside the sample window of the region at the front");

  // SUM SETS
  // A set belongs to the region that cleared it, until that region's
  // readback stage. Tags of the sample stages are tracked here.
  logic [TAG_W-1:0] tag_s1;
  logic [TAG_W-1:0] tag_s2;
  logic [TAG_W-1:0] tag_s3;
  logic [TAG_W-1:0] tag_s4;
  logic [      1:0] set_busy;
  logic [TAG_W-1:0] set_owner[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1   <= '0;
      tag_s2   <= '0;
      tag_s3   <= '0;
      tag_s4   <= '0;
      set_busy <= '0;
    end else begin
      tag_s1 <= ps_tag;
      tag_s2 <= tag_s1;
      tag_s3 <= tag_s2;
      tag_s4 <= tag_s3;
      if (bk_pipe[BACK_LAST]) begin
        set_busy[bk_tag[0]] <= 1'b0;
      end
      if (sq_alpha_v) begin
        set_busy[sq_alpha_tag[0]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sq_alpha_v) begin
      set_owner[sq_alpha_tag[0]] <= sq_alpha_tag;
    end
  end

  a_set_clear_free :
  assert property (@(posedge clk) disable iff (!rst_n) sq_alpha_v |-> !set_busy[sq_alpha_tag[0]])
  else $error("sum set cleared while its region still reads it");

  a_set_count_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_s1 != '0 |-> set_busy[set_s1] && set_owner[set_s1] == tag_s1)
  else $error("count added to a set its region does not own");

  a_set_add_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_s2 != '0 |-> set_busy[set_s2] && set_owner[set_s2] == tag_s2)
  else $error("alpha sum added to a set its region does not own");

  a_set_square_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_s4 != '0 |-> set_busy[set_s4] && set_owner[set_s4] == tag_s4)
  else $error("square sum added to a set its region does not own");

  a_set_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    bk_pipe != '0 && bk_med |-> set_busy[bk_tag[0]] && set_owner[bk_tag[0]] == bk_tag)
  else $error("back stages read a sum set of another region");

  // SORTED ARRAY
  // The array belongs to a region from its alpha strobe to the first select
  // stage, which may share its cycle with the next strobe.
  logic             arr_busy;
  logic [TAG_W-1:0] arr_owner;
  logic             batch_v;  // an insertion completes in this cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_busy  <= 1'b0;
      arr_owner <= '0;
      batch_v   <= 1'b0;
    end else begin
      batch_v <= take_s1 != '0;
      if (sq_alpha_v) begin
        arr_busy  <= 1'b1;
        arr_owner <= sq_alpha_tag;
      end else if (bk_pipe[1]) begin
        arr_busy <= 1'b0;
      end
    end
  end

  a_array_clear_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_alpha_v |-> (!arr_busy || bk_pipe[1]) && !batch_v && take_s1 == '0)
  else $error("sample array cleared while in use");

  a_array_insert_owner :
  assert property (@(posedge clk) disable iff (!rst_n) take_s1 != '0 |-> arr_busy && arr_owner == tag_s1 && !bk_pipe[1])
  else $error("sample inserted into an array its region does not own");

  a_array_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    bk_pipe[1] && bk_med |-> arr_busy && arr_owner == bk_tag && !batch_v)
  else $error("median select read an array of another region or during an insertion");

  for (genvar p = 1; p < SLOTS; p++) begin : g_entry
    a_prefix :
    assert property (@(posedge clk) disable iff (!rst_n) arr_v[p] |-> arr_v[p-1]);

    a_ascending :
    assert property (@(posedge clk) disable iff (!rst_n)
      arr_v[p] |-> arr_key[(p-1)*KEY_W+:KEY_W] <= arr_key[p*KEY_W+:KEY_W])
    else $error("sample array out of order at entry %0d", p);
  end

  // RESULTS
  // Results turn only at the end of H + 123 and are then held for the
  // weight window of the region, which the free back stages guarantee.
  a_results_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
    md_run
  ) || !$stable(
    md_mean
  ) || !$stable(
    md_ivar
  ) |-> $past(
    bk_pipe[PUB_STAGE]
  ))
  else $error("median results changed outside their publish cycle");

  a_event :
  assert property (@(posedge clk) disable iff (!rst_n) md_ev_v |-> md_run && $past(
    bk_pipe[PUB_STAGE]
  ) && md_ev_fall <= 3'(ZONES))
  else $error("median event outside its publish cycle");

  a_readback_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(readback) |-> $past(md_ev_v))
  else $error("median readback changed without an event");

endmodule

bind avp_median avp_median_chk #(
  .ZONES    (ZONES),
  .TAG_W    (TAG_W),
  .LANES    (LANES),
  .ALPHA_W  (ALPHA_W),
  .IVAR_W   (IVAR_W),
  .N_W      (N_W),
  .SLOTS    (SLOTS),
  .KEY_W    (KEY_W),
  .STEP_W   (STEP_W),
  .LAST_STEP(AVP_SCH_SAMPLE + AVP_BEATS * (AVP_GROUPS - 1) + AVP_ROWS / 2 - 1 - AVP_SCH_ALPHA),
  .BACK_LAST(BACK_LAST),
  .PUB_STAGE(PUB_STAGE)
) u_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .sq_alpha_v  (sq_alpha_v),
  .sq_alpha_tag(sq_alpha_tag),
  .ps_v        (ps_v),
  .ps_tag      (ps_tag),
  .fr_busy     (fr_busy),
  .fr_step     (fr_step),
  .fr_tag      (fr_tag),
  .fr_med      (fr_med),
  .start       (md_start),
  .take_s1     (md_take_s1),
  .set_s1      (md_set_s1),
  .take_s2     (md_take_s2),
  .set_s2      (md_set_s2),
  .take_s3     (md_take_s3),
  .set_s3      (md_set_s3),
  .take_s4     (md_take_s4),
  .set_s4      (md_set_s4),
  .bk_pipe     (bk_pipe),
  .bk_tag      (bk_tag),
  .bk_med      (bk_med),
  .arr_v       (md_arr_v),
  .arr_key     (md_arr_key),
  .md_run      (md_run),
  .md_mean     (md_mean),
  .md_ivar     (md_ivar),
  .md_rd_mean  (md_rd_mean),
  .md_rd_ivar  (md_rd_ivar),
  .md_rd_fall  (md_rd_fall),
  .md_rd_count (md_rd_count),
  .md_ev_v     (md_ev_v),
  .md_ev_fall  (md_ev_fall)
);
