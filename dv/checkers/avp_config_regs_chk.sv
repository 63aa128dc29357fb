// APB protocol, wait state, read data and status checks of the configuration register file
module avp_config_regs_chk #(
  parameter int                ADDR_W         = 13,
  parameter int                DATA_W         = 32,
  parameter int                OUT_LANES      = 2,
  parameter int                ZONES          = 4,
  parameter int                PU_W           = 16,
  parameter logic [ADDR_W-1:0] RMEAN_ADDR     = 'h090,
  parameter logic [ADDR_W-1:0] RIVAR_ADDR     = 'h0A0,
  parameter logic [ADDR_W-1:0] MED_MEAN_ADDR  = 'h0B0,
  parameter logic [ADDR_W-1:0] MED_IVAR_ADDR  = 'h0C0,
  parameter logic [ADDR_W-1:0] MED_STAT_ADDR  = 'h0D0,
  parameter logic [ADDR_W-1:0] MED_COUNT_ADDR = 'h0D4,
  parameter int                COUNT_W        = 6,
  parameter int                COUNT_STEP     = 8,
  parameter int                SHADOW_W       = 313,
  parameter int                LANES          = 6,
  parameter int                LIMIT_W        = 16,
  parameter int                MEDMIN_W       = 6,
  parameter int                MEDMIN_MAX     = 48
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     apb_psel,
  input logic                     apb_penable,
  input logic                     apb_pwrite,
  input logic [       ADDR_W-1:0] apb_paddr,
  input logic [       DATA_W-1:0] apb_pwdata,
  input logic [       DATA_W-1:0] apb_prdata,
  input logic                     apb_pready,
  input logic                     apb_pslverr,
  input logic [   ZONES*PU_W-1:0] pe_rd_mean,
  input logic [   ZONES*PU_W-1:0] pe_rd_ivar,
  input logic [   ZONES*PU_W-1:0] md_rd_mean,
  input logic [   ZONES*PU_W-1:0] md_rd_ivar,
  input logic [        ZONES-1:0] md_rd_fall,
  input logic [ZONES*COUNT_W-1:0] md_rd_count,
  input logic [     SHADOW_W-1:0] cfg_shadow,
  input logic [        LANES-1:0] cfg_sh_lane_mask,
  input logic [      LIMIT_W-1:0] cfg_sh_watchdog,
  input logic [      LIMIT_W-1:0] cfg_sh_bp_limit,
  input logic [     MEDMIN_W-1:0] cfg_sh_medmin,
  input logic [    OUT_LANES-1:0] pk_ev_lost,
  input logic                     cfg_pending,
  input logic                     cfg_cdf_we,
  input logic                     cfg_cnt_clr,
  input logic [    OUT_LANES-1:0] cfg_lost
);

  wire                   setup = apb_psel && !apb_penable;
  wire                   waiting = apb_psel && apb_penable && !apb_pready;
  wire                   access = apb_psel && apb_penable;
  wire                   completed = access && apb_pready;
  wire                   table_address = apb_paddr[ADDR_W-1];
  wire                   register_read = setup && !apb_pwrite && !table_address;
  wire                   register_write = setup && apb_pwrite && (!table_address || cfg_pending);
  wire  [           1:0] zone = apb_paddr[3:2];
  wire                   rmean_address = apb_paddr[ADDR_W-1:4] == RMEAN_ADDR[ADDR_W-1:4];
  wire                   rivar_address = apb_paddr[ADDR_W-1:4] == RIVAR_ADDR[ADDR_W-1:4];
  wire                   med_mean_address = apb_paddr[ADDR_W-1:4] == MED_MEAN_ADDR[ADDR_W-1:4];
  wire                   med_ivar_address = apb_paddr[ADDR_W-1:4] == MED_IVAR_ADDR[ADDR_W-1:4];
  wire                   med_stat_address = apb_paddr[ADDR_W-1:2] == MED_STAT_ADDR[ADDR_W-1:2];
  wire                   med_count_address = apb_paddr[ADDR_W-1:2] == MED_COUNT_ADDR[ADDR_W-1:2];
  wire                   med_address = med_mean_address || med_ivar_address || med_stat_address || med_count_address;

  // estimate as it stood one cycle before
  logic [ZONES*PU_W-1:0] mean_before;
  logic [ZONES*PU_W-1:0] ivar_before;
  always_ff @(posedge clk) begin
    mean_before <= pe_rd_mean;
    ivar_before <= pe_rd_ivar;
  end

  // median readback as it stood one cycle before, MED_COUNT as its register word
  logic [ZONES*PU_W-1:0] med_mean_before;
  logic [ZONES*PU_W-1:0] med_ivar_before;
  logic [     ZONES-1:0] med_fall_before;
  logic [    DATA_W-1:0] med_count_word;
  logic [    DATA_W-1:0] med_count_before;
  always_comb begin
    med_count_word = '0;
    for (int z = 0; z < ZONES; z++) begin
      med_count_word[z*COUNT_STEP+:COUNT_W] = md_rd_count[z*COUNT_W+:COUNT_W];
    end
  end
  always_ff @(posedge clk) begin
    med_mean_before  <= md_rd_mean;
    med_ivar_before  <= md_rd_ivar;
    med_fall_before  <= md_rd_fall;
    med_count_before <= med_count_word;
  end

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int SELECT_LAG = 2;  // PSEL to PREADY
  localparam int SETUP_LAG = 2;  // setup cycle to the second access cycle
  localparam int SHADOW_LAG = 2;  // completion to the cycle after the write acts
  localparam int LOOKBACK_MAX = 2;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // APB SLAVE

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  // PREADY is a register, so it can fall in the cycle after PSEL was dropped,
  // but never without PSEL two cycles before and never twice in a row.
  a_ready_after_select :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= SELECT_LAG && apb_pready |-> $past(
    apb_psel, SELECT_LAG
  ));

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // WAIT STATES

  a_read_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n) register_read |=> !apb_pready);

  a_read_second_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= SETUP_LAG && access && $past(
    access
  ) && $past(
    register_read, SETUP_LAG
  ) && $past(
    rst_n, SETUP_LAG
  ) |-> apb_pready);

  a_write_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n) register_write |=> !apb_pready);

  // A table write is refused when the commit is pending in its first access cycle, not its setup cycle
  a_write_second_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= SETUP_LAG && access && $past(
    access
  ) && $past(
    setup && apb_pwrite, SETUP_LAG
  ) && ($past(
    !table_address, SETUP_LAG
  ) || $past(
    cfg_pending
  )) && $past(
    rst_n, SETUP_LAG
  ) |-> apb_pready);

  a_table_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup && table_address && !(apb_pwrite && cfg_pending) |=> !apb_pready);

  // EFFECTS ONLY ON COMPLETION
  // A write acts in the cycle after its completing access cycle.

  a_clear_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cnt_clr |-> $past(completed && apb_pwrite));

  a_table_write_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cdf_we |-> $past(completed && apb_pwrite && !apb_pslverr));

  // ESTIMATE REGISTERS

  a_rmean_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed && !apb_pwrite && rmean_address |->
      apb_prdata == DATA_W'(mean_before[zone*PU_W+:PU_W]));

  a_rivar_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed && !apb_pwrite && rivar_address |->
      apb_prdata == DATA_W'(ivar_before[zone*PU_W+:PU_W]));

  a_estimate_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed && apb_pwrite && (rmean_address || rivar_address) |-> apb_pslverr);

  // MEDIAN READBACK REGISTERS

  a_med_mean_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed && !apb_pwrite && med_mean_address |->
      apb_prdata == DATA_W'(med_mean_before[zone*PU_W+:PU_W]));

  a_med_ivar_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed && !apb_pwrite && med_ivar_address |->
      apb_prdata == DATA_W'(med_ivar_before[zone*PU_W+:PU_W]));

  a_med_stat_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed && !apb_pwrite && med_stat_address |-> apb_prdata == DATA_W'(med_fall_before));

  a_med_count_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed && !apb_pwrite && med_count_address |-> apb_prdata == med_count_before);

  a_med_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) completed && apb_pwrite && med_address |-> apb_pslverr);

  // SHADOW REGISTERS
  // A write acts at the end of its effect cycle, so a refused one would show
  // in the cycle after that.

  a_medmin_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_sh_medmin inside {[1 : MEDMIN_MAX]});

  a_refused_write_keeps_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed && apb_pwrite && apb_pslverr |-> ##SHADOW_LAG (out_of_reset < SHADOW_LAG || $stable(
    cfg_shadow
  ) && $stable(
    cfg_sh_lane_mask
  ) && $stable(
    cfg_sh_watchdog
  ) && $stable(
    cfg_sh_bp_limit
  ) && $stable(
    cfg_sh_medmin
  )));

  // APB MASTER
  // PSEL low before PREADY is the one protocol error the block defines (the transfer is
  // abandoned), so these rules hold only while PSEL stays high.

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> !apb_psel || apb_penable);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> !apb_psel || ($stable(
    apb_paddr
  ) && $stable(
    apb_pwrite
  ) && $stable(
    apb_pwdata
  )));

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |=> !apb_psel || (apb_penable && $stable(
    apb_paddr
  ) && $stable(
    apb_pwrite
  ) && $stable(
    apb_pwdata
  )));

  // STATUS AND COUNTERS

  for (genvar l = 0; l < OUT_LANES; l++) begin : g_lane
    a_lost_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) pk_ev_lost[l] |=> cfg_lost[l]);
  end

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cnt_clr |=> !cfg_cnt_clr);

