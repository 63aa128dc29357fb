// Broadcast scheduler, builds the neighbor list and row slots and drives the pair array
module avp_bcast (
  clk,
  rst_n,
  bc_test_en,
  sq_cls_v,
  sq_cls_tag,
  sq_bc_v,
  sq_bc_tag,
  sq_alpha_v,
  sq_alpha_tag,
  cfg_rec_flat,
  sq_stat_flat,
  ns_rd_en,
  ns_rd_bank,
  ns_rd_beat,
  ns_rd_data,
  cl_valid,
  cl_tag,
  cl_beat,
  cl_word,
  cl_kept,
  cl_pv,
  cl_pu,
  cl_pass,
  bc_beat_v,
  bc_tag,
  bc_group,
  bc_beat,
  bc_first,
  bc_last,
  bc_row_v,
  bc_row_eta,
  bc_row_phi,
  bc_row_ebin,
  bc_row_pbin,
  bc_row_idx,
  bc_col_v,
  bc_col_eta,
  bc_col_phi,
  bc_col_ebin,
  bc_col_pbin,
  bc_col_idx,
  bc_col_pt2,
  bc_cone2,
  bc_floor2,
  bc_info_v,
  bc_info_tag,
  bc_nbr_n,
  bc_pv_n,
  bc_slot_n,
  bc_capped,
  bc_chg_n,
  bc_chg_tag,
  bc_chg_word,
  bc_chg_idx,
  bc_slot_v,
  bc_slot_tag,
  bc_slot_kind,
  bc_slot_word,
  bc_slot_idx
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"
  `include "avp_sched.vh"
  `include "avp_rec.vh"

  parameter integer COLS = AVP_COLS;
  parameter integer ROWS = AVP_ROWS;
  parameter integer GROUPS = AVP_GROUPS;
  parameter integer BEATS = AVP_BEATS;
  parameter integer NCH = AVP_NCH;
  parameter integer NNE = AVP_NNE;
  parameter integer NCAND = AVP_NCAND;
  parameter integer NBR_MAX = AVP_NBR_MAX;
  parameter integer SLOTS = AVP_SLOTS;
  parameter integer TAGS = AVP_TAGS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer DATA_W = AVP_DATA_W;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer REC_W = AVP_REC_W;
  parameter integer RST_W = AVP_RST_W;

  localparam integer ETA_W = AVP_ETA_W;
  localparam integer PHI_W = AVP_PHI_W;
  localparam integer PT_W = AVP_PT_W;
  localparam integer EBIN_W = AVP_ETA_BIN_W;
  localparam integer PBIN_W = AVP_PHI_BIN_W;
  localparam integer PT2_W = AVP_PT2_W;
  localparam integer CONE2_W = AVP_CONE2_W;
  localparam integer NNE_W = AVP_RST_NNE_W;
  localparam integer GROUP_W = AVP_GROUP_W;
  localparam integer CH_BEAT_W = AVP_CH_BEAT_W;
  localparam integer BEAT_W = AVP_BEAT_W;
  localparam integer NBR_N_W = AVP_NBR_N_W;
  localparam integer SLOT_N_W = AVP_SLOT_N_W;
  localparam integer CHG_N_W = AVP_CHG_N_W;
  localparam integer KIND_W = AVP_KIND_W;
  localparam integer BUFS = AVP_SLOT_BUFS;
  localparam integer BUF_W = AVP_SLOT_BUF_W;
  localparam integer LAST_BUF_I = BUFS - 1;
  localparam integer COL_W = $clog2(COLS);
  localparam integer COUNT_W = $clog2(NCAND + 1);
  localparam integer NE_BEAT_W = AVP_NE_BEAT_W;
  localparam integer SLOT_ROWS = SLOTS / COLS;
  localparam integer SLOT_ROW_W = $clog2(SLOT_ROWS);
  localparam integer NBR_ROW_W = $clog2(NBR_MAX / COLS);
  localparam integer PAIR_W = $clog2(SLOTS / 2);
  localparam integer SLOT_ENTRY_W = IDX_W + DATA_W;
  localparam integer OPER_W = IDX_W + PHI_W + ETA_W;
  localparam integer NBR_ENTRY_W = IDX_W + PT2_W + PBIN_W + EBIN_W + PHI_W + ETA_W;
  localparam integer NE_BEATS = NNE / COLS;

  // Build steps, counted from the cls strobe. The classified beats are registered on entry,
  // so they are seen one step after AVP_SCH_CLS_OUT and the neutrals follow them.
  localparam integer BUILD_W = 5;
  localparam integer CL_IN_LAT = 1;
  localparam integer APPEND_FIRST = AVP_SCH_CLS_OUT - AVP_SCH_CH_RD + CL_IN_LAT + NCH / COLS;
  localparam integer INFO_LOAD = AVP_SCH_BC_INFO - AVP_SCH_CH_RD - 1;
  localparam integer BEAT_LOAD = AVP_SCH_BC_START - AVP_SCH_CH_RD - 3;
  localparam integer NE_LAST_I = NE_BEATS - 1;
  localparam integer APPEND_LAST_I = APPEND_FIRST + NE_BEATS - 1;
  localparam [BUILD_W-1:0] NE_LAST_STEP = NE_LAST_I[BUILD_W-1:0];
  localparam [BUILD_W-1:0] APPEND_FIRST_STEP = APPEND_FIRST[BUILD_W-1:0];
  localparam [BUILD_W-1:0] APPEND_LAST_STEP = APPEND_LAST_I[BUILD_W-1:0];
  localparam [BUILD_W-1:0] INFO_STEP = INFO_LOAD[BUILD_W-1:0];
  localparam [BUILD_W-1:0] BEAT_STEP = BEAT_LOAD[BUILD_W-1:0];
  localparam [COUNT_W-1:0] NBR_CAP = NBR_MAX[COUNT_W-1:0];
  localparam [COUNT_W-1:0] SLOT_CAP = SLOTS[COUNT_W-1:0];
  localparam [BUF_W-1:0] LAST_BUF = LAST_BUF_I[BUF_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire bc_test_en;
  input wire sq_cls_v;
  input wire [TAG_W-1:0] sq_cls_tag;
  input wire sq_bc_v;
  input wire [TAG_W-1:0] sq_bc_tag;
  input wire sq_alpha_v;
  input wire [TAG_W-1:0] sq_alpha_tag;
  input wire [TAGS*REC_W-1:0] cfg_rec_flat;
  input wire [TAGS*RST_W-1:0] sq_stat_flat;
  output wire ns_rd_en;
  output wire ns_rd_bank;
  output wire [NE_BEAT_W-1:0] ns_rd_beat;
  input wire [COLS*DATA_W-1:0] ns_rd_data;
  input wire cl_valid;
  input wire [TAG_W-1:0] cl_tag;
  input wire [CH_BEAT_W-1:0] cl_beat;
  input wire [COLS*DATA_W-1:0] cl_word;
  input wire [COLS-1:0] cl_kept;
  input wire [COLS-1:0] cl_pv;
  input wire [COLS-1:0] cl_pu;
  input wire [COLS-1:0] cl_pass;
  output wire bc_beat_v;
  output wire [TAG_W-1:0] bc_tag;
  output wire [GROUP_W-1:0] bc_group;
  output wire [BEAT_W-1:0] bc_beat;
  output wire bc_first;
  output wire bc_last;
  output wire [ROWS-1:0] bc_row_v;
  output wire [ROWS*ETA_W-1:0] bc_row_eta;
  output wire [ROWS*PHI_W-1:0] bc_row_phi;
  output wire [ROWS*EBIN_W-1:0] bc_row_ebin;
  output wire [ROWS*PBIN_W-1:0] bc_row_pbin;
  output wire [ROWS*IDX_W-1:0] bc_row_idx;
  output wire [COLS-1:0] bc_col_v;
  output wire [COLS*ETA_W-1:0] bc_col_eta;
  output wire [COLS*PHI_W-1:0] bc_col_phi;
  output wire [COLS*EBIN_W-1:0] bc_col_ebin;
  output wire [COLS*PBIN_W-1:0] bc_col_pbin;
  output wire [COLS*IDX_W-1:0] bc_col_idx;
  output wire [COLS*PT2_W-1:0] bc_col_pt2;
  output wire [CONE2_W-1:0] bc_cone2;
  output wire [CONE2_W-1:0] bc_floor2;
  output reg bc_info_v;
  output reg [TAG_W-1:0] bc_info_tag;
  output reg [NBR_N_W-1:0] bc_nbr_n;
  output reg [NBR_N_W-1:0] bc_pv_n;
  output reg [SLOT_N_W-1:0] bc_slot_n;
  output reg bc_capped;
  output reg [CHG_N_W-1:0] bc_chg_n;
  output reg [TAG_W-1:0] bc_chg_tag;
  output reg [COLS*DATA_W-1:0] bc_chg_word;
  output reg [COLS*IDX_W-1:0] bc_chg_idx;
  output wire bc_slot_v;
  output wire [TAG_W-1:0] bc_slot_tag;
  output wire [2*KIND_W-1:0] bc_slot_kind;
  output wire [2*DATA_W-1:0] bc_slot_word;
  output wire [2*IDX_W-1:0] bc_slot_idx;

  // The bc and alpha strobes arrive in the very cycle whose registered outputs they mark, so the
  // unit times both phases from the cls strobe and the bound checker compares them instead.
  wire                   unused_strobes = |{sq_bc_v, sq_bc_tag, sq_alpha_v, sq_alpha_tag};

  // CLASSIFIED BEAT INPUT REGISTER
  // The placements below start from these registers and not from the classifier ports. Each
  // word loads only when it is kept, through a gate that takes the kept bit straight from the
  // port, and no use below reads a word that is not kept. The classifier sets the PV, PU and
  // pass flags only on kept words, so the kept bits need no other load.
  reg                    cl_valid_q;
  reg  [      TAG_W-1:0] cl_tag_q;
  reg  [  CH_BEAT_W-1:0] cl_beat_q;
  reg  [       COLS-1:0] cl_pv_q;
  reg  [       COLS-1:0] cl_pu_q;
  reg  [       COLS-1:0] cl_pass_q;
  reg                    cl_pv_any_q;
  wire [COLS*DATA_W-1:0] cl_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_valid_q  <= 1'b0;
      cl_tag_q    <= {TAG_W{1'b0}};
      cl_beat_q   <= {CH_BEAT_W{1'b0}};
      cl_pv_q     <= {COLS{1'b0}};
      cl_pu_q     <= {COLS{1'b0}};
      cl_pass_q   <= {COLS{1'b0}};
      cl_pv_any_q <= 1'b0;
    end else begin
      cl_valid_q  <= cl_valid;
      cl_tag_q    <= cl_tag;
      cl_beat_q   <= cl_beat;
      cl_pv_q     <= cl_pv & {COLS{cl_valid}};
      cl_pu_q     <= cl_pu & {COLS{cl_valid}};
      cl_pass_q   <= cl_pass & {COLS{cl_valid}};
      cl_pv_any_q <= cl_valid && (cl_pv != {COLS{1'b0}});
    end
  end

  genvar in_lane;
  generate
    for (in_lane = 0; in_lane < COLS; in_lane = in_lane + 1) begin : g_cl_in
      wire word_gclk;

      // The kept bit reaches the latch straight from the port, with only the test enable OR
      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (cl_kept[in_lane]),
        .test_en(bc_test_en),
        .gclk   (word_gclk)
      );

      reg [DATA_W-1:0] word_q;

      always @(posedge word_gclk) begin
        word_q <= cl_word[in_lane*DATA_W+:DATA_W];
      end

      assign cl_word_q[in_lane*DATA_W+:DATA_W] = word_q;
    end
  endgenerate

  // REGION RECORD AND STATUS
  wire               rec_bypass = cfg_rec_flat[sq_cls_tag*REC_W+AVP_REC_BYPASS];
  wire               rec_amode = cfg_rec_flat[sq_cls_tag*REC_W+AVP_REC_AMODE];
  wire               rec_pumode = cfg_rec_flat[sq_cls_tag*REC_W+AVP_REC_PUMODE];
  wire [CONE2_W-1:0] rec_cone2 = cfg_rec_flat[sq_cls_tag*REC_W+AVP_REC_CONE2+:CONE2_W];
  wire [CONE2_W-1:0] rec_floor2 = cfg_rec_flat[sq_cls_tag*REC_W+AVP_REC_FLOOR2+:CONE2_W];
  wire [  NNE_W-1:0] stat_nne = sq_stat_flat[sq_cls_tag*RST_W+AVP_RST_NNE+:NNE_W];

  // BUILD CONTEXT
  reg                build_busy;
  reg  [BUILD_W-1:0] build_step;
  reg  [  TAG_W-1:0] build_tag;
  reg                build_nbuf;
  reg  [  BUF_W-1:0] build_sbuf;
  reg                build_bypass;
  reg                build_amode;
  reg                build_pu_fill;
  reg  [CONE2_W-1:0] build_cone2;
  reg  [CONE2_W-1:0] build_floor2;
  reg  [  NNE_W-1:0] build_nne;
  reg  [NBR_N_W-1:0] pv_count;
  reg  [COUNT_W-1:0] pu_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_busy    <= 1'b0;
      build_step    <= {BUILD_W{1'b0}};
      build_tag     <= {TAG_W{1'b0}};
      build_nbuf    <= 1'b0;
      build_sbuf    <= 2'd0;
      build_bypass  <= 1'b0;
      build_amode   <= 1'b0;
      build_pu_fill <= 1'b0;
      build_cone2   <= {CONE2_W{1'b0}};
      build_floor2  <= {CONE2_W{1'b0}};
      build_nne     <= {NNE_W{1'b0}};
    end else if (sq_cls_v) begin
      build_busy    <= 1'b1;
      build_step    <= {{(BUILD_W - 1) {1'b0}}, 1'b1};
      build_tag     <= sq_cls_tag;
      build_nbuf    <= ~build_nbuf;
      build_sbuf    <= (build_sbuf == LAST_BUF) ? {BUF_W{1'b0}} : build_sbuf + 1'b1;
      build_bypass  <= rec_bypass;
      build_amode   <= rec_amode;
      build_pu_fill <= rec_pumode && !rec_bypass;
      build_cone2   <= rec_cone2;
      build_floor2  <= rec_floor2;
      build_nne     <= stat_nne;
    end else if (build_busy) begin
      build_busy <= (build_step != BEAT_STEP);
      build_step <= build_step + 1'b1;
    end
  end

  // NEUTRAL READS
  // Beat 0 goes out in the strobe cycle itself, so the request is partly combinational.
  wire ne_read_late = build_busy && (build_step <= NE_LAST_STEP);

  assign ns_rd_en   = sq_cls_v || ne_read_late;
  assign ns_rd_bank = sq_cls_v ? sq_cls_tag[0] : build_tag[0];
  assign ns_rd_beat = sq_cls_v ? {NE_BEAT_W{1'b0}} : build_step[NE_BEAT_W-1:0];

  // Lane i of neutral row j is kept when 8j + i is below the kept neutral count
  function [COLS-1:0] ne_row_mask;
    input [NE_BEAT_W-1:0] row;
    input [NNE_W-1:0] count;
    integer                       lane;
    reg     [NE_BEAT_W+COL_W-1:0] index;
    begin
      for (lane = 0; lane < COLS; lane = lane + 1) begin
        index             = {row, lane[COL_W-1:0]};
        ne_row_mask[lane] = (index < count);
      end
    end
  endfunction

  // A neutral row write is registered with its mask, and only for a row that holds a kept
  // neutral, so the slot row gates see registers alone and stay shut past the neutral count.
  wire [    NNE_W-1:0] ne_rd_nne = sq_cls_v ? stat_nne : build_nne;
  wire [     COLS-1:0] ne_rd_mask = ne_row_mask(ns_rd_beat, ne_rd_nne);
  reg                  ne_wr_v;
  reg  [NE_BEAT_W-1:0] ne_wr_row;
  reg  [     COLS-1:0] ne_wr_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ne_wr_v    <= 1'b0;
      ne_wr_row  <= {NE_BEAT_W{1'b0}};
      ne_wr_mask <= {COLS{1'b0}};
    end else begin
      ne_wr_v    <= ns_rd_en && ne_rd_mask[0];
      ne_wr_row  <= ns_rd_beat;
      ne_wr_mask <= ne_rd_mask;
    end
  end

  // PILEUP CHARGED SLOT PLACEMENT
  wire [             COLS-1:0] pu_mask = cl_pu_q & {COLS{build_pu_fill}};
  wire [          COUNT_W-1:0] pu_base = {{(COUNT_W - NNE_W) {1'b0}}, build_nne} + pu_count;
  wire [    COUNT_W-COL_W-1:0] pu_base_row = pu_base[COUNT_W-1:COL_W];
  wire [COLS*SLOT_ENTRY_W-1:0] cl_entry;
  wire [       COLS*IDX_W-1:0] cl_idx;

  genvar lane;
  generate
    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_cl_lane
      localparam [COL_W-1:0] LANE = lane;
      assign cl_idx[lane*IDX_W+:IDX_W]                 = {{(IDX_W - CH_BEAT_W - COL_W) {1'b0}}, cl_beat_q, LANE};
      assign cl_entry[lane*SLOT_ENTRY_W+:SLOT_ENTRY_W] = {cl_idx[lane*IDX_W+:IDX_W], cl_word_q[lane*DATA_W+:DATA_W]};
    end
  endgenerate

  wire [             COLS-1:0] pu_placed_v;
  wire [COLS*SLOT_ENTRY_W-1:0] pu_placed;
  wire [              COL_W:0] pu_placed_n;

  avp_bcast_place #(
    .LANES (COLS),
    .DATA_W(SLOT_ENTRY_W)
  ) u_place_pu (
    .pl_mask    (pu_mask),
    .pl_data    (cl_entry),
    .pl_start   (pu_base[COL_W-1:0]),
    .pl_col_v   (pu_placed_v),
    .pl_col_data(pu_placed),
    .pl_count   (pu_placed_n)
  );

  reg     [           COLS-1:0] pu_col_we;
  reg     [COLS*SLOT_ROW_W-1:0] pu_col_row;
  reg     [  COUNT_W-COL_W-1:0] pu_row;
  integer                       col;

  always @(*) begin
    for (col = 0; col < COLS; col = col + 1) begin
      pu_row                                 = (col[COL_W-1:0] < pu_base[COL_W-1:0]) ? pu_base_row + 1'b1 : pu_base_row;
      pu_col_we[col]                         = pu_placed_v[col] && (pu_row < SLOT_ROWS[COUNT_W-COL_W-1:0]);
      pu_col_row[col*SLOT_ROW_W+:SLOT_ROW_W] = pu_row[SLOT_ROW_W-1:0];
    end
  end

  reg [             COLS-1:0] pu_we_s1;
  reg [  COLS*SLOT_ROW_W-1:0] pu_row_s1;
  reg [COLS*SLOT_ENTRY_W-1:0] pu_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pu_we_s1 <= {COLS{1'b0}};
      pu_count <= {COUNT_W{1'b0}};
    end else begin
      pu_we_s1 <= pu_col_we;
      if (sq_cls_v) begin
        pu_count <= {COUNT_W{1'b0}};
      end else if (cl_valid_q) begin
        pu_count <= pu_count + {{(COUNT_W - COL_W - 1) {1'b0}}, pu_placed_n};
      end
    end
  end

  // Placed pileup clock gate
  // Opens for any pileup charged of the beat, also one past the last slot row, so that the
  // enable stays short.
  wire pu_place_gclk;

  avp_clock_gate u_gate_pu_place (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (pu_mask != {COLS{1'b0}}),
    .test_en(bc_test_en),
    .gclk   (pu_place_gclk)
  );

  always @(posedge pu_place_gclk) begin
    if (pu_col_we != {COLS{1'b0}}) begin
      pu_row_s1  <= pu_col_row;
      pu_data_s1 <= pu_placed;
    end
  end

  // ROW SLOT BUFFERS
  wire [BUF_W-1:0] beat_sbuf;
  wire [GROUP_W-1:0] beat_group;
  wire [BUF_W-1:0] slot_sbuf;
  wire [PAIR_W-1:0] slot_pair;
  wire [ROWS*OPER_W-1:0] grp_entry;
  wire [2*SLOT_ENTRY_W-1:0] pair_entry;
  wire [COLS*SLOT_ENTRY_W-1:0] append_entry;
  wire [NE_BEAT_W-1:0] append_row = build_step[NE_BEAT_W-1:0] - APPEND_FIRST_STEP[NE_BEAT_W-1:0];

  // An append, its neutral mask and whether it carries a neutral are known one step ahead and
  // registered, so the list stream gate and the list placement start from registers. The kept
  // neutrals fill a row from lane 0.
  wire [BUILD_W-1:0] append_next_step = build_step + 1'b1;
  wire [NE_BEAT_W-1:0] append_next_row = append_next_step[NE_BEAT_W-1:0] - APPEND_FIRST_STEP[NE_BEAT_W-1:0];
  wire append_next_v = build_busy && build_amode && (append_next_step >= APPEND_FIRST_STEP)
                       && (append_next_step <= APPEND_LAST_STEP);
  wire append_next = append_next_v && ({append_next_row, {COL_W{1'b0}}} < build_nne);
  reg append_v;
  reg [COLS-1:0] append_mask_q;
  reg append_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_v      <= 1'b0;
      append_mask_q <= {COLS{1'b0}};
      append_load_q <= 1'b0;
    end else begin
      append_v      <= append_next_v;
      append_mask_q <= append_next_v ? ne_row_mask(append_next_row, build_nne) : {COLS{1'b0}};
      append_load_q <= append_next;
    end
  end

  avp_bcast_slot #(
    .COLS  (COLS),
    .ROWS  (ROWS),
    .SLOTS (SLOTS),
    .NCH   (NCH),
    .DATA_W(DATA_W),
    .IDX_W (IDX_W)
  ) u_slot (
    .clk          (clk),
    .rst_n        (rst_n),
    .test_en      (bc_test_en),
    .sl_ne_we     (ne_wr_v),
    .sl_ne_buf    (build_sbuf),
    .sl_ne_row    (ne_wr_row[SLOT_ROW_W-1:0]),
    .sl_ne_mask   (ne_wr_mask),
    .sl_ne_word   (ns_rd_data),
    .sl_pu_we     (pu_we_s1),
    .sl_pu_buf    (build_sbuf),
    .sl_pu_row    (pu_row_s1),
    .sl_pu_data   (pu_data_s1),
    .sl_grp_buf   (beat_sbuf),
    .sl_grp       (beat_group),
    .sl_grp_entry (grp_entry),
    .sl_pair_buf  (slot_sbuf),
    .sl_pair      (slot_pair),
    .sl_pair_entry(pair_entry),
    .sl_row_buf   (build_sbuf),
    .sl_row       (append_row[SLOT_ROW_W-1:0]),
    .sl_row_entry (append_entry)
  );

  // NEIGHBOR LIST
  // PV charged stream in from the classifier, then in amode 1 the kept neutrals follow them.
  wire                  nbr_in_v = cl_valid_q || append_v;
  wire [      COLS-1:0] nbr_in_mask = cl_valid_q ? cl_pv_q : append_mask_q;
  wire                  nbr_in_load = cl_pv_any_q || append_load_q;
  wire [ COLS*PT_W-1:0] nbr_in_pt;
  wire [COLS*ETA_W-1:0] nbr_in_eta;
  wire [COLS*PHI_W-1:0] nbr_in_phi;
  wire [COLS*IDX_W-1:0] nbr_in_idx;

  generate
    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_nbr_lane
      wire [SLOT_ENTRY_W-1:0] source = cl_valid_q ? cl_entry[lane*SLOT_ENTRY_W+:SLOT_ENTRY_W] :
                                                  append_entry[lane*SLOT_ENTRY_W+:SLOT_ENTRY_W];
      assign nbr_in_pt[lane*PT_W+:PT_W]    = source[AVP_PT_LSB+:PT_W];
      assign nbr_in_eta[lane*ETA_W+:ETA_W] = source[AVP_ETA_LSB+:ETA_W];
      assign nbr_in_phi[lane*PHI_W+:PHI_W] = source[AVP_PHI_LSB+:PHI_W];
      assign nbr_in_idx[lane*IDX_W+:IDX_W] = source[DATA_W+:IDX_W];
      wire unused_source = |{source[DATA_W-1:AVP_PHI_LSB+PHI_W]};
    end
  endgenerate

  wire [         COUNT_W-1:0] nbr_count;
  wire                        nbr_rd_buf;
  wire [       NBR_ROW_W-1:0] nbr_rd_row;
  wire [COLS*NBR_ENTRY_W-1:0] nbr_entry;

  avp_bcast_nbr #(
    .COLS   (COLS),
    .NBR_MAX(NBR_MAX),
    .NCAND  (NCAND),
    .PT_W   (PT_W),
    .ETA_W  (ETA_W),
    .PHI_W  (PHI_W),
    .EBIN_W (EBIN_W),
    .PBIN_W (PBIN_W),
    .IDX_W  (IDX_W),
    .PT2_W  (PT2_W)
  ) u_nbr (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_en    (bc_test_en),
    .nb_clear   (sq_cls_v),
    .nb_in_v    (nbr_in_v),
    .nb_in_load (nbr_in_load),
    .nb_in_buf  (build_nbuf),
    .nb_in_mask (nbr_in_mask),
    .nb_in_pt   (nbr_in_pt),
    .nb_in_eta  (nbr_in_eta),
    .nb_in_phi  (nbr_in_phi),
    .nb_in_idx  (nbr_in_idx),
    .nb_count   (nbr_count),
    .nb_rd_buf  (nbr_rd_buf),
    .nb_rd_row  (nbr_rd_row),
    .nb_rd_entry(nbr_entry)
  );

  // PV COUNT
  reg     [COL_W:0] pv_beat_n;
  integer           pv_lane;

  always @(*) begin
    pv_beat_n = {(COL_W + 1) {1'b0}};
    for (pv_lane = 0; pv_lane < COLS; pv_lane = pv_lane + 1) begin
      pv_beat_n = pv_beat_n + {{COL_W{1'b0}}, cl_pv_q[pv_lane]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_count <= {NBR_N_W{1'b0}};
    end else if (sq_cls_v) begin
      pv_count <= {NBR_N_W{1'b0}};
    end else if (cl_valid_q) begin
      pv_count <= pv_count + {{(NBR_N_W - COL_W - 1) {1'b0}}, pv_beat_n};
    end
  end

  // REGION OCCUPANCY
  wire [COUNT_W-1:0] slot_total = {{(COUNT_W - NNE_W) {1'b0}}, build_nne}
                                  + (build_pu_fill ? pu_count : {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] slot_n_full = (slot_total > SLOT_CAP) ? SLOT_CAP : slot_total;
  wire [COUNT_W-1:0] nbr_n_full = (nbr_count > NBR_CAP) ? NBR_CAP : nbr_count;
  wire info_load = build_busy && (build_step == INFO_STEP);
  wire unused_counts = |{slot_n_full[COUNT_W-1:SLOT_N_W], nbr_n_full[COUNT_W-1:NBR_N_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_info_v   <= 1'b0;
      bc_info_tag <= {TAG_W{1'b0}};
      bc_nbr_n    <= {NBR_N_W{1'b0}};
      bc_pv_n     <= {NBR_N_W{1'b0}};
      bc_slot_n   <= {SLOT_N_W{1'b0}};
      bc_capped   <= 1'b0;
    end else begin
      bc_info_v <= info_load;
      if (info_load) begin
        bc_info_tag <= build_tag;
        bc_nbr_n    <= nbr_n_full[NBR_N_W-1:0];
        bc_pv_n     <= pv_count;
        bc_slot_n   <= slot_n_full[SLOT_N_W-1:0];
        bc_capped   <= (nbr_count > NBR_CAP);
      end
    end
  end

  // CHARGED TO THE HOLDING FIFO
  wire [             COLS-1:0] chg_placed_v;
  wire [COLS*SLOT_ENTRY_W-1:0] chg_placed;
  wire [              COL_W:0] chg_placed_n;

  avp_bcast_place #(
    .LANES (COLS),
    .DATA_W(SLOT_ENTRY_W)
  ) u_place_chg (
    .pl_mask    (cl_pass_q),
    .pl_data    (cl_entry),
    .pl_start   ({COL_W{1'b0}}),
    .pl_col_v   (chg_placed_v),
    .pl_col_data(chg_placed),
    .pl_count   (chg_placed_n)
  );

  wire unused_chg_v = |chg_placed_v;

  // The charged pushes leave one cycle after the classified beat, placed straight from the
  // input register, so they need no register of their own.
  always @(*) begin
    bc_chg_n   = chg_placed_n;
    bc_chg_tag = cl_tag_q;
  end

  generate
    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_chg_lane
      always @(*) begin
        bc_chg_word[lane*DATA_W+:DATA_W] = chg_placed[lane*SLOT_ENTRY_W+:DATA_W];
        bc_chg_idx[lane*IDX_W+:IDX_W]    = chg_placed[lane*SLOT_ENTRY_W+DATA_W+:IDX_W];
      end
    end
  endgenerate

  // BEATS AND SLOT INFORMATION
  avp_bcast_beat #(
    .COLS   (COLS),
    .ROWS   (ROWS),
    .GROUPS (GROUPS),
    .BEATS  (BEATS),
    .NBR_MAX(NBR_MAX),
    .SLOTS  (SLOTS),
    .TAG_W  (TAG_W),
    .DATA_W (DATA_W),
    .IDX_W  (IDX_W)
  ) u_beat (
    .clk          (clk),
    .rst_n        (rst_n),
    .test_en      (bc_test_en),
    .bt_load      (build_busy && (build_step == BEAT_STEP)),
    .bt_tag       (build_tag),
    .bt_nbuf      (build_nbuf),
    .bt_sbuf      (build_sbuf),
    .bt_bypass    (build_bypass),
    .bt_nbr_n     (nbr_n_full[NBR_N_W-1:0]),
    .bt_slot_n    (slot_n_full[SLOT_N_W-1:0]),
    .bt_nne       (build_nne),
    .bt_cone2     (build_cone2),
    .bt_floor2    (build_floor2),
    .bt_grp_buf   (beat_sbuf),
    .bt_grp       (beat_group),
    .bt_grp_entry (grp_entry),
    .bt_nbr_buf   (nbr_rd_buf),
    .bt_nbr_row   (nbr_rd_row),
    .bt_nbr_entry (nbr_entry),
    .bt_pair_buf  (slot_sbuf),
    .bt_pair      (slot_pair),
    .bt_pair_entry(pair_entry),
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
    .bc_slot_v    (bc_slot_v),
    .bc_slot_tag  (bc_slot_tag),
    .bc_slot_kind (bc_slot_kind),
    .bc_slot_word (bc_slot_word),
    .bc_slot_idx  (bc_slot_idx)
  );

endmodule
