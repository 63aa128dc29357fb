// Per-region median pileup mean and inverse variance of each zone
module avp_median (
  clk,
  rst_n,
  md_test_en,
  sq_alpha_v,
  sq_alpha_tag,
  cfg_rec_flat,
  sq_stat_flat,
  ps_v,
  ps_tag,
  ps_take,
  ps_alpha,
  ps_zone,
  md_run,
  md_mean,
  md_ivar,
  md_rd_mean,
  md_rd_ivar,
  md_rd_fall,
  md_rd_count,
  md_ev_v,
  md_ev_fall
);

  `include "avp_params.vh"
  `include "avp_num.vh"
  `include "avp_rec.vh"
  `include "avp_regs.vh"
  `include "avp_sched.vh"

  parameter integer LANES = AVP_OUT_LANES;
  parameter integer ZONES = AVP_ZONES;
  parameter integer ZONE_W = AVP_ZONE_W;
  parameter integer TAGS = AVP_TAGS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer REC_W = AVP_REC_W;
  parameter integer RST_W = AVP_RST_W;
  parameter integer ALPHA_W = AVP_ALPHA_W;
  parameter integer IVAR_W = AVP_IVAR_W;
  parameter integer SLOTS = AVP_SLOTS;  // samples of a region

  localparam integer N_W = AVP_PE_N_W;
  localparam integer S_W = AVP_PE_S_W;
  localparam integer T_W = AVP_PE_T_W;
  localparam integer KEY_W = ZONE_W + ALPHA_W;
  localparam integer SETS = 2;
  localparam integer SQ_W = 2 * ALPHA_W;
  localparam integer MAG_HALF = ALPHA_W / 2;
  localparam integer T_CARRY_W = $clog2(LANES + 1);
  localparam integer DN_W = $clog2(LANES + 1);
  localparam integer IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;  // array entry
  localparam integer GRP_LO_W = (IDX_W < 4) ? IDX_W : 4;
  localparam integer GRP = 1 << GRP_LO_W;  // entries of a first-level select
  localparam integer GRPS = (SLOTS + GRP - 1) / GRP;
  localparam integer FALL_W = AVP_CNT_FALL_W;
  localparam integer BACK_LAST = AVP_MD_BACK_STAGES;  // back stages from the index to the readback
  localparam integer CALC_FIRST = 3;  // back stage of calculator stage 1
  localparam integer PUB_STAGE = BACK_LAST - 1;  // results registered in this back stage
  localparam integer START_STEP = AVP_SCH_MED_INDEX - AVP_SCH_ALPHA;  // alpha strobe to the index stage
  localparam integer SAMPLE_LAST = AVP_BEATS * (AVP_GROUPS - 1) + AVP_ROWS / 2 - 1;  // last sample from the first
  localparam integer COUNT_LAT = 2;  // sample to its count readable
  localparam integer ARRAY_LAT = 3;  // sample to its array entry readable
  localparam integer STEP_W = $clog2(START_STEP + 1);

  localparam [STEP_W-1:0] START = START_STEP[STEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire md_test_en;
  input wire sq_alpha_v;
  input wire [TAG_W-1:0] sq_alpha_tag;
  input wire [TAGS*REC_W-1:0] cfg_rec_flat;
  input wire [TAGS*RST_W-1:0] sq_stat_flat;
  input wire ps_v;
  input wire [TAG_W-1:0] ps_tag;
  input wire [LANES-1:0] ps_take;
  input wire [LANES*ALPHA_W-1:0] ps_alpha;
  input wire [LANES*ZONE_W-1:0] ps_zone;
  output reg md_run;
  output wire [ZONES*ALPHA_W-1:0] md_mean;
  output wire [ZONES*IVAR_W-1:0] md_ivar;
  output reg [ZONES*ALPHA_W-1:0] md_rd_mean;
  output reg [ZONES*IVAR_W-1:0] md_rd_ivar;
  output reg [ZONES-1:0] md_rd_fall;
  output reg [ZONES*N_W-1:0] md_rd_count;
  output reg md_ev_v;
  output reg [FALL_W-1:0] md_ev_fall;

  // SCHEDULE CHECKS
  // The index stage reads the counts with no cycle to spare, and select 1
  // reads the array in the cycle it becomes final. Elaboration stops if a
  // stage added in front of the unit would make either read early, or if
  // the back stages no longer end at the use cycle.
  generate
    if (AVP_SCH_MED_INDEX < AVP_SCH_SAMPLE + SAMPLE_LAST + COUNT_LAT) begin : g_count_check
      avp_median_needs_the_counts_final_at_the_index_stage u_stop ();
    end

    if (AVP_SCH_MED_INDEX + 1 < AVP_SCH_SAMPLE + SAMPLE_LAST + ARRAY_LAT) begin : g_array_check
      avp_median_needs_the_array_final_at_select_1 u_stop ();
    end

    if (AVP_SCH_MED_INDEX + PUB_STAGE + 1 != AVP_SCH_MED_USE) begin : g_use_check
      avp_median_needs_the_results_at_the_use_cycle u_stop ();
    end
  endgenerate

  // FRONT CONTROL
  // A region holds the front from its alpha strobe to its index stage, 34
  // cycles, so the next strobe finds it free.
  wire [REC_W-1:0] md_alpha_rec = cfg_rec_flat[sq_alpha_tag*REC_W+:REC_W];
  wire md_alpha_med = (md_alpha_rec[AVP_REC_PUMODE+:AVP_REC_PUMODE_W] == AVP_PUMODE_MEDIAN)
                   && !md_alpha_rec[AVP_REC_BYPASS];

  reg fr_busy;
  reg [STEP_W-1:0] fr_step;  // cycles since the alpha strobe
  reg [TAG_W-1:0] fr_tag;
  reg fr_med;  // median region

  wire md_start = fr_busy && (fr_step == START);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_busy <= 1'b0;
      fr_step <= {STEP_W{1'b0}};
      fr_tag  <= {TAG_W{1'b0}};
      fr_med  <= 1'b0;
    end else if (sq_alpha_v) begin
      fr_busy <= 1'b1;
      fr_step <= {{(STEP_W - 1) {1'b0}}, 1'b1};
      fr_tag  <= sq_alpha_tag;
      fr_med  <= md_alpha_med;
    end else if (fr_busy) begin
      fr_busy <= !md_start;
      fr_step <= fr_step + 1'b1;
    end
  end

  // SAMPLE PIPELINE CONTROL
  wire [LANES-1:0] md_take = ps_take & {LANES{ps_v && fr_busy && fr_med}};
  reg  [LANES-1:0] md_take_s1;
  reg  [LANES-1:0] md_take_s2;
  reg  [LANES-1:0] md_take_s3;
  reg  [LANES-1:0] md_take_s4;
  reg              md_set_s1;
  reg              md_set_s2;
  reg              md_set_s3;
  reg              md_set_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_take_s1 <= {LANES{1'b0}};
      md_take_s2 <= {LANES{1'b0}};
      md_take_s3 <= {LANES{1'b0}};
      md_take_s4 <= {LANES{1'b0}};
      md_set_s1  <= 1'b0;
      md_set_s2  <= 1'b0;
      md_set_s3  <= 1'b0;
      md_set_s4  <= 1'b0;
    end else begin
      md_take_s1 <= md_take;
      md_take_s2 <= md_take_s1;
      md_take_s3 <= md_take_s2;
      md_take_s4 <= md_take_s3;
      md_set_s1  <= ps_tag[0];
      md_set_s2  <= md_set_s1;
      md_set_s3  <= md_set_s2;
      md_set_s4  <= md_set_s3;
    end
  end

  // Each sample stage is clocked only when one of its lanes holds a sample
  wire md_s1_gclk;
  wire md_s2_gclk;
  wire md_s3_gclk;
  wire md_s4_gclk;

  avp_clock_gate u_gate_s1 (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (|md_take),
    .test_en(md_test_en),
    .gclk   (md_s1_gclk)
  );

  avp_clock_gate u_gate_s2 (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (|md_take_s1),
    .test_en(md_test_en),
    .gclk   (md_s2_gclk)
  );

  avp_clock_gate u_gate_s3 (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (|md_take_s2),
    .test_en(md_test_en),
    .gclk   (md_s3_gclk)
  );

  avp_clock_gate u_gate_s4 (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (|md_take_s3),
    .test_en(md_test_en),
    .gclk   (md_s4_gclk)
  );

  // SAMPLE TAP
  reg [LANES*ALPHA_W-1:0] md_alpha_s1;
  reg [ LANES*ZONE_W-1:0] md_zone_s1;

  always @(posedge md_s1_gclk) begin
    md_alpha_s1 <= ps_alpha;
    md_zone_s1  <= ps_zone;
  end

  // SORTED ARRAY
  // Keys are {zone, alpha ^ 0x8000}, so the samples of each zone sit in a
  // run of their own, in ascending order of alpha.
  wire [LANES*KEY_W-1:0] md_key_s1;
  wire [      SLOTS-1:0] md_arr_v;
  wire [SLOTS*KEY_W-1:0] md_arr_key;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_key
      assign md_key_s1[l*KEY_W+:KEY_W] = {
        md_zone_s1[l*ZONE_W+:ZONE_W], ~md_alpha_s1[l*ALPHA_W+ALPHA_W-1], md_alpha_s1[l*ALPHA_W+:ALPHA_W-1]
      };
    end
  endgenerate

  avp_median_sort #(
    .SLOTS(SLOTS),
    .KEY_W(KEY_W)
  ) u_sort (
    .clk       (clk),
    .rst_n     (rst_n),
    .test_en   (md_test_en),
    .ms_in_v   (md_take_s1),
    .ms_in_key (md_key_s1),
    .ms_clear  (sq_alpha_v),
    .ms_arr_v  (md_arr_v),
    .ms_arr_key(md_arr_key)
  );

  // Only tag bit 0 of a sample is needed, to pick the sum set. The array
  // valid bits are read by the checker.
  wire                         md_unused = &{1'b0, ps_tag[TAG_W-1:1], md_arr_v};

  // SAMPLE STAGES 1 TO 3, ZONE INCREMENTS AND SQUARES
  // The count of each zone adds its increment in stage 1, because the index
  // stage reads the counts one cycle after the last stage 1. The alpha
  // increments are registered ahead of the sums, and each alpha is squared
  // from three 8 x 8 partial products of its magnitude, as in the running
  // estimator. A square is steered to its zone in stage 3.
  wire [      LANES*ZONES-1:0] md_hit_s1;  // lane l in zone z at l * ZONES + z
  wire [ LANES*ZONES*SQ_W-1:0] md_sq_s4;
  wire [       ZONES*DN_W-1:0] md_dn_s1;
  reg  [ZONES*(ALPHA_W+1)-1:0] md_ds_s2;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      reg [ALPHA_W-1:0] mag_s2;
      reg [ZONES-1:0] hit_s2;
      reg [ALPHA_W-1:0] sq_hh_s3;
      reg [ALPHA_W-1:0] sq_hl_s3;
      reg [ALPHA_W-1:0] sq_ll_s3;
      reg [ZONES-1:0] hit_s3;
      reg [ZONES*SQ_W-1:0] sq_s4;  // square in the slot of its zone, zero elsewhere
      integer zone_slot;

      wire [ALPHA_W-1:0] alpha = md_alpha_s1[l*ALPHA_W+:ALPHA_W];
      wire [MAG_HALF-1:0] mag_hi = mag_s2[ALPHA_W-1:MAG_HALF];
      wire [MAG_HALF-1:0] mag_lo = mag_s2[MAG_HALF-1:0];
      wire    [        SQ_W-1:0] square = {sq_hh_s3, {ALPHA_W{1'b0}}}
                                        + {{(MAG_HALF - 1) {1'b0}}, sq_hl_s3, {(MAG_HALF + 1) {1'b0}}}
                                        + {{ALPHA_W{1'b0}}, sq_ll_s3};

      assign md_hit_s1[l*ZONES+:ZONES] = {ZONES{md_take_s1[l]}}
                                       & ({{(ZONES - 1) {1'b0}}, 1'b1} << md_zone_s1[l*ZONE_W+:ZONE_W]);

      always @(posedge md_s2_gclk) begin
        mag_s2 <= alpha[ALPHA_W-1] ? (~alpha + 1'b1) : alpha;
        hit_s2 <= md_hit_s1[l*ZONES+:ZONES];
      end

      always @(posedge md_s3_gclk) begin
        sq_hh_s3 <= mag_hi * mag_hi;
        sq_hl_s3 <= mag_hi * mag_lo;
        sq_ll_s3 <= mag_lo * mag_lo;
        hit_s3   <= hit_s2;
      end

      always @(posedge md_s4_gclk) begin
        for (zone_slot = 0; zone_slot < ZONES; zone_slot = zone_slot + 1) begin
          sq_s4[zone_slot*SQ_W+:SQ_W] <= hit_s3[zone_slot] ? square : {SQ_W{1'b0}};
        end
      end

      assign md_sq_s4[l*ZONES*SQ_W+:ZONES*SQ_W] = sq_s4;
    end
  endgenerate

  genvar z;
  generate
    for (z = 0; z < ZONES; z = z + 1) begin : g_zone_inc
      reg     [   DN_W-1:0] dn;
      reg     [  ALPHA_W:0] ds;
      reg     [ALPHA_W-1:0] lane_alpha;
      integer               lane;

      always @(*) begin
        dn = {DN_W{1'b0}};
        ds = {(ALPHA_W + 1) {1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_alpha = md_hit_s1[lane*ZONES+z] ? md_alpha_s1[lane*ALPHA_W+:ALPHA_W] : {ALPHA_W{1'b0}};
          dn         = dn + {{(DN_W - 1) {1'b0}}, md_hit_s1[lane*ZONES+z]};
          ds         = ds + {lane_alpha[ALPHA_W-1], lane_alpha};
        end
      end

      assign md_dn_s1[z*DN_W+:DN_W] = dn;

      always @(posedge md_s2_gclk) begin
        md_ds_s2[z*(ALPHA_W+1)+:ALPHA_W+1] <= ds;
      end
    end
  endgenerate

  // SUM SETS
  // Each region clears the set of its tag bit 0 at its alpha strobe. The
  // calculator reads the sums until H + 116, and region n + 2 clears the
  // set no earlier than H + 147. The count adds in stage 1, the alpha sum in
  // stage 2 and the square sum in stage 4, each behind a gate of its own.
  wire [      SETS*ZONES*N_W-1:0] md_cnt_flat;
  wire [      SETS*ZONES*S_W-1:0] md_ssum_flat;
  wire [      SETS*ZONES*T_W-1:0] md_tsum_flat;
  wire [SETS*ZONES*T_CARRY_W-1:0] md_tcarry_flat;
  wire [                SETS-1:0] md_set_clear;
  wire [                SETS-1:0] md_n_gclk;
  wire [                SETS-1:0] md_ns_gclk;
  wire [                SETS-1:0] md_t_gclk;

  genvar s;
  generate
    for (s = 0; s < SETS; s = s + 1) begin : g_set
      wire clear = sq_alpha_v && (sq_alpha_tag[0] == s);
      wire add_n = (|md_take_s1) && (md_set_s1 == s);
      wire add_ns = (|md_take_s2) && (md_set_s2 == s);
      wire add_t = (|md_take_s4) && (md_set_s4 == s);

      avp_clock_gate u_gate_n (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (clear || add_n),
        .test_en(md_test_en),
        .gclk   (md_n_gclk[s])
      );

      avp_clock_gate u_gate_ns (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (clear || add_ns),
        .test_en(md_test_en),
        .gclk   (md_ns_gclk[s])
      );

      avp_clock_gate u_gate_t (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (clear || add_t),
        .test_en(md_test_en),
        .gclk   (md_t_gclk[s])
      );

      assign md_set_clear[s] = clear;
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
    .ss_clear      (md_set_clear),
    .ss_n_gclk     (md_n_gclk),
    .ss_ns_gclk    (md_ns_gclk),
    .ss_t_gclk     (md_t_gclk),
    .ss_dn         (md_dn_s1),
    .ss_ds         (md_ds_s2),
    .ss_sq         (md_sq_s4),
    .ss_cnt_flat   (md_cnt_flat),
    .ss_ssum_flat  (md_ssum_flat),
    .ss_tsum_flat  (md_tsum_flat),
    .ss_tcarry_flat(md_tcarry_flat)
  );

  // BACK CONTROL
  // Bit k of the pipe is high in H + AVP_SCH_MED_INDEX + k. The back stages of a
  // region end at H + 124, long before the index stage of the next one.
  reg [BACK_LAST:1] bk_pipe;
  reg [  TAG_W-1:0] bk_tag;
  reg               bk_med;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_pipe <= {BACK_LAST{1'b0}};
      bk_tag  <= {TAG_W{1'b0}};
      bk_med  <= 1'b0;
    end else begin
      bk_pipe <= {bk_pipe[BACK_LAST-1:1], md_start};
      if (md_start) begin
        bk_tag <= fr_tag;
        bk_med <= fr_med;
      end
    end
  end

  // INDEX STAGE
  // The median of zone z is entry base + (n - 1) / 2 of its run, where the
  // base counts the samples of the zones below. The counts and the record
  // fields of the region are latched here for the calculator and the
  // readback.
  wire [    ZONES*N_W-1:0] md_start_n = md_cnt_flat[fr_tag[0]*ZONES*N_W+:ZONES*N_W];
  wire [  ZONES*IDX_W-1:0] md_idx;
  reg  [  ZONES*IDX_W-1:0] md_idx_b0;
  reg  [ZONES*ALPHA_W-1:0] md_ctx_pu_mean;
  reg  [ ZONES*IVAR_W-1:0] md_ctx_pu_ivar;
  reg  [          N_W-1:0] md_ctx_medmin;
  reg  [    ZONES*N_W-1:0] md_ctx_n;
  wire                     md_b0_gclk;

  wire [  ZONES*IDX_W-1:0] md_base  /* verilator split_var */;  // entries of the zones below zone z

  assign md_base[0+:IDX_W] = {IDX_W{1'b0}};

  generate
    for (z = 1; z < ZONES; z = z + 1) begin : g_base
      assign md_base[z*IDX_W+:IDX_W] = md_base[(z-1)*IDX_W+:IDX_W] + md_start_n[(z-1)*N_W+:IDX_W];
    end

    for (z = 0; z < ZONES; z = z + 1) begin : g_index
      wire [N_W-1:0] half = (md_start_n[z*N_W+:N_W] - 1'b1) >> 1;

      assign md_idx[z*IDX_W+:IDX_W] = md_base[z*IDX_W+:IDX_W] + half[IDX_W-1:0];
    end
  endgenerate

  avp_clock_gate u_gate_b0 (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (md_start && fr_med),
    .test_en(md_test_en),
    .gclk   (md_b0_gclk)
  );

  always @(posedge md_b0_gclk) begin
    md_idx_b0      <= md_idx;
    md_ctx_pu_mean <= cfg_rec_flat[fr_tag*REC_W+AVP_REC_MEAN+:ZONES*ALPHA_W];
    md_ctx_pu_ivar <= cfg_rec_flat[fr_tag*REC_W+AVP_REC_IVAR+:ZONES*IVAR_W];
    md_ctx_medmin  <= cfg_rec_flat[fr_tag*REC_W+AVP_REC_MEDMIN+:N_W];
    md_ctx_n       <= md_start_n;
  end

  // MEDIAN SELECT
  // Sixteen entries per group in back stage 1, then the group in stage 2.
  // The array of the region is final from H + 110, and the next alpha
  // strobe clears it at the end of H + 111 at the earliest.
  reg     [ZONES*GRPS*ALPHA_W-1:0] md_grp_b1;
  reg     [     ZONES*ALPHA_W-1:0] md_m_b2;
  wire                             md_b1_gclk;
  wire                             md_b2_gclk;
  reg     [ZONES*GRPS*ALPHA_W-1:0] md_grp;
  reg     [     ZONES*ALPHA_W-1:0] md_m;
  integer                          zone;
  integer                          grp;
  integer                          entry;

  avp_clock_gate u_gate_b1 (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (bk_pipe[1] && bk_med),
    .test_en(md_test_en),
    .gclk   (md_b1_gclk)
  );

  avp_clock_gate u_gate_b2 (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (bk_pipe[2] && bk_med),
    .test_en(md_test_en),
    .gclk   (md_b2_gclk)
  );

  always @(*) begin
    md_grp = {(ZONES * GRPS * ALPHA_W) {1'b0}};
    entry  = 0;
    for (zone = 0; zone < ZONES; zone = zone + 1) begin
      for (grp = 0; grp < GRPS; grp = grp + 1) begin
        entry = grp * GRP + {{(32 - GRP_LO_W) {1'b0}}, md_idx_b0[zone*IDX_W+:GRP_LO_W]};
        if (entry < SLOTS) begin
          md_grp[(zone*GRPS+grp)*ALPHA_W+:ALPHA_W] = {
            ~md_arr_key[entry*KEY_W+ALPHA_W-1], md_arr_key[entry*KEY_W+:ALPHA_W-1]
          };
        end
      end
    end
  end

  always @(*) begin
    md_m = {(ZONES * ALPHA_W) {1'b0}};
    for (zone = 0; zone < ZONES; zone = zone + 1) begin
      for (grp = 0; grp < GRPS; grp = grp + 1) begin
        if (({{(32 - IDX_W) {1'b0}}, md_idx_b0[zone*IDX_W+:IDX_W]} >> GRP_LO_W) == grp) begin
          md_m[zone*ALPHA_W+:ALPHA_W] = md_grp_b1[(zone*GRPS+grp)*ALPHA_W+:ALPHA_W];
        end
      end
    end
  end

  always @(posedge md_b1_gclk) begin
    md_grp_b1 <= md_grp;
  end

  always @(posedge md_b2_gclk) begin
    md_m_b2 <= md_m;
  end

  // CALCULATOR
  // Reads the alpha and square sums of the region, held until H + 147 at the
  // earliest
  wire [ZONES-1:0] md_fall;

  avp_median_calc #(
    .ZONES    (ZONES),
    .ALPHA_W  (ALPHA_W),
    .IVAR_W   (IVAR_W),
    .N_W      (N_W),
    .S_W      (S_W),
    .T_W      (T_W),
    .T_CARRY_W(T_CARRY_W)
  ) u_calc (
    .clk       (clk),
    .rst_n     (rst_n),
    .test_en   (md_test_en),
    .mc_v      (bk_pipe[CALC_FIRST] && bk_med),
    .mc_n      (md_ctx_n),
    .mc_s      (md_ssum_flat[bk_tag[0]*ZONES*S_W+:ZONES*S_W]),
    .mc_t      (md_tsum_flat[bk_tag[0]*ZONES*T_W+:ZONES*T_W]),
    .mc_t_carry(md_tcarry_flat[bk_tag[0]*ZONES*T_CARRY_W+:ZONES*T_CARRY_W]),
    .mc_m      (md_m_b2),
    .mc_medmin (md_ctx_medmin),
    .mc_pu_mean(md_ctx_pu_mean),
    .mc_pu_ivar(md_ctx_pu_ivar),
    .mc_fall   (md_fall),
    .mc_mean   (md_mean),
    .mc_ivar   (md_ivar)
  );

  // RESULTS AND EVENT
  // md_run and the event turn at the end of H + 123 in every region, with
  // the calculator results of a median region.
  wire [RST_W-1:0] md_pub_stat = sq_stat_flat[bk_tag*RST_W+:RST_W];
  wire md_pub_bad = md_pub_stat[AVP_RST_CRC] || md_pub_stat[AVP_RST_REGNUM_ERR] || md_pub_stat[AVP_RST_TIMEOUT];
  wire md_pub = bk_pipe[PUB_STAGE] && bk_med && !md_pub_bad;
  reg [FALL_W-1:0] md_fall_count;
  wire md_ev_gclk;
  wire md_rd_gclk;

  always @(*) begin
    md_fall_count = {FALL_W{1'b0}};
    for (zone = 0; zone < ZONES; zone = zone + 1) begin
      md_fall_count = md_fall_count + {{(FALL_W - 1) {1'b0}}, md_fall[zone]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_run  <= 1'b0;
      md_ev_v <= 1'b0;
    end else begin
      md_ev_v <= md_pub;
      if (bk_pipe[PUB_STAGE]) begin
        md_run <= bk_med;
      end
    end
  end

  avp_clock_gate u_gate_ev (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (md_pub),
    .test_en(md_test_en),
    .gclk   (md_ev_gclk)
  );

  always @(posedge md_ev_gclk) begin
    md_ev_fall <= md_fall_count;
  end

  // READBACK
  // Written in H + 124 from the results on the outputs
  avp_clock_gate u_gate_rd (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (md_ev_v),
    .test_en(md_test_en),
    .gclk   (md_rd_gclk)
  );

  always @(posedge md_rd_gclk or negedge rst_n) begin
    if (!rst_n) begin
      md_rd_mean  <= {ZONES{AVP_RST_MED_MEAN[ALPHA_W-1:0]}};
      md_rd_ivar  <= {ZONES{AVP_RST_MED_IVAR[IVAR_W-1:0]}};
      md_rd_fall  <= {ZONES{1'b0}};
      md_rd_count <= {(ZONES * N_W) {1'b0}};
    end else begin
      md_rd_mean  <= md_mean;
      md_rd_ivar  <= md_ivar;
      md_rd_fall  <= md_fall;
      md_rd_count <= md_ctx_n;
    end
  end

endmodule