endmodule

bind avp_config_regs avp_config_regs_chk #(
  .ADDR_W(ADDR_W),
  .DATA_W(DATA_W),
  .OUT_LANES(OUT_LANES),
  .ZONES(ZONES),
  .PU_W(PU_W),
  .RMEAN_ADDR(AVP_REG_PU_RMEAN0),
  .RIVAR_ADDR(AVP_REG_PU_RIVAR0),
  .MED_MEAN_ADDR(AVP_REG_MED_MEAN0),
  .MED_IVAR_ADDR(AVP_REG_MED_IVAR0),
  .MED_STAT_ADDR(AVP_REG_MED_STAT),
  .MED_COUNT_ADDR(AVP_REG_MED_COUNT),
  .COUNT_W(COUNT_W),
  .COUNT_STEP(AVP_MED_COUNT_STEP),
  .SHADOW_W($bits(
    {
      cfg_sh_bypass,
      cfg_sh_amode,
      cfg_sh_pumode,
      cfg_sh_k,
      cfg_sh_cone2,
      cfg_sh_floor2,
      cfg_sh_zb,
      cfg_sh_zwin,
      cfg_sh_mean,
      cfg_sh_ivar,
      cfg_sh_thr,
      cfg_sh_eshift
    }
  )),
  .LANES(LANES),
  .LIMIT_W(LIMIT_W),
  .MEDMIN_W(MEDMIN_W),
  .MEDMIN_MAX(AVP_MEDMIN_MAX)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .apb_psel(apb_psel),
  .apb_penable(apb_penable),
  .apb_pwrite(apb_pwrite),
  .apb_paddr(apb_paddr),
  .apb_pwdata(apb_pwdata),
  .apb_prdata(apb_prdata),
  .apb_pready(apb_pready),
  .apb_pslverr(apb_pslverr),
  .pe_rd_mean(pe_rd_mean),
  .pe_rd_ivar(pe_rd_ivar),
  .md_rd_mean(md_rd_mean),
  .md_rd_ivar(md_rd_ivar),
  .md_rd_fall(md_rd_fall),
  .md_rd_count(md_rd_count),
  .cfg_shadow({
    cfg_sh_bypass,
    cfg_sh_amode,
    cfg_sh_pumode,
    cfg_sh_k,
    cfg_sh_cone2,
    cfg_sh_floor2,
    cfg_sh_zb,
    cfg_sh_zwin,
    cfg_sh_mean,
    cfg_sh_ivar,
    cfg_sh_thr,
    cfg_sh_eshift
  }),
  .cfg_sh_lane_mask(cfg_sh_lane_mask),
  .cfg_sh_watchdog(cfg_sh_watchdog),
  .cfg_sh_bp_limit(cfg_sh_bp_limit),
  .cfg_sh_medmin(cfg_sh_medmin),
  .pk_ev_lost(pk_ev_lost),
  .cfg_pending(cfg_pending),
  .cfg_cdf_we(cfg_cdf_we),
  .cfg_cnt_clr(cfg_cnt_clr),
  .cfg_lost(cfg_lost)
);
