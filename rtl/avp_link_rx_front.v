// Receiver with the two-word buffer of each input lane in front of it
module avp_link_rx_front (
  clk,
  rst_n,
  rx_test_en,
  s_tdata,
  s_tvalid,
  s_tlast,
  s_tready,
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
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer NCH = AVP_NCH;
  parameter integer NNE = AVP_NNE;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer REGNUM_W = AVP_REGNUM_W;
  parameter integer INTERVAL = AVP_INTERVAL;
  parameter integer BINS = AVP_BINS;
  parameter integer BIN_W = AVP_BIN_W;
  parameter integer WD_W = AVP_LIMIT_W;  // WATCHDOG register field
  parameter integer BEHIND_MAX = AVP_BEHIND_MAX;
  parameter integer LOSS_MAX = AVP_LOSS_MAX;
  parameter integer STAT_W = AVP_RST_W;

  localparam integer BIN_IDX_W = $clog2(BINS);
  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam integer CRC_W = AVP_CRC_W;
  localparam integer BUF_W = WORD_W + CRC_W;  // word and a copy of its CRC field

  input wire clk;
  input wire rst_n;
  input wire rx_test_en;  // opens the clock gates for scan

  input wire [LANES*WORD_W-1:0] s_tdata;
  input wire [LANES-1:0] s_tvalid;
  input wire [LANES-1:0] s_tlast;
  output wire [LANES-1:0] s_tready;

  input wire [LANES-1:0] cfg_lane_mask;
  input wire [WD_W-1:0] cfg_wd_limit;

  output wire rx_open;
  output wire [TAG_W-1:0] rx_open_tag;
  output wire rx_region_open;
  output wire rx_t0;
  output wire [TAG_W-1:0] rx_t0_tag;

  output wire [LANES-1:0] rx_st_we;
  output wire [LANES*IDX_W-1:0] rx_st_addr;
  output wire [LANES*DATA_W-1:0] rx_st_data;
  output wire rx_st_bank;

  output wire [LANES-1:0] rx_hist_we;
  output wire [LANES*BIN_IDX_W-1:0] rx_hist_bin;
  output wire [LANES*BIN_W-1:0] rx_hist_inc;
  output wire rx_hist_set;

  output wire rx_stat_valid;
  output wire [TAG_W-1:0] rx_stat_tag;
  output wire [STAT_W-1:0] rx_stat;

  output wire [LANES-1:0] rx_ev_crc;
  output wire [LANES-1:0] rx_ev_regnum;
  output wire [LANES-1:0] rx_ev_discard;
  output wire rx_ev_watchdog;
  output wire [LANE_CNT_W-1:0] rx_ev_ch_drop;
  output wire [LANE_CNT_W-1:0] rx_ev_ne_drop;

  // INPUT BUFFERS
  // Every lane word is registered here before the receiver decodes it, and
  // tready comes from a register of the buffer. The low 32 bits, a trailer's
  // CRC field, are buffered twice. The copy feeds only the CRC compare, which
  // votes at T0, and the word feeds the header judgements and the candidate
  // fields on the same bits, so that the vote does not wait on their loads.
  wire [LANES*WORD_W-1:0] rx_tdata;
  wire [ LANES*CRC_W-1:0] rx_tcrc;
  wire [       LANES-1:0] rx_tvalid;
  wire [       LANES-1:0] rx_tlast;
  wire [       LANES-1:0] rx_tready;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_in_buf
      wire [WORD_W-1:0] word;

      assign word = s_tdata[lane*WORD_W+:WORD_W];

      avp_axis_buf #(
        .WIDTH(BUF_W)
      ) u_in_buf (
        .clk      (clk),
        .rst_n    (rst_n),
        .test_en  (rx_test_en),
        .in_data  ({word[AVP_TRL_CRC_LSB+:CRC_W], word}),
        .in_last  (s_tlast[lane]),
        .in_valid (s_tvalid[lane]),
        .in_ready (s_tready[lane]),
        .out_data ({rx_tcrc[lane*CRC_W+:CRC_W], rx_tdata[lane*WORD_W+:WORD_W]}),
        .out_last (rx_tlast[lane]),
        .out_valid(rx_tvalid[lane]),
        .out_ready(rx_tready[lane])
      );
    end
  endgenerate

  // RECEIVER
  avp_link_rx #(
    .LANES     (LANES),
    .WORD_W    (WORD_W),
    .DATA_W    (DATA_W),
    .NCH       (NCH),
    .NNE       (NNE),
    .IDX_W     (IDX_W),
    .TAG_W     (TAG_W),
    .REGNUM_W  (REGNUM_W),
    .INTERVAL  (INTERVAL),
    .BINS      (BINS),
    .BIN_W     (BIN_W),
    .WD_W      (WD_W),
    .BEHIND_MAX(BEHIND_MAX),
    .LOSS_MAX  (LOSS_MAX),
    .STAT_W    (STAT_W)
  ) u_link_rx (
    .clk           (clk),
    .rst_n         (rst_n),
    .rx_test_en    (rx_test_en),
    .rx_tdata      (rx_tdata),
    .rx_tcrc       (rx_tcrc),
    .rx_tvalid     (rx_tvalid),
    .rx_tready     (rx_tready),
    .rx_tlast      (rx_tlast),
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

endmodule
