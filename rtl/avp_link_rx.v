// Six-lane receiver that frames regions and writes the store and histograms
module avp_link_rx (
  clk,
  rst_n,
  rx_test_en,
  rx_tdata,
  rx_tcrc,
  rx_tvalid,
  rx_tlast,
  rx_tready,
  cfg_lane_mask,
  cfg_wd_limit,
  rx_open,
  rx_open_tag,
  rx_region_open,
  rx_t0,
  rx_t0_tag,
  rx_st_we,
  rx_st_addr,
  rx_st_data,
  rx_st_bank,
  rx_hist_we,
  rx_hist_bin,
  rx_hist_inc,
  rx_hist_set,
  rx_stat_valid,
  rx_stat_tag,
  rx_stat,
  rx_ev_crc,
  rx_ev_regnum,
  rx_ev_discard,
  rx_ev_watchdog,
  rx_ev_ch_drop,
  rx_ev_ne_drop
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_frame.vh"
  `include "avp_rec.vh"
  `include "avp_regs.vh"

  parameter integer LANES = AVP_LANES;
  parameter integer WORD_W = AVP_WORD_W;
  parameter integer DATA_W = AVP_DATA_W;
  parameter integer NCH = AVP_NCH;
  parameter integer NNE = AVP_NNE;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer REGNUM_W = AVP_REGNUM_W;
  parameter integer INTERVAL = AVP_INTERVAL;
  parameter integer BINS = AVP_BINS;
  parameter integer BIN_W = AVP_BIN_W;
  parameter integer WD_W = AVP_LIMIT_W;  // WATCHDOG register field
  parameter integer BEHIND_MAX = AVP_BEHIND_MAX;
  parameter integer LOSS_MAX = AVP_LOSS_MAX;
  parameter integer STAT_W = AVP_RST_W;

  localparam integer CRC_W = AVP_CRC_W;
  localparam integer BIN_IDX_W = $clog2(BINS);
  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam integer GAP_W = $clog2(INTERVAL + 1);
  localparam [GAP_W:0] GAP_END = INTERVAL[GAP_W:0];
  localparam integer CNT_W = IDX_W;
  localparam integer OPTIONS = LANES + 1;  // values of R in the cycle after T0
  localparam integer ITEM_W = 3 * REGNUM_W;  // R, R + 1 and R + 2 of an option
  localparam [WD_W:0] WD_AHEAD = 2;  // this cycle and the next one
  localparam [CNT_W-1:0] NCH_MAX = NCH[CNT_W-1:0];
  localparam [CNT_W-1:0] NNE_MAX = NNE[CNT_W-1:0];
  localparam [IDX_W-1:0] NE_BASE = NCH[IDX_W-1:0];
  localparam [BIN_IDX_W-1:0] BIN_BIAS = 1 << (BIN_IDX_W - 1);  // z0 + 512 in bin units
  localparam [AVP_PT_W-1:0] PT_SAT = (1 << BIN_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire rx_test_en;  // opens the clock gates for scan

  input wire [LANES*WORD_W-1:0] rx_tdata;
  input wire [LANES*CRC_W-1:0] rx_tcrc;  // CRC field of each word, from registers of its own
  input wire [LANES-1:0] rx_tvalid;
  input wire [LANES-1:0] rx_tlast;
  output wire [LANES-1:0] rx_tready;

  input wire [LANES-1:0] cfg_lane_mask;
  input wire [WD_W-1:0] cfg_wd_limit;

  output wire rx_open;
  output wire [TAG_W-1:0] rx_open_tag;
  output wire rx_region_open;
  output wire rx_t0;
  output wire [TAG_W-1:0] rx_t0_tag;

  output reg [LANES-1:0] rx_st_we;
  output wire [LANES*IDX_W-1:0] rx_st_addr;
  output wire [LANES*DATA_W-1:0] rx_st_data;
  output reg rx_st_bank;

  output reg [LANES-1:0] rx_hist_we;
  output wire [LANES*BIN_IDX_W-1:0] rx_hist_bin;
  output wire [LANES*BIN_W-1:0] rx_hist_inc;
  output reg rx_hist_set;

  output reg rx_stat_valid;
  output reg [TAG_W-1:0] rx_stat_tag;
  output reg [STAT_W-1:0] rx_stat;

  output reg [LANES-1:0] rx_ev_crc;
  output reg [LANES-1:0] rx_ev_regnum;
  output wire [LANES-1:0] rx_ev_discard;
  output reg rx_ev_watchdog;
  output reg [LANE_CNT_W-1:0] rx_ev_ch_drop;
  output reg [LANE_CNT_W-1:0] rx_ev_ne_drop;

  // REGION STATE
  reg                         region_open_q;
  reg  [           TAG_W-1:0] region_tag_q;
  reg  [           TAG_W-1:0] next_tag_q;
  reg  [           GAP_W-1:0] gap_q;
  reg                         interval_ok_q;
  reg  [            WD_W-1:0] wd_limit_q;
  reg  [            WD_W-1:0] wd_count_q;
  reg                         wd_hit_q;
  reg                         end_s1;  // cycle after T0

  wire                        region_end;
  wire                        timeout;
  wire                        watchdog_close;

  // REGION NUMBER
  wire                        ref_valid;
  wire                        settled_valid;
  wire [        REGNUM_W-1:0] settled_num;
  wire [        REGNUM_W-1:0] settled_exp;
  wire [        REGNUM_W-1:0] settled_hold;
  wire [  LANES*REGNUM_W-1:0] lane_ref_num;
  wire [  LANES*REGNUM_W-1:0] lane_exp_num;
  wire [   LANES*OPTIONS-1:0] lane_options;
  wire [OPTIONS*REGNUM_W-1:0] option_num;
  wire [  OPTIONS*ITEM_W-1:0] option_items;
  wire [        REGNUM_W-1:0] region_num;
  wire                        region_num_err;
  wire [           LANES-1:0] num_err_lanes;

  // LANES
  wire [           LANES-1:0] first;
  wire [           LANES-1:0] first_settled;
  wire [           LANES-1:0] first_settled_ref;  // R valid
  wire [           LANES-1:0] first_no_ref;  // without R
  wire [           LANES-1:0] done;
  wire [           LANES-1:0] done_ref;  // R valid
  wire [           LANES-1:0] done_no_ref;  // without R
  wire [           LANES-1:0] clean;
  wire [           LANES-1:0] frame_crc_err;
  wire [           LANES-1:0] frame_held;
  wire [           LANES-1:0] hdr_seen;
  wire [  LANES*REGNUM_W-1:0] hdr_num;
  wire [           LANES-1:0] hdr_exp;
  wire [           LANES-1:0] vouched;
  wire [           LANES-1:0] shown;
  wire [           LANES-1:0] aligned;
  wire [           LANES-1:0] lane_trailer_ok;  // copies of interval_ok_q
  wire [           LANES-1:0] lane_any_vouched;  // copies of any_vouched_q
  wire [           LANES-1:0] lane_all_shown;  // copies of all_shown_q
  wire [           LANES-1:0] cand_valid_s1;
  wire [    LANES*DATA_W-1:0] cand_data_s1;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      avp_lane_rx #(
        .WORD_W    (WORD_W),
        .DATA_W    (DATA_W),
        .REGNUM_W  (REGNUM_W),
        .BEHIND_MAX(BEHIND_MAX),
        .LOSS_MAX  (LOSS_MAX),
        .OPTIONS   (OPTIONS)
      ) u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ln_test_en          (rx_test_en),
        .ln_tdata            (rx_tdata[lane*WORD_W+:WORD_W]),
        .ln_tcrc             (rx_tcrc[lane*CRC_W+:CRC_W]),
        .ln_tvalid           (rx_tvalid[lane]),
        .ln_tlast            (rx_tlast[lane]),
        .ln_tready           (rx_tready[lane]),
        .ln_enable           (cfg_lane_mask[lane]),
        .ln_trailer_ok       (lane_trailer_ok[lane]),
        .ln_ref_valid        (ref_valid),
        .ln_ref_num          (lane_ref_num[lane*REGNUM_W+:REGNUM_W]),
        .ln_exp_num          (lane_exp_num[lane*REGNUM_W+:REGNUM_W]),
        .ln_settled_valid    (settled_valid),
        .ln_settled_num      (settled_num),
        .ln_settled_exp      (settled_exp),
        .ln_settled_hold     (settled_hold),
        .ln_option_num       (option_num),
        .ln_option_items     (option_items),
        .ln_option_pick      (lane_options[lane*OPTIONS+:OPTIONS]),
        .ln_region_end       (region_end),
        .ln_region_end_s1    (end_s1),
        .ln_watchdog_close   (watchdog_close),
        .ln_any_vouched      (lane_any_vouched[lane]),
        .ln_all_shown        (lane_all_shown[lane]),
        .ln_first            (first[lane]),
        .ln_first_settled_ref(first_settled_ref[lane]),
        .ln_first_no_ref     (first_no_ref[lane]),
        .ln_done             (done[lane]),
        .ln_done_ref         (done_ref[lane]),
        .ln_done_no_ref      (done_no_ref[lane]),
        .ln_clean            (clean[lane]),
        .ln_frame_crc_err    (frame_crc_err[lane]),
        .ln_frame_held       (frame_held[lane]),
        .ln_hdr_seen         (hdr_seen[lane]),
        .ln_hdr_num          (hdr_num[lane*REGNUM_W+:REGNUM_W]),
        .ln_hdr_exp          (hdr_exp[lane]),
        .ln_vouched          (vouched[lane]),
        .ln_shown            (shown[lane]),
        .ln_aligned          (aligned[lane]),
        .ln_cand_valid_s1    (cand_valid_s1[lane]),
        .ln_cand_data_s1     (cand_data_s1[lane*DATA_W+:DATA_W]),
        .ln_ev_discard       (rx_ev_discard[lane])
      );
    end
  endgenerate

  // OPEN AND COMPLETION
  wire            opening;
  wire            live;
  wire            live_settled;
  wire            complete;
  wire            wd_expired;
  wire [WD_W-1:0] wd_limit_in;

  // Outside an open region a lane is done only by delivering a frame or
  // holding a header, which opens the region too. So when every enabled lane
  // is done and one lane is enabled, the region is open or opening. A
  // deferred header opens no region.
  assign opening        = !region_open_q && |first;
  assign live           = region_open_q || opening;
  assign complete       = &(done | ~cfg_lane_mask) && (region_open_q || |cfg_lane_mask);

  // The region end takes the first words judged against R from registers.
  // They differ from first only in the cycle after T0, where interval_ok_q is
  // low, so R selected in that cycle stays off the T0 paths.
  assign first_settled  = settled_valid ? first_settled_ref : first_no_ref;
  assign live_settled   = region_open_q || |first_settled;

  // A limit of 0 acts as 1
  assign wd_limit_in    = (cfg_wd_limit == {WD_W{1'b0}}) ? {{(WD_W - 1) {1'b0}}, 1'b1} : cfg_wd_limit;
  assign wd_expired     = region_open_q ? wd_hit_q : (wd_limit_in == {{(WD_W - 1) {1'b0}}, 1'b1});

  assign watchdog_close = live_settled && wd_expired && interval_ok_q;
  assign timeout        = region_end && !complete;

  assign rx_open        = opening;
  assign rx_open_tag    = next_tag_q;
  assign rx_region_open = live;
  assign rx_t0          = region_end;
  assign rx_t0_tag      = region_open_q ? region_tag_q : next_tag_q;

  // REGION END
  // The valid of R is the last input of the region end, because the mask
  // compare of the region number stages makes it late. The completion and the
  // watchdog close are formed from the lanes' settled terms with R valid and
  // without R, and the valid selects between them.
  wire complete_ref;
  wire complete_no_ref;
  wire close_ref;
  wire close_no_ref;

  assign complete_ref    = &(done_ref | ~cfg_lane_mask) && (region_open_q || |cfg_lane_mask);
  assign complete_no_ref = &(done_no_ref | ~cfg_lane_mask) && (region_open_q || |cfg_lane_mask);
  assign close_ref       = (region_open_q || |first_settled_ref) && wd_expired && interval_ok_q;
  assign close_no_ref    = (region_open_q || |first_no_ref) && wd_expired && interval_ok_q;
  assign region_end      = settled_valid ? (complete_ref || close_ref) : (complete_no_ref || close_no_ref);

  // REGION AND WATCHDOG REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_open_q <= 1'b0;
      region_tag_q  <= {TAG_W{1'b0}};
      next_tag_q    <= {TAG_W{1'b0}};
      wd_limit_q    <= {WD_W{1'b0}};
      wd_count_q    <= {WD_W{1'b0}};
      wd_hit_q      <= 1'b0;
    end else begin
      region_open_q <= live && !region_end;

      if (opening) begin
        next_tag_q <= next_tag_q + 1'b1;
      end

      // The tag and watchdog are loaded in every cycle without an open region
      // and only read while one is open. Loading them on opening would put the
      // header number check of every lane in front of these registers.
      if (!region_open_q) begin
        region_tag_q <= next_tag_q;
        wd_limit_q   <= wd_limit_in;
        wd_count_q   <= {{(WD_W - 1) {1'b0}}, 1'b1};
        wd_hit_q     <= ({1'b0, wd_limit_in} <= WD_AHEAD);
      end else begin
        // The region will have been open wd_count_q + 2 cycles next cycle
        if (wd_count_q != {WD_W{1'b1}}) begin
          wd_count_q <= wd_count_q + 1'b1;
        end
        wd_hit_q <= wd_hit_q || ({1'b0, wd_count_q} + WD_AHEAD >= {1'b0, wd_limit_q});
      end
    end
  end

  // INTERVAL RULE
  // The settled judgement needs interval_ok_q low in the cycle after T0
  generate
    if (INTERVAL < 2) begin : g_interval_below_two
      avp_link_rx_needs_an_interval_of_two u_stop ();
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q         <= {GAP_W{1'b0}};
      interval_ok_q <= 1'b1;
    end else if (region_end) begin
      gap_q         <= {{(GAP_W - 1) {1'b0}}, 1'b1};
      interval_ok_q <= (INTERVAL <= 1);
    end else if (!interval_ok_q) begin
      gap_q         <= gap_q + 1'b1;
      interval_ok_q <= ({1'b0, gap_q} + {{GAP_W{1'b0}}, 1'b1} >= GAP_END);
    end
  end

  // Each lane reads its own copy of the interval flag. One flag for every
  // trailer, hold and alignment term was left with a fan-out of 55 and a slow
  // edge in synthesis, which put it at the head of the T0 vote path.
  wire interval_ok_next;

  assign interval_ok_next = region_end ? (INTERVAL <= 1) : ({1'b0, gap_q} + {{GAP_W{1'b0}}, 1'b1} >= GAP_END);

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_interval
      (* keep *)
      reg lane_ok_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_ok_q <= 1'b1;
        end else if (region_end || !lane_ok_q) begin
          lane_ok_q <= interval_ok_next;
        end
      end

      assign lane_trailer_ok[lane] = lane_ok_q;
    end
  endgenerate

  // FAR BEHIND DECISION
  // The lanes judge a far-behind header by what their flags showed two cycles
  // before. The flags still hold the closed region in the cycle after T0, so
  // the bits are cleared when loaded then, and the lanes ignore the bits of
  // the cycle after T0 themselves. Each lane reads its own copy, as for the
  // interval flag, because the bits enter every judgement term of the lane.
  wire any_vouched_next;
  wire all_shown_next;

  assign any_vouched_next = !end_s1 && |(vouched & cfg_lane_mask);
  assign all_shown_next   = !end_s1 && &(shown | ~cfg_lane_mask);

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_far
      (* keep *)
      reg any_vouched_q;
      (* keep *)
      reg all_shown_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          any_vouched_q <= 1'b0;
          all_shown_q   <= 1'b0;
        end else begin
          any_vouched_q <= any_vouched_next;
          all_shown_q   <= all_shown_next;
        end
      end

      assign lane_any_vouched[lane] = any_vouched_q;
      assign lane_all_shown[lane]   = all_shown_q;
    end
  endgenerate

  // REGION NUMBER STAGES
  avp_rx_regnum #(
    .LANES   (LANES),
    .REGNUM_W(REGNUM_W)
  ) u_regnum (
    .clk             (clk),
    .rst_n           (rst_n),
    .rn_test_en      (rx_test_en),
    .rn_region_end   (region_end),
    .rn_region_end_s1(end_s1),
    .rn_clean        (clean),
    .rn_frame_crc_err(frame_crc_err),
    .rn_frame_held   (frame_held),
    .rn_hdr_seen     (hdr_seen),
    .rn_hdr_num      (hdr_num),
    .rn_hdr_exp      (hdr_exp),
    .rn_lane_mask    (cfg_lane_mask),
    .rn_aligned      (aligned),
    .rn_ref_valid    (ref_valid),
    .rn_settled_valid(settled_valid),
    .rn_settled_num  (settled_num),
    .rn_settled_exp  (settled_exp),
    .rn_settled_hold (settled_hold),
    .rn_option_num   (option_num),
    .rn_lane_options (lane_options),
    .rn_lane_ref_num (lane_ref_num),
    .rn_lane_exp_num (lane_exp_num),
    .rn_option_items (option_items),
    .rn_num          (region_num),
    .rn_num_err      (region_num_err),
    .rn_err_lanes    (num_err_lanes)
  );

  // REGION FLAGS
  reg             end_timeout_q;
  reg [TAG_W-1:0] stat_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_timeout_q <= 1'b0;
      stat_tag_q    <= {TAG_W{1'b0}};
    end else if (region_end) begin
      end_timeout_q <= timeout;
      stat_tag_q    <= rx_t0_tag;
    end
  end

  reg             flag_crc_q;
  reg             flag_timeout_q;
  reg [LANES-1:0] end_crc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_crc_q     <= 1'b0;
      flag_timeout_q <= 1'b0;
      end_crc_q      <= {LANES{1'b0}};
    end else if (end_s1) begin
      flag_crc_q     <= |frame_crc_err;
      flag_timeout_q <= end_timeout_q;
      end_crc_q      <= frame_crc_err;
    end
  end

  // TRUNCATION
  // Candidates of the next region reach this stage two cycles after the last
  // word of the previous one, so one set of counters serves both.
  reg                       bank_s1;
  reg     [      CNT_W-1:0] ch_count_q;
  reg     [      CNT_W-1:0] ne_count_q;
  reg                       ch_trunc_q;
  reg                       ne_trunc_q;

  reg     [      LANES-1:0] is_ch;
  reg     [      LANES-1:0] is_ne;
  reg     [      LANES-1:0] keep_ch;
  reg     [      LANES-1:0] keep_ne;
  reg     [LANES*IDX_W-1:0] index;
  reg     [      CNT_W-1:0] ch_seen;
  reg     [      CNT_W-1:0] ne_seen;
  reg     [ LANE_CNT_W-1:0] ch_drop;
  reg     [ LANE_CNT_W-1:0] ne_drop;
  reg     [      CNT_W-1:0] ch_sum;
  reg     [      CNT_W-1:0] ne_sum;
  reg     [      CNT_W-1:0] ch_kept;
  reg     [      CNT_W-1:0] ne_kept;
  integer                   k;

  always @(*) begin
    ch_seen = ch_count_q;
    ne_seen = ne_count_q;
    ch_drop = {LANE_CNT_W{1'b0}};
    ne_drop = {LANE_CNT_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      is_ne[k]              = cand_valid_s1[k] && cand_data_s1[k*DATA_W+AVP_ID_LSB+AVP_ID_NEUTRAL_BIT];
      is_ch[k]              = cand_valid_s1[k] && !is_ne[k];
      keep_ch[k]            = is_ch[k] && (ch_seen < NCH_MAX);
      keep_ne[k]            = is_ne[k] && (ne_seen < NNE_MAX);
      index[k*IDX_W+:IDX_W] = is_ne[k] ? NE_BASE + ne_seen : ch_seen;
      ch_drop               = ch_drop + {{(LANE_CNT_W - 1) {1'b0}}, is_ch[k] && !keep_ch[k]};
      ne_drop               = ne_drop + {{(LANE_CNT_W - 1) {1'b0}}, is_ne[k] && !keep_ne[k]};
      ch_seen               = ch_seen + {{(CNT_W - 1) {1'b0}}, is_ch[k]};
      ne_seen               = ne_seen + {{(CNT_W - 1) {1'b0}}, is_ne[k]};
    end
    ch_sum  = ch_seen;
    ne_sum  = ne_seen;
    ch_kept = (ch_sum > NCH_MAX) ? NCH_MAX : ch_sum;
    ne_kept = (ne_sum > NNE_MAX) ? NNE_MAX : ne_sum;
  end

  reg [AVP_RST_NCH_W-1:0] stat_nch_q;
  reg [AVP_RST_NNE_W-1:0] stat_nne_q;
  reg                     stat_ch_trunc_q;
  reg                     stat_ne_trunc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s1          <= 1'b0;
      bank_s1         <= 1'b0;
      ch_count_q      <= {CNT_W{1'b0}};
      ne_count_q      <= {CNT_W{1'b0}};
      ch_trunc_q      <= 1'b0;
      ne_trunc_q      <= 1'b0;
      stat_nch_q      <= {AVP_RST_NCH_W{1'b0}};
      stat_nne_q      <= {AVP_RST_NNE_W{1'b0}};
      stat_ch_trunc_q <= 1'b0;
      stat_ne_trunc_q <= 1'b0;
    end else begin
      end_s1  <= region_end;
      bank_s1 <= rx_t0_tag[0];
      if (end_s1) begin
        ch_count_q      <= {CNT_W{1'b0}};
        ne_count_q      <= {CNT_W{1'b0}};
        ch_trunc_q      <= 1'b0;
        ne_trunc_q      <= 1'b0;
        stat_nch_q      <= ch_kept[AVP_RST_NCH_W-1:0];
        stat_nne_q      <= ne_kept[AVP_RST_NNE_W-1:0];
        stat_ch_trunc_q <= ch_trunc_q || (ch_sum > NCH_MAX);
        stat_ne_trunc_q <= ne_trunc_q || (ne_sum > NNE_MAX);
      end else begin
        ch_count_q <= ch_kept;
        ne_count_q <= ne_kept;
        ch_trunc_q <= ch_trunc_q || (ch_sum > NCH_MAX);
        ne_trunc_q <= ne_trunc_q || (ne_sum > NNE_MAX);
      end
    end
  end

  // STORE AND HISTOGRAM WRITES
  reg     [LANES*BIN_IDX_W-1:0] hist_bin;
  reg     [    LANES*BIN_W-1:0] hist_inc;
  reg     [      BIN_IDX_W-1:0] z0_coarse;
  reg     [       AVP_PT_W-1:0] pt;
  integer                       m;

  always @(*) begin
    for (m = 0; m < LANES; m = m + 1) begin
      z0_coarse                        = cand_data_s1[m*DATA_W+AVP_Z0_LSB+AVP_Z0_W-1-:BIN_IDX_W];
      pt                               = cand_data_s1[m*DATA_W+AVP_PT_LSB+:AVP_PT_W];
      hist_bin[m*BIN_IDX_W+:BIN_IDX_W] = z0_coarse + BIN_BIAS;
      hist_inc[m*BIN_W+:BIN_W]         = (pt > PT_SAT) ? PT_SAT[BIN_W-1:0] : pt[BIN_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_st_we      <= {LANES{1'b0}};
      rx_hist_we    <= {LANES{1'b0}};
      rx_st_bank    <= 1'b0;
      rx_hist_set   <= 1'b0;
      rx_ev_ch_drop <= {LANE_CNT_W{1'b0}};
      rx_ev_ne_drop <= {LANE_CNT_W{1'b0}};
    end else begin
      rx_st_we      <= keep_ch | keep_ne;
      rx_hist_we    <= keep_ch;
      rx_st_bank    <= bank_s1;
      rx_hist_set   <= bank_s1;
      rx_ev_ch_drop <= ch_drop;
      rx_ev_ne_drop <= ne_drop;
    end
  end

  // One clock gate per lane for its store and histogram operands, opened
  // by the candidate of the stage. The write enables qualify them downstream.
  // The gates have no reset, because the candidate valid is low in reset.
  genvar gate;
  generate
    for (gate = 0; gate < LANES; gate = gate + 1) begin : g_write
      reg  [    IDX_W-1:0] addr_q;
      reg  [   DATA_W-1:0] data_q;
      reg  [BIN_IDX_W-1:0] bin_q;
      reg  [    BIN_W-1:0] inc_q;
      wire                 write_gclk;

      // Lane write clock gate
      avp_clock_gate u_gate_write (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (cand_valid_s1[gate]),
        .test_en(rx_test_en),
        .gclk   (write_gclk)
      );

      // The address is reset so that it is known from the first cycle. The
      // store decodes it by selection on the write enable of the lane, and a
      // lane that does not write decodes to zero whatever its address.
      always @(posedge write_gclk or negedge rst_n) begin
        if (!rst_n) begin
          addr_q <= {IDX_W{1'b0}};
        end else if (cand_valid_s1[gate]) begin
          addr_q <= index[gate*IDX_W+:IDX_W];
        end
      end

      always @(posedge write_gclk) begin
        if (cand_valid_s1[gate]) begin
          data_q <= cand_data_s1[gate*DATA_W+:DATA_W];
          bin_q  <= hist_bin[gate*BIN_IDX_W+:BIN_IDX_W];
          inc_q  <= hist_inc[gate*BIN_W+:BIN_W];
        end
      end

      assign rx_st_addr[gate*IDX_W+:IDX_W]          = addr_q;
      assign rx_st_data[gate*DATA_W+:DATA_W]        = data_q;
      assign rx_hist_bin[gate*BIN_IDX_W+:BIN_IDX_W] = bin_q;
      assign rx_hist_inc[gate*BIN_W+:BIN_W]         = inc_q;
    end
  endgenerate

  // STATUS AT H
  // The per-region events of the counters go out with the status, so that
  // every counter of a region counts in one cycle.
  reg               end_s2;
  reg               end_s3;
  wire [STAT_W-1:0] stat_word;

  assign stat_word[AVP_RST_REGNUM+:REGNUM_W]   = region_num;
  assign stat_word[AVP_RST_NCH+:AVP_RST_NCH_W] = stat_nch_q;
  assign stat_word[AVP_RST_NNE+:AVP_RST_NNE_W] = stat_nne_q;
  assign stat_word[AVP_RST_CH_TRUNC]           = stat_ch_trunc_q;
  assign stat_word[AVP_RST_NE_TRUNC]           = stat_ne_trunc_q;
  assign stat_word[AVP_RST_CRC]                = flag_crc_q;
  assign stat_word[AVP_RST_REGNUM_ERR]         = region_num_err;
  assign stat_word[AVP_RST_TIMEOUT]            = flag_timeout_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s2         <= 1'b0;
      end_s3         <= 1'b0;
      rx_stat_valid  <= 1'b0;
      rx_stat_tag    <= {TAG_W{1'b0}};
      rx_stat        <= {STAT_W{1'b0}};
      rx_ev_crc      <= {LANES{1'b0}};
      rx_ev_regnum   <= {LANES{1'b0}};
      rx_ev_watchdog <= 1'b0;
    end else begin
      end_s2         <= end_s1;
      end_s3         <= end_s2;
      rx_stat_valid  <= end_s3;
      rx_ev_crc      <= end_s3 ? end_crc_q : {LANES{1'b0}};
      rx_ev_regnum   <= end_s3 ? num_err_lanes : {LANES{1'b0}};
      rx_ev_watchdog <= end_s3 && end_timeout_q;
      if (end_s3) begin
        rx_stat_tag <= stat_tag_q;
        rx_stat     <= stat_word;
      end
    end
  end

endmodule
