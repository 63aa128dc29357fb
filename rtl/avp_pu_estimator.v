// Running pileup mean and inverse variance per zone, folded once per region
module avp_pu_estimator (
  clk,
  rst_n,
  pe_test_en,
  sq_alpha_v,
  sq_alpha_tag,
  sq_fold_v,
  sq_fold_tag,
  sq_walpha_v,
  sq_walpha_tag,
  cfg_rec_flat,
  sq_stat_flat,
  ps_v,
  ps_tag,
  ps_take,
  ps_alpha,
  ps_zone,
  pe_run,
  pe_mean,
  pe_ivar,
  pe_rd_mean,
  pe_rd_ivar
);

  `include "avp_params.vh"
  `include "avp_num.vh"
  `include "avp_rec.vh"
  `include "avp_sched.vh"
  `include "avp_regs.vh"

  parameter integer LANES = AVP_OUT_LANES;
  parameter integer ZONES = AVP_ZONES;
  parameter integer ZONE_W = AVP_ZONE_W;
  parameter integer TAGS = AVP_TAGS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer REC_W = AVP_REC_W;
  parameter integer RST_W = AVP_RST_W;
  parameter integer ALPHA_W = AVP_ALPHA_W;
  parameter integer IVAR_W = AVP_IVAR_W;

  localparam integer N_W = AVP_PE_N_W;
  localparam integer S_W = AVP_PE_S_W;
  localparam integer T_W = AVP_PE_T_W;
  localparam integer M_W = AVP_PE_M_W;
  localparam integer Q_W = AVP_PE_Q_W;
  localparam integer SHIFT_W = AVP_PE_SHIFT_W;
  localparam integer SETS = 2;
  localparam integer SQ_W = 2 * ALPHA_W;
  localparam integer MAG_HALF = ALPHA_W / 2;
  localparam integer DN_W = $clog2(LANES + 1);  // samples of one zone in one cycle
  localparam integer T_LO = T_W / 2;  // lower half of the square sum
  localparam integer T_HI = T_W - T_LO;
  localparam integer T_CARRY_W = $clog2(LANES + 1);  // lower half carry of one add
  localparam integer FOLD_LAST = AVP_SCH_FOLD_END - AVP_SCH_FOLD;
  localparam integer STEP_W = $clog2(FOLD_LAST + 1);  // fold slot step, 0..FOLD_LAST
  localparam integer SMP_STAGES = 4;  // sample pipeline depth

  localparam [STEP_W-1:0] COMMIT_STEP = FOLD_LAST[STEP_W-1:0];
  localparam [STEP_W-1:0] ISSUE_LAST = ZONES[STEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire pe_test_en;
  input wire sq_alpha_v;
  input wire [TAG_W-1:0] sq_alpha_tag;
  input wire sq_fold_v;
  input wire [TAG_W-1:0] sq_fold_tag;
  input wire sq_walpha_v;
  input wire [TAG_W-1:0] sq_walpha_tag;
  input wire [TAGS*REC_W-1:0] cfg_rec_flat;
  input wire [TAGS*RST_W-1:0] sq_stat_flat;
  input wire ps_v;
  input wire [TAG_W-1:0] ps_tag;
  input wire [LANES-1:0] ps_take;
  input wire [LANES*ALPHA_W-1:0] ps_alpha;
  input wire [LANES*ZONE_W-1:0] ps_zone;
  output reg pe_run;
  output wire [ZONES*ALPHA_W-1:0] pe_mean;
  output wire [ZONES*IVAR_W-1:0] pe_ivar;
  output wire [ZONES*ALPHA_W-1:0] pe_rd_mean;
  output wire [ZONES*IVAR_W-1:0] pe_rd_ivar;

  // Only tag bit 0 is needed, to pick the sum set
  wire                pe_unused = &{1'b0, ps_tag[TAG_W-1:1], sq_alpha_tag[TAG_W-1:1]};

  // SAMPLE PIPELINE CONTROL

  // Bit k of each pipe is sample stage k
  reg  [SMP_STAGES:1] pe_smp_set_pipe;
  reg  [   LANES-1:0] pe_smp_take_p1;
  reg  [   LANES-1:0] pe_smp_take_p2;
  reg  [   LANES-1:0] pe_smp_take_p3;
  reg                 pe_smp_take_p4;  // a lane of stage 4 took a sample

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_smp_set_pipe <= {SMP_STAGES{1'b0}};
      pe_smp_take_p1  <= {LANES{1'b0}};
      pe_smp_take_p2  <= {LANES{1'b0}};
      pe_smp_take_p3  <= {LANES{1'b0}};
      pe_smp_take_p4  <= 1'b0;
    end else begin
      pe_smp_set_pipe <= {pe_smp_set_pipe[SMP_STAGES-1:1], ps_tag[0]};
      pe_smp_take_p1  <= ps_take & {LANES{ps_v}};
      pe_smp_take_p2  <= pe_smp_take_p1;
      pe_smp_take_p3  <= pe_smp_take_p2;
      pe_smp_take_p4  <= |pe_smp_take_p3;
    end
  end

  // Only pairs with a sample move the sample pipeline
  wire pe_smp_gclk;

  avp_clock_gate u_gate_sample (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     ((ps_v && (|ps_take)) || (|{pe_smp_take_p1, pe_smp_take_p2, pe_smp_take_p3})),
    .test_en(pe_test_en),
    .gclk   (pe_smp_gclk)
  );

  // SAMPLE LANES

  wire [   LANES*ALPHA_W-1:0] pe_smp_alpha_p3;
  wire [     LANES*ZONES-1:0] pe_smp_hit_p3;  // sample of lane l taken in zone z at l * ZONES + z
  wire [LANES*ZONES*SQ_W-1:0] pe_smp_sq_p4;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      reg [ALPHA_W-1:0] alpha_p1;
      reg [ZONE_W-1:0] zone_p1;
      reg [ALPHA_W-1:0] mag_p2;
      reg [ALPHA_W-1:0] alpha_p2;
      reg [ZONE_W-1:0] zone_p2;
      reg [ALPHA_W-1:0] sq_hh_p3;
      reg [ALPHA_W-1:0] sq_hl_p3;
      reg [ALPHA_W-1:0] sq_ll_p3;
      reg [ALPHA_W-1:0] alpha_p3;
      reg [ZONE_W-1:0] zone_p3;
      reg [ZONES*SQ_W-1:0] sq_p4;  // square in the slot of its zone, zero elsewhere
      integer zone_slot;

      wire [MAG_HALF-1:0] mag_hi = mag_p2[ALPHA_W-1:MAG_HALF];
      wire [MAG_HALF-1:0] mag_lo = mag_p2[MAG_HALF-1:0];
      wire [SQ_W-1:0]     square = {sq_hh_p3, {ALPHA_W{1'b0}}}
                                 + {{(MAG_HALF - 1) {1'b0}}, sq_hl_p3, {(MAG_HALF + 1) {1'b0}}}
                                 + {{ALPHA_W{1'b0}}, sq_ll_p3};
      wire [ZONES-1:0] hit = {ZONES{pe_smp_take_p3[l]}} & ({{(ZONES - 1) {1'b0}}, 1'b1} << zone_p3);

      always @(posedge pe_smp_gclk) begin
        alpha_p1 <= ps_alpha[l*ALPHA_W+:ALPHA_W];
        zone_p1  <= ps_zone[l*ZONE_W+:ZONE_W];

        mag_p2   <= alpha_p1[ALPHA_W-1] ? (~alpha_p1 + 1'b1) : alpha_p1;
        alpha_p2 <= alpha_p1;
        zone_p2  <= zone_p1;

        sq_hh_p3 <= mag_hi * mag_hi;
        sq_hl_p3 <= mag_hi * mag_lo;
        sq_ll_p3 <= mag_lo * mag_lo;
        alpha_p3 <= alpha_p2;
        zone_p3  <= zone_p2;
      end

      // The square is steered to its zone here, because masking it in front
      // of the zone adder put a wide fan-out ahead of a 32-bit sum.
      always @(posedge pe_smp_gclk) begin
        for (zone_slot = 0; zone_slot < ZONES; zone_slot = zone_slot + 1) begin
          sq_p4[zone_slot*SQ_W+:SQ_W] <= hit[zone_slot] ? square : {SQ_W{1'b0}};
        end
      end

      assign pe_smp_alpha_p3[l*ALPHA_W+:ALPHA_W]    = alpha_p3;
      assign pe_smp_hit_p3[l*ZONES+:ZONES]          = hit;
      assign pe_smp_sq_p4[l*ZONES*SQ_W+:ZONES*SQ_W] = sq_p4;
    end
  endgenerate

  // ZONE INCREMENTS OF THE COUNT AND THE ALPHA SUM
  wire [       ZONES*DN_W-1:0] pe_dn_p4;
  wire [ZONES*(ALPHA_W+1)-1:0] pe_ds_p4;

  genvar z;
  generate
    for (z = 0; z < ZONES; z = z + 1) begin : g_zone_inc
      reg     [   DN_W-1:0] dn;
      reg     [  ALPHA_W:0] ds;
      reg     [   DN_W-1:0] dn_p4;
      reg     [  ALPHA_W:0] ds_p4;
      reg     [ALPHA_W-1:0] lane_alpha;
      integer               lane;

      always @(*) begin
        dn = {DN_W{1'b0}};
        ds = {(ALPHA_W + 1) {1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_alpha = pe_smp_hit_p3[lane*ZONES+z] ? pe_smp_alpha_p3[lane*ALPHA_W+:ALPHA_W] : {ALPHA_W{1'b0}};
          dn         = dn + {{(DN_W - 1) {1'b0}}, pe_smp_hit_p3[lane*ZONES+z]};
          ds         = ds + {lane_alpha[ALPHA_W-1], lane_alpha};
        end
      end

      always @(posedge pe_smp_gclk) begin
        dn_p4 <= dn;
        ds_p4 <= ds;
      end

      assign pe_dn_p4[z*DN_W+:DN_W]             = dn_p4;
      assign pe_ds_p4[z*(ALPHA_W+1)+:ALPHA_W+1] = ds_p4;
    end
  endgenerate

  // SUM SETS
  // Each region clears the set of its tag bit 0 at its alpha strobe, before
  // its first sample. Region n - 2 left that set by then, fold slot included.
  // The increments of stage 4 are added straight into the set of their
  // region, and one gate per set clocks all three sums, opening only to clear
  // or add. The fold slot takes in the carry of the last square add.
  wire [      SETS*ZONES*N_W-1:0] pe_cnt_flat;
  wire [      SETS*ZONES*S_W-1:0] pe_ssum_flat;
  wire [      SETS*ZONES*T_W-1:0] pe_tsum_flat;  // without the carry of the last add
  wire [SETS*ZONES*T_CARRY_W-1:0] pe_tcarry_flat;
  wire [                SETS-1:0] pe_set_clear;
  wire [                SETS-1:0] pe_set_gclk;

  genvar s;
  generate
    for (s = 0; s < SETS; s = s + 1) begin : g_set
      wire clear = sq_alpha_v && (sq_alpha_tag[0] == s);
      wire add = pe_smp_take_p4 && (pe_smp_set_pipe[SMP_STAGES] == s);

      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (clear || add),
        .test_en(pe_test_en),
        .gclk   (pe_set_gclk[s])
      );

      assign pe_set_clear[s] = clear;
    end
  endgenerate

  avp_pu_sumset #(
    .SETS   (SETS),
    .LANES  (LANES),
    .ZONES  (ZONES),
    .ALPHA_W(ALPHA_W),
    .N_W    (N_W),
    .S_W    (S_W),
    .T_W    (T_W)
  ) u_sums (
    .rst_n         (rst_n),
    .ss_clear      (pe_set_clear),
    .ss_n_gclk     (pe_set_gclk),
    .ss_ns_gclk    (pe_set_gclk),
    .ss_t_gclk     (pe_set_gclk),
    .ss_dn         (pe_dn_p4),
    .ss_ds         (pe_ds_p4),
    .ss_sq         (pe_smp_sq_p4),
    .ss_cnt_flat   (pe_cnt_flat),
    .ss_ssum_flat  (pe_ssum_flat),
    .ss_tsum_flat  (pe_tsum_flat),
    .ss_tcarry_flat(pe_tcarry_flat)
  );

  // FOLD SLOT CONTROL
  // A median or reserved-mode region is not running, so the running region
  // after it restarts the estimate.
  wire [REC_W-1:0] pe_fold_rec = cfg_rec_flat[sq_fold_tag*REC_W+:REC_W];
  wire [RST_W-1:0] pe_fold_stat = sq_stat_flat[sq_fold_tag*RST_W+:RST_W];
  wire pe_fold_run = (pe_fold_rec[AVP_REC_PUMODE+:AVP_REC_PUMODE_W] == AVP_PUMODE_RUNNING)
                     && !pe_fold_rec[AVP_REC_BYPASS];
  wire pe_fold_bad = pe_fold_stat[AVP_RST_CRC] || pe_fold_stat[AVP_RST_REGNUM_ERR] || pe_fold_stat[AVP_RST_TIMEOUT];

  reg pe_fold_busy;
  reg [STEP_W-1:0] pe_fold_step;  // cycles since the fold strobe
  reg pe_prev_run;  // previous region was running, at its fold strobe
  reg [TAG_W-1:0] pe_ctx_tag;
  reg pe_ctx_run;
  reg pe_ctx_first;
  reg pe_ctx_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_fold_busy <= 1'b0;
      pe_fold_step <= {STEP_W{1'b0}};
      pe_prev_run  <= 1'b0;
      pe_ctx_tag   <= {TAG_W{1'b0}};
      pe_ctx_run   <= 1'b0;
      pe_ctx_first <= 1'b0;
      pe_ctx_bad   <= 1'b0;
    end else if (sq_fold_v) begin
      pe_fold_busy <= 1'b1;
      pe_fold_step <= {{(STEP_W - 1) {1'b0}}, 1'b1};
      pe_prev_run  <= pe_fold_run;
      pe_ctx_tag   <= sq_fold_tag;
      pe_ctx_run   <= pe_fold_run;
      pe_ctx_first <= pe_fold_run && !pe_prev_run;
      pe_ctx_bad   <= pe_fold_bad;
    end else if (pe_fold_busy) begin
      pe_fold_busy <= (pe_fold_step != COMMIT_STEP);
      pe_fold_step <= pe_fold_step + 1'b1;
    end
  end

  wire                     pe_commit = pe_fold_busy && (pe_fold_step == COMMIT_STEP);

  // The full region tag is kept for the bound checker, the sums need bit 0
  wire                     pe_unused_tag = &{1'b0, pe_ctx_tag[TAG_W-1:1]};

  // FOLD CONTEXT AND STAGING
  wire                     pf_v;
  wire [       ZONE_W-1:0] pf_zone;
  wire                     pf_apply;
  wire                     pf_first;
  wire [          M_W-1:0] pf_m;
  wire [          Q_W-1:0] pf_q;
  wire [      ALPHA_W-1:0] pf_mean;
  wire [       IVAR_W-1:0] pf_ivar;
  wire                     pe_fold_gclk;
  reg  [      SHIFT_W-1:0] pe_ctx_shift;
  reg  [ZONES*ALPHA_W-1:0] pe_ctx_pu_mean;
  reg  [ ZONES*IVAR_W-1:0] pe_ctx_pu_ivar;
  reg  [    ZONES*M_W-1:0] pe_stg_m;
  reg  [    ZONES*Q_W-1:0] pe_stg_q;
  reg  [ZONES*ALPHA_W-1:0] pe_stg_mean;
  reg  [ ZONES*IVAR_W-1:0] pe_stg_ivar;
  reg  [        ZONES-1:0] pe_stg_wr;  // zone takes its staged values at the commit

  avp_clock_gate u_gate_fold (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (sq_fold_v || pf_v),
    .test_en(pe_test_en),
    .gclk   (pe_fold_gclk)
  );

  always @(posedge pe_fold_gclk) begin
    if (sq_fold_v) begin
      pe_ctx_shift   <= pe_fold_rec[AVP_REC_ESHIFT+:SHIFT_W];
      pe_ctx_pu_mean <= pe_fold_rec[AVP_REC_MEAN+:ZONES*ALPHA_W];
      pe_ctx_pu_ivar <= pe_fold_rec[AVP_REC_IVAR+:ZONES*IVAR_W];
    end
    if (pf_v) begin
      pe_stg_m[pf_zone*M_W+:M_W]            <= pf_m;
      pe_stg_q[pf_zone*Q_W+:Q_W]            <= pf_q;
      pe_stg_mean[pf_zone*ALPHA_W+:ALPHA_W] <= pf_apply ? pf_mean : pe_ctx_pu_mean[pf_zone*ALPHA_W+:ALPHA_W];
      pe_stg_ivar[pf_zone*IVAR_W+:IVAR_W]   <= pf_apply ? pf_ivar : pe_ctx_pu_ivar[pf_zone*IVAR_W+:IVAR_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_stg_wr <= {ZONES{1'b0}};
    end else if (sq_fold_v) begin
      pe_stg_wr <= {ZONES{1'b0}};
    end else if (pf_v && (pf_apply || pf_first)) begin
      pe_stg_wr[pf_zone] <= 1'b1;
    end
  end

  // ZONE ISSUE, ONE ZONE PER CYCLE FROM STEP 1
  // Any region that is not running keeps the state, so it issues no zone and
  // the fold datapath and staging stay idle in its slot.
  wire pe_issue_v = pe_ctx_run && pe_fold_busy && (pe_fold_step != {STEP_W{1'b0}}) && (pe_fold_step <= ISSUE_LAST);
  wire [ZONE_W-1:0] pe_issue_zone = pe_fold_step[ZONE_W-1:0] - 1'b1;
  wire [ZONE_W:0] pe_issue_entry = {pe_ctx_tag[0], pe_issue_zone};
  wire [N_W-1:0] pe_issue_n = pe_cnt_flat[pe_issue_entry*N_W+:N_W];
  wire [T_W-1:0] pe_issue_tsum = pe_tsum_flat[pe_issue_entry*T_W+:T_W];
  wire [     T_HI-1:0] pe_issue_t_hi = pe_issue_tsum[T_W-1:T_LO]
                                     + {{(T_HI - T_CARRY_W) {1'b0}},
                                        pe_tcarry_flat[pe_issue_entry*T_CARRY_W+:T_CARRY_W]};
  wire [M_W*ZONES-1:0] pe_m_flat;
  wire [Q_W*ZONES-1:0] pe_q_flat;

  avp_pu_fold u_fold (
    .clk            (clk),
    .rst_n          (rst_n),
    .pe_test_en     (pe_test_en),
    .pe_fold_v      (pe_issue_v),
    .pe_fold_zone   (pe_issue_zone),
    .pe_fold_apply  (pe_ctx_run && !pe_ctx_bad && (pe_issue_n != {N_W{1'b0}})),
    .pe_fold_first  (pe_ctx_first),
    .pe_fold_shift  (pe_ctx_shift),
    .pe_fold_n      (pe_issue_n),
    .pe_fold_s      (pe_ssum_flat[pe_issue_entry*S_W+:S_W]),
    .pe_fold_t      ({pe_issue_t_hi, pe_issue_tsum[T_LO-1:0]}),
    .pe_fold_m      (pe_m_flat[pe_issue_zone*M_W+:M_W]),
    .pe_fold_q      (pe_q_flat[pe_issue_zone*Q_W+:Q_W]),
    .pe_fold_pu_mean(pe_ctx_pu_mean[pe_issue_zone*ALPHA_W+:ALPHA_W]),
    .pe_fold_pu_ivar(pe_ctx_pu_ivar[pe_issue_zone*IVAR_W+:IVAR_W]),
    .pf_v           (pf_v),
    .pf_zone        (pf_zone),
    .pf_apply       (pf_apply),
    .pf_first       (pf_first),
    .pf_m           (pf_m),
    .pf_q           (pf_q),
    .pf_mean        (pf_mean),
    .pf_ivar        (pf_ivar)
  );

  // STATE AND PREVIOUS COPY
  // Written only at the commit, the last cycle of a fold slot. The gated
  // registers get no clock in reset, so a valid bit on the free-running clock
  // stands for their reset values until the first commit writes every zone.
  reg [ZONES*M_W-1:0] pe_m_q;
  reg [ZONES*Q_W-1:0] pe_q_q;
  reg [ZONES*ALPHA_W-1:0] pe_mean_q;
  reg [ZONES*IVAR_W-1:0] pe_ivar_q;
  reg [ZONES*ALPHA_W-1:0] pe_prev_mean_q;  // after the fold slot before the last
  reg [ZONES*IVAR_W-1:0] pe_prev_ivar_q;
  reg pe_state_valid;
  wire pe_state_gclk;
  integer zone;

  wire [ZONES*M_W-1:0] pe_m_eff = pe_state_valid ? pe_m_q : {ZONES * M_W{1'b0}};
  wire [ZONES*Q_W-1:0] pe_q_eff = pe_state_valid ? pe_q_q : {ZONES * Q_W{1'b0}};
  wire [ZONES*ALPHA_W-1:0] pe_mean_eff = pe_state_valid ? pe_mean_q : {ZONES{AVP_RST_PU_RMEAN[ALPHA_W-1:0]}};
  wire [ZONES*IVAR_W-1:0] pe_ivar_eff = pe_state_valid ? pe_ivar_q : {ZONES{AVP_RST_PU_RIVAR[IVAR_W-1:0]}};
  wire [ZONES*ALPHA_W-1:0] pe_prev_mean_eff = pe_state_valid ? pe_prev_mean_q : {ZONES{AVP_RST_PU_RMEAN[ALPHA_W-1:0]}};
  wire [ZONES*IVAR_W-1:0] pe_prev_ivar_eff = pe_state_valid ? pe_prev_ivar_q : {ZONES{AVP_RST_PU_RIVAR[IVAR_W-1:0]}};

  avp_clock_gate u_gate_state (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (pe_commit),
    .test_en(pe_test_en),
    .gclk   (pe_state_gclk)
  );

  always @(posedge pe_state_gclk) begin
    if (pe_commit) begin
      pe_prev_mean_q <= pe_mean_eff;
      pe_prev_ivar_q <= pe_ivar_eff;
      for (zone = 0; zone < ZONES; zone = zone + 1) begin
        pe_m_q[zone*M_W+:M_W] <= pe_stg_wr[zone] ? pe_stg_m[zone*M_W+:M_W] : pe_m_eff[zone*M_W+:M_W];
        pe_q_q[zone*Q_W+:Q_W] <= pe_stg_wr[zone] ? pe_stg_q[zone*Q_W+:Q_W] : pe_q_eff[zone*Q_W+:Q_W];
        pe_mean_q[zone*ALPHA_W+:ALPHA_W] <= pe_stg_wr[zone] ? pe_stg_mean[zone*ALPHA_W+:ALPHA_W]
                                                            : pe_mean_eff[zone*ALPHA_W+:ALPHA_W];
        pe_ivar_q[zone*IVAR_W+:IVAR_W]   <= pe_stg_wr[zone] ? pe_stg_ivar[zone*IVAR_W+:IVAR_W]
                                                            : pe_ivar_eff[zone*IVAR_W+:IVAR_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_state_valid <= 1'b0;
    end else if (pe_commit) begin
      pe_state_valid <= 1'b1;
    end
  end

  assign pe_m_flat  = pe_m_eff;
  assign pe_q_flat  = pe_q_eff;
  assign pe_rd_mean = pe_mean_eff;
  assign pe_rd_ivar = pe_ivar_eff;

  // PUBLISHED ESTIMATE
  // At the delayed alpha strobe of region n (H + 122) the fold slot of
  // n - 1 has ended, by H + 107 at any spacing, and that of n has not begun.
  // The values after fold slot n - 2 are therefore always in the previous copy.
  wire [REC_W-1:0] pe_walpha_rec = cfg_rec_flat[sq_walpha_tag*REC_W+:REC_W];
  wire                     pe_walpha_run = (pe_walpha_rec[AVP_REC_PUMODE+:AVP_REC_PUMODE_W] == AVP_PUMODE_RUNNING)
                                           && !pe_walpha_rec[AVP_REC_BYPASS];
  reg pe_run_1;  // region n - 1 was running, seen at its delayed alpha strobe
  reg pe_run_2;  // region n - 2 was running
  reg pe_pub_valid;
  reg [ZONES*ALPHA_W-1:0] pe_pub_mean_q;
  reg [ZONES*IVAR_W-1:0] pe_pub_ivar_q;
  wire pe_pub_gclk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_run       <= 1'b0;
      pe_run_1     <= 1'b0;
      pe_run_2     <= 1'b0;
      pe_pub_valid <= 1'b0;
    end else if (sq_walpha_v) begin
      pe_pub_valid <= 1'b1;
      pe_run       <= pe_walpha_run && pe_run_1 && pe_run_2;
      pe_run_1     <= pe_walpha_run;
      pe_run_2     <= pe_run_1;
    end
  end

  avp_clock_gate u_gate_pub (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (sq_walpha_v),
    .test_en(pe_test_en),
    .gclk   (pe_pub_gclk)
  );

  always @(posedge pe_pub_gclk) begin
    if (sq_walpha_v) begin
      pe_pub_mean_q <= pe_prev_mean_eff;
      pe_pub_ivar_q <= pe_prev_ivar_eff;
    end
  end

  assign pe_mean = pe_pub_valid ? pe_pub_mean_q : {ZONES{AVP_RST_PU_RMEAN[ALPHA_W-1:0]}};
  assign pe_ivar = pe_pub_valid ? pe_pub_ivar_q : {ZONES{AVP_RST_PU_RIVAR[IVAR_W-1:0]}};

endmodule
