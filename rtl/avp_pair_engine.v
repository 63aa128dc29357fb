// Pair engine, one row slot against one neighbor entry, ten stages
module avp_pair_engine (
  clk_capture,
  clk_front,
  clk_back,
  rst_n,
  pe_row_v,
  pe_row_eta,
  pe_row_phi,
  pe_row_ebin,
  pe_row_pbin,
  pe_row_idx,
  pe_col_v,
  pe_col_eta,
  pe_col_phi,
  pe_col_ebin,
  pe_col_pbin,
  pe_col_idx,
  pe_cone2_s5,
  pe_floor2_s5,
  pe_pt2_s5,
  pe_term_s10,
  pe_incone_s10
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"

  parameter integer ETA_W = AVP_ETA_W;
  parameter integer PHI_W = AVP_PHI_W;
  parameter integer EBIN_W = AVP_ETA_BIN_W;
  parameter integer PBIN_W = AVP_PHI_BIN_W;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer CONE2_W = AVP_CONE2_W;
  parameter integer PT2_W = AVP_PT2_W;
  parameter integer SUM_W = AVP_SUM_W;

  localparam integer DIFF_W = PHI_W + 1;
  localparam integer MAG_W = $clog2(AVP_DIFF_CLAMP + 1);  // clamped magnitude, 0..AVP_DIFF_CLAMP
  localparam integer SQ_W = 2 * MAG_W;
  localparam integer DR2_W = AVP_DR2_W;
  localparam integer MSB_W = $clog2(AVP_DR2_W);  // leading-one position of dr2f
  localparam integer FRAC_W = AVP_RECIP_IDX_W;
  localparam integer RECIP_W = AVP_RECIP_W;
  localparam integer MANT_W = AVP_PT2_MANT_W;
  localparam integer SHIFT_W = AVP_PT2_SHIFT_W;
  localparam integer HALF_W = RECIP_W / 2;
  localparam integer MHALF_W = MANT_W / 2;
  localparam integer PP_W = MHALF_W + HALF_W;
  localparam integer PROD_W = AVP_PROD_W;
  localparam integer K_MAX = (1 << SHIFT_W) - 1 + AVP_TERM_SHIFT_OFS;
  localparam integer K_W = $clog2(K_MAX + 1) + 1;  // signed term shift
  localparam integer SHIFT_PAD = K_W - SHIFT_W;
  localparam integer MSB_PAD = K_W - MSB_W;
  localparam integer WIDE_W = PROD_W + K_MAX;
  localparam integer LAST_PBIN = AVP_PHI_BINS - 1;

  localparam integer PHI_HI_I = AVP_PHI_HALF - 1;
  localparam integer PHI_LO_I = -AVP_PHI_HALF;
  localparam signed [DIFF_W-1:0] PHI_HI = PHI_HI_I[DIFF_W-1:0];
  localparam signed [DIFF_W-1:0] PHI_LO = PHI_LO_I[DIFF_W-1:0];
  localparam signed [DIFF_W-1:0] PHI_TURN = AVP_PHI_FULL[DIFF_W-1:0];
  localparam [DIFF_W-1:0] CLAMP = AVP_DIFF_CLAMP[DIFF_W-1:0];
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};
  localparam [K_W-1:0] TERM_OFS = AVP_TERM_SHIFT_OFS[K_W-1:0];

  input wire clk_capture;  // stage 1
  input wire clk_front;  // stages 2 to 5
  input wire clk_back;  // stages 6 to 10
  input wire rst_n;
  input wire pe_row_v;
  input wire [ETA_W-1:0] pe_row_eta;
  input wire [PHI_W-1:0] pe_row_phi;
  input wire [EBIN_W-1:0] pe_row_ebin;
  input wire [PBIN_W-1:0] pe_row_pbin;
  input wire [IDX_W-1:0] pe_row_idx;
  input wire pe_col_v;
  input wire [ETA_W-1:0] pe_col_eta;
  input wire [PHI_W-1:0] pe_col_phi;
  input wire [EBIN_W-1:0] pe_col_ebin;
  input wire [PBIN_W-1:0] pe_col_pbin;
  input wire [IDX_W-1:0] pe_col_idx;
  input wire [CONE2_W-1:0] pe_cone2_s5;
  input wire [CONE2_W-1:0] pe_floor2_s5;
  input wire [PT2_W-1:0] pe_pt2_s5;
  output reg [SUM_W-1:0] pe_term_s10;
  output reg pe_incone_s10;

  // BIN TEST AND SELF EXCLUSION
  wire ebin_near = (pe_row_ebin == pe_col_ebin) ||
                   (pe_row_ebin == pe_col_ebin + 1'b1) ||
                   (pe_row_ebin + 1'b1 == pe_col_ebin);
  wire pbin_wrap = ((pe_row_pbin == LAST_PBIN[PBIN_W-1:0]) && (pe_col_pbin == {PBIN_W{1'b0}})) ||
                   ((pe_col_pbin == LAST_PBIN[PBIN_W-1:0]) && (pe_row_pbin == {PBIN_W{1'b0}}));
  wire pbin_near = (pe_row_pbin == pe_col_pbin) ||
                   (pe_row_pbin == pe_col_pbin + 1'b1) ||
                   (pe_row_pbin + 1'b1 == pe_col_pbin) || pbin_wrap;
  wire pe_active = pe_row_v && pe_col_v && (pe_row_idx != pe_col_idx) && ebin_near && pbin_near;

  // STAGE COUNTS
  // The row and the array take the stage counts from the numeric include, and
  // the stages below are written out, so the two must agree.
  generate
    if (AVP_ENG_FRONT_LAT != 5 || AVP_ENG_LAT != 10) begin : g_stage_check
      avp_pair_engine_needs_five_front_and_ten_stages u_stop ();
    end
  endgenerate

  // STAGE 1 OPERAND CAPTURE
  // Operands load only for an active pair, so a skipped pair leaves the datapath still.
  reg                    active_s1;
  reg signed [ETA_W-1:0] row_eta_s1;
  reg signed [ETA_W-1:0] col_eta_s1;
  reg signed [PHI_W-1:0] row_phi_s1;
  reg signed [PHI_W-1:0] col_phi_s1;

  always @(posedge clk_capture or negedge rst_n) begin
    if (!rst_n) begin
      active_s1 <= 1'b0;
    end else begin
      active_s1 <= pe_active;
    end
  end

  always @(posedge clk_capture) begin
    if (pe_active) begin
      row_eta_s1 <= pe_row_eta;
      col_eta_s1 <= pe_col_eta;
      row_phi_s1 <= pe_row_phi;
      col_phi_s1 <= pe_col_phi;
    end
  end

  // STAGE 2 DIFFERENCES
  reg                     active_s2;
  reg signed [DIFF_W-1:0] deta_s2;
  reg signed [DIFF_W-1:0] dphi_s2;

  always @(posedge clk_front or negedge rst_n) begin
    if (!rst_n) begin
      active_s2 <= 1'b0;
    end else begin
      active_s2 <= active_s1;
    end
  end

  always @(posedge clk_front) begin
    deta_s2 <= {row_eta_s1[ETA_W-1], row_eta_s1} - {col_eta_s1[ETA_W-1], col_eta_s1};
    dphi_s2 <= {row_phi_s1[PHI_W-1], row_phi_s1} - {col_phi_s1[PHI_W-1], col_phi_s1};
  end

  // STAGE 3 PHI WRAP AND CLAMP
  wire signed [DIFF_W-1:0] dphi_wrap = (dphi_s2 > PHI_HI) ? dphi_s2 - PHI_TURN :
                                       (dphi_s2 < PHI_LO) ? dphi_s2 + PHI_TURN : dphi_s2;
  wire [DIFF_W-1:0] deta_abs = deta_s2[DIFF_W-1] ? -deta_s2 : deta_s2;
  wire [DIFF_W-1:0] dphi_abs = dphi_wrap[DIFF_W-1] ? -dphi_wrap : dphi_wrap;

  reg active_s3;
  reg [MAG_W-1:0] deta_mag_s3;
  reg [MAG_W-1:0] dphi_mag_s3;

  always @(posedge clk_front or negedge rst_n) begin
    if (!rst_n) begin
      active_s3 <= 1'b0;
    end else begin
      active_s3 <= active_s2;
    end
  end

  always @(posedge clk_front) begin
    deta_mag_s3 <= (deta_abs > CLAMP) ? CLAMP[MAG_W-1:0] : deta_abs[MAG_W-1:0];
    dphi_mag_s3 <= (dphi_abs > CLAMP) ? CLAMP[MAG_W-1:0] : dphi_abs[MAG_W-1:0];
  end

  // STAGE 4 SQUARES
  reg            active_s4;
  reg [SQ_W-1:0] deta_sq_s4;
  reg [SQ_W-1:0] dphi_sq_s4;

  always @(posedge clk_front or negedge rst_n) begin
    if (!rst_n) begin
      active_s4 <= 1'b0;
    end else begin
      active_s4 <= active_s3;
    end
  end

  always @(posedge clk_front) begin
    deta_sq_s4 <= deta_mag_s3 * deta_mag_s3;
    dphi_sq_s4 <= dphi_mag_s3 * dphi_mag_s3;
  end

  // STAGE 5 DISTANCE
  reg             active_s5;
  reg [DR2_W-1:0] dr2_s5;

  always @(posedge clk_front or negedge rst_n) begin
    if (!rst_n) begin
      active_s5 <= 1'b0;
    end else begin
      active_s5 <= active_s4;
    end
  end

  always @(posedge clk_front) begin
    dr2_s5 <= {1'b0, deta_sq_s4} + {1'b0, dphi_sq_s4};
  end

  // STAGE 6 CONE, FLOOR AND NORMALIZE
  wire [DR2_W-1:0] floor2_s5 = (pe_floor2_s5 == {CONE2_W{1'b0}}) ? {{(DR2_W - 1) {1'b0}}, 1'b1} :
                                                                  {{(DR2_W - CONE2_W) {1'b0}}, pe_floor2_s5};
  wire [DR2_W-1:0] dr2f_s5 = (dr2_s5 > floor2_s5) ? dr2_s5 : floor2_s5;
  wire incone_s5 = active_s5 && (dr2_s5 < {{(DR2_W - CONE2_W) {1'b0}}, pe_cone2_s5});

  reg [MSB_W-1:0] dr2f_msb;
  integer bit_pos;
  always @(*) begin
    dr2f_msb = {MSB_W{1'b0}};
    for (bit_pos = 1; bit_pos < DR2_W; bit_pos = bit_pos + 1) begin
      if (dr2f_s5[bit_pos]) begin
        dr2f_msb = bit_pos[MSB_W-1:0];
      end
    end
  end

  // The FRAC_W bits below the leading one, zero-filled when dr2f_msb is under FRAC_W. A shift
  // instead of an indexed select keeps the result known for every position.
  localparam integer EXT_W = DR2_W + FRAC_W;
  wire [  EXT_W-1:0] dr2f_ext = {dr2f_s5, {FRAC_W{1'b0}}};
  wire [  EXT_W-1:0] dr2f_shift = dr2f_ext >> dr2f_msb;
  wire [ FRAC_W-1:0] dr2f_frac = dr2f_shift[FRAC_W-1:0];
  wire               unused_shift = &{1'b0, dr2f_shift[EXT_W-1:FRAC_W]};

  reg                incone_s6;
  reg  [  MSB_W-1:0] msb_s6;
  reg  [ FRAC_W-1:0] frac_s6;
  reg  [ MANT_W-1:0] mant_s6;
  reg  [SHIFT_W-1:0] shift_s6;

  always @(posedge clk_back or negedge rst_n) begin
    if (!rst_n) begin
      incone_s6 <= 1'b0;
    end else begin
      incone_s6 <= incone_s5;
    end
  end

  always @(posedge clk_back) begin
    if (incone_s5) begin
      msb_s6   <= dr2f_msb;
      frac_s6  <= dr2f_frac;
      mant_s6  <= pe_pt2_s5[MANT_W-1:0];
      shift_s6 <= pe_pt2_s5[MANT_W+:SHIFT_W];
    end
  end

  // STAGE 7 RECIPROCAL AND TERM SHIFT
  wire [RECIP_W-1:0] recip_s6;

  avp_recip_rom u_recip_rom (
    .rr_index(frac_s6),
    .rr_value(recip_s6)
  );

  reg                      incone_s7;
  reg        [RECIP_W-1:0] recip_s7;
  reg        [ MANT_W-1:0] mant_s7;
  reg signed [    K_W-1:0] k_s7;

  always @(posedge clk_back or negedge rst_n) begin
    if (!rst_n) begin
      incone_s7 <= 1'b0;
    end else begin
      incone_s7 <= incone_s6;
    end
  end

  always @(posedge clk_back) begin
    recip_s7 <= recip_s6;
    mant_s7  <= mant_s6;
    k_s7     <= $signed({{SHIFT_PAD{1'b0}}, shift_s6}) - $signed({{MSB_PAD{1'b0}}, msb_s6}) + $signed(TERM_OFS);
  end

  // STAGE 8 PARTIAL PRODUCTS
  // Split into four 8 x 8 products, so that no 16 x 8 ripple sum limits the 450 MHz clock
  reg                      incone_s8;
  reg        [   PP_W-1:0] pp_ll_s8;
  reg        [   PP_W-1:0] pp_lh_s8;
  reg        [   PP_W-1:0] pp_hl_s8;
  reg        [   PP_W-1:0] pp_hh_s8;
  reg signed [    K_W-1:0] k_s8;

  wire       [MHALF_W-1:0] mant_low_s7 = mant_s7[MHALF_W-1:0];
  wire       [MHALF_W-1:0] mant_high_s7 = mant_s7[MANT_W-1:MHALF_W];
  wire       [ HALF_W-1:0] recip_low_s7 = recip_s7[HALF_W-1:0];
  wire       [ HALF_W-1:0] recip_high_s7 = recip_s7[RECIP_W-1:HALF_W];

  always @(posedge clk_back or negedge rst_n) begin
    if (!rst_n) begin
      incone_s8 <= 1'b0;
    end else begin
      incone_s8 <= incone_s7;
    end
  end

  always @(posedge clk_back) begin
    pp_ll_s8 <= mant_low_s7 * recip_low_s7;
    pp_lh_s8 <= mant_low_s7 * recip_high_s7;
    pp_hl_s8 <= mant_high_s7 * recip_low_s7;
    pp_hh_s8 <= mant_high_s7 * recip_high_s7;
    k_s8     <= k_s7;
  end

  // STAGE 9 PRODUCT
  reg                     incone_s9;
  reg        [PROD_W-1:0] prod_s9;
  reg signed [   K_W-1:0] k_s9;

  always @(posedge clk_back or negedge rst_n) begin
    if (!rst_n) begin
      incone_s9 <= 1'b0;
    end else begin
      incone_s9 <= incone_s8;
    end
  end

  always @(posedge clk_back) begin
    prod_s9 <= {pp_hh_s8, pp_ll_s8} + {{(PROD_W - PP_W - HALF_W) {1'b0}}, pp_lh_s8, {HALF_W{1'b0}}} +
               {{(PROD_W - PP_W - HALF_W) {1'b0}}, pp_hl_s8, {HALF_W{1'b0}}};
    k_s9 <= k_s8;
  end

  // STAGE 10 SHIFT AND SATURATE
  wire [   K_W-1:0] k_neg_s9 = -k_s9;
  wire [WIDE_W-1:0] prod_wide = {{(WIDE_W - PROD_W) {1'b0}}, prod_s9};
  wire [WIDE_W-1:0] term_wide = k_s9[K_W-1] ? (prod_wide >> k_neg_s9) : (prod_wide << k_s9[K_W-2:0]);
  wire              term_over = |term_wide[WIDE_W-1:SUM_W];

  always @(posedge clk_back or negedge rst_n) begin
    if (!rst_n) begin
      pe_incone_s10 <= 1'b0;
    end else begin
      pe_incone_s10 <= incone_s9;
    end
  end

  always @(posedge clk_back) begin
    if (!incone_s9) begin
      pe_term_s10 <= {SUM_W{1'b0}};
    end else if (term_over) begin
      pe_term_s10 <= SUM_MAX;
    end else begin
      pe_term_s10 <= term_wide[SUM_W-1:0];
    end
  end

endmodule
