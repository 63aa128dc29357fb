// Saturating event counters and the last region occupancy
module avp_monitor (
  clk,
  rst_n,
  rx_stat_valid,
  rx_stat_tag,
  rx_stat,
  rx_ev_ch_drop,
  rx_ev_ne_drop,
  rx_ev_watchdog,
  rx_ev_discard,
  rx_ev_crc,
  rx_ev_regnum,
  bc_info_v,
  bc_info_tag,
  bc_nbr_n,
  bc_pv_n,
  bc_capped,
  pk_ev_drop,
  pk_ev_lost,
  pk_ev_bp,
  pw_eng_inc,
  pw_arr_inc,
  cfg_cnt_idx,
  cfg_cnt_clr,
  cfg_cnt_clr_idx,
  mon_cnt_rdata,
  mon_last_occ
);

  `include "avp_params.vh"
  `include "avp_rec.vh"
  `include "avp_regs.vh"

  parameter integer LANES = AVP_LANES;
  parameter integer OUT_LANES = AVP_OUT_LANES;
  parameter integer TAGS = AVP_TAGS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer ROWS = AVP_ROWS;
  parameter integer COLS = AVP_COLS;
  parameter integer CNT_NUM = AVP_CNT_NUM;

  localparam integer CNT_W = 32;
  localparam integer CNT_IDX_W = 5;
  localparam integer INC_W = 8;  // largest increment is one array beat, ROWS * COLS
  localparam integer DROP_W = 3;
  localparam integer NBR_W = 7;
  localparam integer NCH_W = AVP_RST_NCH_W;
  localparam integer NNE_W = AVP_RST_NNE_W;
  localparam integer OCC_W = NCH_W + NNE_W;
  localparam [INC_W-1:0] ARRAY_INC = ROWS[INC_W-1:0] * COLS[INC_W-1:0];
  localparam integer CNT_SLOTS = 1 << CNT_IDX_W;

  // LAST_OCC fields
  localparam integer OCC_NCH = 0;
  localparam integer OCC_NNE = 8;
  localparam integer OCC_PV = 16;
  localparam integer OCC_NBR = 24;

  input wire clk;
  input wire rst_n;
  input wire rx_stat_valid;
  input wire [TAG_W-1:0] rx_stat_tag;
  input wire [AVP_RST_W-1:0] rx_stat;
  input wire [DROP_W-1:0] rx_ev_ch_drop;
  input wire [DROP_W-1:0] rx_ev_ne_drop;
  input wire rx_ev_watchdog;
  input wire [LANES-1:0] rx_ev_discard;
  input wire [LANES-1:0] rx_ev_crc;
  input wire [LANES-1:0] rx_ev_regnum;
  input wire bc_info_v;
  input wire [TAG_W-1:0] bc_info_tag;
  input wire [NBR_W-1:0] bc_nbr_n;
  input wire [NBR_W-1:0] bc_pv_n;
  input wire bc_capped;
  input wire [OUT_LANES-1:0] pk_ev_drop;
  input wire [OUT_LANES-1:0] pk_ev_lost;
  input wire [OUT_LANES-1:0] pk_ev_bp;
  input wire [INC_W-1:0] pw_eng_inc;
  input wire pw_arr_inc;
  input wire [CNT_IDX_W-1:0] cfg_cnt_idx;
  input wire cfg_cnt_clr;
  input wire [CNT_IDX_W-1:0] cfg_cnt_clr_idx;
  output wire [CNT_W-1:0] mon_cnt_rdata;
  output reg [CNT_W-1:0] mon_last_occ;

  reg     [  CNT_NUM*INC_W-1:0] mon_inc;
  reg     [  CNT_NUM*INC_W-1:0] mon_inc_s1;
  reg     [        CNT_NUM-1:0] mon_clr_s1;
  reg     [  CNT_NUM*CNT_W-1:0] mon_count_flat;
  reg     [  CNT_NUM*CNT_W-1:0] mon_next_flat;
  wire    [CNT_SLOTS*CNT_W-1:0] mon_count_padded;
  reg     [     TAGS*OCC_W-1:0] mon_occ_rx;  // kept counts per tag from H
  reg     [          INC_W-1:0] mon_discard_n;
  reg     [            CNT_W:0] mon_sum;
  wire                          mon_bad;
  wire    [          OCC_W-1:0] mon_occ_sel;

  integer                       lane;
  integer                       index;

  // INCREMENTS OF THIS CYCLE
  assign mon_bad = rx_stat[AVP_RST_CRC] || rx_stat[AVP_RST_REGNUM_ERR] || rx_stat[AVP_RST_TIMEOUT];

  always @(*) begin
    mon_discard_n = {INC_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      mon_discard_n = mon_discard_n + {{(INC_W - 1) {1'b0}}, rx_ev_discard[lane]};
    end

    mon_inc                               = {CNT_NUM * INC_W{1'b0}};
    mon_inc[AVP_CNT_REGIONS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, rx_stat_valid};
    mon_inc[AVP_CNT_BAD*INC_W+:INC_W]     = {{(INC_W - 1) {1'b0}}, rx_stat_valid && mon_bad};
    if (rx_stat_valid) begin
      mon_inc[AVP_CNT_CH_KEPT*INC_W+:INC_W] = {{(INC_W - NCH_W) {1'b0}}, rx_stat[AVP_RST_NCH+:NCH_W]};
      mon_inc[AVP_CNT_NE_KEPT*INC_W+:INC_W] = {{(INC_W - NNE_W) {1'b0}}, rx_stat[AVP_RST_NNE+:NNE_W]};
    end
    mon_inc[AVP_CNT_CH_TRUNC*INC_W+:INC_W] = {{(INC_W - DROP_W) {1'b0}}, rx_ev_ch_drop};
    mon_inc[AVP_CNT_NE_TRUNC*INC_W+:INC_W] = {{(INC_W - DROP_W) {1'b0}}, rx_ev_ne_drop};
    if (bc_info_v) begin
      mon_inc[AVP_CNT_PV*INC_W+:INC_W] = {{(INC_W - NBR_W) {1'b0}}, bc_pv_n};
    end
    mon_inc[AVP_CNT_CAPPED*INC_W+:INC_W]   = {{(INC_W - 1) {1'b0}}, bc_info_v && bc_capped};
    mon_inc[AVP_CNT_WATCHDOG*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, rx_ev_watchdog};
    mon_inc[AVP_CNT_DISCARD*INC_W+:INC_W]  = mon_discard_n;
    for (lane = 0; lane < OUT_LANES; lane = lane + 1) begin
      mon_inc[(AVP_CNT_DROP0+lane)*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, pk_ev_drop[lane]};
      mon_inc[(AVP_CNT_LOST0+lane)*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, pk_ev_lost[lane]};
      mon_inc[(AVP_CNT_BP0+lane)*INC_W+:INC_W]   = {{(INC_W - 1) {1'b0}}, pk_ev_bp[lane]};
    end
    mon_inc[AVP_CNT_ENGINE*INC_W+:INC_W] = pw_eng_inc;
    if (pw_arr_inc) begin
      mon_inc[AVP_CNT_ARRAY*INC_W+:INC_W] = ARRAY_INC;
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      mon_inc[(AVP_CNT_CRC0+lane)*INC_W+:INC_W]    = {{(INC_W - 1) {1'b0}}, rx_ev_crc[lane]};
      mon_inc[(AVP_CNT_REGNUM0+lane)*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, rx_ev_regnum[lane]};
    end
  end

  // INCREMENT AND CLEAR STAGE
  // The clear is registered with the increments, so an event in the clear cycle is the new count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_inc_s1 <= {CNT_NUM * INC_W{1'b0}};
      mon_clr_s1 <= {CNT_NUM{1'b0}};
    end else begin
      mon_inc_s1 <= mon_inc;
      for (index = 0; index < CNT_NUM; index = index + 1) begin
        mon_clr_s1[index] <= cfg_cnt_clr && (cfg_cnt_clr_idx == index[CNT_IDX_W-1:0]);
      end
    end
  end

  // COUNTERS
  always @(*) begin
    for (index = 0; index < CNT_NUM; index = index + 1) begin
      mon_sum = {1'b0, mon_count_flat[index*CNT_W+:CNT_W]} +
          {{(CNT_W + 1 - INC_W) {1'b0}}, mon_inc_s1[index*INC_W+:INC_W]};
      if (mon_clr_s1[index]) begin
        mon_next_flat[index*CNT_W+:CNT_W] = {{(CNT_W - INC_W) {1'b0}}, mon_inc_s1[index*INC_W+:INC_W]};
      end else if (mon_sum[CNT_W]) begin
        mon_next_flat[index*CNT_W+:CNT_W] = {CNT_W{1'b1}};
      end else begin
        mon_next_flat[index*CNT_W+:CNT_W] = mon_sum[CNT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_count_flat <= {CNT_NUM * CNT_W{1'b0}};
    end else begin
      mon_count_flat <= mon_next_flat;
    end
  end

  // Unused read slots return zero
  assign mon_count_padded = {{(CNT_SLOTS - CNT_NUM) * CNT_W{1'b0}}, mon_count_flat};
  assign mon_cnt_rdata    = mon_count_padded[cfg_cnt_idx*CNT_W+:CNT_W];

  // LAST REGION OCCUPANCY
  assign mon_occ_sel      = mon_occ_rx[bc_info_tag*OCC_W+:OCC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_occ_rx   <= {TAGS * OCC_W{1'b0}};
      mon_last_occ <= {CNT_W{1'b0}};
    end else begin
      if (rx_stat_valid) begin
        mon_occ_rx[rx_stat_tag*OCC_W+:OCC_W] <= {rx_stat[AVP_RST_NNE+:NNE_W], rx_stat[AVP_RST_NCH+:NCH_W]};
      end
      if (bc_info_v) begin
        mon_last_occ                 <= {CNT_W{1'b0}};
        mon_last_occ[OCC_NCH+:NCH_W] <= mon_occ_sel[NCH_W-1:0];
        mon_last_occ[OCC_NNE+:NNE_W] <= mon_occ_sel[OCC_W-1:NCH_W];
        mon_last_occ[OCC_PV+:NBR_W]  <= bc_pv_n;
        mon_last_occ[OCC_NBR+:NBR_W] <= bc_nbr_n;
      end
    end
  end

endmodule
