// Latency, table port and output checks of the weight unit
module avp_weight_chk #(
  parameter int LANES      = 2,
  parameter int TAGS       = 8,
  parameter int TAG_W      = 3,
  parameter int REC_W      = 320,
  parameter int DATA_W     = 58,
  parameter int IDX_W      = 8,
  parameter int ALPHA_W    = 16,
  parameter int CDF_W      = 10,
  parameter int WGT_W      = 9,
  parameter int KIND_W     = 2,
  parameter int PT_W       = 16,
  parameter int Z0_LSB     = 40,
  parameter int REC_BYPASS = 0
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     ad_v,
  input logic [        TAG_W-1:0] ad_tag,
  input logic [LANES*ALPHA_W-1:0] ad_alpha,
  input logic [        LANES-1:0] ad_incone,
  input logic [ LANES*KIND_W-1:0] ad_kind,
  input logic [ LANES*DATA_W-1:0] ad_word,
  input logic [  LANES*IDX_W-1:0] ad_idx,
  input logic [   TAGS*REC_W-1:0] cfg_rec_flat,
  input logic                     cfg_cdf_we,
  input logic                     cfg_cdf_re,
  input logic                     cfg_cdf_bank,
  input logic [        CDF_W-1:0] cfg_cdf_addr,
  input logic [        WGT_W-1:0] cfg_cdf_wdata,
  input logic [        WGT_W-1:0] wt_cdf_rdata,
  input logic                     wt_cdf_rvalid,
  input logic                     wt_v,
  input logic [        TAG_W-1:0] wt_tag,
  input logic [        LANES-1:0] wt_keep,
  input logic [   LANES*PT_W-1:0] wt_key,
  input logic [  LANES*IDX_W-1:0] wt_idx,
  input logic [ LANES*DATA_W-1:0] wt_word,
  input logic [        LANES-1:0] lane_rd,
  input logic                     lane_rd_bank
);

  localparam int LATENCY = 10;
  localparam int RB_LAT = 2;
  localparam logic [KIND_W-1:0] KIND_NEUTRAL = 1;
  localparam logic [WGT_W-1:0] WGT_ONE = 1 << (WGT_W - 1);

  wire cfg_access = cfg_cdf_we || cfg_cdf_re;
  wire out_bypass = cfg_rec_flat[wt_tag*REC_W+REC_BYPASS];

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = LATENCY > RB_LAT ? LATENCY : RB_LAT;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // FIXED LATENCY

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    ad_v |-> ##LATENCY (out_of_reset < LATENCY || wt_v && wt_tag == $past(
    ad_tag, LATENCY
  )));

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= LATENCY && wt_v |-> $past(ad_v, LATENCY));

  a_keep_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wt_keep != '0 |-> wt_v);

  // OUTPUT FIELDS

  logic [LANES*KIND_W-1:0] kind_delay[LATENCY];

  always @(posedge clk) begin
    kind_delay[0] <= ad_kind;
    for (int stage = 1; stage < LATENCY; stage++) begin
      kind_delay[stage] <= kind_delay[stage-1];
    end
  end

  // Empty slots carry words that were never written, so only filled slots are
  // compared; in four-state simulation those words are unknown.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    wire [WGT_W:0] out_weight = wt_word[l*DATA_W+Z0_LSB+:WGT_W+1];
    wire [WGT_W:0] weight_one = {1'b0, WGT_ONE};
    wire           out_filled = kind_delay[LATENCY-1][l*KIND_W+:KIND_W] != '0;

    a_idx :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset >= LATENCY && wt_v && out_filled |-> wt_idx[l*IDX_W+:IDX_W] == $past(
      ad_idx[l*IDX_W+:IDX_W], LATENCY
    ));

    a_keep_neutral :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= LATENCY && wt_keep[l] |-> $past(
      ad_kind[l*KIND_W+:KIND_W], LATENCY
    ) == KIND_NEUTRAL);

    a_weight_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      wt_v && !out_bypass && out_filled |-> out_weight <= weight_one);

    a_key_is_pt :
    assert property (@(posedge clk) disable iff (!rst_n)
      wt_v && out_filled |-> wt_key[l*PT_W+:PT_W] == wt_word[l*DATA_W+:PT_W]);

    a_bypass_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset >= LATENCY && wt_v && out_bypass && out_filled |-> wt_word[l*DATA_W+:DATA_W] == $past(
      ad_word[l*DATA_W+:DATA_W], LATENCY
    ));
  end

  // CDF TABLE PORT

  a_cfg_we_re :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_cdf_we && cfg_cdf_re));

  a_cfg_wdata :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cdf_we |-> cfg_cdf_wdata <= WGT_ONE);

  // Config must never touch the bank that an in-flight region reads
  a_bank_collision :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_access && lane_rd != '0 |-> cfg_cdf_bank != lane_rd_bank);

  a_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_cdf_re && !cfg_cdf_we |-> ##RB_LAT (out_of_reset < RB_LAT || wt_cdf_rvalid));

  a_readback_origin :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= RB_LAT && wt_cdf_rvalid |-> $past(
    cfg_cdf_re && !cfg_cdf_we, RB_LAT
  ));

  // RECORD GATE ONLY FOR A FILLED PAIR
  // The zone constants of the record are clocked only in cycles that bring a
  // slot pair with at least one filled slot, which the power budget assumes.
  logic record_need;

  always_comb begin
    record_need = 1'b0;
    for (int lane = 0; lane < LANES; lane++) record_need |= ad_v && ad_kind[lane*KIND_W+:KIND_W] != '0;
  end

  a_record_gate :
  assert property (@(posedge clk) disable iff (!rst_n) avp_weight.u_gate_record.en == record_need)
  else $error("record constants gate %b, filled pair %b", avp_weight.u_gate_record.en, record_need);

endmodule

bind avp_weight avp_weight_chk #(
  .LANES     (LANES),
  .TAGS      (TAGS),
  .TAG_W     (TAG_W),
  .REC_W     (REC_W),
  .DATA_W    (DATA_W),
  .IDX_W     (IDX_W),
  .ALPHA_W   (ALPHA_W),
  .CDF_W     (CDF_W),
  .WGT_W     (WGT_W),
  .KIND_W    (KIND_W),
  .PT_W      (AVP_PT_W),
  .Z0_LSB    (AVP_Z0_LSB),
  .REC_BYPASS(AVP_REC_BYPASS)
) u_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .ad_v         (ad_v),
  .ad_tag       (ad_tag),
  .ad_alpha     (ad_alpha),
  .ad_incone    (ad_incone),
  .ad_kind      (ad_kind),
  .ad_word      (ad_word),
  .ad_idx       (ad_idx),
  .cfg_rec_flat (cfg_rec_flat),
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
  .lane_rd      (wt_lane_rd),
  .lane_rd_bank (wt_bank_s7)
);
