// APB slave and register file of the configuration unit
module avp_config_regs (
  clk,
  rst_n,
  cfg_test_en,
  cfg_init,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_prdata,
  apb_pready,
  apb_pslverr,
  rx_region_open,
  pk_ev_lost,
  pk_bp_flag,
  mon_last_occ,
  mon_cnt_rdata,
  pe_rd_mean,
  pe_rd_ivar,
  md_rd_mean,
  md_rd_ivar,
  md_rd_fall,
  md_rd_count,
  cfg_cnt_idx,
  cfg_cnt_clr,
  cfg_cnt_clr_idx,
  cfg_pending,
  cfg_tbl_written,
  cfg_active_bank,
  cfg_bank_busy,
  cfg_tbl_answer,
  wt_cdf_rdata,
  cfg_commit_write,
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
  cfg_sh_eshift,
  cfg_sh_medmin,
  cfg_sh_lane_mask,
  cfg_sh_watchdog,
  cfg_sh_bp_limit,
  cfg_tbl_take,
  cfg_tbl_read,
  cfg_tbl_addr,
  cfg_tbl_data,
  cfg_cdf_we
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"
  `include "avp_rec.vh"
  `include "avp_regs.vh"

  parameter integer LANES = AVP_LANES;
  parameter integer OUT_LANES = AVP_OUT_LANES;
  parameter integer ZONES = AVP_ZONES;
  parameter integer ADDR_W = AVP_APB_ADDR_W;
  parameter integer DATA_W = AVP_APB_DATA_W;
  parameter integer CNT_NUM = AVP_CNT_NUM;
  parameter integer CDF_ADDR_W = AVP_CDF_IDX_W;
  parameter integer CDF_W = AVP_WGT_W;

  // FIELD WIDTHS
  localparam integer CNT_IDX_W = AVP_CNT_IDX_W;
  localparam integer BOUNDS = ZONES - 1;
  localparam integer CONE2_W = AVP_REC_CONE2_W;
  localparam integer FLOOR2_W = AVP_REC_FLOOR2_W;
  localparam integer ZB_W = AVP_REC_ZB_W;
  localparam integer ZWIN_W = AVP_REC_ZWIN_W;
  localparam integer PU_W = AVP_REC_PU_W;
  localparam integer ESHIFT_W = AVP_REC_ESHIFT_W;
  localparam integer K_W = AVP_REC_K_W;
  localparam integer PUMODE_W = AVP_REC_PUMODE_W;
  localparam integer MEDMIN_W = AVP_REC_MEDMIN_W;
  localparam integer COUNT_W = AVP_PE_N_W;
  localparam integer LIMIT_W = AVP_LIMIT_W;
  localparam integer WORD_LSB = AVP_APB_BYTE_W;  // word address above the byte bits
  localparam integer GROUP_LSB = WORD_LSB + AVP_ZONE_W;  // groups of one word per zone
  localparam integer WORD_A = ADDR_W - WORD_LSB;
  localparam integer GROUP_A = ADDR_W - GROUP_LSB;
  localparam [CONE2_W-1:0] CONE2_MAX = AVP_CONE2_MAX[CONE2_W-1:0];
  localparam [MEDMIN_W-1:0] MEDMIN_MAX = AVP_MEDMIN_MAX[MEDMIN_W-1:0];
  localparam [CNT_IDX_W:0] CNT_END = CNT_NUM[CNT_IDX_W:0];  // one bit wider, so a full power of two still fits
  localparam [AVP_ZONE_W-1:0] ZB_END = BOUNDS[AVP_ZONE_W-1:0];

  // APB STATES
  localparam integer APB_STATE_W = 3;

  localparam [APB_STATE_W-1:0] APB_IDLE = 3'd0;
  localparam [APB_STATE_W-1:0] APB_RESP = 3'd1;
  localparam [APB_STATE_W-1:0] APB_DONE = 3'd2;
  localparam [APB_STATE_W-1:0] APB_TBL_WAIT = 3'd3;
  localparam [APB_STATE_W-1:0] APB_TBL_READ = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire cfg_test_en;
  input wire cfg_init;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [ADDR_W-1:0] apb_paddr;
  input wire [DATA_W-1:0] apb_pwdata;
  output reg [DATA_W-1:0] apb_prdata;
  output reg apb_pready;
  output reg apb_pslverr;
  input wire rx_region_open;
  input wire [OUT_LANES-1:0] pk_ev_lost;
  input wire [OUT_LANES-1:0] pk_bp_flag;
  input wire [DATA_W-1:0] mon_last_occ;
  input wire [DATA_W-1:0] mon_cnt_rdata;
  input wire [ZONES*PU_W-1:0] pe_rd_mean;
  input wire [ZONES*PU_W-1:0] pe_rd_ivar;
  input wire [ZONES*PU_W-1:0] md_rd_mean;
  input wire [ZONES*PU_W-1:0] md_rd_ivar;
  input wire [ZONES-1:0] md_rd_fall;
  input wire [ZONES*COUNT_W-1:0] md_rd_count;
  output wire [CNT_IDX_W-1:0] cfg_cnt_idx;
  output wire cfg_cnt_clr;
  output reg [CNT_IDX_W-1:0] cfg_cnt_clr_idx;
  input wire cfg_pending;
  input wire cfg_tbl_written;
  input wire cfg_active_bank;
  input wire cfg_bank_busy;
  input wire cfg_tbl_answer;  // the table read of this transfer is answered
  input wire [CDF_W-1:0] wt_cdf_rdata;
  output wire cfg_commit_write;
  output reg cfg_sh_bypass;
  output reg cfg_sh_amode;
  output reg [PUMODE_W-1:0] cfg_sh_pumode;
  output reg [K_W-1:0] cfg_sh_k;  // raw, clamped when packed
  output reg [CONE2_W-1:0] cfg_sh_cone2;
  output reg [FLOOR2_W-1:0] cfg_sh_floor2;
  output reg [BOUNDS*ZB_W-1:0] cfg_sh_zb;
  output reg [ZONES*ZWIN_W-1:0] cfg_sh_zwin;
  output reg [ZONES*PU_W-1:0] cfg_sh_mean;
  output reg [ZONES*PU_W-1:0] cfg_sh_ivar;
  output reg [ZONES*PU_W-1:0] cfg_sh_thr;
  output reg [ESHIFT_W-1:0] cfg_sh_eshift;
  output reg [MEDMIN_W-1:0] cfg_sh_medmin;
  output reg [LANES-1:0] cfg_sh_lane_mask;
  output reg [LIMIT_W-1:0] cfg_sh_watchdog;
  output reg [LIMIT_W-1:0] cfg_sh_bp_limit;
  output reg cfg_tbl_take;
  output wire cfg_tbl_read;
  output wire [CDF_ADDR_W-1:0] cfg_tbl_addr;
  output wire [CDF_W-1:0] cfg_tbl_data;  // raw, clamped by the table path
  output wire cfg_cdf_we;

  // STATUS
  reg  [  OUT_LANES-1:0] cfg_lost;

  // APB INPUT REGISTERS
  reg                    cfg_psel_q;
  reg                    cfg_penable_q;
  reg                    cfg_pwrite_q;
  reg  [     WORD_A-1:0] cfg_word_q;
  reg  [     DATA_W-1:0] cfg_pwdata_q;
  wire                   cfg_in_gclk;

  // APB SLAVE STATE
  reg  [APB_STATE_W-1:0] cfg_apb_state;
  reg                    cfg_wr_ok_q;  // register write that takes effect if the transfer completes
  reg                    cfg_clr_q;
  reg                    cfg_tbl_we_q;  // table write held until the transfer completes
  reg                    cfg_clr_last_q;  // counter cleared in the cycle before
  wire                   cfg_clr_fresh;
  reg                    cfg_respond;
  reg                    cfg_respond_error;
  reg  [     DATA_W-1:0] cfg_respond_data;
  wire                   cfg_effect;
  wire                   cfg_resp_gclk;
  wire                   cfg_shadow_gclk;

  // DECODE AND READ DATA
  wire                   cfg_apb_start;
  wire                   cfg_reg_write;
  wire                   cfg_is_table;
  wire [    GROUP_A-1:0] cfg_group;
  wire [ AVP_ZONE_W-1:0] cfg_zone;
  wire                   cfg_is_counter;
  reg  [     DATA_W-1:0] cfg_reg_rdata;
  reg                    cfg_reg_ro;
  reg                    cfg_reg_shadow;
  reg                    cfg_reg_mapped;
  wire                   cfg_reg_error;
  wire [     DATA_W-1:0] cfg_status;
  wire                   cfg_status_read;
  wire [ ZONES*ZB_W-1:0] cfg_zb_padded;
  wire [   MEDMIN_W-1:0] cfg_medmin_field;
  wire [   MEDMIN_W-1:0] cfg_medmin_value;

  // APB INPUT REGISTERS
  // The control inputs are registered in every cycle. Address and write data
  // are clocked only while PSEL is high, which covers every cycle in which the
  // block reads them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_psel_q    <= 1'b0;
      cfg_penable_q <= 1'b0;
      cfg_pwrite_q  <= 1'b0;
    end else begin
      cfg_psel_q    <= apb_psel;
      cfg_penable_q <= apb_penable;
      cfg_pwrite_q  <= apb_pwrite;
    end
  end

  // The gate takes apb_psel with no logic in front of its latch, so the
  // address takes its reset value only from the reset edge.
  avp_clock_gate u_gate_in (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (apb_psel),
    .test_en(cfg_test_en),
    .gclk   (cfg_in_gclk)
  );

  wire unused_byte_address = |apb_paddr[AVP_APB_BYTE_W-1:0];

  // The address is reset because it also selects the counter that the
  // monitor presents.
  always @(posedge cfg_in_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_word_q <= {WORD_A{1'b0}};
    end else if (apb_psel) begin
      cfg_word_q <= apb_paddr[ADDR_W-1:WORD_LSB];
    end
  end

  always @(posedge cfg_in_gclk) begin
    if (apb_psel) begin
      cfg_pwdata_q <= apb_pwdata;
    end
  end

  // ADDRESS DECODE
  assign cfg_group = cfg_word_q[WORD_A-1:AVP_ZONE_W];
  assign cfg_zone = cfg_word_q[AVP_ZONE_W-1:0];
  assign cfg_is_table = cfg_word_q[WORD_A-1];
  assign cfg_is_counter = (cfg_word_q[WORD_A-1:CNT_IDX_W] == AVP_REG_CNT0[ADDR_W-1:CNT_IDX_W+WORD_LSB])
                          && ({1'b0, cfg_word_q[CNT_IDX_W-1:0]} < CNT_END);
  assign cfg_cnt_idx = cfg_word_q[CNT_IDX_W-1:0];
  assign cfg_tbl_addr = cfg_word_q[CDF_ADDR_W-1:0];
  assign cfg_tbl_data = cfg_pwdata_q[CDF_W-1:0];

  // The monitor applies a clear one cycle after the pulse, so a read of the
  // same counter in the cycle after the clear returns zero from here.
  assign cfg_clr_fresh = cfg_clr_last_q && (cfg_cnt_clr_idx == cfg_word_q[CNT_IDX_W-1:0]);
  assign cfg_zb_padded = {{(ZONES - BOUNDS) * ZB_W{1'b0}}, cfg_sh_zb};

  // MED_COUNT holds one byte per zone
  reg     [DATA_W-1:0] cfg_med_count;
  integer              zone;

  always @(*) begin
    cfg_med_count = {DATA_W{1'b0}};
    for (zone = 0; zone < ZONES; zone = zone + 1) begin
      cfg_med_count[zone*AVP_MED_COUNT_STEP+:COUNT_W] = md_rd_count[zone*COUNT_W+:COUNT_W];
    end
  end

  assign cfg_status = {
    {(DATA_W - AVP_STAT_BP0 - OUT_LANES) {1'b0}},
    pk_bp_flag,
    cfg_lost,
    cfg_tbl_written,
    cfg_active_bank,
    1'b0,
    cfg_pending
  };

  // REGISTER KINDS
  always @(*) begin
    cfg_reg_ro     = 1'b0;
    cfg_reg_shadow = 1'b0;
    cfg_reg_mapped = 1'b1;
    case (cfg_word_q)
      AVP_REG_ID[ADDR_W-1:WORD_LSB]:        cfg_reg_ro = 1'b1;
      AVP_REG_VERSION[ADDR_W-1:WORD_LSB]:   cfg_reg_ro = 1'b1;
      AVP_REG_CTRL[ADDR_W-1:WORD_LSB]:      cfg_reg_shadow = 1'b1;
      AVP_REG_COMMIT[ADDR_W-1:WORD_LSB]: begin
      end
      AVP_REG_LANE_MASK[ADDR_W-1:WORD_LSB]: cfg_reg_shadow = 1'b1;
      AVP_REG_WATCHDOG[ADDR_W-1:WORD_LSB]:  cfg_reg_shadow = 1'b1;
      AVP_REG_CONE2[ADDR_W-1:WORD_LSB]:     cfg_reg_shadow = 1'b1;
      AVP_REG_FLOOR2[ADDR_W-1:WORD_LSB]:    cfg_reg_shadow = 1'b1;
      AVP_REG_EST_SHIFT[ADDR_W-1:WORD_LSB]: cfg_reg_shadow = 1'b1;
      AVP_REG_BP_LIMIT[ADDR_W-1:WORD_LSB]:  cfg_reg_shadow = 1'b1;
      AVP_REG_MEDMIN[ADDR_W-1:WORD_LSB]:    cfg_reg_shadow = 1'b1;
      AVP_REG_STATUS[ADDR_W-1:WORD_LSB]: begin
      end
      AVP_REG_LAST_OCC[ADDR_W-1:WORD_LSB]:  cfg_reg_ro = 1'b1;
      AVP_REG_MED_STAT[ADDR_W-1:WORD_LSB]:  cfg_reg_ro = 1'b1;
      AVP_REG_MED_COUNT[ADDR_W-1:WORD_LSB]: cfg_reg_ro = 1'b1;
      default:                              cfg_reg_mapped = 1'b0;
    endcase

    // PER-ZONE GROUPS
    case (cfg_group)
      AVP_REG_ZONE_B0[ADDR_W-1:GROUP_LSB]: begin
        if (cfg_zone < ZB_END) begin
          cfg_reg_shadow = 1'b1;
          cfg_reg_mapped = 1'b1;
        end
      end
      AVP_REG_Z0_WIN0[ADDR_W-1:GROUP_LSB], AVP_REG_PU_MEAN0[ADDR_W-1:GROUP_LSB], AVP_REG_PU_IVAR0[ADDR_W-1:GROUP_LSB],
        AVP_REG_THRESH0[ADDR_W-1:GROUP_LSB]: begin
        cfg_reg_shadow = 1'b1;
        cfg_reg_mapped = 1'b1;
      end
      AVP_REG_PU_RMEAN0[ADDR_W-1:GROUP_LSB], AVP_REG_PU_RIVAR0[ADDR_W-1:GROUP_LSB], AVP_REG_MED_MEAN0[ADDR_W-1:GROUP_LSB],
        AVP_REG_MED_IVAR0[ADDR_W-1:GROUP_LSB]: begin
        cfg_reg_ro     = 1'b1;
        cfg_reg_mapped = 1'b1;
      end
      default: begin
      end
    endcase

    if (cfg_is_counter) begin
      cfg_reg_mapped = 1'b1;
    end
  end

  // READ DATA
  always @(*) begin
    cfg_reg_rdata = {DATA_W{1'b0}};
    case (cfg_word_q)
      AVP_REG_ID[ADDR_W-1:WORD_LSB]:        cfg_reg_rdata = AVP_RST_ID;
      AVP_REG_VERSION[ADDR_W-1:WORD_LSB]:   cfg_reg_rdata = AVP_RST_VERSION;
      AVP_REG_CTRL[ADDR_W-1:WORD_LSB]: begin
        cfg_reg_rdata[AVP_CTRL_BYPASS]           = cfg_sh_bypass;
        cfg_reg_rdata[AVP_CTRL_AMODE]            = cfg_sh_amode;
        cfg_reg_rdata[AVP_CTRL_PUMODE+:PUMODE_W] = cfg_sh_pumode;
        cfg_reg_rdata[AVP_CTRL_K_LSB+:K_W]       = cfg_sh_k;
      end
      AVP_REG_COMMIT[ADDR_W-1:WORD_LSB]:    cfg_reg_rdata[0] = cfg_pending;
      AVP_REG_LANE_MASK[ADDR_W-1:WORD_LSB]: cfg_reg_rdata[LANES-1:0] = cfg_sh_lane_mask;
      AVP_REG_WATCHDOG[ADDR_W-1:WORD_LSB]:  cfg_reg_rdata[LIMIT_W-1:0] = cfg_sh_watchdog;
      AVP_REG_CONE2[ADDR_W-1:WORD_LSB]:     cfg_reg_rdata[CONE2_W-1:0] = cfg_sh_cone2;
      AVP_REG_FLOOR2[ADDR_W-1:WORD_LSB]:    cfg_reg_rdata[FLOOR2_W-1:0] = cfg_sh_floor2;
      AVP_REG_EST_SHIFT[ADDR_W-1:WORD_LSB]: cfg_reg_rdata[ESHIFT_W-1:0] = cfg_sh_eshift;
      AVP_REG_BP_LIMIT[ADDR_W-1:WORD_LSB]:  cfg_reg_rdata[LIMIT_W-1:0] = cfg_sh_bp_limit;
      AVP_REG_MEDMIN[ADDR_W-1:WORD_LSB]:    cfg_reg_rdata[MEDMIN_W-1:0] = cfg_sh_medmin;
      AVP_REG_STATUS[ADDR_W-1:WORD_LSB]:    cfg_reg_rdata = cfg_status;
      AVP_REG_LAST_OCC[ADDR_W-1:WORD_LSB]:  cfg_reg_rdata = mon_last_occ;
      AVP_REG_MED_STAT[ADDR_W-1:WORD_LSB]:  cfg_reg_rdata[ZONES-1:0] = md_rd_fall;
      AVP_REG_MED_COUNT[ADDR_W-1:WORD_LSB]: cfg_reg_rdata = cfg_med_count;
      default: begin
      end
    endcase

    // PER-ZONE GROUPS
    case (cfg_group)
      AVP_REG_ZONE_B0[ADDR_W-1:GROUP_LSB]: begin
        if (cfg_zone < ZB_END) begin
          cfg_reg_rdata[ZB_W-1:0] = cfg_zb_padded[cfg_zone*ZB_W+:ZB_W];
        end
      end
      AVP_REG_Z0_WIN0[ADDR_W-1:GROUP_LSB]:   cfg_reg_rdata[ZWIN_W-1:0] = cfg_sh_zwin[cfg_zone*ZWIN_W+:ZWIN_W];
      AVP_REG_PU_MEAN0[ADDR_W-1:GROUP_LSB]:  cfg_reg_rdata[PU_W-1:0] = cfg_sh_mean[cfg_zone*PU_W+:PU_W];
      AVP_REG_PU_IVAR0[ADDR_W-1:GROUP_LSB]:  cfg_reg_rdata[PU_W-1:0] = cfg_sh_ivar[cfg_zone*PU_W+:PU_W];
      AVP_REG_THRESH0[ADDR_W-1:GROUP_LSB]:   cfg_reg_rdata[PU_W-1:0] = cfg_sh_thr[cfg_zone*PU_W+:PU_W];
      AVP_REG_PU_RMEAN0[ADDR_W-1:GROUP_LSB]: cfg_reg_rdata[PU_W-1:0] = pe_rd_mean[cfg_zone*PU_W+:PU_W];
      AVP_REG_PU_RIVAR0[ADDR_W-1:GROUP_LSB]: cfg_reg_rdata[PU_W-1:0] = pe_rd_ivar[cfg_zone*PU_W+:PU_W];
      AVP_REG_MED_MEAN0[ADDR_W-1:GROUP_LSB]: cfg_reg_rdata[PU_W-1:0] = md_rd_mean[cfg_zone*PU_W+:PU_W];
      AVP_REG_MED_IVAR0[ADDR_W-1:GROUP_LSB]: cfg_reg_rdata[PU_W-1:0] = md_rd_ivar[cfg_zone*PU_W+:PU_W];
      default: begin
      end
    endcase

    if (cfg_is_counter) begin
      cfg_reg_rdata = cfg_clr_fresh ? {DATA_W{1'b0}} : mon_cnt_rdata;
    end
  end

  // The region-open bit comes from the receiver late in the cycle, so it is
  // put into the response register with a select of its own.
  assign cfg_status_read = cfg_apb_start && !cfg_pwrite_q && (cfg_word_q == AVP_REG_STATUS[ADDR_W-1:WORD_LSB]);

  assign cfg_reg_error = !cfg_reg_mapped || (cfg_pwrite_q && (cfg_reg_ro || (cfg_reg_shadow && cfg_pending)));

  // APB TRANSFER
  // The block sees each port cycle one cycle late through the input
  // registers. A transfer starts when PSEL is seen high in the idle state,
  // which also takes a transfer that was held through reset. PREADY is a
  // one-cycle pulse, and the effect of a write waits for the cycle after it,
  // where the registered PSEL and PENABLE show whether the master completed
  // the transfer or abandoned it.
  assign cfg_apb_start = cfg_psel_q && ((cfg_apb_state == APB_IDLE) || (cfg_apb_state == APB_DONE && !cfg_penable_q));
  assign cfg_effect = (cfg_apb_state == APB_DONE) && cfg_psel_q && cfg_penable_q;
  assign cfg_reg_write = cfg_effect && cfg_wr_ok_q;
  assign cfg_cnt_clr = cfg_effect && cfg_clr_q;
  assign cfg_cdf_we = cfg_effect && cfg_tbl_we_q;
  assign cfg_commit_write = cfg_reg_write && (cfg_word_q == AVP_REG_COMMIT[ADDR_W-1:WORD_LSB]) && cfg_pwdata_q[0];
  assign cfg_tbl_read = cfg_tbl_take && !cfg_pwrite_q;

  // RESPONSE
  // A register transfer answers in its first access cycle and a table
  // transfer once the bank is free and, for a read, the word has come back.
  always @(*) begin
    cfg_respond       = 1'b0;
    cfg_respond_error = 1'b0;
    cfg_respond_data  = {DATA_W{1'b0}};
    cfg_tbl_take      = 1'b0;
    if (cfg_apb_start) begin
      if (cfg_is_table && !(cfg_pwrite_q && cfg_pending)) begin
        cfg_tbl_take = !cfg_bank_busy;
        cfg_respond  = !cfg_bank_busy && cfg_pwrite_q;
      end else begin
        cfg_respond       = 1'b1;
        cfg_respond_error = cfg_pwrite_q ? (cfg_is_table || cfg_reg_error) : !cfg_reg_mapped;
        cfg_respond_data  = (cfg_pwrite_q || !cfg_reg_mapped) ? {DATA_W{1'b0}} : cfg_reg_rdata;
      end
    end else if (cfg_apb_state == APB_TBL_WAIT && cfg_psel_q && !cfg_bank_busy) begin
      cfg_tbl_take = 1'b1;
      cfg_respond  = cfg_pwrite_q;
    end else if (cfg_apb_state == APB_TBL_READ && cfg_psel_q && cfg_tbl_answer) begin
      cfg_respond      = 1'b1;
      cfg_respond_data = {{(DATA_W - CDF_W) {1'b0}}, wt_cdf_rdata};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_apb_state  <= APB_IDLE;
      cfg_wr_ok_q    <= 1'b0;
      cfg_clr_q      <= 1'b0;
      cfg_tbl_we_q   <= 1'b0;
      cfg_clr_last_q <= 1'b0;
      apb_pready     <= 1'b0;
      apb_pslverr    <= 1'b0;
    end else begin
      cfg_clr_last_q <= cfg_cnt_clr;
      apb_pready     <= cfg_respond;
      apb_pslverr    <= cfg_respond_error;

      if (cfg_apb_start) begin
        cfg_wr_ok_q  <= cfg_pwrite_q && !cfg_is_table && !cfg_reg_error;
        cfg_clr_q    <= cfg_pwrite_q && cfg_is_counter;
        cfg_tbl_we_q <= cfg_pwrite_q && cfg_tbl_take;
        if (cfg_respond) begin
          cfg_apb_state <= APB_RESP;
        end else if (cfg_tbl_take) begin
          cfg_apb_state <= APB_TBL_READ;
        end else begin
          cfg_apb_state <= APB_TBL_WAIT;
        end
      end else begin
        case (cfg_apb_state)
          APB_TBL_WAIT: begin
            if (!cfg_psel_q) begin
              cfg_apb_state <= APB_IDLE;
            end else if (cfg_tbl_take) begin
              cfg_tbl_we_q  <= cfg_pwrite_q;
              cfg_apb_state <= cfg_pwrite_q ? APB_RESP : APB_TBL_READ;
            end
          end

          APB_TBL_READ: begin
            if (!cfg_psel_q) begin
              cfg_apb_state <= APB_IDLE;
            end else if (cfg_respond) begin
              cfg_apb_state <= APB_RESP;
            end
          end

          // PREADY is high in this cycle, and the registered PSEL shows the
          // first access cycle, so a transfer abandoned there ends here.
          APB_RESP: begin
            cfg_apb_state <= cfg_psel_q ? APB_DONE : APB_IDLE;
          end

          default: begin
            cfg_apb_state <= APB_IDLE;
          end
        endcase
      end
    end
  end

  // RESPONSE DATA AND COUNTER CLEAR INDEX
  // Clocked only while a transfer is in progress
  avp_clock_gate u_gate_resp (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (cfg_init || cfg_psel_q || (cfg_apb_state != APB_IDLE)),
    .test_en(cfg_test_en),
    .gclk   (cfg_resp_gclk)
  );

  always @(posedge cfg_resp_gclk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata      <= {DATA_W{1'b0}};
      cfg_cnt_clr_idx <= {CNT_IDX_W{1'b0}};
    end else begin
      if (cfg_respond) begin
        apb_prdata <= cfg_respond_data;
      end
      if (cfg_status_read) begin
        apb_prdata[AVP_STAT_OPEN] <= rx_region_open;
      end
      if (cfg_apb_start) begin
        cfg_cnt_clr_idx <= cfg_word_q[CNT_IDX_W-1:0];
      end
    end
  end

  // MEDMIN LIMITS
  assign cfg_medmin_field = cfg_pwdata_q[MEDMIN_W-1:0];
  assign cfg_medmin_value = (cfg_medmin_field == {MEDMIN_W{1'b0}}) ? {{(MEDMIN_W - 1) {1'b0}}, 1'b1} :
      (cfg_medmin_field > MEDMIN_MAX) ? MEDMIN_MAX : cfg_medmin_field;

  // SHADOW REGISTER WRITES
  // Clocked only by register writes, and open in reset for the reset values
  avp_clock_gate u_gate_shadow (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (cfg_init || cfg_reg_write),
    .test_en(cfg_test_en),
    .gclk   (cfg_shadow_gclk)
  );

  always @(posedge cfg_shadow_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sh_bypass    <= AVP_RST_CTRL[AVP_CTRL_BYPASS];
      cfg_sh_amode     <= AVP_RST_CTRL[AVP_CTRL_AMODE];
      cfg_sh_pumode    <= AVP_RST_CTRL[AVP_CTRL_PUMODE+:PUMODE_W];
      cfg_sh_k         <= AVP_RST_CTRL[AVP_CTRL_K_LSB+:K_W];
      cfg_sh_lane_mask <= AVP_RST_LANE_MASK[LANES-1:0];
      cfg_sh_watchdog  <= AVP_RST_WATCHDOG[LIMIT_W-1:0];
      cfg_sh_cone2     <= AVP_RST_CONE2[CONE2_W-1:0];
      cfg_sh_floor2    <= AVP_RST_FLOOR2[FLOOR2_W-1:0];
      cfg_sh_zb        <= {AVP_RST_ZONE_B2[ZB_W-1:0], AVP_RST_ZONE_B1[ZB_W-1:0], AVP_RST_ZONE_B0[ZB_W-1:0]};
      cfg_sh_zwin      <= {ZONES{AVP_RST_Z0_WIN[ZWIN_W-1:0]}};
      cfg_sh_mean      <= {ZONES{AVP_RST_PU_MEAN[PU_W-1:0]}};
      cfg_sh_ivar      <= {ZONES{AVP_RST_PU_IVAR[PU_W-1:0]}};
      cfg_sh_thr       <= {ZONES{AVP_RST_THRESH[PU_W-1:0]}};
      cfg_sh_eshift    <= AVP_RST_EST_SHIFT[ESHIFT_W-1:0];
      cfg_sh_bp_limit  <= AVP_RST_BP_LIMIT[LIMIT_W-1:0];
      cfg_sh_medmin    <= AVP_RST_MEDMIN[MEDMIN_W-1:0];
    end else if (cfg_reg_write && cfg_reg_shadow) begin
      case (cfg_word_q)
        AVP_REG_CTRL[ADDR_W-1:WORD_LSB]: begin
          cfg_sh_bypass <= cfg_pwdata_q[AVP_CTRL_BYPASS];
          cfg_sh_amode  <= cfg_pwdata_q[AVP_CTRL_AMODE];
          cfg_sh_pumode <= cfg_pwdata_q[AVP_CTRL_PUMODE+:PUMODE_W];
          cfg_sh_k      <= cfg_pwdata_q[AVP_CTRL_K_LSB+:K_W];
        end
        AVP_REG_LANE_MASK[ADDR_W-1:WORD_LSB]: cfg_sh_lane_mask <= cfg_pwdata_q[LANES-1:0];
        AVP_REG_WATCHDOG[ADDR_W-1:WORD_LSB]:  cfg_sh_watchdog <= cfg_pwdata_q[LIMIT_W-1:0];
        AVP_REG_CONE2[ADDR_W-1:WORD_LSB]: begin
          cfg_sh_cone2 <= (cfg_pwdata_q[CONE2_W-1:0] > CONE2_MAX) ? CONE2_MAX : cfg_pwdata_q[CONE2_W-1:0];
        end
        AVP_REG_FLOOR2[ADDR_W-1:WORD_LSB]:    cfg_sh_floor2 <= cfg_pwdata_q[FLOOR2_W-1:0];
        AVP_REG_EST_SHIFT[ADDR_W-1:WORD_LSB]: cfg_sh_eshift <= cfg_pwdata_q[ESHIFT_W-1:0];
        AVP_REG_BP_LIMIT[ADDR_W-1:WORD_LSB]:  cfg_sh_bp_limit <= cfg_pwdata_q[LIMIT_W-1:0];
        AVP_REG_MEDMIN[ADDR_W-1:WORD_LSB]:    cfg_sh_medmin <= cfg_medmin_value;
        default: begin
        end
      endcase

      case (cfg_group)
        AVP_REG_ZONE_B0[ADDR_W-1:GROUP_LSB]:  cfg_sh_zb[cfg_zone*ZB_W+:ZB_W] <= cfg_pwdata_q[ZB_W-1:0];
        AVP_REG_Z0_WIN0[ADDR_W-1:GROUP_LSB]:  cfg_sh_zwin[cfg_zone*ZWIN_W+:ZWIN_W] <= cfg_pwdata_q[ZWIN_W-1:0];
        AVP_REG_PU_MEAN0[ADDR_W-1:GROUP_LSB]: cfg_sh_mean[cfg_zone*PU_W+:PU_W] <= cfg_pwdata_q[PU_W-1:0];
        AVP_REG_PU_IVAR0[ADDR_W-1:GROUP_LSB]: cfg_sh_ivar[cfg_zone*PU_W+:PU_W] <= cfg_pwdata_q[PU_W-1:0];
        AVP_REG_THRESH0[ADDR_W-1:GROUP_LSB]:  cfg_sh_thr[cfg_zone*PU_W+:PU_W] <= cfg_pwdata_q[PU_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // LOST FRAME BITS
  // A lost frame in the cycle of a clearing write sets the bit again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_lost <= {OUT_LANES{1'b0}};
    end else if (cfg_reg_write && cfg_word_q == AVP_REG_STATUS[ADDR_W-1:WORD_LSB]) begin
      cfg_lost <= (cfg_lost & ~cfg_pwdata_q[AVP_STAT_LOST0+:OUT_LANES]) | pk_ev_lost;
    end else begin
      cfg_lost <= cfg_lost | pk_ev_lost;
    end
  end

endmodule
