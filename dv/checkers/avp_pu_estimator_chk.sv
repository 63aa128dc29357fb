// Fold slot timing, region order, use rule and reset values of the pileup estimator
module avp_pu_estimator_chk #(
  parameter int ZONES          = 4,
  parameter int TAGS           = 8,
  parameter int TAG_W          = 3,
  parameter int REC_W          = 320,
  parameter int ALPHA_W        = 16,
  parameter int IVAR_W         = 16,
  parameter int M_W            = 34,
  parameter int Q_W            = 48,
  parameter int FOLD_LAST      = 23,
  parameter int ALPHA_TO_FOLD  = 46,
  parameter int REC_BYPASS     = 0,
  parameter int REC_PUMODE     = 2,
  parameter int PUMODE_W       = 2,
  parameter int PUMODE_RUNNING = 1
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     sq_alpha_v,
  input logic [        TAG_W-1:0] sq_alpha_tag,
  input logic                     sq_fold_v,
  input logic [        TAG_W-1:0] sq_fold_tag,
  input logic                     sq_walpha_v,
  input logic [        TAG_W-1:0] sq_walpha_tag,
  input logic [   TAGS*REC_W-1:0] cfg_rec_flat,
  input logic                     pe_run,
  input logic [ZONES*ALPHA_W-1:0] pe_mean,
  input logic [ ZONES*IVAR_W-1:0] pe_ivar,
  input logic                     fold_busy,
  input logic                     commit,
  input logic [        TAG_W-1:0] ctx_tag,
  input logic                     ctx_run,
  input logic                     ctx_first,
  input logic                     ctx_bad,
  input logic [ZONES*ALPHA_W-1:0] ctx_pu_mean,
  input logic [ ZONES*IVAR_W-1:0] ctx_pu_ivar,
  input logic [    ZONES*M_W-1:0] state_m,
  input logic [    ZONES*Q_W-1:0] state_q,
  input logic [ZONES*ALPHA_W-1:0] state_mean,
  input logic [ ZONES*IVAR_W-1:0] state_ivar,
  input logic [ZONES*ALPHA_W-1:0] prev_mean,
  input logic [ ZONES*IVAR_W-1:0] prev_ivar
);

  wire [ZONES*(M_W+Q_W+ALPHA_W+IVAR_W)-1:0] state = {state_m, state_q, state_mean, state_ivar};
  wire [ZONES*(ALPHA_W+IVAR_W)-1:0] copies = {prev_mean, prev_ivar};

  wire [REC_W-1:0] walpha_rec = cfg_rec_flat[sq_walpha_tag*REC_W+:REC_W];
  wire walpha_run = int'(walpha_rec[REC_PUMODE+:PUMODE_W]) == PUMODE_RUNNING && !walpha_rec[REC_BYPASS];

  // RESET VALUES
  // Counted here, so that only a release after two clocks in reset is checked
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_state :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |->
    state_m == '0 && state_q == '0 && state_mean == '0 && state_ivar == '1
    && prev_mean == '0 && prev_ivar == '1)
  else $error("estimator state not at its reset values when reset ends");

  a_reset_outputs :
  assert property (@(posedge clk) rst_n && reset_edges >= 2 |-> !pe_run && pe_mean == '0 && pe_ivar == '1 && !fold_busy)
  else $error("estimator outputs not at their reset values when reset ends");

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = FOLD_LAST;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // FOLD SLOT TIMING
  // Cycles are counted here, because long $past delays are slow in Verilator
  logic [    31:0] cycle;
  logic [    31:0] fold_cycle;
  logic [    31:0] alpha_cycle[TAGS];
  logic [TAGS-1:0] alpha_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle      <= '0;
      fold_cycle <= '0;
      alpha_open <= '0;
    end else begin
      cycle <= cycle + 1;
      if (sq_fold_v) begin
        fold_cycle              <= cycle;
        alpha_open[sq_fold_tag] <= 1'b0;
      end
      if (sq_alpha_v) begin
        alpha_open[sq_alpha_tag] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sq_alpha_v) begin
      alpha_cycle[sq_alpha_tag] <= cycle;
    end
  end

  a_commit_time :
  assert property (@(posedge clk) disable iff (!rst_n) sq_fold_v |-> ##FOLD_LAST(out_of_reset < FOLD_LAST || commit))
  else $error("no state commit in the last cycle of a fold slot");

  a_commit_origin :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> cycle - fold_cycle == FOLD_LAST)
  else $error("state commit outside the last cycle of a fold slot");

  a_state_only_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(state) || !$stable(copies) |-> $past(commit))
  else $error("estimator state changed outside the last cycle of a fold slot");

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) sq_fold_v |-> !fold_busy)
  else $error("fold slot opened while another one is open");

  // REGION ORDER
  logic [TAG_W-1:0] last_fold_tag;
  logic             fold_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fold_tag <= '0;
      fold_seen     <= 1'b0;
    end else if (sq_fold_v) begin
      last_fold_tag <= sq_fold_tag;
      fold_seen     <= 1'b1;
    end
  end

  a_region_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_fold_v && fold_seen |-> sq_fold_tag == TAG_W'(last_fold_tag + 1'b1))
  else $error("fold slots out of region order");

  a_samples_before_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_fold_v |-> alpha_open[sq_fold_tag] && cycle - alpha_cycle[sq_fold_tag] == ALPHA_TO_FOLD)
  else $error("fold slot of a region that took no samples");

  // NO FOLD FOR A BAD OR NON-RUNNING REGION
  // A bad first running region still restarts from its record
  a_no_fold :
  assert property (@(posedge clk) disable iff (!rst_n) commit && !(ctx_run && !ctx_bad) && !ctx_first |=> $stable(
    state
  ))
  else $error("estimator state changed for a bad or non-running region");

  a_bad_restart :
  assert property (@(posedge clk) disable iff (!rst_n) commit && ctx_first && ctx_bad |=> state_mean == $past(
    ctx_pu_mean
  ) && state_ivar == $past(
    ctx_pu_ivar
  ))
  else $error("bad first running region did not restart from its record");

  a_first_is_running :
  assert property (@(posedge clk) disable iff (!rst_n) commit && ctx_first |-> ctx_run)
  else $error("restart in a region that is not running");

  // USE RULE
  // Running flags of the last three regions at their delayed alpha strobes, and the
  // estimate each fold slot published, by tag
  logic                     run_1;
  logic                     run_2;
  logic                     want_run;
  logic [ZONES*ALPHA_W-1:0] want_mean;
  logic [ ZONES*IVAR_W-1:0] want_ivar;
  logic [ZONES*ALPHA_W-1:0] pub_mean     [TAGS];
  logic [ ZONES*IVAR_W-1:0] pub_ivar     [TAGS];
  logic                     commit_d;
  logic [        TAG_W-1:0] commit_tag_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_1        <= 1'b0;
      run_2        <= 1'b0;
      want_run     <= 1'b0;
      commit_d     <= 1'b0;
      commit_tag_d <= '0;
    end else begin
      commit_d     <= commit;
      commit_tag_d <= ctx_tag;
      if (sq_walpha_v) begin
        want_run <= walpha_run && run_1 && run_2;
        run_1    <= walpha_run;
        run_2    <= run_1;
      end
    end
  end

  always @(posedge clk) begin
    if (commit_d) begin
      pub_mean[commit_tag_d] <= state_mean;
      pub_ivar[commit_tag_d] <= state_ivar;
    end
    if (sq_walpha_v) begin
      want_mean <= pub_mean[TAG_W'(sq_walpha_tag-2'd2)];
      want_ivar <= pub_ivar[TAG_W'(sq_walpha_tag-2'd2)];
    end
  end

  a_run_rule :
  assert property (@(posedge clk) disable iff (!rst_n) pe_run == want_run)
  else $error("pe_run does not follow the running flags of the region and the two before it");

  a_run_values :
  assert property (@(posedge clk) disable iff (!rst_n) pe_run |-> pe_mean == want_mean && pe_ivar == want_ivar)
  else $error("estimate handed to a region is not the one of the fold slot two regions before");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
    sq_walpha_v
  ) |-> $stable(
    pe_run
  ) && $stable(
    pe_mean
  ) && $stable(
    pe_ivar
  ))
  else $error("estimator outputs changed between delayed alpha strobes");

