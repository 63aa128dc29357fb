// Neutral weight unit, two slots per cycle through the chi-square CDF
module avp_weight (
  clk,
  rst_n,
  al_v,
  al_tag,
  al_group,
  al_pair,
  al_alpha,
  al_incone,
  bc_slot_v,
  bc_slot_tag,
  bc_slot_kind,
  bc_slot_word,
  bc_slot_idx,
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
  wt_pe_v,
  wt_pe_tag,
  wt_pe_take,
  wt_pe_alpha,
  wt_pe_zone,
  pe_run,
  pe_mean,
  pe_ivar
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"
  `include "avp_rec.vh"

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
  parameter integer GROUP_W = 2;
  parameter integer PAIR_W = 3;
  parameter integer KIND_W = 2;

  localparam integer CDF_DEPTH = 1 << CDF_W;
  localparam integer BANKS = 2;
  localparam integer MAG_W = DIFF_W - 1;
  localparam integer SQ_W = 2 * MAG_W;
  localparam integer MAG_HALF = MAG_W / 2;
  localparam integer SQ_HALF = SQ_W / 2;
  localparam integer IVAR_HALF = IVAR_W / 2;
  localparam integer PART_W = SQ_HALF + IVAR_HALF;
  localparam integer WPROD_W = AVP_PT_W + WGT_W - 1;  // pT * 256 + 128 still fits
  localparam integer THR_W = AVP_PT_W;
  localparam integer WPT_SHIFT = WGT_W - 1;  // log2 of AVP_WGT_ONE

  localparam [KIND_W-1:0] KIND_NEUTRAL = 2'd1;
  localparam [KIND_W-1:0] KIND_PU = 2'd2;

  localparam [WGT_W-1:0] WGT_ONE = AVP_WGT_ONE[WGT_W-1:0];
  localparam [WPROD_W-1:0] WPT_ROUND = AVP_WPT_ROUND[WPROD_W-1:0];
  localparam [AVP_CDF_EXP_W-1:0] EXP_SAT = {AVP_CDF_EXP_W{1'b1}};
  localparam [AVP_CDF_MANT_W-1:0] MANT_SAT = {AVP_CDF_MANT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire al_v;
  input wire [TAG_W-1:0] al_tag;
  input wire [GROUP_W-1:0] al_group;
  input wire [PAIR_W-1:0] al_pair;
  input wire [LANES*ALPHA_W-1:0] al_alpha;
  input wire [LANES-1:0] al_incone;
  input wire bc_slot_v;
  input wire [TAG_W-1:0] bc_slot_tag;
  input wire [LANES*KIND_W-1:0] bc_slot_kind;
  input wire [LANES*DATA_W-1:0] bc_slot_word;
  input wire [LANES*IDX_W-1:0] bc_slot_idx;
  input wire [TAGS*REC_W-1:0] cfg_rec_flat;
  input wire cfg_cdf_we;
  input wire cfg_cdf_re;
  input wire cfg_cdf_bank;
  input wire [CDF_W-1:0] cfg_cdf_addr;
  input wire [WGT_W-1:0] cfg_cdf_wdata;
  output reg [WGT_W-1:0] wt_cdf_rdata;
  output reg wt_cdf_rvalid;
  output reg wt_v;
  output reg [TAG_W-1:0] wt_tag;
  output reg [LANES-1:0] wt_keep;
  output reg [LANES*AVP_PT_W-1:0] wt_key;
  output reg [LANES*IDX_W-1:0] wt_idx;
  output reg [LANES*DATA_W-1:0] wt_word;
  output wire wt_pe_v;
  output wire [TAG_W-1:0] wt_pe_tag;
  output wire [LANES-1:0] wt_pe_take;
  output wire [LANES*ALPHA_W-1:0] wt_pe_alpha;
  output wire [LANES*ZONE_W-1:0] wt_pe_zone;
  input wire pe_run;
  input wire [ZONES*ALPHA_W-1:0] pe_mean;
  input wire [ZONES*IVAR_W-1:0] pe_ivar;

  // Slot valid and tag are checked against al_v and al_tag by the bound checker
  wire                              wt_unused = &{1'b0, al_group, al_pair, bc_slot_v, bc_slot_tag};

  // REGION RECORD

  wire [                 REC_W-1:0] wt_rec;
  wire                              wt_rec_bypass;
  wire                              wt_rec_bank;
  wire [(ZONES-1)*AVP_REC_ZB_W-1:0] wt_rec_zb;
  wire [         ZONES*ALPHA_W-1:0] wt_rec_mean;
  wire [          ZONES*IVAR_W-1:0] wt_rec_ivar;
  wire [           ZONES*THR_W-1:0] wt_rec_thr;

  assign wt_rec        = cfg_rec_flat[al_tag*REC_W+:REC_W];
  assign wt_rec_bypass = wt_rec[AVP_REC_BYPASS];
  assign wt_rec_bank   = wt_rec[AVP_REC_CDFBANK];
  assign wt_rec_zb     = wt_rec[AVP_REC_ZB+:(ZONES-1)*AVP_REC_ZB_W];
  assign wt_rec_mean   = wt_rec[AVP_REC_MEAN+:ZONES*ALPHA_W];
  assign wt_rec_ivar   = wt_rec[AVP_REC_IVAR+:ZONES*IVAR_W];
  assign wt_rec_thr    = wt_rec[AVP_REC_THR+:ZONES*THR_W];

  // CONTROL PIPELINE

  // Bit n of each pipe is the register stage n cycles after the input
  reg [      9:1] wt_v_pipe;
  reg [      9:1] wt_bypass_pipe;
  reg [      8:1] wt_bank_pipe;
  reg [TAG_W-1:0] wt_tag_s1;
  reg [TAG_W-1:0] wt_tag_s2;
  reg [TAG_W-1:0] wt_tag_s3;
  reg [TAG_W-1:0] wt_tag_s4;
  reg [TAG_W-1:0] wt_tag_s5;
  reg [TAG_W-1:0] wt_tag_s6;
  reg [TAG_W-1:0] wt_tag_s7;
  reg [TAG_W-1:0] wt_tag_s8;
  reg [TAG_W-1:0] wt_tag_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_v_pipe      <= 9'd0;
      wt_bypass_pipe <= 9'd0;
      wt_bank_pipe   <= 8'd0;
      wt_tag_s1      <= {TAG_W{1'b0}};
      wt_tag_s2      <= {TAG_W{1'b0}};
      wt_tag_s3      <= {TAG_W{1'b0}};
      wt_tag_s4      <= {TAG_W{1'b0}};
      wt_tag_s5      <= {TAG_W{1'b0}};
      wt_tag_s6      <= {TAG_W{1'b0}};
      wt_tag_s7      <= {TAG_W{1'b0}};
      wt_tag_s8      <= {TAG_W{1'b0}};
      wt_tag_s9      <= {TAG_W{1'b0}};
    end else begin
      wt_v_pipe      <= {wt_v_pipe[8:1], al_v};
      wt_bypass_pipe <= {wt_bypass_pipe[8:1], wt_rec_bypass};
      wt_bank_pipe   <= {wt_bank_pipe[7:1], wt_rec_bank};
      wt_tag_s1      <= al_tag;
      wt_tag_s2      <= wt_tag_s1;
      wt_tag_s3      <= wt_tag_s2;
      wt_tag_s4      <= wt_tag_s3;
      wt_tag_s5      <= wt_tag_s4;
      wt_tag_s6      <= wt_tag_s5;
      wt_tag_s7      <= wt_tag_s6;
      wt_tag_s8      <= wt_tag_s7;
      wt_tag_s9      <= wt_tag_s8;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_v   <= 1'b0;
      wt_tag <= {TAG_W{1'b0}};
    end else begin
      wt_v   <= wt_v_pipe[9];
      wt_tag <= wt_tag_s9;
    end
  end

  assign wt_pe_v   = wt_v_pipe[1];
  assign wt_pe_tag = wt_tag_s1;

  // Zone constants
  reg [ZONES*ALPHA_W-1:0] wt_mean_s1;
  reg [ ZONES*IVAR_W-1:0] wt_ivar_s1;
  reg [  ZONES*THR_W-1:0] wt_thr_s1;

  always @(posedge clk) begin
    wt_mean_s1 <= wt_rec_mean;
    wt_ivar_s1 <= wt_rec_ivar;
    wt_thr_s1  <= wt_rec_thr;
  end

  // CDF TABLE BANKS

  wire [            LANES-1:0] wt_lane_rd;  // lane reads its copy in this cycle
  wire [      LANES*CDF_W-1:0] wt_lane_addr;
  wire [BANKS*LANES*WGT_W-1:0] wt_ram_rdata;

  genvar b;
  genvar c;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      for (c = 0; c < LANES; c = c + 1) begin : g_copy
        wire             cfg_sel;
        wire             lane_sel;
        wire             ram_en;
        wire             ram_we;
        wire [CDF_W-1:0] ram_addr;

        // A write goes to both copies, a readback only to copy 0
        assign cfg_sel  = (cfg_cdf_bank == b) && (cfg_cdf_we || (cfg_cdf_re && (c == 0)));
        assign lane_sel = wt_lane_rd[c] && (wt_bank_pipe[7] == b);
        assign ram_en   = cfg_sel || lane_sel;
        assign ram_we   = cfg_sel && cfg_cdf_we;
        assign ram_addr = cfg_sel ? cfg_cdf_addr : wt_lane_addr[c*CDF_W+:CDF_W];

        avp_ram_1rw #(
          .DEPTH (CDF_DEPTH),
          .WIDTH (WGT_W),
          .ADDR_W(CDF_W)
        ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(cfg_cdf_wdata),
          .rdata(wt_ram_rdata[(b*LANES+c)*WGT_W+:WGT_W])
        );
      end
    end
  endgenerate

  // TABLE READBACK

  reg wt_rb_v_s1;
  reg wt_rb_bank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_rb_v_s1    <= 1'b0;
      wt_rb_bank_s1 <= 1'b0;
      wt_cdf_rvalid <= 1'b0;
    end else begin
      wt_rb_v_s1    <= cfg_cdf_re && !cfg_cdf_we;
      wt_rb_bank_s1 <= cfg_cdf_bank;
      wt_cdf_rvalid <= wt_rb_v_s1;
    end
  end

  always @(posedge clk) begin
    if (wt_rb_v_s1) begin
      wt_cdf_rdata <= wt_ram_rdata[(wt_rb_bank_s1*LANES)*WGT_W+:WGT_W];
    end
  end

  // SLOT LANES

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire    [        DATA_W-1:0] word_in;
      wire    [     AVP_ETA_W-1:0] eta;
      wire    [     AVP_ETA_W-1:0] eta_abs;
      wire    [        ZONE_W-1:0] zone;

      reg     [       ALPHA_W-1:0] alpha_s1;
      reg     [        ZONE_W-1:0] zone_s1;
      reg     [        KIND_W-1:0] kind_s1;
      reg                          incone_s1;
      reg     [        DATA_W-1:0] word_s1;
      reg     [         IDX_W-1:0] idx_s1;

      wire    [       ALPHA_W-1:0] mean_rec;
      wire    [       ALPHA_W-1:0] mean_pe;
      wire    [        DIFF_W-1:0] diff_rec;
      wire    [        DIFF_W-1:0] diff_pe;
      reg     [        DIFF_W-1:0] diff_rec_s2;
      reg     [        DIFF_W-1:0] diff_pe_s2;
      reg                          run_s2;
      wire    [        DIFF_W-1:0] diff_s2;
      wire                         neg_s2;
      wire    [         MAG_W-1:0] diff_neg;
      wire    [         MAG_W-1:0] mag;
      reg     [        IVAR_W-1:0] ivar_s2;
      reg     [         THR_W-1:0] thr_s2;

      wire    [      MAG_HALF-1:0] mag_hi;
      wire    [      MAG_HALF-1:0] mag_lo;
      reg     [         MAG_W-1:0] sq_hh_s3;
      reg     [         MAG_W-1:0] sq_hl_s3;
      reg     [         MAG_W-1:0] sq_ll_s3;
      reg                          neg_s3;
      reg     [        IVAR_W-1:0] ivar_s3;
      reg     [         THR_W-1:0] thr_s3;

      reg     [          SQ_W-1:0] sq_s4;
      reg                          neg_s4;
      (* keep *)reg     [     IVAR_HALF-1:0] ivar_hh_s4;
      (* keep *)reg     [     IVAR_HALF-1:0] ivar_hl_s4;
      (* keep *)reg     [     IVAR_HALF-1:0] ivar_lh_s4;
      (* keep *)reg     [     IVAR_HALF-1:0] ivar_ll_s4;
      reg     [         THR_W-1:0] thr_s4;

      reg     [        PART_W-1:0] part_hh_s5;
      reg     [        PART_W-1:0] part_hl_s5;
      reg     [        PART_W-1:0] part_lh_s5;
      reg     [        PART_W-1:0] part_ll_s5;
      reg                          neg_s5;
      reg     [         THR_W-1:0] thr_s5;

      reg     [         CHI_W-1:0] chi_s6;
      reg                          neg_s6;
      reg     [         THR_W-1:0] thr_s6;

      reg     [ AVP_CDF_EXP_W-1:0] cdf_exp;
      reg     [AVP_CDF_MANT_W-1:0] cdf_mant;
      integer                      exp_pos;
      reg     [         CDF_W-1:0] cdf_idx_s7;
      reg     [         THR_W-1:0] thr_s7;

      reg                          rd_s8;
      reg     [         THR_W-1:0] thr_s8;

      wire    [         WGT_W-1:0] ram_w;
      wire    [         WGT_W-1:0] weight;
      reg     [       WPROD_W-1:0] wprod_s9;
      reg     [         WGT_W-1:0] weight_s9;
      reg     [         THR_W-1:0] thr_s9;

      wire    [      AVP_PT_W-1:0] wpt;
      wire                         unused_round;
      wire    [        DATA_W-1:0] word_out;

      // Slot fields carried to the output
      reg     [        KIND_W-1:0] kind_pipe    [2:9];
      reg                          incone_pipe  [2:9];
      reg     [        DATA_W-1:0] word_pipe    [2:9];
      reg     [         IDX_W-1:0] idx_pipe     [2:9];
      integer                      stage;

      // Stage 1, zone from |eta|
      assign word_in = bc_slot_word[l*DATA_W+:DATA_W];
      assign eta = word_in[AVP_ETA_LSB+:AVP_ETA_W];
      assign eta_abs = eta[AVP_ETA_W-1] ? (~eta + 1'b1) : eta;
      assign zone    = (eta_abs >= wt_rec_zb[0*AVP_REC_ZB_W+:AVP_REC_ZB_W])
                     + (eta_abs >= wt_rec_zb[1*AVP_REC_ZB_W+:AVP_REC_ZB_W])
                     + (eta_abs >= wt_rec_zb[2*AVP_REC_ZB_W+:AVP_REC_ZB_W]);

      always @(posedge clk) begin
        alpha_s1  <= al_alpha[l*ALPHA_W+:ALPHA_W];
        zone_s1   <= zone;
        kind_s1   <= bc_slot_kind[l*KIND_W+:KIND_W];
        incone_s1 <= al_incone[l];
        word_s1   <= word_in;
        idx_s1    <= bc_slot_idx[l*IDX_W+:IDX_W];
      end

      // PILEUP ESTIMATOR TAP
      assign wt_pe_take[l]                   = wt_v_pipe[1] && (kind_s1 == KIND_PU) && incone_s1;
      assign wt_pe_alpha[l*ALPHA_W+:ALPHA_W] = alpha_s1;
      assign wt_pe_zone[l*ZONE_W+:ZONE_W]    = zone_s1;

      // Stage 2, alpha - mean against the record and against the estimator
      // The estimator constants arrive from another unit in the cycle they are
      // used, so both differences are registered and pe_run, registered beside
      // them, picks one in stage 3.
      assign mean_rec                        = wt_mean_s1[zone_s1*ALPHA_W+:ALPHA_W];
      assign mean_pe                         = pe_mean[zone_s1*ALPHA_W+:ALPHA_W];
      assign diff_rec                        = {alpha_s1[ALPHA_W-1], alpha_s1} - {mean_rec[ALPHA_W-1], mean_rec};
      assign diff_pe                         = {alpha_s1[ALPHA_W-1], alpha_s1} - {mean_pe[ALPHA_W-1], mean_pe};

      always @(posedge clk) begin
        diff_rec_s2 <= diff_rec;
        diff_pe_s2  <= diff_pe;
        run_s2      <= pe_run;
        ivar_s2     <= pe_run ? pe_ivar[zone_s1*IVAR_W+:IVAR_W] : wt_ivar_s1[zone_s1*IVAR_W+:IVAR_W];
        thr_s2      <= wt_thr_s1[zone_s1*THR_W+:THR_W];
      end

      // Stage 3, |alpha - mean| and partial squares
      assign diff_s2  = run_s2 ? diff_pe_s2 : diff_rec_s2;
      assign neg_s2   = diff_s2[DIFF_W-1];
      assign diff_neg = ~diff_s2[MAG_W-1:0] + 1'b1;
      assign mag      = neg_s2 ? diff_neg[MAG_W-1:0] : diff_s2[MAG_W-1:0];
      assign mag_hi   = mag[MAG_W-1:MAG_HALF];
      assign mag_lo   = mag[MAG_HALF-1:0];

      always @(posedge clk) begin
        sq_hh_s3 <= mag_hi * mag_hi;
        sq_hl_s3 <= mag_hi * mag_lo;
        sq_ll_s3 <= mag_lo * mag_lo;
        neg_s3   <= neg_s2;
        ivar_s3  <= ivar_s2;
        thr_s3   <= thr_s2;
      end

      // Stage 4, square
      // The inverse variance is registered once per partial product, because one
      // copy drove about 30 multiplier cells and missed the clock. The keep
      // attribute stops synthesis from merging the copies again.
      always @(posedge clk) begin
        sq_s4      <= {sq_hh_s3, {MAG_W{1'b0}}} + {{(MAG_HALF - 1) {1'b0}}, sq_hl_s3, {(MAG_HALF + 1) {1'b0}}}
                    + {{MAG_W{1'b0}}, sq_ll_s3};
        neg_s4 <= neg_s3;
        ivar_hh_s4 <= ivar_s3[IVAR_W-1:IVAR_HALF];
        ivar_hl_s4 <= ivar_s3[IVAR_HALF-1:0];
        ivar_lh_s4 <= ivar_s3[IVAR_W-1:IVAR_HALF];
        ivar_ll_s4 <= ivar_s3[IVAR_HALF-1:0];
        thr_s4 <= thr_s3;
      end

      // Stage 5, four partial products with the inverse variance
      always @(posedge clk) begin
        part_hh_s5 <= sq_s4[SQ_W-1:SQ_HALF] * ivar_hh_s4;
        part_hl_s5 <= sq_s4[SQ_W-1:SQ_HALF] * ivar_hl_s4;
        part_lh_s5 <= sq_s4[SQ_HALF-1:0] * ivar_lh_s4;
        part_ll_s5 <= sq_s4[SQ_HALF-1:0] * ivar_ll_s4;
        neg_s5     <= neg_s4;
        thr_s5     <= thr_s4;
      end

      // Stage 6, chi-square
      always @(posedge clk) begin
        chi_s6 <= {part_hh_s5, {(SQ_HALF + IVAR_HALF) {1'b0}}}
                + {{IVAR_HALF{1'b0}}, part_hl_s5, {SQ_HALF{1'b0}}}
                + {{SQ_HALF{1'b0}}, part_lh_s5, {IVAR_HALF{1'b0}}}
                + {{(SQ_HALF + IVAR_HALF) {1'b0}}, part_ll_s5};
        neg_s6 <= neg_s5;
        thr_s6 <= thr_s5;
      end

      // Stage 7, CDF index
      always @(*) begin
        cdf_exp  = {AVP_CDF_EXP_W{1'b0}};
        cdf_mant = chi_s6[AVP_CHI_MANT_SH+:AVP_CDF_MANT_W];
        for (exp_pos = 1; exp_pos <= AVP_CHI_TOP - AVP_CHI_DENORM; exp_pos = exp_pos + 1) begin
          if (chi_s6[AVP_CHI_DENORM+exp_pos-1]) begin
            cdf_exp  = exp_pos[AVP_CDF_EXP_W-1:0];
            cdf_mant = chi_s6[AVP_CHI_DENORM+exp_pos-2-:AVP_CDF_MANT_W];
          end
        end
        if (chi_s6[CHI_W-1:AVP_CHI_TOP] != {(CHI_W - AVP_CHI_TOP) {1'b0}}) begin
          cdf_exp  = EXP_SAT;
          cdf_mant = MANT_SAT;
        end
      end

      always @(posedge clk) begin
        cdf_idx_s7 <= {neg_s6, cdf_exp, cdf_mant};
        thr_s7     <= thr_s6;
      end

      // Stage 8, table read
      assign wt_lane_rd[l] = wt_v_pipe[7] && !wt_bypass_pipe[7] && (kind_pipe[7] == KIND_NEUTRAL) && incone_pipe[7];
      assign wt_lane_addr[l*CDF_W+:CDF_W] = cdf_idx_s7;

      always @(posedge clk) begin
        rd_s8  <= wt_lane_rd[l];
        thr_s8 <= thr_s7;
      end

      // Stage 9, weight and weighted pT
      assign ram_w  = wt_ram_rdata[(wt_bank_pipe[8]*LANES+l)*WGT_W+:WGT_W];
      assign weight = wt_bypass_pipe[8] ? WGT_ONE : (rd_s8 ? ram_w : {WGT_W{1'b0}});

      always @(posedge clk) begin
        wprod_s9  <= word_pipe[8][AVP_PT_LSB+:AVP_PT_W] * weight + WPT_ROUND;
        weight_s9 <= weight;
        thr_s9    <= thr_s8;
      end

      // Stage 10, threshold and output word
      assign wpt = wprod_s9[WPT_SHIFT+:AVP_PT_W];
      assign unused_round = &{1'b0, wprod_s9[WPT_SHIFT-1:0]};

      assign word_out = {
        word_pipe[9][DATA_W-1:AVP_Z0_LSB+AVP_Z0_W],
        {(AVP_Z0_W - WGT_W) {1'b0}},
        weight_s9,
        word_pipe[9][AVP_Z0_LSB-1:AVP_PT_LSB+AVP_PT_W],
        wpt
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wt_keep[l] <= 1'b0;
        end else begin
          wt_keep[l] <= wt_v_pipe[9] && (kind_pipe[9] == KIND_NEUTRAL) && (wt_bypass_pipe[9] || (wpt >= thr_s9));
        end
      end

      always @(posedge clk) begin
        wt_key[l*AVP_PT_W+:AVP_PT_W] <= wt_bypass_pipe[9] ? word_pipe[9][AVP_PT_LSB+:AVP_PT_W] : wpt;
        wt_idx[l*IDX_W+:IDX_W]       <= idx_pipe[9];
        wt_word[l*DATA_W+:DATA_W]    <= wt_bypass_pipe[9] ? word_pipe[9] : word_out;
      end

      // Slot field delay line
      always @(posedge clk) begin
        kind_pipe[2]   <= kind_s1;
        incone_pipe[2] <= incone_s1;
        word_pipe[2]   <= word_s1;
        idx_pipe[2]    <= idx_s1;
        for (stage = 3; stage <= 9; stage = stage + 1) begin
          kind_pipe[stage]   <= kind_pipe[stage-1];
          incone_pipe[stage] <= incone_pipe[stage-1];
          word_pipe[stage]   <= word_pipe[stage-1];
          idx_pipe[stage]    <= idx_pipe[stage-1];
        end
      end
    end
  endgenerate

endmodule
