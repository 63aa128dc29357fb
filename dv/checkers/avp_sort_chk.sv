// Sorter checks: window and drain timing, inputs inside the window
module avp_sort_chk #(
  parameter int KMAX    = 64,
  parameter int INS     = 6,
  parameter int NE_IN   = 2,
  parameter int TAG_W   = 3,
  parameter int PAIR_W  = 5,
  parameter int COUNT_W = 7,
  parameter int PASS_W  = 8,
  parameter int WIN_LEN = 36,
  parameter int NCAND   = 144
) (
  input logic               clk,
  input logic               rst_n,
  input logic               sq_sort_v,
  input logic [  TAG_W-1:0] sq_sort_tag,
  input logic               sq_drain_v,
  input logic [  TAG_W-1:0] sq_drain_tag,
  input logic [  TAG_W-1:0] so_win_tag,
  input logic               wt_v,
  input logic [  TAG_W-1:0] wt_tag,
  input logic [  NE_IN-1:0] wt_keep,
  input logic               so_accept,
  input logic [  TAG_W-1:0] so_tag_now,
  input logic [    INS-1:0] so_v_s1,
  input logic [    INS-1:0] so_v_s2,
  input logic               so_drain_now,
  input logic [  TAG_W-1:0] fifo_head_tag,
  input logic               fifo_empty,
  input logic               so_dr_v,
  input logic [  TAG_W-1:0] so_dr_tag,
  input logic [ PAIR_W-1:0] so_dr_pair,
  input logic               so_dr_v0,
  input logic               so_dr_v1,
  input logic [COUNT_W-1:0] so_dr_count,
  input logic [ PASS_W-1:0] so_dr_pass
);

  localparam int PAIRS = KMAX / 2;
  localparam int DRAIN_LAST = PAIRS - 1;  // drain strobe to the last pair

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = WIN_LEN > DRAIN_LAST ? WIN_LEN : DRAIN_LAST;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // WINDOW
  a_drain_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) sq_sort_v |-> ##WIN_LEN(out_of_reset < WIN_LEN || sq_drain_v))
  else $error("drain strobe not %0d cycles after the window opened", WIN_LEN);

  a_drain_tag :
  assert property (@(posedge clk) disable iff (!rst_n) sq_drain_v |-> so_win_tag == sq_drain_tag);

  a_weight_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) wt_v && wt_keep != '0 |-> so_accept && wt_tag == so_tag_now)
  else $error("weight outside its sort window");

  a_drain_own_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    so_drain_now == sq_drain_v && (!sq_drain_v || so_win_tag == sq_drain_tag))
  else $error("sorter drain cycle differs from the drain strobe");

  // The charged of a region leave the holding FIFO inside its window. Those
  // of one tag sit together at the head, so the head tag shows any left.
  a_fifo_drained :
  assert property (@(posedge clk) disable iff (!rst_n) so_drain_now |-> fifo_empty || fifo_head_tag != so_win_tag)
  else $error("charged of tag %0d left in the holding FIFO at the drain", so_win_tag);

  a_stages_empty_at_drain :
  assert property (@(posedge clk) disable iff (!rst_n) sq_drain_v |-> so_v_s1 == '0 && so_v_s2 == '0);

  // DRAIN
  a_drain_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_drain_v |-> ##DRAIN_LAST (out_of_reset < DRAIN_LAST || so_dr_v && so_dr_pair == PAIR_W'(DRAIN_LAST)));

  a_drain_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    so_dr_v && so_dr_pair != PAIR_W'(PAIRS - 1) |=>
      so_dr_v && so_dr_pair == $past(
    so_dr_pair
  ) + 1'b1 && $stable(
    so_dr_tag
  ));

  a_drain_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
    so_dr_v && so_dr_pair == '0 |-> sq_drain_v && so_dr_tag == sq_drain_tag);

  a_ranks_dense :
  assert property (@(posedge clk) disable iff (!rst_n) so_dr_v && so_dr_v1 |-> so_dr_v0);

  a_ranks_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    so_dr_v && !so_dr_v1 && so_dr_pair != PAIR_W'(PAIRS - 1) |=> !so_dr_v0);

  a_count_pair0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    so_dr_v && so_dr_pair == '0 |->
      32'(so_dr_count) <= KMAX && 32'(so_dr_pass) <= NCAND &&
      so_dr_v0 == (so_dr_count != '0) && so_dr_v1 == (so_dr_count > 1));

endmodule

bind avp_sort avp_sort_chk #(
  .KMAX   (KMAX),
  .INS    (INS),
  .NE_IN  (NE_IN),
  .TAG_W  (TAG_W),
  .PAIR_W (PAIR_W),
  .COUNT_W(COUNT_W),
  .PASS_W (PASS_W),
  .WIN_LEN(WIN_LEN),
  .NCAND  (AVP_NCAND)
) u_chk (
  .fifo_head_tag(u_fifo.cf_bank_tag[u_fifo.cf_rd_bank*TAG_W+:TAG_W]),
  .fifo_empty   (u_fifo.cf_count == '0),
  .*
);
