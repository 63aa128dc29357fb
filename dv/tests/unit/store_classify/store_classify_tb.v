// Event store and charged classifier joined by the charged read port
module store_classify_tb (
  clk,
  rst_n,
  rx_st_we,
  rx_st_addr,
  rx_st_data,
  rx_st_bank,
  ns_rd_en,
  ns_rd_bank,
  ns_rd_beat,
  ns_rd_data,
  sq_cls_v,
  sq_cls_tag,
  sq_stat_flat,
  cfg_rec_flat,
  vx_valid,
  vx_tag,
  vx_bin,
  cl_valid,
  cl_tag,
  cl_beat,
  cl_word,
  cl_kept,
  cl_pv,
  cl_pu,
  cl_pass
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_rec.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire [AVP_LANES-1:0]            rx_st_we;
  input  wire [AVP_LANES*AVP_IDX_W-1:0]  rx_st_addr;
  input  wire [AVP_LANES*AVP_DATA_W-1:0] rx_st_data;
  input  wire                            rx_st_bank;
  input  wire                            ns_rd_en;
  input  wire                            ns_rd_bank;
  input  wire [2:0]                      ns_rd_beat;
  output wire [AVP_COLS*AVP_DATA_W-1:0]  ns_rd_data;
  input  wire                            sq_cls_v;
  input  wire [AVP_TAG_W-1:0]            sq_cls_tag;
  input  wire [AVP_TAGS*AVP_RST_W-1:0]   sq_stat_flat;
  input  wire [AVP_TAGS*AVP_REC_W-1:0]   cfg_rec_flat;
  input  wire                            vx_valid;
  input  wire [AVP_TAG_W-1:0]            vx_tag;
  input  wire [7:0]                      vx_bin;
  output wire                            cl_valid;
  output wire [AVP_TAG_W-1:0]            cl_tag;
  output wire [3:0]                      cl_beat;
  output wire [AVP_COLS*AVP_DATA_W-1:0]  cl_word;
  output wire [AVP_COLS-1:0]             cl_kept;
  output wire [AVP_COLS-1:0]             cl_pv;
  output wire [AVP_COLS-1:0]             cl_pu;
  output wire [AVP_COLS-1:0]             cl_pass;

  wire                           cs_rd_en;
  wire                           cs_rd_bank;
  wire [3:0]                     cs_rd_beat;
  wire [AVP_COLS*AVP_DATA_W-1:0] cs_rd_data;

  avp_event_store u_store (
    .clk       (clk),
    .rst_n     (rst_n),
    .st_test_en(1'b0),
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
    .rst_n       (rst_n),
    .cl_test_en  (1'b0),
    .sq_cls_v    (sq_cls_v),
    .sq_cls_tag  (sq_cls_tag),
    .sq_stat_flat(sq_stat_flat),
    .cfg_rec_flat(cfg_rec_flat),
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

endmodule
