// Neutral weight unit, two slots per cycle through the chi-square CDF
module avp_weight (
  clk,
  rst_n,
  wt_test_en,
  ad_v,
  ad_tag,
  ad_alpha,
  ad_incone,
  ad_kind,
  ad_word,
  ad_idx,
  cfg_rec_flat,
  cfg_cdf_we,
  cfg_cdf_re,
  cfg_cdf_bank,
  cfg_cdf_addr,
  cfg_cdf_wdata,
  wt_cdf_rdata,
  wt_cdf_rvalid,
  wt_v,
  wt_tag,
  wt_keep,
  wt_key,
  wt_idx,
  wt_word,
  pe_run,
  pe_mean,
  pe_ivar,
  md_run,
  md_mean,
  md_ivar
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"
  `include "avp_rec.vh"
  `include "avp_sched.vh"

  parameter integer LANES = AVP_OUT_LANES;
  parameter integer TAGS = AVP_TAGS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer REC_W = AVP_REC_W;
  parameter integer DATA_W = AVP_DATA_W;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer ALPHA_W = AVP_ALPHA_W;
  parameter integer DIFF_W = AVP_DIFF_W;
  parameter integer IVAR_W = AVP_IVAR_W;
  parameter integer CHI_W = AVP_CHI_W;
  parameter integer CDF_W = AVP_CDF_IDX_W;
  parameter integer WGT_W = AVP_WGT_W;
  parameter integer ZONES = AVP_ZONES;
  parameter integer ZONE_W = AVP_ZONE_W;
  parameter integer KIND_W = AVP_KIND_W;

  localparam integer BANKS = 2;
  localparam integer STAGES = AVP_SCH_WGT - AVP_SCH_WALPHA;  // ad_v to wt_v
  localparam integer MAG_W = DIFF_W - 1;
  localparam integer SQ_W = 2 * MAG_W;
  localparam integer MAG_HALF = MAG_W / 2;
  localparam integer BYTE_W = 8;
  localparam integer PP_W = 2 * BYTE_W;  // product of two bytes
  localparam integer CHI_HALF = CHI_W / 2;
  localparam integer SQ_BYTES = SQ_W / BYTE_W;
  localparam integer IVAR_BYTES = IVAR_W / BYTE_W;
  localparam integer PRODUCTS = SQ_BYTES * IVAR_BYTES;
  localparam integer ROW_CARRY_W = 2;  // carry of four rows out of the lower half
  localparam integer CHI_TOP_W = CHI_W - AVP_CHI_MANT_SH;  // bits the index reads
  localparam integer CHI_LOW_W = CHI_HALF - AVP_CHI_MANT_SH;  // of them in the lower half
  localparam integer DIGIT_W = 3;  // radix-8 digits of the weight
  localparam integer DIGITS = WGT_W / DIGIT_W;
  localparam integer MULTIPLES = 1 << DIGIT_W;
  localparam integer TERM_W = AVP_PT_W + DIGIT_W;
  localparam integer WPROD_W = AVP_PT_W + WGT_W;
  localparam integer CMP_W = WPROD_W + 1;
  localparam integer THR_W = AVP_PT_W;
  localparam integer WPT_SHIFT = WGT_W - 1;  // log2 of AVP_WGT_ONE
  localparam integer FIELD_INCONE = DATA_W;  // slot fields carried to the output, word at bit 0
  localparam integer FIELD_KIND = FIELD_INCONE + 1;
  localparam integer FIELD_W = FIELD_KIND + KIND_W;
  localparam integer CTL_BANK = 0;  // region fields carried along, table bank, bypass and tag
  localparam integer CTL_BYPASS = 1;
  localparam integer CTL_TAG = 2;
  localparam integer CTL_W = CTL_TAG + TAG_W;

  localparam [WGT_W-1:0] WGT_ONE = AVP_WGT_ONE[WGT_W-1:0];
  localparam [WPROD_W-1:0] WPT_ROUND = AVP_WPT_ROUND[WPROD_W-1:0];
  localparam [CMP_W-1:0] CMP_ROUND = AVP_WPT_ROUND[CMP_W-1:0];
  localparam [AVP_CDF_EXP_W-1:0] EXP_SAT = {AVP_CDF_EXP_W{1'b1}};
  localparam [AVP_CDF_MANT_W-1:0] MANT_SAT = {AVP_CDF_MANT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire wt_test_en;
  input wire ad_v;
  input wire [TAG_W-1:0] ad_tag;
  input wire [LANES*ALPHA_W-1:0] ad_alpha;
  input wire [LANES-1:0] ad_incone;
  input wire [LANES*KIND_W-1:0] ad_kind;
  input wire [LANES*DATA_W-1:0] ad_word;
  input wire [LANES*IDX_W-1:0] ad_idx;
  input wire [TAGS*REC_W-1:0] cfg_rec_flat;
  input wire cfg_cdf_we;
  input wire cfg_cdf_re;
  input wire cfg_cdf_bank;
  input wire [CDF_W-1:0] cfg_cdf_addr;
  input wire [WGT_W-1:0] cfg_cdf_wdata;
  output wire [WGT_W-1:0] wt_cdf_rdata;
  output wire wt_cdf_rvalid;
  output reg wt_v;
  output reg [TAG_W-1:0] wt_tag;
  output reg [LANES-1:0] wt_keep;
  output wire [LANES*AVP_PT_W-1:0] wt_key;
  output reg [LANES*IDX_W-1:0] wt_idx;
  output wire [LANES*DATA_W-1:0] wt_word;
  input wire pe_run;
  input wire [ZONES*ALPHA_W-1:0] pe_mean;
  input wire [ZONES*IVAR_W-1:0] pe_ivar;
  input wire md_run;
  input wire [ZONES*ALPHA_W-1:0] md_mean;
  input wire [ZONES*IVAR_W-1:0] md_ivar;

  // REGION RECORD

  wire [                 REC_W-1:0] wt_rec;
  wire                              wt_rec_bypass;
  wire                              wt_rec_bank;
  wire [(ZONES-1)*AVP_REC_ZB_W-1:0] wt_rec_zb;
  wire [         ZONES*ALPHA_W-1:0] wt_rec_mean;
  wire [          ZONES*IVAR_W-1:0] wt_rec_ivar;
  wire [           ZONES*THR_W-1:0] wt_rec_thr;

  assign wt_rec        = cfg_rec_flat[ad_tag*REC_W+:REC_W];
  assign wt_rec_bypass = wt_rec[AVP_REC_BYPASS];
  assign wt_rec_bank   = wt_rec[AVP_REC_CDFBANK];
  assign wt_rec_zb     = wt_rec[AVP_REC_ZB+:(ZONES-1)*AVP_REC_ZB_W];
  assign wt_rec_mean   = wt_rec[AVP_REC_MEAN+:ZONES*ALPHA_W];
  assign wt_rec_ivar   = wt_rec[AVP_REC_IVAR+:ZONES*IVAR_W];
  assign wt_rec_thr    = wt_rec[AVP_REC_THR+:ZONES*THR_W];

  // VALID PIPELINE

  // Bit n is the register stage n cycles after the input
  reg [STAGES-1:1] wt_v_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_v_pipe <= {(STAGES - 1) {1'b0}};
      wt_v      <= 1'b0;
    end else begin
      wt_v_pipe <= {wt_v_pipe[STAGES-2:1], ad_v};
      wt_v      <= wt_v_pipe[STAGES-1];
    end
  end

  // STAGE CLOCK GATES
  // The tag, the region fields and the indices of stage n load only in the
  // cycle after stage n - 1 held a slot pair. The slot lanes have gates of
  // their own, which open only for a filled slot.
  wire [STAGES:1] wt_stage_en = {wt_v_pipe, ad_v};
  wire [STAGES:1] wt_stage_gclk;

  genvar k;
  generate
    for (k = 1; k <= STAGES; k = k + 1) begin : g_stage_gate
      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (wt_stage_en[k]),
        .test_en(wt_test_en),
        .gclk   (wt_stage_gclk[k])
      );
    end
  endgenerate

  // TAG, BYPASS AND BANK DELAY LINE
  // Chunk n of the chain is register stage n, chunk 0 the input
  wire [STAGES*CTL_W-1:0] wt_ctl_chain;
  wire [       TAG_W-1:0] wt_tag_s9;
  wire                    wt_bypass_s7;
  wire                    wt_bypass_s8;
  wire                    wt_bypass_s9;
  wire                    wt_bank_s7;
  wire                    wt_bank_s8;

  assign wt_ctl_chain[0+:CTL_W] = {ad_tag, wt_rec_bypass, wt_rec_bank};

  generate
    for (k = 1; k < STAGES; k = k + 1) begin : g_ctl
      reg [CTL_W-1:0] ctl_q;

      always @(posedge wt_stage_gclk[k] or negedge rst_n) begin
        if (!rst_n) begin
          ctl_q <= {CTL_W{1'b0}};
        end else begin
          ctl_q <= wt_ctl_chain[(k-1)*CTL_W+:CTL_W];
        end
      end

      assign wt_ctl_chain[k*CTL_W+:CTL_W] = ctl_q;
    end
  endgenerate

  assign wt_tag_s9    = wt_ctl_chain[9*CTL_W+CTL_TAG+:TAG_W];
  assign wt_bypass_s7 = wt_ctl_chain[7*CTL_W+CTL_BYPASS];
  assign wt_bypass_s8 = wt_ctl_chain[8*CTL_W+CTL_BYPASS];
  assign wt_bypass_s9 = wt_ctl_chain[9*CTL_W+CTL_BYPASS];
  assign wt_bank_s7   = wt_ctl_chain[7*CTL_W+CTL_BANK];
  assign wt_bank_s8   = wt_ctl_chain[8*CTL_W+CTL_BANK];

  wire wt_unused_bank = &{1'b0, wt_ctl_chain[9*CTL_W+CTL_BANK]};

  always @(posedge wt_stage_gclk[STAGES] or negedge rst_n) begin
    if (!rst_n) begin
      wt_tag <= {TAG_W{1'b0}};
    end else begin
      wt_tag <= wt_tag_s9;
    end
  end

  // Zone constants of the record, for pairs with a filled slot
  wire [        LANES-1:0] wt_filled_in;  // slot of the lane is not empty
  reg  [ZONES*ALPHA_W-1:0] wt_mean_s1;
  reg  [ ZONES*IVAR_W-1:0] wt_ivar_s1;
  reg  [  ZONES*THR_W-1:0] wt_thr_s1;
  wire                     wt_record_gclk;

  avp_clock_gate u_gate_record (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (ad_v && (|wt_filled_in)),
    .test_en(wt_test_en),
    .gclk   (wt_record_gclk)
  );

  always @(posedge wt_record_gclk) begin
    wt_mean_s1 <= wt_rec_mean;
    wt_ivar_s1 <= wt_rec_ivar;
    wt_thr_s1  <= wt_rec_thr;
  end

  // CDF TABLE BANKS AND READBACK

  wire [            LANES-1:0] wt_lane_rd;  // lane reads its copy in this cycle
  wire [      LANES*CDF_W-1:0] wt_lane_addr;
  wire [BANKS*LANES*WGT_W-1:0] wt_ram_rdata;

  avp_weight_cdf #(
    .LANES(LANES),
    .CDF_W(CDF_W),
    .WGT_W(WGT_W)
  ) u_cdf (
    .clk          (clk),
    .rst_n        (rst_n),
    .wt_test_en   (wt_test_en),
    .cfg_cdf_we   (cfg_cdf_we),
    .cfg_cdf_re   (cfg_cdf_re),
    .cfg_cdf_bank (cfg_cdf_bank),
    .cfg_cdf_addr (cfg_cdf_addr),
    .cfg_cdf_wdata(cfg_cdf_wdata),
    .wt_lane_rd   (wt_lane_rd),
    .wt_lane_bank (wt_bank_s7),
    .wt_lane_addr (wt_lane_addr),
    .wt_ram_rdata (wt_ram_rdata),
    .wt_cdf_rdata (wt_cdf_rdata),
    .wt_cdf_rvalid(wt_cdf_rvalid)
  );

  // SLOT LANES

  genvar l;
  genvar i;
  genvar j;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire    [               DATA_W-1:0] word_in;
      wire    [            AVP_ETA_W-1:0] eta;
      wire    [            AVP_ETA_W-1:0] eta_abs;
      wire    [               ZONE_W-1:0] zone;

      reg     [              ALPHA_W-1:0] alpha_s1;
      reg     [               ZONE_W-1:0] zone_s1;

      reg     [              ALPHA_W-1:0] alpha_s2;
      reg     [               ZONE_W-1:0] zone_s2;
      reg     [              ALPHA_W-1:0] mean_s2;
      reg     [               IVAR_W-1:0] ivar_s2;
      reg     [                THR_W-1:0] thr_s2;

      wire    [              ALPHA_W-1:0] mean_median;
      wire    [               DIFF_W-1:0] diff_pos_median;
      wire    [                MAG_W-1:0] diff_neg_median;
      (* keep *)
      wire    [                MAG_W-1:0] mag_median;
      (* keep *)
      wire                                neg_median;
      wire    [               DIFF_W-1:0] diff_pos_held;  // against mean_s2
      wire    [                MAG_W-1:0] diff_neg_held;
      (* keep *)
      wire    [                MAG_W-1:0] mag_held;
      (* keep *)
      wire                                neg_held;
      wire    [               IVAR_W-1:0] ivar_use;
      reg     [                MAG_W-1:0] mag_s3;
      reg                                 neg_s3;
      reg     [               IVAR_W-1:0] ivar_s3;
      reg     [                THR_W-1:0] thr_s3;

      wire    [             MAG_HALF-1:0] mag_hi;
      wire    [             MAG_HALF-1:0] mag_lo;
      reg     [                MAG_W-1:0] sq_hh_s4;
      reg     [                MAG_W-1:0] sq_hl_s4;
      reg     [                MAG_W-1:0] sq_ll_s4;
      reg                                 neg_s4;
      reg     [               IVAR_W-1:0] ivar_s4;
      reg     [                THR_W-1:0] thr_s4;

      reg     [                 SQ_W-1:0] sq_s5;
      reg                                 neg_s5;
      reg     [                THR_W-1:0] thr_s5;

      wire    [        PRODUCTS*PP_W-1:0] pp_s6;  // square byte i times inverse variance byte j at 2i + j
      reg                                 neg_s6;
      reg     [                THR_W-1:0] thr_s6;

      wire    [                CHI_W-1:0] row_a;
      wire    [                CHI_W-1:0] row_b;
      wire    [                CHI_W-1:0] row_c;
      wire    [                CHI_W-1:0] row_d;
      wire    [ CHI_HALF+ROW_CARRY_W-1:0] chi_lo;
      wire    [             CHI_HALF-1:0] chi_hi;
      reg     [CHI_LOW_W+ROW_CARRY_W-1:0] chi_lo_s7;  // bits the index reads and the carry
      reg     [             CHI_HALF-1:0] chi_hi_s7;
      reg                                 neg_s7;
      reg     [                THR_W-1:0] thr_s7;

      wire    [             CHI_HALF-1:0] chi_hi_sum;
      wire    [            CHI_TOP_W-1:0] chi_top;  // chi-square from bit AVP_CHI_MANT_SH up
      reg     [        AVP_CDF_EXP_W-1:0] cdf_exp;
      reg     [       AVP_CDF_MANT_W-1:0] cdf_mant;
      integer                             exp_pos;
      reg                                 rd_s8;
      reg     [               TERM_W-1:0] pt3_s8;
      reg     [               TERM_W-1:0] pt5_s8;
      reg     [               TERM_W-1:0] pt7_s8;
      reg     [                THR_W-1:0] thr_s8;

      wire    [                WGT_W-1:0] ram_w;
      wire    [                WGT_W-1:0] weight;
      wire    [             AVP_PT_W-1:0] pt_s8;
      wire    [     MULTIPLES*TERM_W-1:0] multiple;  // pT times 0 to 7
      integer                             digit;
      reg     [        DIGITS*TERM_W-1:0] term_s9;  // pT times each radix-8 digit of the weight
      reg     [                WGT_W-1:0] weight_s9;
      reg     [                CMP_W-1:0] thr_neg_s9;  // rounding minus the threshold, in weighted pT units

      wire    [              WPROD_W-1:0] wprod;
      wire    [                CMP_W-1:0] wcmp;
      wire    [             AVP_PT_W-1:0] wpt;
      wire                                unused_bits;
      wire    [               DATA_W-1:0] word_out;

      // Filled slot valid, bit n at register stage n
      reg     [               STAGES-1:1] fill_pipe;
      wire    [                 STAGES:1] lane_en;
      wire    [                 STAGES:1] lane_gclk;

      // Slot fields and index, chunk n of each chain at register stage n
      wire    [       STAGES*FIELD_W-1:0] field_chain;
      wire    [         STAGES*IDX_W-1:0] idx_chain;
      wire    [               KIND_W-1:0] kind_s7;
      wire                                incone_s7;
      wire    [               KIND_W-1:0] kind_s9;
      wire    [             AVP_PT_W-1:0] pt_s7;
      wire    [               DATA_W-1:0] word_s9;
      wire    [                IDX_W-1:0] idx_s9;

      // STAGE 1, ZONE FROM |ETA|
      assign word_in = ad_word[l*DATA_W+:DATA_W];
      assign eta = word_in[AVP_ETA_LSB+:AVP_ETA_W];
      assign eta_abs = eta[AVP_ETA_W-1] ? (~eta + 1'b1) : eta;
      assign zone    = (eta_abs >= wt_rec_zb[0*AVP_REC_ZB_W+:AVP_REC_ZB_W])
                     + (eta_abs >= wt_rec_zb[1*AVP_REC_ZB_W+:AVP_REC_ZB_W])
                     + (eta_abs >= wt_rec_zb[2*AVP_REC_ZB_W+:AVP_REC_ZB_W]);

      // LANE CLOCK GATES
      // An empty slot leaves the lane registers as they are. Every use of
      // them below is qualified by the filled valid of its stage.
      assign wt_filled_in[l] = ad_kind[l*KIND_W+:KIND_W] != AVP_KIND_EMPTY;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_pipe <= {(STAGES - 1) {1'b0}};
        end else begin
          fill_pipe <= {fill_pipe[STAGES-2:1], ad_v && wt_filled_in[l]};
        end
      end

      assign lane_en = {fill_pipe, ad_v && wt_filled_in[l]};

      for (k = 1; k <= STAGES; k = k + 1) begin : g_lane_gate
        avp_clock_gate u_gate (
          .clk    (clk),
          .rst_n  (rst_n),
          .en     (lane_en[k]),
          .test_en(wt_test_en),
          .gclk   (lane_gclk[k])
        );
      end

      always @(posedge lane_gclk[1]) begin
        alpha_s1 <= ad_alpha[l*ALPHA_W+:ALPHA_W];
        zone_s1  <= zone;
      end

      assign field_chain[0+:FIELD_W] = {ad_kind[l*KIND_W+:KIND_W], ad_incone[l], word_in};
      assign idx_chain[0+:IDX_W]     = ad_idx[l*IDX_W+:IDX_W];

      for (k = 1; k < STAGES; k = k + 1) begin : g_field
        reg [FIELD_W-1:0] field_q;
        reg [  IDX_W-1:0] idx_q;

        always @(posedge lane_gclk[k]) begin
          field_q <= field_chain[(k-1)*FIELD_W+:FIELD_W];
        end

        always @(posedge wt_stage_gclk[k]) begin
          idx_q <= idx_chain[(k-1)*IDX_W+:IDX_W];
        end

        assign field_chain[k*FIELD_W+:FIELD_W] = field_q;
        assign idx_chain[k*IDX_W+:IDX_W]       = idx_q;
      end

      assign {kind_s7, incone_s7} = field_chain[7*FIELD_W+FIELD_INCONE+:KIND_W+1];
      assign kind_s9              = field_chain[9*FIELD_W+FIELD_KIND+:KIND_W];
      assign pt_s7                = field_chain[7*FIELD_W+AVP_PT_LSB+:AVP_PT_W];
      assign pt_s8                = field_chain[8*FIELD_W+AVP_PT_LSB+:AVP_PT_W];
      assign word_s9              = field_chain[9*FIELD_W+:DATA_W];
      assign idx_s9               = idx_chain[9*IDX_W+:IDX_W];

      // STAGE 2, MEAN AND INVERSE VARIANCE OF THE ZONE
      // The estimator constants arrive from another unit in the cycle they are
      // used, so they are only selected here and the difference waits a stage.
      always @(posedge lane_gclk[2]) begin
        alpha_s2 <= alpha_s1;
        zone_s2  <= zone_s1;
        mean_s2  <= pe_run ? pe_mean[zone_s1*ALPHA_W+:ALPHA_W] : wt_mean_s1[zone_s1*ALPHA_W+:ALPHA_W];
        ivar_s2  <= pe_run ? pe_ivar[zone_s1*IVAR_W+:IVAR_W] : wt_ivar_s1[zone_s1*IVAR_W+:IVAR_W];
        thr_s2   <= wt_thr_s1[zone_s1*THR_W+:THR_W];
      end

      // STAGE 3, |ALPHA - MEAN|
      // The median constants are valid only from H + 124, one cycle after the
      // stage 2 select of the first pair, so they replace its result here.
      // Both differences are formed and the sign of one picks, which keeps the
      // negation off the path. md_run selects between the results against the
      // two means only after the subtracts, because its buffer tree to every
      // lane leaves no time for a subtract behind it. The two results carry
      // the keep attribute, because synthesis otherwise shares one subtract
      // behind the select and the long path returns.
      assign mean_median     = md_mean[zone_s2*ALPHA_W+:ALPHA_W];
      assign diff_pos_median = {alpha_s2[ALPHA_W-1], alpha_s2} - {mean_median[ALPHA_W-1], mean_median};
      assign diff_neg_median = mean_median - alpha_s2;
      assign mag_median      = diff_pos_median[DIFF_W-1] ? diff_neg_median : diff_pos_median[MAG_W-1:0];
      assign neg_median      = diff_pos_median[DIFF_W-1];

      assign diff_pos_held   = {alpha_s2[ALPHA_W-1], alpha_s2} - {mean_s2[ALPHA_W-1], mean_s2};
      assign diff_neg_held   = mean_s2 - alpha_s2;
      assign mag_held        = diff_pos_held[DIFF_W-1] ? diff_neg_held : diff_pos_held[MAG_W-1:0];
      assign neg_held        = diff_pos_held[DIFF_W-1];

      assign ivar_use        = md_run ? md_ivar[zone_s2*IVAR_W+:IVAR_W] : ivar_s2;

      always @(posedge lane_gclk[3]) begin
        mag_s3  <= md_run ? mag_median : mag_held;
        neg_s3  <= md_run ? neg_median : neg_held;
        ivar_s3 <= ivar_use;
        thr_s3  <= thr_s2;
      end

      // STAGE 4, PARTIAL SQUARES
      assign mag_hi = mag_s3[MAG_W-1:MAG_HALF];
      assign mag_lo = mag_s3[MAG_HALF-1:0];

      always @(posedge lane_gclk[4]) begin
        sq_hh_s4 <= mag_hi * mag_hi;
        sq_hl_s4 <= mag_hi * mag_lo;
        sq_ll_s4 <= mag_lo * mag_lo;
        neg_s4   <= neg_s3;
        ivar_s4  <= ivar_s3;
        thr_s4   <= thr_s3;
      end

      // STAGE 5, SQUARE
      always @(posedge lane_gclk[5]) begin
        sq_s5  <= {sq_hh_s4, {MAG_W{1'b0}}} + {{(MAG_HALF - 1) {1'b0}}, sq_hl_s4, {(MAG_HALF + 1) {1'b0}}}
                + {{MAG_W{1'b0}}, sq_ll_s4};
        neg_s5 <= neg_s4;
        thr_s5 <= thr_s4;
      end

      // STAGE 6, BYTE PRODUCTS OF THE SQUARE AND THE INVERSE VARIANCE
      // Each square byte has its own copy of the inverse variance, and the
      // keep attribute stops synthesis from merging the copies, because one
      // register driving every product is too heavily loaded for 450 MHz.
      for (i = 0; i < SQ_BYTES; i = i + 1) begin : g_sq_byte
        (* keep *) reg [IVAR_W-1:0] ivar_s5;

        always @(posedge lane_gclk[5]) begin
          ivar_s5 <= ivar_s4;
        end

        for (j = 0; j < IVAR_BYTES; j = j + 1) begin : g_ivar_byte
          reg [PP_W-1:0] pp_q;

          always @(posedge lane_gclk[6]) begin
            pp_q <= sq_s5[i*BYTE_W+:BYTE_W] * ivar_s5[j*BYTE_W+:BYTE_W];
          end

          assign pp_s6[(i*IVAR_BYTES+j)*PP_W+:PP_W] = pp_q;
        end
      end

      always @(posedge lane_gclk[6]) begin
        neg_s6 <= neg_s5;
        thr_s6 <= thr_s5;
      end

      // STAGE 7, CHI-SQUARE IN TWO HALVES
      // Product 2i + j has weight 2^(8(i + j)), and no two products of a row
      // overlap. The upper half takes the carry of the lower half in stage 8.
      assign row_a = {pp_s6[7*PP_W+:PP_W], pp_s6[3*PP_W+:PP_W], pp_s6[0*PP_W+:PP_W]};
      assign row_b = {{BYTE_W{1'b0}}, pp_s6[5*PP_W+:PP_W], pp_s6[1*PP_W+:PP_W], {BYTE_W{1'b0}}};
      assign row_c = {{BYTE_W{1'b0}}, pp_s6[6*PP_W+:PP_W], pp_s6[2*PP_W+:PP_W], {BYTE_W{1'b0}}};
      assign row_d = {{PP_W{1'b0}}, pp_s6[4*PP_W+:PP_W], {PP_W{1'b0}}};
      assign chi_lo = {{ROW_CARRY_W{1'b0}}, row_a[CHI_HALF-1:0]} + {{ROW_CARRY_W{1'b0}}, row_b[CHI_HALF-1:0]}
                    + {{ROW_CARRY_W{1'b0}}, row_c[CHI_HALF-1:0]} + {{ROW_CARRY_W{1'b0}}, row_d[CHI_HALF-1:0]};
      assign chi_hi = row_a[CHI_W-1:CHI_HALF] + row_b[CHI_W-1:CHI_HALF] + row_c[CHI_W-1:CHI_HALF]
                    + row_d[CHI_W-1:CHI_HALF];

      always @(posedge lane_gclk[7]) begin
        chi_lo_s7 <= chi_lo[CHI_HALF+ROW_CARRY_W-1:AVP_CHI_MANT_SH];
        chi_hi_s7 <= chi_hi;
        neg_s7    <= neg_s6;
        thr_s7    <= thr_s6;
      end

      // STAGE 8, CDF INDEX AND TABLE READ
      // The index drives the table address without a register of its own,
      // which leaves stage 7 to the chi-square sum.
      assign chi_hi_sum = chi_hi_s7 + {{(CHI_HALF - ROW_CARRY_W) {1'b0}}, chi_lo_s7[CHI_LOW_W+:ROW_CARRY_W]};
      assign chi_top    = {chi_hi_sum, chi_lo_s7[CHI_LOW_W-1:0]};

      always @(*) begin
        cdf_exp  = {AVP_CDF_EXP_W{1'b0}};
        cdf_mant = chi_top[0+:AVP_CDF_MANT_W];
        for (exp_pos = 1; exp_pos <= AVP_CHI_TOP - AVP_CHI_DENORM; exp_pos = exp_pos + 1) begin
          if (chi_top[AVP_CHI_DENORM-AVP_CHI_MANT_SH+exp_pos-1]) begin
            cdf_exp  = exp_pos[AVP_CDF_EXP_W-1:0];
            cdf_mant = chi_top[AVP_CHI_DENORM-AVP_CHI_MANT_SH+exp_pos-2-:AVP_CDF_MANT_W];
          end
        end
        if (chi_top[CHI_TOP_W-1:AVP_CHI_TOP-AVP_CHI_MANT_SH] != {(CHI_W - AVP_CHI_TOP) {1'b0}}) begin
          cdf_exp  = EXP_SAT;
          cdf_mant = MANT_SAT;
        end
      end

      assign wt_lane_rd[l]                = fill_pipe[7] && !wt_bypass_s7 && (kind_s7 == AVP_KIND_NEUTRAL) && incone_s7;
      assign wt_lane_addr[l*CDF_W+:CDF_W] = {neg_s7, cdf_exp, cdf_mant};

      // Multiples of pT for the radix-8 digits of the weight
      always @(posedge lane_gclk[8]) begin
        rd_s8  <= wt_lane_rd[l];
        pt3_s8 <= {{DIGIT_W{1'b0}}, pt_s7} + {{(DIGIT_W - 1) {1'b0}}, pt_s7, 1'b0};
        pt5_s8 <= {{DIGIT_W{1'b0}}, pt_s7} + {1'b0, pt_s7, 2'b00};
        pt7_s8 <= {pt_s7, 3'b000} - {{DIGIT_W{1'b0}}, pt_s7};
        thr_s8 <= thr_s7;
      end

      // STAGE 9, WEIGHT AND DIGIT TERMS
      assign ram_w                      = wt_ram_rdata[(wt_bank_s8*LANES+l)*WGT_W+:WGT_W];
      assign weight                     = wt_bypass_s8 ? WGT_ONE : (rd_s8 ? ram_w : {WGT_W{1'b0}});
      assign multiple[0*TERM_W+:TERM_W] = {TERM_W{1'b0}};
      assign multiple[1*TERM_W+:TERM_W] = {{DIGIT_W{1'b0}}, pt_s8};
      assign multiple[2*TERM_W+:TERM_W] = {{(DIGIT_W - 1) {1'b0}}, pt_s8, 1'b0};
      assign multiple[3*TERM_W+:TERM_W] = pt3_s8;
      assign multiple[4*TERM_W+:TERM_W] = {1'b0, pt_s8, 2'b00};
      assign multiple[5*TERM_W+:TERM_W] = pt5_s8;
      assign multiple[6*TERM_W+:TERM_W] = {pt3_s8[TERM_W-2:0], 1'b0};
      assign multiple[7*TERM_W+:TERM_W] = pt7_s8;

      always @(posedge lane_gclk[9]) begin
        for (digit = 0; digit < DIGITS; digit = digit + 1) begin
          term_s9[digit*TERM_W+:TERM_W] <= multiple[weight[digit*DIGIT_W+:DIGIT_W]*TERM_W+:TERM_W];
        end
        weight_s9  <= weight;
        thr_neg_s9 <= CMP_ROUND - {{(CMP_W - THR_W - WPT_SHIFT) {1'b0}}, thr_s8, {WPT_SHIFT{1'b0}}};
      end

      // STAGE 10, WEIGHTED PT, THRESHOLD AND OUTPUT WORD
      // The threshold is compared on a sum of its own beside the weighted pT,
      // so that the compare does not wait for the weighted pT.
      assign wprod = {{(WPROD_W - TERM_W) {1'b0}}, term_s9[0*TERM_W+:TERM_W]}
                   + {{(WPROD_W - TERM_W - DIGIT_W) {1'b0}}, term_s9[1*TERM_W+:TERM_W], {DIGIT_W{1'b0}}}
                   + {term_s9[2*TERM_W+:TERM_W], {(2 * DIGIT_W) {1'b0}}} + WPT_ROUND;
      assign wcmp  = {{(CMP_W - TERM_W) {1'b0}}, term_s9[0*TERM_W+:TERM_W]}
                   + {{(CMP_W - TERM_W - DIGIT_W) {1'b0}}, term_s9[1*TERM_W+:TERM_W], {DIGIT_W{1'b0}}}
                   + {1'b0, term_s9[2*TERM_W+:TERM_W], {(2 * DIGIT_W) {1'b0}}} + thr_neg_s9;
      assign wpt = wprod[WPT_SHIFT+:AVP_PT_W];
      assign unused_bits = &{
        1'b0,
        wprod[WPT_SHIFT-1:0],
        wprod[WPROD_W-1],
        chi_lo[AVP_CHI_MANT_SH-1:0],
        pt3_s8[TERM_W-1],
        field_chain[9*FIELD_W+FIELD_INCONE]
      };

      assign word_out = {
        word_s9[DATA_W-1:AVP_Z0_LSB+AVP_Z0_W],
        {(AVP_Z0_W - WGT_W) {1'b0}},
        weight_s9,
        word_s9[AVP_Z0_LSB-1:AVP_PT_LSB+AVP_PT_W],
        wpt
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wt_keep[l] <= 1'b0;
        end else begin
          wt_keep[l] <= fill_pipe[9] && (kind_s9 == AVP_KIND_NEUTRAL) && (wt_bypass_s9 || !wcmp[CMP_W-1]);
        end
      end

      always @(posedge wt_stage_gclk[STAGES]) begin
        wt_idx[l*IDX_W+:IDX_W] <= idx_s9;
      end

      // The key and word of an empty slot keep their last values
      reg [AVP_PT_W-1:0] key_q;
      reg [  DATA_W-1:0] word_q;

      always @(posedge lane_gclk[STAGES]) begin
        key_q  <= wt_bypass_s9 ? word_s9[AVP_PT_LSB+:AVP_PT_W] : wpt;
        word_q <= wt_bypass_s9 ? word_s9 : word_out;
      end

      assign wt_key[l*AVP_PT_W+:AVP_PT_W] = key_q;
      assign wt_word[l*DATA_W+:DATA_W]    = word_q;
    end
  endgenerate

endmodule
