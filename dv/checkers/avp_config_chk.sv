// Commit rule and table port checks of the configuration unit
module avp_config_chk #(
  parameter int TAGS       = 8,
  parameter int REC_W      = 320,
  parameter int LANES      = 6,
  parameter int CDF_W      = 9,
  parameter int CDF_MAX    = 256,
  parameter int REC_BANK   = 3,
  parameter int REC_MEDMIN = 314,
  parameter int MEDMIN_W   = 6,
  parameter int MEDMIN_MAX = 48
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  apb_psel,
  input logic                  apb_penable,
  input logic                  apb_pwrite,
  input logic                  apb_pready,
  input logic                  apb_pslverr,
  input logic                  rx_open,
  input logic                  rx_region_open,
  input logic                  rx_t0,
  input logic [     LANES-1:0] cfg_lane_mask,
  input logic [          15:0] cfg_wd_limit,
  input logic [          15:0] cfg_bp_limit,
  input logic                  cfg_cdf_we,
  input logic                  cfg_cdf_re,
  input logic                  cfg_cdf_bank,
  input logic [     CDF_W-1:0] cfg_cdf_wdata,
  input logic [     REC_W-1:0] cfg_live_rec,
  input logic [TAGS*REC_W-1:0] cfg_rec_flat,
  input logic                  cfg_pending,
  input logic                  cfg_commit_fire,
  input logic [      TAGS-1:0] cfg_inflight,
  input logic [      TAGS-1:0] cfg_region_bank,
  input logic [           1:0] cfg_rd_out
);

  wire [TAGS-1:0] same_bank = ~(cfg_region_bank ^{TAGS{cfg_cdf_bank}});
  wire            completed = apb_psel && apb_penable && apb_pready;

  localparam int PENDING_LAG = 2;  // completing write to the pending flag

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = PENDING_LAG;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // COMMIT RULE

  a_pending_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= PENDING_LAG && $rose(
    cfg_pending
  ) |-> $past(
    completed && apb_pwrite && !apb_pslverr, PENDING_LAG
  ));

  a_commit_window :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_commit_fire |-> !rx_region_open || rx_t0);

  a_commit_not_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_commit_fire && rx_open |-> rx_t0);

  a_config_held :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_commit_fire |=> $stable(
    cfg_live_rec
  ) && $stable(
    cfg_lane_mask
  ) && $stable(
    cfg_wd_limit
  ) && $stable(
    cfg_bp_limit
  ));

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_pending && !cfg_commit_fire |=> cfg_pending);

  // MEDMIN IN FORCE AND IN EVERY RECORD

  a_medmin_in_force :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_live_rec[REC_MEDMIN+:MEDMIN_W] inside {[1 : MEDMIN_MAX]});

  for (genvar t = 0; t < TAGS; t++) begin : g_record
    a_medmin_in_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      cfg_rec_flat[t*REC_W+REC_MEDMIN+:MEDMIN_W] inside {[1 : MEDMIN_MAX]});
  end

  // CDF TABLE PORT

  a_table_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_cdf_we && cfg_cdf_re));

  a_table_wdata :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cdf_we |-> cfg_cdf_wdata <= CDF_W'(CDF_MAX));

  a_table_write_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cdf_we |-> !cfg_pending);

  a_table_shadow_write :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cdf_we |-> cfg_cdf_bank != cfg_live_rec[REC_BANK]);

  a_table_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cdf_we || cfg_cdf_re |-> (cfg_inflight & same_bank) == '0);

  // At most one abandoned table read can still be due when a new one is sent.
  a_table_reads_due :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rd_out <= 2'd2);

endmodule

bind avp_config avp_config_chk #(
  .TAGS      (TAGS),
  .REC_W     (REC_W),
  .LANES     (LANES),
  .CDF_W     (CDF_W),
  .CDF_MAX   (AVP_WGT_ONE),
  .REC_BANK  (AVP_REC_CDFBANK),
  .REC_MEDMIN(AVP_REC_MEDMIN),
  .MEDMIN_W  (AVP_REC_MEDMIN_W),
  .MEDMIN_MAX(AVP_MEDMIN_MAX)
) u_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .apb_psel       (apb_psel),
  .apb_penable    (apb_penable),
  .apb_pwrite     (apb_pwrite),
  .apb_pready     (apb_pready),
  .apb_pslverr    (apb_pslverr),
  .rx_open        (rx_open),
  .rx_region_open (rx_region_open),
  .rx_t0          (rx_t0),
  .cfg_lane_mask  (cfg_lane_mask),
  .cfg_wd_limit   (cfg_wd_limit),
  .cfg_bp_limit   (cfg_bp_limit),
  .cfg_cdf_we     (cfg_cdf_we),
  .cfg_cdf_re     (cfg_cdf_re),
  .cfg_cdf_bank   (cfg_cdf_bank),
  .cfg_cdf_wdata  (cfg_cdf_wdata),
  .cfg_live_rec   (cfg_live_rec),
  .cfg_rec_flat   (cfg_rec_flat),
  .cfg_pending    (cfg_pending),
  .cfg_commit_fire(cfg_commit_fire),
  .cfg_inflight   (u_rec.cfg_inflight),
  .cfg_region_bank(u_rec.cfg_region_bank),
  .cfg_rd_out     (cfg_rd_out)
);
