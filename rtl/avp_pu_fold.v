// Fold and restart arithmetic of the pileup estimator, one zone per cycle
module avp_pu_fold (
  clk,
  rst_n,
  pe_test_en,
  pe_fold_v,
  pe_fold_zone,
  pe_fold_apply,
  pe_fold_first,
  pe_fold_shift,
  pe_fold_n,
  pe_fold_s,
  pe_fold_t,
  pe_fold_m,
  pe_fold_q,
  pe_fold_pu_mean,
  pe_fold_pu_ivar,
  pf_v,
  pf_zone,
  pf_apply,
  pf_first,
  pf_m,
  pf_q,
  pf_mean,
  pf_ivar
);

  `include "avp_params.vh"
  `include "avp_num.vh"

  parameter integer ZONE_W = AVP_ZONE_W;
  parameter integer ALPHA_W = AVP_ALPHA_W;
  parameter integer IVAR_W = AVP_IVAR_W;
  parameter integer N_W = AVP_PE_N_W;
  parameter integer S_W = AVP_PE_S_W;
  parameter integer T_W = AVP_PE_T_W;
  parameter integer RC_W = AVP_PE_RC_W;
  parameter integer M_W = AVP_PE_M_W;
  parameter integer Q_W = AVP_PE_Q_W;
  parameter integer SHIFT_W = AVP_PE_SHIFT_W;

  localparam integer LAST = 14;  // stage of the outputs
  localparam integer ROM_W = AVP_RECIP_W;
  localparam integer FRAC_W = AVP_RECIP_IDX_W;
  localparam integer P_W = 4;  // leading-one offset, 0..15
  localparam integer V1 = AVP_PE_V_ONE;  // 1.0 in the variance format
  localparam integer RC_LO = 9;  // low part of RC in the products
  localparam integer RC_HI = RC_W - RC_LO;
  localparam integer T_PART = T_W / 3;  // T is taken in three slices
  localparam integer MAG_HALF = ALPHA_W / 2;
  localparam integer SQ_W = 2 * ALPHA_W;
  localparam integer S_LO = S_W / 2;
  localparam integer S_HI = S_W - S_LO;
  localparam integer SPLL_W = S_LO + RC_LO;  // partial products of S and RC
  localparam integer SPLH_W = S_LO + RC_HI;
  localparam integer SPHL_W = S_HI + RC_LO + 1;
  localparam integer SPHH_W = S_HI + RC_HI + 1;
  localparam integer SPS_W = S_W + RC_W + 2;
  localparam integer TPL_W = T_PART + RC_LO;  // partial products of T and RC
  localparam integer TPH_W = T_PART + RC_HI;
  localparam integer TQL_W = 2 * T_PART + TPL_W;
  localparam integer TQH_W = 2 * T_PART + TPH_W;
  localparam integer TQH_KEEP = Q_W - RC_LO;  // bits of the high sum below 2^48
  localparam integer VS_W = ROM_W + V1 - 8;  // seeded variance, shift 32 - p for p >= 8
  localparam integer D_W = Q_W + 1;  // signed variance
  localparam integer Q_LO = Q_W / 2;  // lower half of a split mean square sum
  localparam integer Q_HI = Q_W - Q_LO;
  localparam integer M_LO = M_W / 2;  // lower half of the split mean sum
  localparam integer M_HI = M_W - M_LO;
  localparam integer V_LO = Q_W / 2;  // lower half of the variance
  localparam integer V_HI = D_W - V_LO;
  localparam integer CARRY_W = 2;  // carry out of a lower half of three or four operands
  localparam integer MASK_W = (1 << SHIFT_W) - 1;  // bits a shift can move out
  localparam integer MH_W = M_W - 10;  // M >>> 10, LSB 2^-16
  localparam integer MH2_W = 2 * MH_W;
  localparam integer BYTE_W = 8;
  localparam integer PP_W = 2 * BYTE_W;  // product of two bytes of |Mh|
  localparam integer MEAN_SH = 16;  // M >>> 16 is MEAN
  localparam integer MEAN_W = M_W - MEAN_SH;
  localparam integer PM_SH = 16;  // M = PU_MEAN * 2^16
  localparam integer PM2_SH = 12;  // Mh^2 = PU_MEAN^2 * 2^12
  localparam integer Q0_SH = 4;  // Q = 16 * (Vs + Mh^2)

  localparam integer SHL_W = 6;
  localparam [SHL_W-1:0] V1_SHL = V1[SHL_W-1:0];
  localparam [IVAR_W-1:0] IVAR_FLOOR = AVP_PE_IVAR_FLOOR[IVAR_W-1:0];
  localparam integer FLOOR_MSB = $clog2(AVP_PE_IVAR_FLOOR);  // leading one of the floor
  localparam [ALPHA_W-1:0] MEAN_MAX = {1'b0, {(ALPHA_W - 1) {1'b1}}};
  localparam [ALPHA_W-1:0] MEAN_MIN = {1'b1, {(ALPHA_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire pe_test_en;
  input wire pe_fold_v;
  input wire [ZONE_W-1:0] pe_fold_zone;
  input wire pe_fold_apply;
  input wire pe_fold_first;
  input wire [SHIFT_W-1:0] pe_fold_shift;
  input wire [N_W-1:0] pe_fold_n;
  input wire [S_W-1:0] pe_fold_s;
  input wire [T_W-1:0] pe_fold_t;
  input wire [M_W-1:0] pe_fold_m;
  input wire [Q_W-1:0] pe_fold_q;
  input wire [ALPHA_W-1:0] pe_fold_pu_mean;
  input wire [IVAR_W-1:0] pe_fold_pu_ivar;
  output wire pf_v;
  output wire [ZONE_W-1:0] pf_zone;
  output wire pf_apply;
  output wire pf_first;
  output wire [M_W-1:0] pf_m;
  output wire [Q_W-1:0] pf_q;
  output wire [ALPHA_W-1:0] pf_mean;
  output wire [IVAR_W-1:0] pf_ivar;

  // CONTROL PIPELINE

  // Bit k of each pipe belongs to stage k
  reg [         LAST:1] pf_v_pipe;
  reg [         LAST:1] pf_apply_pipe;
  reg [         LAST:1] pf_first_pipe;
  reg [LAST*ZONE_W-1:0] pf_zone_pipe;  // stage k in chunk k-1

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_v_pipe <= {LAST{1'b0}};
    end else begin
      pf_v_pipe <= {pf_v_pipe[LAST-1:1], pe_fold_v};
    end
  end

  assign pf_v     = pf_v_pipe[LAST];
  assign pf_apply = pf_apply_pipe[LAST];
  assign pf_first = pf_first_pipe[LAST];
  assign pf_zone  = pf_zone_pipe[(LAST-1)*ZONE_W+:ZONE_W];

  // DATAPATH CLOCK GATE
  wire pf_busy = pe_fold_v || (|pf_v_pipe[LAST-1:1]);
  wire pf_gclk;

  avp_clock_gate u_gate (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (pf_busy),
    .test_en(pe_test_en),
    .gclk   (pf_gclk)
  );

  // The zone and its flags travel with the datapath
  always @(posedge pf_gclk or negedge rst_n) begin
    if (!rst_n) begin
      pf_apply_pipe <= {LAST{1'b0}};
      pf_first_pipe <= {LAST{1'b0}};
      pf_zone_pipe  <= {(LAST * ZONE_W) {1'b0}};
    end else begin
      pf_apply_pipe <= {pf_apply_pipe[LAST-1:1], pe_fold_apply};
      pf_first_pipe <= {pf_first_pipe[LAST-1:1], pe_fold_first};
      pf_zone_pipe  <= {pf_zone_pipe[(LAST-1)*ZONE_W-1:0], pe_fold_zone};
    end
  end

  // SHARED RECIPROCAL TABLE
  // Restart reads it for a zone in stage 2 and the fold in stage 12. The four
  // zones enter on consecutive cycles, so the two reads never meet.
  wire [FRAC_W-1:0] pf_rom_index;
  wire [ ROM_W-1:0] pf_rom_value;
  reg  [FRAC_W-1:0] pf_seed_frac_s2;
  reg  [FRAC_W-1:0] pf_v_frac_s12;

  assign pf_rom_index = pf_v_pipe[12] ? pf_v_frac_s12 : pf_seed_frac_s2;

  avp_recip_rom u_recip (
    .rr_index(pf_rom_index),
    .rr_value(pf_rom_value)
  );

  // STAGE 1, INPUTS
  reg [SHIFT_W-1:0] pf_shift_s1;
  reg [    N_W-1:0] pf_n_s1;
  reg [    S_W-1:0] pf_s_s1;
  reg [    T_W-1:0] pf_t_s1;
  reg [    M_W-1:0] pf_m_s1;
  reg [    Q_W-1:0] pf_q_s1;
  reg [ALPHA_W-1:0] pf_pu_mean_s1;
  reg [ IVAR_W-1:0] pf_pu_ivar_s1;

  always @(posedge pf_gclk) begin
    pf_shift_s1   <= pe_fold_shift;
    pf_n_s1       <= pe_fold_n;
    pf_s_s1       <= pe_fold_s;
    pf_t_s1       <= pe_fold_t;
    pf_m_s1       <= pe_fold_m;
    pf_q_s1       <= pe_fold_q;
    pf_pu_mean_s1 <= pe_fold_pu_mean;
    pf_pu_ivar_s1 <= pe_fold_pu_ivar;
  end

  // STAGE 2, COUNT RECIPROCAL AND SEED INDEX
  wire    [         RC_W-1:0] pf_rc;
  wire    [       IVAR_W-1:0] pf_seed_ivar;
  reg     [          P_W-1:0] pf_seed_msb;
  reg     [       FRAC_W-1:0] pf_seed_frac;
  reg     [IVAR_W+FRAC_W-1:0] pf_seed_align;
  integer                     bit_pos;

  avp_count_rom u_count (
    .cr_count(pf_n_s1),
    .cr_value(pf_rc)
  );

  assign pf_seed_ivar = (pf_pu_ivar_s1 < IVAR_FLOOR) ? IVAR_FLOOR : pf_pu_ivar_s1;

  // The floor keeps the leading one at FLOOR_MSB or above
  always @(*) begin
    pf_seed_msb   = {P_W{1'b0}};
    pf_seed_align = {IVAR_W + FRAC_W{1'b0}};
    for (bit_pos = FLOOR_MSB; bit_pos < IVAR_W; bit_pos = bit_pos + 1) begin
      if (pf_seed_ivar[bit_pos]) begin
        pf_seed_msb   = bit_pos[P_W-1:0];
        pf_seed_align = {pf_seed_ivar, {FRAC_W{1'b0}}} >> bit_pos;
      end
    end
    pf_seed_frac = pf_seed_align[FRAC_W-1:0];
  end

  // One copy of RC for each half of S and each slice of T. The keep
  // attribute stops synthesis from merging them, because one shared copy
  // would drive over 50 product cells through its recoding, too slow for 450 MHz.
  (* keep *)reg [   RC_W-1:0] pf_rc_slo_s2;
  (* keep *)reg [   RC_W-1:0] pf_rc_shi_s2;
  (* keep *)reg [   RC_W-1:0] pf_rc_t0_s2;
  (* keep *)reg [   RC_W-1:0] pf_rc_t1_s2;
  (* keep *)reg [   RC_W-1:0] pf_rc_t2_s2;
  reg [    P_W-1:0] pf_seed_msb_s2;
  reg [ALPHA_W-1:0] pf_pm_mag_s2;
  reg [SHIFT_W-1:0] pf_shift_s2;
  reg [    S_W-1:0] pf_s_s2;
  reg [    T_W-1:0] pf_t_s2;
  reg [    M_W-1:0] pf_m_s2;
  reg [    Q_W-1:0] pf_q_s2;
  reg [ALPHA_W-1:0] pf_pu_mean_s2;

  always @(posedge pf_gclk) begin
    pf_rc_slo_s2    <= pf_rc;
    pf_rc_shi_s2    <= pf_rc;
    pf_rc_t0_s2     <= pf_rc;
    pf_rc_t1_s2     <= pf_rc;
    pf_rc_t2_s2     <= pf_rc;
    pf_seed_msb_s2  <= pf_seed_msb;
    pf_seed_frac_s2 <= pf_seed_frac;
    pf_pm_mag_s2    <= pf_pu_mean_s1[ALPHA_W-1] ? (~pf_pu_mean_s1 + 1'b1) : pf_pu_mean_s1;
    pf_shift_s2     <= pf_shift_s1;
    pf_s_s2         <= pf_s_s1;
    pf_t_s2         <= pf_t_s1;
    pf_m_s2         <= pf_m_s1;
    pf_q_s2         <= pf_q_s1;
    pf_pu_mean_s2   <= pf_pu_mean_s1;
  end

  // STAGE 3, PARTIAL PRODUCTS
  // T is cut into three 12-bit slices, because the product adders of two
  // 18-bit halves are too long for one cycle.
  wire        [    S_LO-1:0] pf_s_lo = pf_s_s2[S_LO-1:0];
  wire signed [    S_HI-1:0] pf_s_hi = pf_s_s2[S_W-1:S_LO];
  wire signed [     RC_LO:0] pf_rc_lo = {1'b0, pf_rc_shi_s2[RC_LO-1:0]};
  wire signed [     RC_HI:0] pf_rc_hi = {1'b0, pf_rc_shi_s2[RC_W-1:RC_LO]};
  wire        [MAG_HALF-1:0] pf_pm_hi = pf_pm_mag_s2[ALPHA_W-1:MAG_HALF];
  wire        [MAG_HALF-1:0] pf_pm_lo = pf_pm_mag_s2[MAG_HALF-1:0];
  wire        [  T_PART-1:0] pf_t0 = pf_t_s2[T_PART-1:0];
  wire        [  T_PART-1:0] pf_t1 = pf_t_s2[2*T_PART-1:T_PART];
  wire        [  T_PART-1:0] pf_t2 = pf_t_s2[T_W-1:2*T_PART];

  reg         [  SPLL_W-1:0] pf_sp_ll_s3;
  reg         [  SPLH_W-1:0] pf_sp_lh_s3;
  reg signed  [  SPHL_W-1:0] pf_sp_hl_s3;
  reg signed  [  SPHH_W-1:0] pf_sp_hh_s3;
  reg         [   TPL_W-1:0] pf_tp_l0_s3;  // slice k of T times the low part of RC
  reg         [   TPL_W-1:0] pf_tp_l1_s3;
  reg         [   TPL_W-1:0] pf_tp_l2_s3;
  reg         [   TPH_W-1:0] pf_tp_h0_s3;  // slice k of T times the high part of RC
  reg         [   TPH_W-1:0] pf_tp_h1_s3;
  reg         [   TPH_W-1:0] pf_tp_h2_s3;
  reg         [   ROM_W-1:0] pf_seed_rcp_s3;
  reg         [     P_W-1:0] pf_seed_msb_s3;
  reg         [ ALPHA_W-1:0] pf_pm2_hh_s3;
  reg         [ ALPHA_W-1:0] pf_pm2_hl_s3;
  reg         [ ALPHA_W-1:0] pf_pm2_ll_s3;
  reg         [ SHIFT_W-1:0] pf_shift_s3;
  reg         [     M_W-1:0] pf_m_s3;
  reg         [     Q_W-1:0] pf_q_s3;
  reg         [ ALPHA_W-1:0] pf_pu_mean_s3;

  always @(posedge pf_gclk) begin
    pf_sp_ll_s3    <= pf_s_lo * pf_rc_slo_s2[RC_LO-1:0];
    pf_sp_lh_s3    <= pf_s_lo * pf_rc_slo_s2[RC_W-1:RC_LO];
    pf_sp_hl_s3    <= pf_s_hi * pf_rc_lo;
    pf_sp_hh_s3    <= pf_s_hi * pf_rc_hi;
    pf_tp_l0_s3    <= pf_t0 * pf_rc_t0_s2[RC_LO-1:0];
    pf_tp_l1_s3    <= pf_t1 * pf_rc_t1_s2[RC_LO-1:0];
    pf_tp_l2_s3    <= pf_t2 * pf_rc_t2_s2[RC_LO-1:0];
    pf_tp_h0_s3    <= pf_t0 * pf_rc_t0_s2[RC_W-1:RC_LO];
    pf_tp_h1_s3    <= pf_t1 * pf_rc_t1_s2[RC_W-1:RC_LO];
    pf_tp_h2_s3    <= pf_t2 * pf_rc_t2_s2[RC_W-1:RC_LO];
    pf_seed_rcp_s3 <= pf_rom_value;
    pf_seed_msb_s3 <= pf_seed_msb_s2;
    pf_pm2_hh_s3   <= pf_pm_hi * pf_pm_hi;
    pf_pm2_hl_s3   <= pf_pm_hi * pf_pm_lo;
    pf_pm2_ll_s3   <= pf_pm_lo * pf_pm_lo;
    pf_shift_s3    <= pf_shift_s2;
    pf_m_s3        <= pf_m_s2;
    pf_q_s3        <= pf_q_s2;
    pf_pu_mean_s3  <= pf_pu_mean_s2;
  end

  // STAGE 4, REGION MEAN, MEAN SQUARE SUMS, SEEDED VARIANCE, MEAN BEFORE THE FOLD
  // Both products are below 2^33 and 2^47 in magnitude, so the top bits are dropped
  wire [SPS_W-1:0]             pf_sp_sum = {{(SPS_W - SPHH_W - S_LO - RC_LO) {pf_sp_hh_s3[SPHH_W-1]}}, pf_sp_hh_s3,
                                            {(S_LO + RC_LO) {1'b0}}}
                                         + {{(SPS_W - SPHL_W - S_LO) {pf_sp_hl_s3[SPHL_W-1]}}, pf_sp_hl_s3,
                                            {S_LO{1'b0}}}
                                         + {{(SPS_W - SPLH_W - RC_LO) {1'b0}}, pf_sp_lh_s3, {RC_LO{1'b0}}}
                                         + {{(SPS_W - SPLL_W) {1'b0}}, pf_sp_ll_s3};
  wire [TQL_W-1:0]             pf_tq_lo  = {pf_tp_l2_s3, {(2 * T_PART) {1'b0}}}
                                         + {{T_PART{1'b0}}, pf_tp_l1_s3, {T_PART{1'b0}}}
                                         + {{(2 * T_PART) {1'b0}}, pf_tp_l0_s3};
  wire [TQH_W-1:0]             pf_tq_hi  = {pf_tp_h2_s3, {(2 * T_PART) {1'b0}}}
                                         + {{T_PART{1'b0}}, pf_tp_h1_s3, {T_PART{1'b0}}}
                                         + {{(2 * T_PART) {1'b0}}, pf_tp_h0_s3};
  wire [SHL_W-1:0] pf_seed_shl = V1_SHL - {{(SHL_W - P_W) {1'b0}}, pf_seed_msb_s3};
  wire [VS_W-1:0] pf_vs = {{(VS_W - ROM_W) {1'b0}}, pf_seed_rcp_s3} << pf_seed_shl;
  wire [M_W-1:0] pf_m_seed = {{(M_W - ALPHA_W - PM_SH) {pf_pu_mean_s3[ALPHA_W-1]}}, pf_pu_mean_s3, {PM_SH{1'b0}}};

  reg [M_W-1:0] pf_mr_s4;
  reg [TQL_W-1:0] pf_tq_lo_s4;
  reg [TQH_KEEP-1:0] pf_tq_hi_s4;
  reg [VS_W-1:0] pf_vs_s4;
  reg [SQ_W-1:0] pf_pm2_s4;
  reg [M_W-1:0] pf_m_in_s4;
  reg [SHIFT_W-1:0] pf_shift_s4;
  reg [Q_W-1:0] pf_q_s4;

  always @(posedge pf_gclk) begin
    pf_mr_s4 <= pf_sp_sum[M_W-1:0];
    pf_tq_lo_s4 <= pf_tq_lo;
    pf_tq_hi_s4 <= pf_tq_hi[TQH_KEEP-1:0];
    pf_vs_s4 <= pf_vs;
    pf_pm2_s4   <= {pf_pm2_hh_s3, {ALPHA_W{1'b0}}} + {{(MAG_HALF - 1) {1'b0}}, pf_pm2_hl_s3, {(MAG_HALF + 1) {1'b0}}}
                 + {{ALPHA_W{1'b0}}, pf_pm2_ll_s3};
    pf_m_in_s4 <= pf_first_pipe[3] ? pf_m_seed : pf_m_s3;
    pf_shift_s4 <= pf_shift_s3;
    pf_q_s4 <= pf_q_s3;
  end

  // STAGE 5, SEEDED MEAN SQUARE, LOWER REGION MEAN SQUARE, SHIFTED MEANS
  // The step (m - M) >>> s is formed as (m >>> s) - (M >>> s) - borrow, with
  // the borrow set when the low s bits of m are below those of M, because the
  // 35-bit difference ahead of the shift does not fit in one cycle. A zone that does
  // not fold shifts M in place of m, which gives a zero step.
  // The region mean square is added in two halves over stages 5 and 6 with the
  // carry registered, because the 48-bit sum does not fit in one stage.
  wire [      Q_W-1:0] pf_q_seed = ({{(Q_W - VS_W) {1'b0}}, pf_vs_s4}
                                  + {{(Q_W - SQ_W - PM2_SH) {1'b0}}, pf_pm2_s4, {PM2_SH{1'b0}}}) << Q0_SH;
  wire [Q_W-1:0] pf_qr_a = {{(Q_W - TQL_W) {1'b0}}, pf_tq_lo_s4};
  wire [Q_W-1:0] pf_qr_b = {pf_tq_hi_s4, {RC_LO{1'b0}}};
  wire [MASK_W-1:0] pf_m_mask = ~({MASK_W{1'b1}} << pf_shift_s4);
  wire [M_W-1:0] pf_mr_shifted = $signed(pf_mr_s4) >>> pf_shift_s4;
  wire [M_W-1:0] pf_m_in_shifted = $signed(pf_m_in_s4) >>> pf_shift_s4;

  reg [M_W-1:0] pf_m_in_s5;
  reg [M_W-1:0] pf_ma_s5;  // m >>> s, or M >>> s without a fold
  reg [M_W-1:0] pf_mb_s5;  // M >>> s
  reg pf_m_borrow_s5;
  reg [Q_W-1:0] pf_q_seed_s5;
  reg [Q_LO:0] pf_qr_lo_s5;  // lower half and its carry
  reg [Q_HI-1:0] pf_qr_hi_a_s5;
  reg [Q_HI-1:0] pf_qr_hi_b_s5;
  reg [SHIFT_W-1:0] pf_shift_s5;
  reg [Q_W-1:0] pf_q_s5;

  always @(posedge pf_gclk) begin
    pf_m_in_s5     <= pf_m_in_s4;
    pf_ma_s5       <= pf_apply_pipe[4] ? pf_mr_shifted : pf_m_in_shifted;
    pf_mb_s5       <= pf_m_in_shifted;
    pf_m_borrow_s5 <= pf_apply_pipe[4] && ((pf_mr_s4[MASK_W-1:0] & pf_m_mask) < (pf_m_in_s4[MASK_W-1:0] & pf_m_mask));
    pf_q_seed_s5   <= pf_q_seed;
    pf_qr_lo_s5    <= {1'b0, pf_qr_a[Q_LO-1:0]} + {1'b0, pf_qr_b[Q_LO-1:0]};
    pf_qr_hi_a_s5  <= pf_qr_a[Q_W-1:Q_LO];
    pf_qr_hi_b_s5  <= pf_qr_b[Q_W-1:Q_LO];
    pf_shift_s5    <= pf_shift_s4;
    pf_q_s5        <= pf_q_s4;
  end

  // STAGE 6, LOWER NEW MEAN, MEAN SQUARE BEFORE THE FOLD, UPPER REGION MEAN SQUARE
  // M + step = M + (m >>> s) + ~(M >>> s) + 1 - borrow, in two halves
  wire [M_LO+CARRY_W-1:0] pf_m_lo = {{CARRY_W{1'b0}}, pf_m_in_s5[M_LO-1:0]} + {{CARRY_W{1'b0}}, pf_ma_s5[M_LO-1:0]}
                                  + {{CARRY_W{1'b0}}, ~pf_mb_s5[M_LO-1:0]}
                                  + {{(M_LO + CARRY_W - 1) {1'b0}}, !pf_m_borrow_s5};

  reg [M_LO+CARRY_W-1:0] pf_m_lo_s6;  // lower half and its carry
  reg [M_HI-1:0] pf_m_in_hi_s6;
  reg [M_HI-1:0] pf_ma_hi_s6;
  reg [M_HI-1:0] pf_mb_inv_hi_s6;
  reg [Q_W-1:0] pf_q_in_s6;
  reg [Q_W-1:0] pf_qr_s6;
  reg [SHIFT_W-1:0] pf_shift_s6;

  always @(posedge pf_gclk) begin
    pf_m_lo_s6 <= pf_m_lo;
    pf_m_in_hi_s6 <= pf_m_in_s5[M_W-1:M_LO];
    pf_ma_hi_s6 <= pf_ma_s5[M_W-1:M_LO];
    pf_mb_inv_hi_s6 <= ~pf_mb_s5[M_W-1:M_LO];
    pf_q_in_s6 <= pf_first_pipe[5] ? pf_q_seed_s5 : pf_q_s5;
    pf_qr_s6 <= {pf_qr_hi_a_s5 + pf_qr_hi_b_s5 + {{(Q_HI - 1) {1'b0}}, pf_qr_lo_s5[Q_LO]}, pf_qr_lo_s5[Q_LO-1:0]};
    pf_shift_s6 <= pf_shift_s5;
  end

  // STAGE 7, UPPER NEW MEAN, SHIFTED MEAN SQUARES
  // The mean square step is formed as the mean step above
  wire [  M_HI-1:0] pf_m_hi = pf_m_in_hi_s6 + pf_ma_hi_s6 + pf_mb_inv_hi_s6
                            + {{(M_HI - CARRY_W) {1'b0}}, pf_m_lo_s6[M_LO+:CARRY_W]};
  wire [MASK_W-1:0] pf_q_mask = ~({MASK_W{1'b1}} << pf_shift_s6);
  wire [Q_W-1:0] pf_qr_shifted = pf_qr_s6 >> pf_shift_s6;
  wire [Q_W-1:0] pf_q_in_shifted = pf_q_in_s6 >> pf_shift_s6;

  reg [M_W-1:0] pf_m_new_s7;
  reg [Q_W-1:0] pf_q_in_s7;
  reg [Q_W-1:0] pf_qa_s7;  // q >> s, or Q >> s without a fold
  reg [Q_W-1:0] pf_qb_s7;  // Q >> s
  reg pf_q_borrow_s7;

  always @(posedge pf_gclk) begin
    pf_m_new_s7    <= {pf_m_hi, pf_m_lo_s6[M_LO-1:0]};
    pf_q_in_s7     <= pf_q_in_s6;
    pf_qa_s7       <= pf_apply_pipe[6] ? pf_qr_shifted : pf_q_in_shifted;
    pf_qb_s7       <= pf_q_in_shifted;
    pf_q_borrow_s7 <= pf_apply_pipe[6] && ((pf_qr_s6[MASK_W-1:0] & pf_q_mask) < (pf_q_in_s6[MASK_W-1:0] & pf_q_mask));
  end

  // STAGE 8, LOWER NEW MEAN SQUARE, MEAN AND |Mh|
  wire [MEAN_W-1:0] pf_mean_wide = pf_m_new_s7[M_W-1:MEAN_SH];
  wire [MH_W-1:0] pf_mh = pf_m_new_s7[M_W-1:M_W-MH_W];
  wire pf_mean_high = !pf_mean_wide[MEAN_W-1] && (pf_mean_wide[MEAN_W-2:ALPHA_W-1] != {(MEAN_W - ALPHA_W) {1'b0}});
  wire pf_mean_low = pf_mean_wide[MEAN_W-1] && (pf_mean_wide[MEAN_W-2:ALPHA_W-1] != {(MEAN_W - ALPHA_W) {1'b1}});
  wire [Q_LO+CARRY_W-1:0] pf_q_lo = {{CARRY_W{1'b0}}, pf_q_in_s7[Q_LO-1:0]} + {{CARRY_W{1'b0}}, pf_qa_s7[Q_LO-1:0]}
                                  + {{CARRY_W{1'b0}}, ~pf_qb_s7[Q_LO-1:0]}
                                  + {{(Q_LO + CARRY_W - 1) {1'b0}}, !pf_q_borrow_s7};

  reg [Q_LO+CARRY_W-1:0] pf_q_lo_s8;  // lower half and its carry
  reg [Q_HI-1:0] pf_q_in_hi_s8;
  reg [Q_HI-1:0] pf_qa_hi_s8;
  reg [Q_HI-1:0] pf_qb_inv_hi_s8;
  reg [M_W-1:0] pf_m_new_s8;
  reg [ALPHA_W-1:0] pf_mean_s8;
  reg [MH_W-1:0] pf_mh_mag_s8;

  always @(posedge pf_gclk) begin
    pf_q_lo_s8      <= pf_q_lo;
    pf_q_in_hi_s8   <= pf_q_in_s7[Q_W-1:Q_LO];
    pf_qa_hi_s8     <= pf_qa_s7[Q_W-1:Q_LO];
    pf_qb_inv_hi_s8 <= ~pf_qb_s7[Q_W-1:Q_LO];
    pf_m_new_s8     <= pf_m_new_s7;
    pf_mean_s8      <= pf_mean_high ? MEAN_MAX : (pf_mean_low ? MEAN_MIN : pf_mean_wide[ALPHA_W-1:0]);
    pf_mh_mag_s8    <= pf_mh[MH_W-1] ? (~pf_mh + 1'b1) : pf_mh;
  end

  // STAGE 9, UPPER NEW MEAN SQUARE AND BYTE PRODUCTS OF |Mh|
  // Bytes 2, 1 and 0 of |Mh| are H, M and L
  wire [BYTE_W-1:0] pf_mh_h = pf_mh_mag_s8[2*BYTE_W+:BYTE_W];
  wire [BYTE_W-1:0] pf_mh_m = pf_mh_mag_s8[1*BYTE_W+:BYTE_W];
  wire [BYTE_W-1:0] pf_mh_l = pf_mh_mag_s8[0*BYTE_W+:BYTE_W];
  wire [  Q_HI-1:0] pf_q_hi = pf_q_in_hi_s8 + pf_qa_hi_s8 + pf_qb_inv_hi_s8
                            + {{(Q_HI - CARRY_W) {1'b0}}, pf_q_lo_s8[Q_LO+:CARRY_W]};

  reg [Q_W-1:0] pf_q_new_s9;
  reg [PP_W-1:0] pf_mh_hh_s9;
  reg [PP_W-1:0] pf_mh_hm_s9;
  reg [PP_W-1:0] pf_mh_hl_s9;
  reg [PP_W-1:0] pf_mh_mm_s9;
  reg [PP_W-1:0] pf_mh_ml_s9;
  reg [PP_W-1:0] pf_mh_ll_s9;
  reg [M_W-1:0] pf_m_new_s9;
  reg [ALPHA_W-1:0] pf_mean_s9;

  always @(posedge pf_gclk) begin
    pf_q_new_s9 <= {pf_q_hi, pf_q_lo_s8[Q_LO-1:0]};
    pf_mh_hh_s9 <= pf_mh_h * pf_mh_h;
    pf_mh_hm_s9 <= pf_mh_h * pf_mh_m;
    pf_mh_hl_s9 <= pf_mh_h * pf_mh_l;
    pf_mh_mm_s9 <= pf_mh_m * pf_mh_m;
    pf_mh_ml_s9 <= pf_mh_m * pf_mh_l;
    pf_mh_ll_s9 <= pf_mh_l * pf_mh_l;
    pf_m_new_s9 <= pf_m_new_s8;
    pf_mean_s9  <= pf_mean_s8;
  end

  // STAGE 10, LOWER VARIANCE
  // Mh^2 = H^2 2^32 + HM 2^25 + HL 2^17 + M^2 2^16 + ML 2^9 + L^2 in three
  // rows without overlap. V = (Q >> 4) + ~A + ~B + ~C + 3 over D_W bits.
  wire [MH2_W-1:0] pf_row_a = {pf_mh_hh_s9, pf_mh_mm_s9, pf_mh_ll_s9};
  wire [MH2_W-1:0] pf_row_b = {
    {(MH2_W - 2 * PP_W - BYTE_W - 1) {1'b0}}, pf_mh_hm_s9, pf_mh_ml_s9, {(BYTE_W + 1) {1'b0}}
  };
  wire [MH2_W-1:0] pf_row_c = {{(MH2_W - PP_W - 2 * BYTE_W - 1) {1'b0}}, pf_mh_hl_s9, {(2 * BYTE_W + 1) {1'b0}}};
  wire [D_W-1:0] pf_q4 = {{(Q0_SH + 1) {1'b0}}, pf_q_new_s9[Q_W-1:Q0_SH]};
  wire [V_LO+CARRY_W-1:0] pf_var_lo = {{CARRY_W{1'b0}}, pf_q4[V_LO-1:0]} + {{CARRY_W{1'b0}}, ~pf_row_a[V_LO-1:0]}
                                    + {{CARRY_W{1'b0}}, ~pf_row_b[V_LO-1:0]} + {{CARRY_W{1'b0}}, ~pf_row_c[V_LO-1:0]}
                                    + {{(V_LO + CARRY_W - 2) {1'b0}}, 2'd3};

  reg [V_LO+CARRY_W-1:0] pf_var_lo_s10;  // lower half and its carry
  reg [V_HI-1:0] pf_q4_hi_s10;
  reg [MH2_W-V_LO-1:0] pf_row_a_hi_s10;
  reg [MH2_W-V_LO-1:0] pf_row_b_hi_s10;
  reg [MH2_W-V_LO-1:0] pf_row_c_hi_s10;
  reg [Q_W-1:0] pf_q_new_s10;
  reg [M_W-1:0] pf_m_new_s10;
  reg [ALPHA_W-1:0] pf_mean_s10;

  always @(posedge pf_gclk) begin
    pf_var_lo_s10   <= pf_var_lo;
    pf_q4_hi_s10    <= pf_q4[D_W-1:V_LO];
    pf_row_a_hi_s10 <= pf_row_a[MH2_W-1:V_LO];
    pf_row_b_hi_s10 <= pf_row_b[MH2_W-1:V_LO];
    pf_row_c_hi_s10 <= pf_row_c[MH2_W-1:V_LO];
    pf_q_new_s10    <= pf_q_new_s9;
    pf_m_new_s10    <= pf_m_new_s9;
    pf_mean_s10     <= pf_mean_s9;
  end

  // STAGE 11, UPPER VARIANCE
  wire [V_HI-1:0] pf_var_hi = pf_q4_hi_s10 + ~{1'b0, pf_row_a_hi_s10} + ~{1'b0, pf_row_b_hi_s10}
                            + ~{1'b0, pf_row_c_hi_s10} + {{(V_HI - CARRY_W) {1'b0}}, pf_var_lo_s10[V_LO+:CARRY_W]};

  reg signed [D_W-1:0] pf_var_s11;
  reg [Q_W-1:0] pf_q_new_s11;
  reg [M_W-1:0] pf_m_new_s11;
  reg [ALPHA_W-1:0] pf_mean_s11;

  always @(posedge pf_gclk) begin
    pf_var_s11   <= {pf_var_hi, pf_var_lo_s10[V_LO-1:0]};
    pf_q_new_s11 <= pf_q_new_s10;
    pf_m_new_s11 <= pf_m_new_s10;
    pf_mean_s11  <= pf_mean_s10;
  end

  // STAGE 12, CLAMP AT 1.0 AND RECIPROCAL INDEX
  reg     [   P_W-1:0] pf_v_msb;
  reg     [FRAC_W-1:0] pf_v_frac;
  integer              var_pos;

  // A variance below 1.0, negative ones included, leaves p = 32 and f = 0.
  // V1 is a multiple of 16, so the low four bits of the position are p - 32.
  always @(*) begin
    pf_v_msb  = {P_W{1'b0}};
    pf_v_frac = {FRAC_W{1'b0}};
    if (!pf_var_s11[D_W-1]) begin
      for (var_pos = V1; var_pos < D_W - 1; var_pos = var_pos + 1) begin
        if (pf_var_s11[var_pos]) begin
          pf_v_msb  = var_pos[P_W-1:0];
          pf_v_frac = pf_var_s11[var_pos-1-:FRAC_W];
        end
      end
    end
  end

  reg [    P_W-1:0] pf_v_msb_s12;
  reg [    Q_W-1:0] pf_q_new_s12;
  reg [    M_W-1:0] pf_m_new_s12;
  reg [ALPHA_W-1:0] pf_mean_s12;

  always @(posedge pf_gclk) begin
    pf_v_msb_s12  <= pf_v_msb;
    pf_v_frac_s12 <= pf_v_frac;
    pf_q_new_s12  <= pf_q_new_s11;
    pf_m_new_s12  <= pf_m_new_s11;
    pf_mean_s12   <= pf_mean_s11;
  end

  // STAGE 13, RECIPROCAL
  reg [  ROM_W-1:0] pf_v_rcp_s13;
  reg [    P_W-1:0] pf_v_msb_s13;
  reg [    Q_W-1:0] pf_q_new_s13;
  reg [    M_W-1:0] pf_m_new_s13;
  reg [ALPHA_W-1:0] pf_mean_s13;

  always @(posedge pf_gclk) begin
    pf_v_rcp_s13 <= pf_rom_value;
    pf_v_msb_s13 <= pf_v_msb_s12;
    pf_q_new_s13 <= pf_q_new_s12;
    pf_m_new_s13 <= pf_m_new_s12;
    pf_mean_s13  <= pf_mean_s12;
  end

  // STAGE 14, INVERSE VARIANCE
  reg [ IVAR_W-1:0] pf_ivar_s14;
  reg [    Q_W-1:0] pf_q_new_s14;
  reg [    M_W-1:0] pf_m_new_s14;
  reg [ALPHA_W-1:0] pf_mean_s14;

  always @(posedge pf_gclk) begin
    pf_ivar_s14  <= pf_v_rcp_s13 >> pf_v_msb_s13;
    pf_q_new_s14 <= pf_q_new_s13;
    pf_m_new_s14 <= pf_m_new_s13;
    pf_mean_s14  <= pf_mean_s13;
  end

  // Bits above the fields that are read, which the value ranges leave unused
  wire pf_unused = &{1'b0, pf_seed_align[IVAR_W+FRAC_W-1:FRAC_W], pf_sp_sum[SPS_W-1:M_W], pf_tq_hi[TQH_W-1:TQH_KEEP]};

  assign pf_m    = pf_m_new_s14;
  assign pf_q    = pf_q_new_s14;
  assign pf_mean = pf_mean_s14;
  assign pf_ivar = pf_ivar_s14;

endmodule
