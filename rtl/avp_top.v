// Avens-PUPPI top level
module avp_top (
  clk,
  rst_n,
  s0_axis_tdata,
  s0_axis_tvalid,
  s0_axis_tready,
  s0_axis_tlast,
  s1_axis_tdata,
  s1_axis_tvalid,
  s1_axis_tready,
  s1_axis_tlast,
  s2_axis_tdata,
  s2_axis_tvalid,
  s2_axis_tready,
  s2_axis_tlast,
  s3_axis_tdata,
  s3_axis_tvalid,
  s3_axis_tready,
  s3_axis_tlast,
  s4_axis_tdata,
  s4_axis_tvalid,
  s4_axis_tready,
  s4_axis_tlast,
  s5_axis_tdata,
  s5_axis_tvalid,
  s5_axis_tready,
  s5_axis_tlast,
  m0_axis_tdata,
  m0_axis_tvalid,
  m0_axis_tready,
  m0_axis_tlast,
  m1_axis_tdata,
  m1_axis_tvalid,
  m1_axis_tready,
  m1_axis_tlast,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_pstrb,
  apb_pprot,
  apb_prdata,
  apb_pready,
  apb_pslverr
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"
  `include "avp_rec.vh"
  `include "avp_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [AVP_WORD_W-1:0] s0_axis_tdata;
  input wire s0_axis_tvalid;
  output wire s0_axis_tready;
  input wire s0_axis_tlast;
  input wire [AVP_WORD_W-1:0] s1_axis_tdata;
  input wire s1_axis_tvalid;
  output wire s1_axis_tready;
  input wire s1_axis_tlast;
  input wire [AVP_WORD_W-1:0] s2_axis_tdata;
  input wire s2_axis_tvalid;
  output wire s2_axis_tready;
  input wire s2_axis_tlast;
  input wire [AVP_WORD_W-1:0] s3_axis_tdata;
  input wire s3_axis_tvalid;
  output wire s3_axis_tready;
  input wire s3_axis_tlast;
  input wire [AVP_WORD_W-1:0] s4_axis_tdata;
  input wire s4_axis_tvalid;
  output wire s4_axis_tready;
  input wire s4_axis_tlast;
  input wire [AVP_WORD_W-1:0] s5_axis_tdata;
  input wire s5_axis_tvalid;
  output wire s5_axis_tready;
  input wire s5_axis_tlast;
  output wire [AVP_WORD_W-1:0] m0_axis_tdata;
  output wire m0_axis_tvalid;
  input wire m0_axis_tready;
  output wire m0_axis_tlast;
  output wire [AVP_WORD_W-1:0] m1_axis_tdata;
  output wire m1_axis_tvalid;
  input wire m1_axis_tready;
  output wire m1_axis_tlast;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [AVP_APB_ADDR_W-1:0] apb_paddr;
  input wire [AVP_APB_DATA_W-1:0] apb_pwdata;
  input wire [AVP_APB_STRB_W-1:0] apb_pstrb;
  input wire [AVP_APB_PROT_W-1:0] apb_pprot;
  output wire [AVP_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  localparam integer LANES = AVP_LANES;
  localparam integer OLANES = AVP_OUT_LANES;
  localparam integer WORD = AVP_WORD_W;
  localparam integer DATA = AVP_DATA_W;
  localparam integer TAG = AVP_TAG_W;
  localparam integer TAGS = AVP_TAGS;
  localparam integer REC = AVP_REC_W;
  localparam integer STAT = AVP_RST_W;
  localparam integer ROWS = AVP_ROWS;
  localparam integer COLS = AVP_COLS;
  localparam integer IDX = AVP_IDX_W;
  localparam integer SUM = AVP_SUM_W;
  localparam integer ALPHA = AVP_ALPHA_W;
  localparam integer PT2 = AVP_PT2_W;
  localparam integer IVAR = AVP_IVAR_W;
  localparam integer ZONES = AVP_ZONES;
  localparam integer ZONE_W = AVP_ZONE_W;

  // RESET
  wire sys_rst_n;

  avp_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(sys_rst_n)
  );

  // No scan chain in this release, so the clock gates never bypass their enable
  wire dft_test_en;

  assign dft_test_en = 1'b0;

  // LANE BUSES
  wire [ LANES*WORD-1:0] s_tdata;
  wire [      LANES-1:0] s_tvalid;
  wire [      LANES-1:0] s_tready;
  wire [      LANES-1:0] s_tlast;
  wire [OLANES*WORD-1:0] pk_tdata;
  wire [     OLANES-1:0] pk_tvalid;
  wire [     OLANES-1:0] pk_tready;
  wire [     OLANES-1:0] pk_tlast;

  assign s_tdata = {s5_axis_tdata, s4_axis_tdata, s3_axis_tdata, s2_axis_tdata, s1_axis_tdata, s0_axis_tdata};
  assign s_tvalid = {s5_axis_tvalid, s4_axis_tvalid, s3_axis_tvalid, s2_axis_tvalid, s1_axis_tvalid, s0_axis_tvalid};
  assign s_tlast = {s5_axis_tlast, s4_axis_tlast, s3_axis_tlast, s2_axis_tlast, s1_axis_tlast, s0_axis_tlast};
  assign s0_axis_tready = s_tready[0];
  assign s1_axis_tready = s_tready[1];
  assign s2_axis_tready = s_tready[2];
  assign s3_axis_tready = s_tready[3];
  assign s4_axis_tready = s_tready[4];
  assign s5_axis_tready = s_tready[5];

  assign m0_axis_tdata = pk_tdata[0+:WORD];
  assign m1_axis_tdata = pk_tdata[WORD+:WORD];
  assign m0_axis_tvalid = pk_tvalid[0];
  assign m1_axis_tvalid = pk_tvalid[1];
  assign m0_axis_tlast = pk_tlast[0];
  assign m1_axis_tlast = pk_tlast[1];
  assign pk_tready = {m1_axis_tready, m0_axis_tready};

  // CONFIGURATION
  wire [           TAGS*REC-1:0] cfg_rec_flat;
  wire [              LANES-1:0] cfg_lane_mask;
  wire [        AVP_LIMIT_W-1:0] cfg_wd_limit;
  wire [        AVP_LIMIT_W-1:0] cfg_bp_limit;
  wire                           cfg_cdf_we;
  wire                           cfg_cdf_re;
  wire                           cfg_cdf_bank;
  wire [      AVP_CDF_IDX_W-1:0] cfg_cdf_addr;
  wire [          AVP_WGT_W-1:0] cfg_cdf_wdata;
  wire [          AVP_WGT_W-1:0] wt_cdf_rdata;
  wire                           wt_cdf_rvalid;
  wire [      AVP_CNT_IDX_W-1:0] cfg_cnt_idx;
  wire                           cfg_cnt_clr;
  wire [      AVP_CNT_IDX_W-1:0] cfg_cnt_clr_idx;
  wire [     AVP_APB_DATA_W-1:0] mon_cnt_rdata;
  wire [     AVP_APB_DATA_W-1:0] mon_last_occ;
  wire                           cfg_reserved;

  // MEDIAN READBACK AND EVENTS
  wire [        ZONES*ALPHA-1:0] median_rd_mean;
  wire [         ZONES*IVAR-1:0] median_rd_ivar;
  wire [              ZONES-1:0] median_rd_fall;
  wire [   ZONES*AVP_PE_N_W-1:0] median_rd_count;
  wire                           median_ev_v;
  wire [     AVP_CNT_FALL_W-1:0] median_ev_fall;

  // RECEIVER
  wire                           rx_open;
  wire [                TAG-1:0] rx_open_tag;
  wire                           rx_region_open;
  wire                           rx_t0;
  wire [                TAG-1:0] rx_t0_tag;
  wire [              LANES-1:0] rx_st_we;
  wire [          LANES*IDX-1:0] rx_st_addr;
  wire [         LANES*DATA-1:0] rx_st_data;
  wire                           rx_st_bank;
  wire [              LANES-1:0] rx_hist_we;
  wire [LANES*AVP_BIN_IDX_W-1:0] rx_hist_bin;
  wire [    LANES*AVP_BIN_W-1:0] rx_hist_inc;
  wire                           rx_hist_set;
  wire                           rx_stat_valid;
  wire [                TAG-1:0] rx_stat_tag;
  wire [               STAT-1:0] rx_stat;
  wire [              LANES-1:0] rx_ev_crc;
  wire [              LANES-1:0] rx_ev_regnum;
  wire [              LANES-1:0] rx_ev_discard;
  wire                           rx_ev_watchdog;
  wire [     AVP_LANE_CNT_W-1:0] rx_ev_ch_drop;
  wire [     AVP_LANE_CNT_W-1:0] rx_ev_ne_drop;

  // SEQUENCER
  wire [          TAGS*STAT-1:0] sq_stat_flat;
  wire                           sq_vtx_v;
  wire [                TAG-1:0] sq_vtx_tag;
  wire                           sq_cls_v;
  wire [                TAG-1:0] sq_cls_tag;
  wire                           sq_bc_v;
  wire [                TAG-1:0] sq_bc_tag;
  wire                           sq_acc_v;
  wire [                TAG-1:0] sq_acc_tag;
  wire                           sq_alpha_v;
  wire [                TAG-1:0] sq_alpha_tag;
  wire                           sq_fold_v;
  wire [                TAG-1:0] sq_fold_tag;
  wire                           sq_walpha_v;
  wire [                TAG-1:0] sq_walpha_tag;
  wire                           sq_sort_v;
  wire [                TAG-1:0] sq_sort_tag;
  wire                           sq_drain_v;
  wire [                TAG-1:0] sq_drain_tag;
  wire                           sq_outrd_v;
  wire [                TAG-1:0] sq_outrd_tag;

  // VERTEX, STORE, CLASSIFIER
  wire                           vx_valid;
  wire [                TAG-1:0] vx_tag;
  wire [      AVP_BIN_IDX_W-1:0] vx_bin;
  wire                           cs_rd_en;
  wire                           cs_rd_bank;
  wire [      AVP_CH_BEAT_W-1:0] cs_rd_beat;
  wire [          COLS*DATA-1:0] cs_rd_data;
  wire                           ns_rd_en;
  wire                           ns_rd_bank;
  wire [      AVP_NE_BEAT_W-1:0] ns_rd_beat;
  wire [          COLS*DATA-1:0] ns_rd_data;
  wire                           cl_valid;
  wire [                TAG-1:0] cl_tag;
  wire [      AVP_CH_BEAT_W-1:0] cl_beat;
  wire [          COLS*DATA-1:0] cl_word;
  wire [               COLS-1:0] cl_kept;
  wire [               COLS-1:0] cl_pv;
  wire [               COLS-1:0] cl_pu;
  wire [               COLS-1:0] cl_pass;

  // SCHEDULER
  wire                           bc_beat_v;
  wire [                TAG-1:0] bc_tag;
  wire [        AVP_GROUP_W-1:0] bc_group;
  wire [         AVP_BEAT_W-1:0] bc_beat;
  wire                           bc_first;
  wire                           bc_last;
  wire [               ROWS-1:0] bc_row_v;
  wire [     ROWS*AVP_ETA_W-1:0] bc_row_eta;
  wire [     ROWS*AVP_PHI_W-1:0] bc_row_phi;
  wire [ ROWS*AVP_ETA_BIN_W-1:0] bc_row_ebin;
  wire [ ROWS*AVP_PHI_BIN_W-1:0] bc_row_pbin;
  wire [           ROWS*IDX-1:0] bc_row_idx;
  wire [               COLS-1:0] bc_col_v;
  wire [     COLS*AVP_ETA_W-1:0] bc_col_eta;
  wire [     COLS*AVP_PHI_W-1:0] bc_col_phi;
  wire [ COLS*AVP_ETA_BIN_W-1:0] bc_col_ebin;
  wire [ COLS*AVP_PHI_BIN_W-1:0] bc_col_pbin;
  wire [           COLS*IDX-1:0] bc_col_idx;
  wire [           COLS*PT2-1:0] bc_col_pt2;
  wire [        AVP_CONE2_W-1:0] bc_cone2;
  wire [        AVP_CONE2_W-1:0] bc_floor2;
  wire                           bc_slot_v;
  wire [                TAG-1:0] bc_slot_tag;
  wire [  OLANES*AVP_KIND_W-1:0] bc_slot_kind;
  wire [        OLANES*DATA-1:0] bc_slot_word;
  wire [         OLANES*IDX-1:0] bc_slot_idx;
  wire [        AVP_CHG_N_W-1:0] bc_chg_n;
  wire [                TAG-1:0] bc_chg_tag;
  wire [          COLS*DATA-1:0] bc_chg_word;
  wire [           COLS*IDX-1:0] bc_chg_idx;
  wire                           bc_info_v;
  wire [                TAG-1:0] bc_info_tag;
  wire [        AVP_NBR_N_W-1:0] bc_nbr_n;
  wire [        AVP_NBR_N_W-1:0] bc_pv_n;
  wire [       AVP_SLOT_N_W-1:0] bc_slot_n;
  wire                           bc_capped;

  // POWER
  wire [               ROWS-1:0] pw_row_en;
  wire                           pw_array_en;
  wire [      AVP_ENG_INC_W-1:0] pw_eng_inc;
  wire                           pw_arr_inc;

  // ARRAY, ACCUMULATORS, WEIGHTS
  wire                           ar_v;
  wire [                TAG-1:0] ar_tag;
  wire [        AVP_GROUP_W-1:0] ar_group;
  wire                           ar_first;
  wire                           ar_last;
  wire [           ROWS*SUM-1:0] ar_row_sum;
  wire [               ROWS-1:0] ar_row_incone;
  wire                           al_v;
  wire [                TAG-1:0] al_tag;
  wire [         AVP_PAIR_W-1:0] al_pair;
  wire [        AVP_GROUP_W-1:0] al_group;
  wire [       OLANES*ALPHA-1:0] al_alpha;
  wire [             OLANES-1:0] al_incone;
  wire                           ad_v;
  wire [                TAG-1:0] ad_tag;
  wire [       OLANES*ALPHA-1:0] ad_alpha;
  wire [             OLANES-1:0] ad_incone;
  wire [  OLANES*AVP_KIND_W-1:0] ad_kind;
  wire [        OLANES*DATA-1:0] ad_word;
  wire [         OLANES*IDX-1:0] ad_idx;
  wire                           wt_v;
  wire [                TAG-1:0] wt_tag;
  wire [             OLANES-1:0] wt_keep;
  wire [    OLANES*AVP_PT_W-1:0] wt_key;
  wire [         OLANES*IDX-1:0] wt_idx;
  wire [        OLANES*DATA-1:0] wt_word;

  // PILEUP SAMPLES, ESTIMATOR AND MEDIAN
  wire                           ps_v;
  wire [                TAG-1:0] ps_tag;
  wire [             OLANES-1:0] ps_take;
  wire [       OLANES*ALPHA-1:0] ps_alpha;
  wire [      OLANES*ZONE_W-1:0] ps_zone;
  wire                           pe_run;
  wire [        ZONES*ALPHA-1:0] pe_mean;
  wire [         ZONES*IVAR-1:0] pe_ivar;
  wire [        ZONES*ALPHA-1:0] pe_rd_mean;
  wire [         ZONES*IVAR-1:0] pe_rd_ivar;
  wire                           md_run;
  wire [        ZONES*ALPHA-1:0] md_mean;
  wire [         ZONES*IVAR-1:0] md_ivar;

  // SORTER, PACKER
  wire                           so_dr_v;
  wire [                TAG-1:0] so_dr_tag;
  wire [   AVP_DRAIN_PAIR_W-1:0] so_dr_pair;
  wire                           so_dr_v0;
  wire                           so_dr_v1;
  wire [               DATA-1:0] so_dr_word0;
  wire [               DATA-1:0] so_dr_word1;
  wire [     AVP_SORT_CNT_W-1:0] so_dr_count;
  wire [         AVP_PASS_W-1:0] so_dr_pass;
  wire [             OLANES-1:0] pk_ev_drop;
  wire [             OLANES-1:0] pk_ev_lost;
  wire [             OLANES-1:0] pk_ev_bp;
  wire [             OLANES-1:0] pk_bp_flag;

  // RESERVED PILEUP MODE
  // Counter 30 takes the mode from the record of the region whose status the monitor takes.
  wire [   AVP_REC_PUMODE_W-1:0] rx_stat_pumode = cfg_rec_flat[rx_stat_tag*REC+AVP_REC_PUMODE+:AVP_REC_PUMODE_W];

  assign cfg_reserved = rx_stat_pumode == AVP_PUMODE_RESERVED;

  // UNITS
  avp_config u_config (
    .clk            (clk),
    .rst_n          (sys_rst_n),
    .cfg_test_en    (dft_test_en),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_pprot      (apb_pprot),
    .apb_prdata     (apb_prdata),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .rx_open        (rx_open),
    .rx_open_tag    (rx_open_tag),
    .rx_region_open (rx_region_open),
    .rx_t0          (rx_t0),
    .rx_t0_tag      (rx_t0_tag),
    .sq_drain_v     (sq_drain_v),
    .sq_drain_tag   (sq_drain_tag),
    .cfg_rec_flat   (cfg_rec_flat),
    .cfg_lane_mask  (cfg_lane_mask),
    .cfg_wd_limit   (cfg_wd_limit),
    .cfg_bp_limit   (cfg_bp_limit),
    .cfg_cdf_we     (cfg_cdf_we),
    .cfg_cdf_re     (cfg_cdf_re),
    .cfg_cdf_bank   (cfg_cdf_bank),
    .cfg_cdf_addr   (cfg_cdf_addr),
    .cfg_cdf_wdata  (cfg_cdf_wdata),
    .wt_cdf_rdata   (wt_cdf_rdata),
    .wt_cdf_rvalid  (wt_cdf_rvalid),
    .pk_ev_lost     (pk_ev_lost),
    .pk_bp_flag     (pk_bp_flag),
    .mon_last_occ   (mon_last_occ),
    .pe_rd_mean     (pe_rd_mean),
    .pe_rd_ivar     (pe_rd_ivar),
    .md_rd_mean     (median_rd_mean),
    .md_rd_ivar     (median_rd_ivar),
    .md_rd_fall     (median_rd_fall),
    .md_rd_count    (median_rd_count),
    .cfg_cnt_idx    (cfg_cnt_idx),
    .mon_cnt_rdata  (mon_cnt_rdata),
    .cfg_cnt_clr    (cfg_cnt_clr),
    .cfg_cnt_clr_idx(cfg_cnt_clr_idx)
  );

  avp_link_rx_front u_link_rx_front (
    .clk           (clk),
    .rst_n         (sys_rst_n),
    .rx_test_en    (dft_test_en),
    .s_tdata       (s_tdata),
    .s_tvalid      (s_tvalid),
    .s_tlast       (s_tlast),
    .s_tready      (s_tready),
    .cfg_lane_mask (cfg_lane_mask),
    .cfg_wd_limit  (cfg_wd_limit),
    .rx_open       (rx_open),
    .rx_open_tag   (rx_open_tag),
    .rx_region_open(rx_region_open),
    .rx_t0         (rx_t0),
    .rx_t0_tag     (rx_t0_tag),
    .rx_st_we      (rx_st_we),
    .rx_st_addr    (rx_st_addr),
    .rx_st_data    (rx_st_data),
    .rx_st_bank    (rx_st_bank),
    .rx_hist_we    (rx_hist_we),
    .rx_hist_bin   (rx_hist_bin),
    .rx_hist_inc   (rx_hist_inc),
    .rx_hist_set   (rx_hist_set),
    .rx_stat_valid (rx_stat_valid),
    .rx_stat_tag   (rx_stat_tag),
    .rx_stat       (rx_stat),
    .rx_ev_crc     (rx_ev_crc),
    .rx_ev_regnum  (rx_ev_regnum),
    .rx_ev_discard (rx_ev_discard),
    .rx_ev_watchdog(rx_ev_watchdog),
    .rx_ev_ch_drop (rx_ev_ch_drop),
    .rx_ev_ne_drop (rx_ev_ne_drop)
  );

  avp_seq u_seq (
    .clk          (clk),
    .rst_n        (sys_rst_n),
    .sq_test_en   (dft_test_en),
    .rx_stat_valid(rx_stat_valid),
    .rx_stat_tag  (rx_stat_tag),
    .rx_stat      (rx_stat),
    .sq_stat_flat (sq_stat_flat),
    .sq_vtx_v     (sq_vtx_v),
    .sq_vtx_tag   (sq_vtx_tag),
    .sq_cls_v     (sq_cls_v),
    .sq_cls_tag   (sq_cls_tag),
    .sq_bc_v      (sq_bc_v),
    .sq_bc_tag    (sq_bc_tag),
    .sq_acc_v     (sq_acc_v),
    .sq_acc_tag   (sq_acc_tag),
    .sq_alpha_v   (sq_alpha_v),
    .sq_alpha_tag (sq_alpha_tag),
    .sq_fold_v    (sq_fold_v),
    .sq_fold_tag  (sq_fold_tag),
    .sq_walpha_v  (sq_walpha_v),
    .sq_walpha_tag(sq_walpha_tag),
    .sq_sort_v    (sq_sort_v),
    .sq_sort_tag  (sq_sort_tag),
    .sq_drain_v   (sq_drain_v),
    .sq_drain_tag (sq_drain_tag),
    .sq_outrd_v   (sq_outrd_v),
    .sq_outrd_tag (sq_outrd_tag)
  );

  avp_vertex u_vertex (
    .clk        (clk),
    .rst_n      (sys_rst_n),
    .vx_test_en (dft_test_en),
    .rx_hist_we (rx_hist_we),
    .rx_hist_bin(rx_hist_bin),
    .rx_hist_inc(rx_hist_inc),
    .rx_hist_set(rx_hist_set),
    .sq_vtx_v   (sq_vtx_v),
    .sq_vtx_tag (sq_vtx_tag),
    .vx_valid   (vx_valid),
    .vx_tag     (vx_tag),
    .vx_bin     (vx_bin)
  );

  avp_event_store u_event_store (
    .clk       (clk),
    .rst_n     (sys_rst_n),
    .st_test_en(dft_test_en),
    .rx_st_we  (rx_st_we),
    .rx_st_addr(rx_st_addr),
    .rx_st_data(rx_st_data),
    .rx_st_bank(rx_st_bank),
    .cs_rd_en  (cs_rd_en),
    .cs_rd_bank(cs_rd_bank),
    .cs_rd_beat(cs_rd_beat),
    .cs_rd_data(cs_rd_data),
    .ns_rd_en  (ns_rd_en),
    .ns_rd_bank(ns_rd_bank),
    .ns_rd_beat(ns_rd_beat),
    .ns_rd_data(ns_rd_data)
  );

  avp_classify u_classify (
    .clk         (clk),
    .rst_n       (sys_rst_n),
    .cl_test_en  (dft_test_en),
    .sq_cls_v    (sq_cls_v),
    .sq_cls_tag  (sq_cls_tag),
    .cfg_rec_flat(cfg_rec_flat),
    .sq_stat_flat(sq_stat_flat),
    .vx_valid    (vx_valid),
    .vx_tag      (vx_tag),
    .vx_bin      (vx_bin),
    .cs_rd_en    (cs_rd_en),
    .cs_rd_bank  (cs_rd_bank),
    .cs_rd_beat  (cs_rd_beat),
    .cs_rd_data  (cs_rd_data),
    .cl_valid    (cl_valid),
    .cl_tag      (cl_tag),
    .cl_beat     (cl_beat),
    .cl_word     (cl_word),
    .cl_kept     (cl_kept),
    .cl_pv       (cl_pv),
    .cl_pu       (cl_pu),
    .cl_pass     (cl_pass)
  );

  avp_bcast u_bcast (
    .clk         (clk),
    .rst_n       (sys_rst_n),
    .bc_test_en  (dft_test_en),
    .cfg_rec_flat(cfg_rec_flat),
    .sq_stat_flat(sq_stat_flat),
    .sq_cls_v    (sq_cls_v),
    .sq_cls_tag  (sq_cls_tag),
    .sq_bc_v     (sq_bc_v),
    .sq_bc_tag   (sq_bc_tag),
    .sq_alpha_v  (sq_alpha_v),
    .sq_alpha_tag(sq_alpha_tag),
    .ns_rd_en    (ns_rd_en),
    .ns_rd_bank  (ns_rd_bank),
    .ns_rd_beat  (ns_rd_beat),
    .ns_rd_data  (ns_rd_data),
    .cl_valid    (cl_valid),
    .cl_tag      (cl_tag),
    .cl_beat     (cl_beat),
    .cl_word     (cl_word),
    .cl_kept     (cl_kept),
    .cl_pv       (cl_pv),
    .cl_pu       (cl_pu),
    .cl_pass     (cl_pass),
    .bc_beat_v   (bc_beat_v),
    .bc_tag      (bc_tag),
    .bc_group    (bc_group),
    .bc_beat     (bc_beat),
    .bc_first    (bc_first),
    .bc_last     (bc_last),
    .bc_row_v    (bc_row_v),
    .bc_row_eta  (bc_row_eta),
    .bc_row_phi  (bc_row_phi),
    .bc_row_ebin (bc_row_ebin),
    .bc_row_pbin (bc_row_pbin),
    .bc_row_idx  (bc_row_idx),
    .bc_col_v    (bc_col_v),
    .bc_col_eta  (bc_col_eta),
    .bc_col_phi  (bc_col_phi),
    .bc_col_ebin (bc_col_ebin),
    .bc_col_pbin (bc_col_pbin),
    .bc_col_idx  (bc_col_idx),
    .bc_col_pt2  (bc_col_pt2),
    .bc_cone2    (bc_cone2),
    .bc_floor2   (bc_floor2),
    .bc_slot_v   (bc_slot_v),
    .bc_slot_tag (bc_slot_tag),
    .bc_slot_kind(bc_slot_kind),
    .bc_slot_word(bc_slot_word),
    .bc_slot_idx (bc_slot_idx),
    .bc_chg_n    (bc_chg_n),
    .bc_chg_tag  (bc_chg_tag),
    .bc_chg_word (bc_chg_word),
    .bc_chg_idx  (bc_chg_idx),
    .bc_info_v   (bc_info_v),
    .bc_info_tag (bc_info_tag),
    .bc_nbr_n    (bc_nbr_n),
    .bc_pv_n     (bc_pv_n),
    .bc_slot_n   (bc_slot_n),
    .bc_capped   (bc_capped)
  );

  avp_power u_power (
    .bc_beat_v  (bc_beat_v),
    .bc_row_v   (bc_row_v),
    .bc_col_v   (bc_col_v),
    .pw_row_en  (pw_row_en),
    .pw_array_en(pw_array_en),
    .pw_eng_inc (pw_eng_inc),
    .pw_arr_inc (pw_arr_inc)
  );

  avp_pair_array u_pair_array (
    .clk          (clk),
    .rst_n        (sys_rst_n),
    .ar_test_en   (dft_test_en),
    .bc_beat_v    (bc_beat_v),
    .bc_tag       (bc_tag),
    .bc_group     (bc_group),
    .bc_beat      (bc_beat),
    .bc_first     (bc_first),
    .bc_last      (bc_last),
    .bc_row_v     (bc_row_v),
    .bc_row_eta   (bc_row_eta),
    .bc_row_phi   (bc_row_phi),
    .bc_row_ebin  (bc_row_ebin),
    .bc_row_pbin  (bc_row_pbin),
    .bc_row_idx   (bc_row_idx),
    .bc_col_v     (bc_col_v),
    .bc_col_eta   (bc_col_eta),
    .bc_col_phi   (bc_col_phi),
    .bc_col_ebin  (bc_col_ebin),
    .bc_col_pbin  (bc_col_pbin),
    .bc_col_idx   (bc_col_idx),
    .bc_col_pt2   (bc_col_pt2),
    .bc_cone2     (bc_cone2),
    .bc_floor2    (bc_floor2),
    .pw_row_en    (pw_row_en),
    .pw_array_en  (pw_array_en),
    .ar_v         (ar_v),
    .ar_tag       (ar_tag),
    .ar_group     (ar_group),
    .ar_first     (ar_first),
    .ar_last      (ar_last),
    .ar_row_sum   (ar_row_sum),
    .ar_row_incone(ar_row_incone)
  );

  avp_accum_log u_accum_log (
    .clk          (clk),
    .rst_n        (sys_rst_n),
    .al_test_en   (dft_test_en),
    .sq_acc_v     (sq_acc_v),
    .sq_acc_tag   (sq_acc_tag),
    .ar_v         (ar_v),
    .ar_tag       (ar_tag),
    .ar_group     (ar_group),
    .ar_first     (ar_first),
    .ar_last      (ar_last),
    .ar_row_sum   (ar_row_sum),
    .ar_row_incone(ar_row_incone),
    .al_v         (al_v),
    .al_tag       (al_tag),
    .al_pair      (al_pair),
    .al_group     (al_group),
    .al_alpha     (al_alpha),
    .al_incone    (al_incone)
  );

  avp_alpha_dly u_alpha_dly (
    .clk          (clk),
    .rst_n        (sys_rst_n),
    .ad_test_en   (dft_test_en),
    .al_v         (al_v),
    .al_tag       (al_tag),
    .al_group     (al_group),
    .al_pair      (al_pair),
    .al_alpha     (al_alpha),
    .al_incone    (al_incone),
    .bc_slot_v    (bc_slot_v),
    .bc_slot_tag  (bc_slot_tag),
    .bc_slot_kind (bc_slot_kind),
    .bc_slot_word (bc_slot_word),
    .bc_slot_idx  (bc_slot_idx),
    .sq_walpha_v  (sq_walpha_v),
    .sq_walpha_tag(sq_walpha_tag),
    .ad_v         (ad_v),
    .ad_tag       (ad_tag),
    .ad_alpha     (ad_alpha),
    .ad_incone    (ad_incone),
    .ad_kind      (ad_kind),
    .ad_word      (ad_word),
    .ad_idx       (ad_idx)
  );

  avp_pu_sample u_pu_sample (
    .clk         (clk),
    .rst_n       (sys_rst_n),
    .ps_test_en  (dft_test_en),
    .al_v        (al_v),
    .al_tag      (al_tag),
    .al_alpha    (al_alpha),
    .al_incone   (al_incone),
    .bc_slot_kind(bc_slot_kind),
    .bc_slot_word(bc_slot_word),
    .cfg_rec_flat(cfg_rec_flat),
    .ps_v        (ps_v),
    .ps_tag      (ps_tag),
    .ps_take     (ps_take),
    .ps_alpha    (ps_alpha),
    .ps_zone     (ps_zone)
  );

  avp_median u_median (
    .clk         (clk),
    .rst_n       (sys_rst_n),
    .md_test_en  (dft_test_en),
    .sq_alpha_v  (sq_alpha_v),
    .sq_alpha_tag(sq_alpha_tag),
    .cfg_rec_flat(cfg_rec_flat),
    .sq_stat_flat(sq_stat_flat),
    .ps_v        (ps_v),
    .ps_tag      (ps_tag),
    .ps_take     (ps_take),
    .ps_alpha    (ps_alpha),
    .ps_zone     (ps_zone),
    .md_run      (md_run),
    .md_mean     (md_mean),
    .md_ivar     (md_ivar),
    .md_rd_mean  (median_rd_mean),
    .md_rd_ivar  (median_rd_ivar),
    .md_rd_fall  (median_rd_fall),
    .md_rd_count (median_rd_count),
    .md_ev_v     (median_ev_v),
    .md_ev_fall  (median_ev_fall)
  );

  avp_weight u_weight (
    .clk          (clk),
    .rst_n        (sys_rst_n),
    .wt_test_en   (dft_test_en),
    .cfg_rec_flat (cfg_rec_flat),
    .ad_v         (ad_v),
    .ad_tag       (ad_tag),
    .ad_alpha     (ad_alpha),
    .ad_incone    (ad_incone),
    .ad_kind      (ad_kind),
    .ad_word      (ad_word),
    .ad_idx       (ad_idx),
    .cfg_cdf_we   (cfg_cdf_we),
    .cfg_cdf_re   (cfg_cdf_re),
    .cfg_cdf_bank (cfg_cdf_bank),
    .cfg_cdf_addr (cfg_cdf_addr),
    .cfg_cdf_wdata(cfg_cdf_wdata),
    .wt_cdf_rdata (wt_cdf_rdata),
    .wt_cdf_rvalid(wt_cdf_rvalid),
    .wt_v         (wt_v),
    .wt_tag       (wt_tag),
    .wt_keep      (wt_keep),
    .wt_key       (wt_key),
    .wt_idx       (wt_idx),
    .wt_word      (wt_word),
    .pe_run       (pe_run),
    .pe_mean      (pe_mean),
    .pe_ivar      (pe_ivar),
    .md_run       (md_run),
    .md_mean      (md_mean),
    .md_ivar      (md_ivar)
  );

  avp_pu_estimator u_pu_estimator (
    .clk          (clk),
    .rst_n        (sys_rst_n),
    .pe_test_en   (dft_test_en),
    .sq_alpha_v   (sq_alpha_v),
    .sq_alpha_tag (sq_alpha_tag),
    .sq_fold_v    (sq_fold_v),
    .sq_fold_tag  (sq_fold_tag),
    .sq_walpha_v  (sq_walpha_v),
    .sq_walpha_tag(sq_walpha_tag),
    .cfg_rec_flat (cfg_rec_flat),
    .sq_stat_flat (sq_stat_flat),
    .ps_v         (ps_v),
    .ps_tag       (ps_tag),
    .ps_take      (ps_take),
    .ps_alpha     (ps_alpha),
    .ps_zone      (ps_zone),
    .pe_run       (pe_run),
    .pe_mean      (pe_mean),
    .pe_ivar      (pe_ivar),
    .pe_rd_mean   (pe_rd_mean),
    .pe_rd_ivar   (pe_rd_ivar)
  );

  avp_sort u_sort (
    .clk         (clk),
    .rst_n       (sys_rst_n),
    .so_test_en  (dft_test_en),
    .bc_chg_n    (bc_chg_n),
    .bc_chg_tag  (bc_chg_tag),
    .bc_chg_word (bc_chg_word),
    .bc_chg_idx  (bc_chg_idx),
    .wt_v        (wt_v),
    .wt_tag      (wt_tag),
    .wt_keep     (wt_keep),
    .wt_key      (wt_key),
    .wt_idx      (wt_idx),
    .wt_word     (wt_word),
    .sq_sort_v   (sq_sort_v),
    .sq_sort_tag (sq_sort_tag),
    .sq_drain_v  (sq_drain_v),
    .sq_drain_tag(sq_drain_tag),
    .so_dr_v     (so_dr_v),
    .so_dr_tag   (so_dr_tag),
    .so_dr_pair  (so_dr_pair),
    .so_dr_v0    (so_dr_v0),
    .so_dr_v1    (so_dr_v1),
    .so_dr_word0 (so_dr_word0),
    .so_dr_word1 (so_dr_word1),
    .so_dr_count (so_dr_count),
    .so_dr_pass  (so_dr_pass)
  );

  avp_pack u_pack (
    .clk         (clk),
    .rst_n       (sys_rst_n),
    .pk_test_en  (dft_test_en),
    .cfg_rec_flat(cfg_rec_flat),
    .cfg_bp_limit(cfg_bp_limit),
    .sq_stat_flat(sq_stat_flat),
    .bc_info_v   (bc_info_v),
    .bc_info_tag (bc_info_tag),
    .bc_capped   (bc_capped),
    .so_dr_v     (so_dr_v),
    .so_dr_tag   (so_dr_tag),
    .so_dr_pair  (so_dr_pair),
    .so_dr_v0    (so_dr_v0),
    .so_dr_v1    (so_dr_v1),
    .so_dr_word0 (so_dr_word0),
    .so_dr_word1 (so_dr_word1),
    .so_dr_count (so_dr_count),
    .so_dr_pass  (so_dr_pass),
    .sq_outrd_v  (sq_outrd_v),
    .sq_outrd_tag(sq_outrd_tag),
    .m_tdata     (pk_tdata),
    .m_tvalid    (pk_tvalid),
    .m_tready    (pk_tready),
    .m_tlast     (pk_tlast),
    .pk_ev_drop  (pk_ev_drop),
    .pk_ev_lost  (pk_ev_lost),
    .pk_ev_bp    (pk_ev_bp),
    .pk_bp_flag  (pk_bp_flag)
  );

  avp_monitor u_monitor (
    .clk            (clk),
    .rst_n          (sys_rst_n),
    .mon_test_en    (dft_test_en),
    .rx_stat_valid  (rx_stat_valid),
    .rx_stat_tag    (rx_stat_tag),
    .rx_stat        (rx_stat),
    .cfg_reserved   (cfg_reserved),
    .rx_ev_crc      (rx_ev_crc),
    .rx_ev_regnum   (rx_ev_regnum),
    .rx_ev_discard  (rx_ev_discard),
    .rx_ev_watchdog (rx_ev_watchdog),
    .rx_ev_ch_drop  (rx_ev_ch_drop),
    .rx_ev_ne_drop  (rx_ev_ne_drop),
    .bc_info_v      (bc_info_v),
    .bc_info_tag    (bc_info_tag),
    .bc_nbr_n       (bc_nbr_n),
    .bc_pv_n        (bc_pv_n),
    .bc_capped      (bc_capped),
    .pk_ev_drop     (pk_ev_drop),
    .pk_ev_lost     (pk_ev_lost),
    .pk_ev_bp       (pk_ev_bp),
    .pw_eng_inc     (pw_eng_inc),
    .pw_arr_inc     (pw_arr_inc),
    .md_ev_v        (median_ev_v),
    .md_ev_fall     (median_ev_fall),
    .cfg_cnt_idx    (cfg_cnt_idx),
    .mon_cnt_rdata  (mon_cnt_rdata),
    .cfg_cnt_clr    (cfg_cnt_clr),
    .cfg_cnt_clr_idx(cfg_cnt_clr_idx),
    .mon_last_occ   (mon_last_occ)
  );

endmodule