endmodule

bind avp_pu_estimator avp_pu_estimator_chk #(
  .ZONES         (ZONES),
  .TAGS          (TAGS),
  .TAG_W         (TAG_W),
  .REC_W         (REC_W),
  .ALPHA_W       (ALPHA_W),
  .IVAR_W        (IVAR_W),
  .M_W           (M_W),
  .Q_W           (Q_W),
  .FOLD_LAST     (FOLD_LAST),
  .ALPHA_TO_FOLD (AVP_SCH_FOLD - AVP_SCH_ALPHA),
  .REC_BYPASS    (AVP_REC_BYPASS),
  .REC_PUMODE    (AVP_REC_PUMODE),
  .PUMODE_W      (AVP_REC_PUMODE_W),
  .PUMODE_RUNNING(int'(AVP_PUMODE_RUNNING))
) u_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .sq_alpha_v   (sq_alpha_v),
  .sq_alpha_tag (sq_alpha_tag),
  .sq_fold_v    (sq_fold_v),
  .sq_fold_tag  (sq_fold_tag),
  .sq_walpha_v  (sq_walpha_v),
  .sq_walpha_tag(sq_walpha_tag),
  .cfg_rec_flat (cfg_rec_flat),
  .pe_run       (pe_run),
  .pe_mean      (pe_mean),
  .pe_ivar      (pe_ivar),
  .fold_busy    (pe_fold_busy),
  .commit       (pe_commit),
  .ctx_tag      (pe_ctx_tag),
  .ctx_run      (pe_ctx_run),
  .ctx_first    (pe_ctx_first),
  .ctx_bad      (pe_ctx_bad),
  .ctx_pu_mean  (pe_ctx_pu_mean),
  .ctx_pu_ivar  (pe_ctx_pu_ivar),
  .state_m      (pe_m_eff),
  .state_q      (pe_q_eff),
  .state_mean   (pe_mean_eff),
  .state_ivar   (pe_ivar_eff),
  .prev_mean    (pe_prev_mean_eff),
  .prev_ivar    (pe_prev_ivar_eff)
);
