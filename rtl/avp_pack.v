// Output packer: delay buffers, frame trailers and elastic output FIFOs
module avp_pack (
  clk,
  rst_n,
  pk_test_en,
  so_dr_v,
  so_dr_tag,
  so_dr_pair,
  so_dr_v0,
  so_dr_v1,
  so_dr_word0,
  so_dr_word1,
  so_dr_count,
  so_dr_pass,
  sq_stat_flat,
  cfg_rec_flat,
  cfg_bp_limit,
  bc_info_v,
  bc_info_tag,
  bc_capped,
  sq_outrd_v,
  sq_outrd_tag,
  m_tdata,
  m_tvalid,
  m_tready,
  m_tlast,
  pk_ev_drop,
  pk_ev_lost,
  pk_ev_bp,
  pk_bp_flag
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_frame.vh"
  `include "avp_rec.vh"
  `include "avp_regs.vh"

  parameter integer LANES = AVP_OUT_LANES;  // two, even and odd ranks
  parameter integer TAGS = AVP_TAGS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer KMAX = AVP_KMAX;
  parameter integer WORD_W = AVP_WORD_W;
  parameter integer DATA_W = AVP_DATA_W;
  parameter integer OBUF = AVP_OBUF_DEPTH;
  parameter integer OFIFO = AVP_OFIFO_DEPTH;
  parameter integer STAT_W = AVP_RST_W;
  parameter integer REC_W = AVP_REC_W;
  parameter integer PASS_W = AVP_PASS_W;
  parameter integer BP_W = AVP_LIMIT_W;

  localparam integer PAIRS = KMAX / 2;
  localparam integer PAIR_W = $clog2(PAIRS);
  localparam integer ADDR_W = $clog2(OBUF);
  localparam integer SLOT_W = ADDR_W - PAIR_W;
  localparam integer COUNT_W = $clog2(KMAX + 1);
  localparam integer STEP_W = COUNT_W;
  localparam integer OCNT_W = $clog2(OFIFO) + 1;
  localparam integer CNT_W = AVP_OTR_CNT_W;
  localparam integer RUN_W = BP_W + 1;
  localparam integer K_W = AVP_REC_K_W;

  localparam integer PAIRS_AT = PAIRS;
  localparam [STEP_W-1:0] STEP_LAST = PAIRS_AT[STEP_W-1:0];
  localparam integer ROOM_CAND_AT = OFIFO - 2;
  localparam [OCNT_W-1:0] ROOM_CAND = ROOM_CAND_AT[OCNT_W-1:0];
  localparam integer ROOM_TRL_AT = OFIFO - 1;
  localparam [OCNT_W-1:0] ROOM_TRL = ROOM_TRL_AT[OCNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire pk_test_en;
  input wire so_dr_v;
  input wire [TAG_W-1:0] so_dr_tag;
  input wire [PAIR_W-1:0] so_dr_pair;
  input wire so_dr_v0;
  input wire so_dr_v1;
  input wire [DATA_W-1:0] so_dr_word0;
  input wire [DATA_W-1:0] so_dr_word1;
  input wire [COUNT_W-1:0] so_dr_count;
  input wire [PASS_W-1:0] so_dr_pass;
  input wire [TAGS*STAT_W-1:0] sq_stat_flat;
  input wire [TAGS*REC_W-1:0] cfg_rec_flat;
  input wire [BP_W-1:0] cfg_bp_limit;
  input wire bc_info_v;
  input wire [TAG_W-1:0] bc_info_tag;
  input wire bc_capped;
  input wire sq_outrd_v;
  input wire [TAG_W-1:0] sq_outrd_tag;
  output wire [LANES*WORD_W-1:0] m_tdata;
  output wire [LANES-1:0] m_tvalid;
  input wire [LANES-1:0] m_tready;
  output wire [LANES-1:0] m_tlast;
  output reg [LANES-1:0] pk_ev_drop;
  output reg [LANES-1:0] pk_ev_lost;
  output reg [LANES-1:0] pk_ev_bp;
  output reg [LANES-1:0] pk_bp_flag;

  // REGION STATUS BY TAG
  reg  [   TAGS*COUNT_W-1:0] pk_tab_count;
  reg  [    TAGS*PASS_W-1:0] pk_tab_pass;
  reg  [           TAGS-1:0] pk_tab_capped;

  // DRAIN STAGE
  reg  [         SLOT_W-1:0] pk_dr_slot_q;
  reg  [         PAIR_W-1:0] pk_dr_pair_q;
  reg  [          LANES-1:0] pk_dr_lane_v_q;

  // FRAME START
  reg  [          TAG_W-1:0] pk_tag_q;
  wire [         STAT_W-1:0] pk_stat;
  wire [            K_W-1:0] pk_k;
  wire                       pk_bypass;
  wire [        COUNT_W-1:0] pk_held;
  wire                       pk_bad;
  wire [        COUNT_W-1:0] pk_n;
  reg                        pk_go_s1;
  wire                       pk_frame_gclk;
  reg  [         SLOT_W-1:0] pk_frame_slot;
  reg  [        COUNT_W-1:0] pk_frame_n;
  reg  [   AVP_REGNUM_W-1:0] pk_frame_regnum;
  reg  [         PASS_W-1:0] pk_frame_pass;
  reg  [AVP_FLG_DROPPED-1:0] pk_frame_flags;

  // READ AND WRITE STEPS
  reg                        pk_rd_run;
  reg  [         STEP_W-1:0] pk_rd_step;
  reg                        pk_wr_run;
  reg  [         STEP_W-1:0] pk_wr_step;
  wire [         ADDR_W-1:0] pk_raddr;

  // STATUS TABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_tab_count  <= {TAGS * COUNT_W{1'b0}};
      pk_tab_pass   <= {TAGS * PASS_W{1'b0}};
      pk_tab_capped <= {TAGS{1'b0}};
    end else begin
      if (so_dr_v && so_dr_pair == {PAIR_W{1'b0}}) begin
        pk_tab_count[so_dr_tag*COUNT_W+:COUNT_W] <= so_dr_count;
        pk_tab_pass[so_dr_tag*PASS_W+:PASS_W]    <= so_dr_pass;
      end
      if (bc_info_v) begin
        pk_tab_capped[bc_info_tag] <= bc_capped;
      end
    end
  end

  // DRAIN STAGE
  // Each pair is registered before its delay buffer write, so the write
  // enables of the buffers come from registers. A word register is clocked
  // only with a valid rank on its lane.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_dr_slot_q   <= {SLOT_W{1'b0}};
      pk_dr_pair_q   <= {PAIR_W{1'b0}};
      pk_dr_lane_v_q <= {LANES{1'b0}};
    end else begin
      pk_dr_lane_v_q <= {so_dr_v1, so_dr_v0} & {LANES{so_dr_v}};
      if (so_dr_v) begin
        pk_dr_slot_q <= so_dr_tag[SLOT_W-1:0];
        pk_dr_pair_q <= so_dr_pair;
      end
    end
  end

  // FRAME START
  // The tag is registered at outrd and the frame fields one cycle later,
  // from the record and status of that tag, in a bank clocked only then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_go_s1 <= 1'b0;
      pk_tag_q <= {TAG_W{1'b0}};
    end else begin
      pk_go_s1 <= sq_outrd_v;
      if (sq_outrd_v) begin
        pk_tag_q <= sq_outrd_tag;
      end
    end
  end

  assign pk_stat   = sq_stat_flat[pk_tag_q*STAT_W+:STAT_W];
  assign pk_k      = cfg_rec_flat[pk_tag_q*REC_W+AVP_REC_K+:K_W];
  assign pk_bypass = cfg_rec_flat[pk_tag_q*REC_W+AVP_REC_BYPASS];
  assign pk_held   = pk_tab_count[pk_tag_q*COUNT_W+:COUNT_W];
  assign pk_bad    = pk_stat[AVP_RST_CRC] | pk_stat[AVP_RST_REGNUM_ERR] | pk_stat[AVP_RST_TIMEOUT];
  assign pk_n      = pk_bad ? {COUNT_W{1'b0}} : ((pk_k < pk_held) ? pk_k[COUNT_W-1:0] : pk_held);

  // Record and status fields that the packer does not read
  wire pk_unused = &{1'b0,
                     pk_stat[AVP_RST_NNE+AVP_RST_NNE_W-1:AVP_RST_NCH],
                     cfg_rec_flat[pk_tag_q*REC_W+AVP_REC_AMODE+:AVP_REC_K-AVP_REC_AMODE],
                     cfg_rec_flat[pk_tag_q*REC_W+AVP_REC_CONE2+:REC_W-AVP_REC_CONE2]};

  avp_clock_gate u_gate_frame (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (pk_go_s1),
    .test_en(pk_test_en),
    .gclk   (pk_frame_gclk)
  );

  always @(posedge pk_frame_gclk) begin
    if (pk_go_s1) begin
      pk_frame_slot                    <= pk_tag_q[SLOT_W-1:0];
      pk_frame_n                       <= pk_n;
      pk_frame_regnum                  <= pk_stat[AVP_RST_REGNUM+:AVP_REGNUM_W];
      pk_frame_pass                    <= pk_tab_pass[pk_tag_q*PASS_W+:PASS_W];
      pk_frame_flags[AVP_FLG_CH_TRUNC] <= pk_stat[AVP_RST_CH_TRUNC];
      pk_frame_flags[AVP_FLG_NE_TRUNC] <= pk_stat[AVP_RST_NE_TRUNC];
      pk_frame_flags[AVP_FLG_CAPPED]   <= pk_tab_capped[pk_tag_q];
      pk_frame_flags[AVP_FLG_CRC]      <= pk_stat[AVP_RST_CRC];
      pk_frame_flags[AVP_FLG_REGNUM]   <= pk_stat[AVP_RST_REGNUM_ERR];
      pk_frame_flags[AVP_FLG_TIMEOUT]  <= pk_stat[AVP_RST_TIMEOUT];
      pk_frame_flags[AVP_FLG_BYPASS]   <= pk_bypass;
    end
  end

  // STEPS
  // Step s reads pair s of the region's slot and writes it one cycle later,
  // with the trailer at the step after the lane's last candidate. The frame
  // fields are loaded in the cycle before step 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_rd_run  <= 1'b0;
      pk_rd_step <= {STEP_W{1'b0}};
      pk_wr_run  <= 1'b0;
      pk_wr_step <= {STEP_W{1'b0}};
    end else begin
      if (pk_go_s1) begin
        pk_rd_run  <= 1'b1;
        pk_rd_step <= {STEP_W{1'b0}};
      end else if (pk_rd_run) begin
        pk_rd_step <= pk_rd_step + 1'b1;
        if (pk_rd_step == STEP_LAST) begin
          pk_rd_run <= 1'b0;
        end
      end
      pk_wr_run  <= pk_rd_run;
      pk_wr_step <= pk_rd_step;
    end
  end

  assign pk_raddr = {pk_frame_slot, pk_rd_step[PAIR_W-1:0]};

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [COUNT_W-1:0] pk_lane_n;
      wire               pk_rd_en;
      wire [ WORD_W-1:0] pk_rdata;
      wire               pk_word_gclk;
      reg  [ DATA_W-1:0] pk_dr_word_q;
      wire [ OCNT_W-1:0] pk_count_next;
      wire               pk_is_cand;
      wire               pk_is_trl;
      reg                pk_cand_ok;
      reg                pk_trl_ok;
      reg                pk_wr_en;
      wire               pk_stall;
      wire [  RUN_W-1:0] pk_run_next;
      wire               pk_flag_next;
      reg  [ WORD_W-1:0] pk_trailer;
      reg  [  CNT_W-1:0] pk_lcnt;
      reg                pk_dropped;
      reg                pk_lost_pend;
      reg  [  RUN_W-1:0] pk_run;
      reg                pk_stall_q;

      // Lane 0 takes ranks 0, 2, 4 and lane 1 ranks 1, 3, 5.
      assign pk_lane_n = (lane == 0) ? ((pk_frame_n + 1'b1) >> 1) : (pk_frame_n >> 1);
      assign pk_rd_en  = pk_rd_run & (pk_rd_step < pk_lane_n);

      // DRAIN WORD
      avp_clock_gate u_gate_word (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     ((lane == 0) ? so_dr_v0 : so_dr_v1),
        .test_en(pk_test_en),
        .gclk   (pk_word_gclk)
      );

      always @(posedge pk_word_gclk) begin
        if ((lane == 0) ? so_dr_v0 : so_dr_v1) begin
          pk_dr_word_q <= (lane == 0) ? so_dr_word0 : so_dr_word1;
        end
      end

      // DELAY BUFFER
      avp_ram_1r1w #(
        .DEPTH (OBUF),
        .WIDTH (WORD_W),
        .ADDR_W(ADDR_W)
      ) u_obuf (
        .clk    (clk),
        .rst_n  (rst_n),
        .test_en(pk_test_en),
        .we     (pk_dr_lane_v_q[lane]),
        .waddr  ({pk_dr_slot_q, pk_dr_pair_q}),
        .wdata  ({{(WORD_W - DATA_W) {1'b0}}, pk_dr_word_q}),
        .re     (pk_rd_en),
        .raddr  (pk_raddr),
        .rdata  (pk_rdata)
      );

      // WRITE DECISION
      // Room is judged on the count at the start of the write cycle, before
      // any transfer at the port in that cycle. The decision is formed in the
      // read cycle before from the next count, so the FIFO write enable and
      // the clock gates of its entries come from registers.
      assign pk_is_cand = pk_wr_run & (pk_wr_step < pk_lane_n);
      assign pk_is_trl  = pk_wr_run & (pk_wr_step == pk_lane_n);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pk_cand_ok <= 1'b0;
          pk_trl_ok  <= 1'b0;
          pk_wr_en   <= 1'b0;
        end else begin
          pk_cand_ok <= (pk_count_next <= ROOM_CAND);
          pk_trl_ok <= (pk_count_next <= ROOM_TRL);
          pk_wr_en   <= pk_rd_run & (((pk_rd_step < pk_lane_n) & (pk_count_next <= ROOM_CAND)) |
                                     ((pk_rd_step == pk_lane_n) & (pk_count_next <= ROOM_TRL)));
        end
      end

      always @(*) begin
        pk_trailer                                    = {WORD_W{1'b0}};
        pk_trailer[AVP_OTR_REGNUM_LSB+:AVP_REGNUM_W]  = pk_frame_regnum;
        pk_trailer[AVP_OTR_LCNT_LSB+:CNT_W]           = pk_lcnt;
        pk_trailer[AVP_OTR_RCNT_LSB+:CNT_W]           = {{(CNT_W - COUNT_W) {1'b0}}, pk_frame_n};
        pk_trailer[AVP_OTR_PASS_LSB+:CNT_W]           = pk_frame_pass;
        pk_trailer[AVP_OTR_FLAG_LSB+:AVP_FLG_DROPPED] = pk_frame_flags;
        pk_trailer[AVP_OTR_FLAG_LSB+AVP_FLG_DROPPED]  = pk_dropped;
        pk_trailer[AVP_OTR_FLAG_LSB+AVP_FLG_LOST]     = pk_lost_pend;
        pk_trailer[AVP_OTR_FLAG_LSB+AVP_FLG_BP]       = pk_bp_flag[lane];
      end

      // FRAME STATE
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pk_lcnt          <= {CNT_W{1'b0}};
          pk_dropped       <= 1'b0;
          pk_lost_pend     <= 1'b0;
          pk_ev_drop[lane] <= 1'b0;
          pk_ev_lost[lane] <= 1'b0;
        end else begin
          if (pk_go_s1) begin
            pk_lcnt    <= {CNT_W{1'b0}};
            pk_dropped <= 1'b0;
          end else if (pk_is_cand) begin
            if (pk_cand_ok) begin
              pk_lcnt <= pk_lcnt + 1'b1;
            end else begin
              pk_dropped <= 1'b1;
            end
          end
          if (pk_is_trl) begin
            pk_lost_pend <= ~pk_trl_ok;
          end
          pk_ev_drop[lane] <= pk_is_cand & ~pk_cand_ok;
          pk_ev_lost[lane] <= pk_is_trl & ~pk_trl_ok;
        end
      end

      // OUTPUT FIFO
      avp_out_fifo #(
        .DEPTH(OFIFO),
        .WIDTH(WORD_W)
      ) u_ofifo (
        .clk          (clk),
        .rst_n        (rst_n),
        .test_en      (pk_test_en),
        .of_wr_en     (pk_wr_en),
        .of_wr_data   (pk_is_trl ? pk_trailer : pk_rdata),
        .of_wr_last   (pk_is_trl),
        .of_count_next(pk_count_next),
        .of_tdata     (m_tdata[lane*WORD_W+:WORD_W]),
        .of_tvalid    (m_tvalid[lane]),
        .of_tready    (m_tready[lane]),
        .of_tlast     (m_tlast[lane])
      );

      // SUSTAINED BACKPRESSURE
      // The stall of the port is registered first, so the flag rises two
      // cycles after the stalled cycle that reaches the limit.
      assign pk_stall     = m_tvalid[lane] & ~m_tready[lane];
      assign pk_run_next  = pk_stall_q ? (pk_run + {{(RUN_W - 1) {1'b0}}, ~&pk_run}) : {RUN_W{1'b0}};
      assign pk_flag_next = (pk_run_next > {1'b0, cfg_bp_limit});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pk_stall_q       <= 1'b0;
          pk_run           <= {RUN_W{1'b0}};
          pk_bp_flag[lane] <= 1'b0;
          pk_ev_bp[lane]   <= 1'b0;
        end else begin
          pk_stall_q       <= pk_stall;
          pk_run           <= pk_run_next;
          pk_bp_flag[lane] <= pk_flag_next;
          pk_ev_bp[lane]   <= pk_flag_next & ~pk_bp_flag[lane];
        end
      end
    end
  endgenerate

endmodule
