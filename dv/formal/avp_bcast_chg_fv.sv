// Formal harness for the bound on the charged that the broadcast scheduler pushes per region
module avp_bcast_chg_fv #(
  parameter integer COLS     = 2,
  parameter integer ROWS     = 4,
  parameter integer GROUPS   = 3,
  parameter integer BEATS    = 12,
  parameter integer NCH      = 24,
  parameter integer NNE      = 12,
  parameter integer INTERVAL = 36
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       cls_valid,
  input logic [8*313-1:0]           cfg_rec_flat,
  input logic [8*26-1:0]            sq_stat_flat,
  input logic [COLS*58-1:0]         ns_rd_data,
  input logic [COLS*58-1:0]         cl_word,
  input logic [COLS-1:0]            cl_kept,
  input logic [COLS-1:0]            cl_pv,
  input logic [COLS-1:0]            cl_pu,
  input logic [COLS-1:0]            cl_pass
);

  `include "avp_sched.vh"
  `include "avp_rec.vh"

  localparam integer NBR_MAX  = COLS * BEATS;
  localparam integer SLOTS    = ROWS * GROUPS;
  localparam integer NCAND    = 144;  // keeps the count widths of the full size
  localparam integer CH_BEATS = NCH / COLS;
  localparam integer NONE     = 8'hFF;

  // Offsets from the cls strobe, H + 18
  localparam integer CL_FIRST  = AVP_SCH_CLS_OUT - AVP_SCH_CH_RD;
  localparam integer CHG_FIRST = CL_FIRST + 1;
  localparam integer CHG_LAST  = CL_FIRST + CH_BEATS;

  logic       sq_cls_v;
  logic [2:0] sq_cls_tag;
  logic       cl_valid;
  logic [2:0] cl_tag;
  logic [3:0] cl_beat;
  logic [3:0] bc_chg_n;
  logic [2:0] bc_chg_tag;

  avp_bcast #(
    .COLS   (COLS),
    .ROWS   (ROWS),
    .GROUPS (GROUPS),
    .BEATS  (BEATS),
    .NCH    (NCH),
    .NNE    (NNE),
    .NCAND  (NCAND),
    .NBR_MAX(NBR_MAX),
    .SLOTS  (SLOTS)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_en     (1'b0),
    .sq_cls_v    (sq_cls_v),
    .sq_cls_tag  (sq_cls_tag),
    .sq_bc_v     (1'b0),
    .sq_bc_tag   (3'd0),
    .sq_alpha_v  (1'b0),
    .sq_alpha_tag(3'd0),
    .cfg_rec_flat(cfg_rec_flat),
    .sq_stat_flat(sq_stat_flat),
    .ns_rd_en    (),
    .ns_rd_bank  (),
    .ns_rd_beat  (),
    .ns_rd_data  (ns_rd_data),
    .cl_valid    (cl_valid),
    .cl_tag      (cl_tag),
    .cl_beat     (cl_beat),
    .cl_word     (cl_word),
    .cl_kept     (cl_kept),
    .cl_pv       (cl_pv),
    .cl_pu       (cl_pu),
    .cl_pass     (cl_pass),
    .bc_beat_v   (),
    .bc_tag      (),
    .bc_group    (),
    .bc_beat     (),
    .bc_first    (),
    .bc_last     (),
    .bc_row_v    (),
    .bc_row_eta  (),
    .bc_row_phi  (),
    .bc_row_ebin (),
    .bc_row_pbin (),
    .bc_row_idx  (),
    .bc_col_v    (),
    .bc_col_eta  (),
    .bc_col_phi  (),
    .bc_col_ebin (),
    .bc_col_pbin (),
    .bc_col_idx  (),
    .bc_col_pt2  (),
    .bc_cone2    (),
    .bc_floor2   (),
    .bc_info_v   (),
    .bc_info_tag (),
    .bc_nbr_n    (),
    .bc_pv_n     (),
    .bc_slot_n   (),
    .bc_capped   (),
    .bc_chg_n    (bc_chg_n),
    .bc_chg_tag  (bc_chg_tag),
    .bc_chg_word (),
    .bc_chg_idx  (),
    .bc_slot_v   (),
    .bc_slot_tag (),
    .bc_slot_kind(),
    .bc_slot_word(),
    .bc_slot_idx ()
  );

  // ENVIRONMENT
  // The cls strobes come at least INTERVAL cycles apart with tags counting
  // up, and the classifier gives beat c of the region at cls + 3 + c with
  // free kept, PV, PU and pass bits.
  logic       started;
  logic       seen;
  logic [7:0] since_cls;
  logic [2:0] tag;

  initial started = 1'b0;
  initial seen = 1'b0;
  initial since_cls = NONE;
  initial tag = 3'd7;

  always @(posedge clk) begin
    started <= 1'b1;
    if (rst_n && cls_valid) begin
      seen      <= 1'b1;
      since_cls <= 8'd1;
      tag       <= tag + 3'd1;
    end else if (since_cls != NONE) begin
      since_cls <= since_cls + 8'd1;
    end
  end

  always @(*) begin
    sq_cls_v   = rst_n && cls_valid;
    sq_cls_tag = tag + 3'd1;
    cl_valid   = since_cls >= CL_FIRST && since_cls < CL_FIRST + CH_BEATS;
    cl_tag     = tag;
    cl_beat    = 4'(since_cls - CL_FIRST);
  end

  always @(*) begin
    assume (rst_n == started);
    if (cls_valid) assume (since_cls >= INTERVAL);
  end

  // CHARGED PUSH BOUND
  // The charged of a region are pushed only in cls + CHG_FIRST to
  // cls + CHG_LAST, at most COLS a cycle and with the tag of the region,
  // so a region hands the holding FIFO at most NCH of them.
  logic [7:0] pushed;

  initial pushed = '0;

  always @(posedge clk) begin
    if (rst_n && sq_cls_v) pushed <= '0;
    else if (rst_n) pushed <= pushed + 8'(bc_chg_n);
  end

  always @(*) begin
    if (rst_n) begin
      assert (bc_chg_n <= COLS);
      if (bc_chg_n != '0) begin
        assert (since_cls >= CHG_FIRST && since_cls <= CHG_LAST && bc_chg_tag == tag);
      end
      assert (pushed + bc_chg_n <= NCH);
    end
  end

  // INDUCTION STRENGTHENING
  always @(*) begin
    if (rst_n) begin
      assert (since_cls != 8'd0);
      if (since_cls <= CHG_LAST) assert (pushed <= COLS * (since_cls > CHG_FIRST ? since_cls - CHG_FIRST : 0));
      if (!seen) assert (pushed == '0 && since_cls == NONE);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (rst_n) begin
      cover (bc_chg_n == COLS && since_cls == CHG_LAST && pushed == NCH - COLS);
      cover (bc_chg_n == COLS && since_cls == CHG_FIRST);
    end
  end

endmodule
