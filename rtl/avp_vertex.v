// Primary vertex finder over six banked z0 histograms
module avp_vertex (
  clk,
  rst_n,
  rx_hist_we,
  rx_hist_bin,
  rx_hist_inc,
  rx_hist_set,
  sq_vtx_v,
  sq_vtx_tag,
  vx_valid,
  vx_tag,
  vx_bin
);

  `include "avp_params.vh"
  `include "avp_sched.vh"

  parameter integer LANES = AVP_LANES;
  parameter integer BINS = AVP_BINS;
  parameter integer BIN_W = AVP_BIN_W;
  parameter integer RDBINS = AVP_RDBINS;
  parameter integer TAG_W = AVP_TAG_W;

  localparam integer BIN_IDX_W = $clog2(BINS);
  localparam integer BEATS = BINS / RDBINS;
  localparam integer BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam integer SLOT_W = (RDBINS > 1) ? $clog2(RDBINS) : 1;
  localparam integer PAIRS = (LANES + 1) / 2;
  localparam integer PAIR_W = BIN_W + 1;
  localparam integer SUM_W = BIN_W + $clog2(LANES);
  localparam integer WIN_W = SUM_W + 2;
  localparam integer RD_W = (RDBINS + 1) * BIN_W;
  localparam integer SIDE_W = 2 + BEAT_W + TAG_W;
  localparam integer ARG_LAT = ($clog2(RDBINS) + 1) / 2;
  localparam integer VTX_LAT = AVP_SCH_VTX_VALID - AVP_SCH_VTX_RD;
  localparam integer OUT_STAGES = VTX_LAT - BEATS - 3 - ARG_LAT;
  localparam [BEAT_W-1:0] LAST_BEAT = BEATS[BEAT_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] rx_hist_we;
  input wire [LANES*BIN_IDX_W-1:0] rx_hist_bin;
  input wire [LANES*BIN_W-1:0] rx_hist_inc;
  input wire rx_hist_set;
  input wire sq_vtx_v;
  input wire [TAG_W-1:0] sq_vtx_tag;
  output wire vx_valid;
  output wire [TAG_W-1:0] vx_tag;
  output wire [BIN_IDX_W-1:0] vx_bin;

  integer              pair;
  integer              slot;
  integer              stage;

  // READOUT SEQUENCE
  reg                  vx_rd_busy;
  reg     [BEAT_W-1:0] vx_rd_count;
  reg                  vx_rd_set_q;
  reg     [ TAG_W-1:0] vx_rd_tag_q;

  wire                 vx_rd_v = sq_vtx_v | vx_rd_busy;
  wire    [BEAT_W-1:0] vx_rd_beat = sq_vtx_v ? {BEAT_W{1'b0}} : vx_rd_count;
  wire                 vx_rd_set = sq_vtx_v ? sq_vtx_tag[0] : vx_rd_set_q;
  wire    [ TAG_W-1:0] vx_rd_tag = sq_vtx_v ? sq_vtx_tag : vx_rd_tag_q;
  wire                 vx_rd_last = vx_rd_beat == LAST_BEAT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vx_rd_busy  <= 1'b0;
      vx_rd_count <= {BEAT_W{1'b0}};
      vx_rd_set_q <= 1'b0;
      vx_rd_tag_q <= {TAG_W{1'b0}};
    end else if (vx_rd_v) begin
      vx_rd_busy  <= !vx_rd_last;
      vx_rd_count <= vx_rd_beat + 1'b1;
      vx_rd_set_q <= vx_rd_set;
      vx_rd_tag_q <= vx_rd_tag;
    end
  end

  // Clears every bin once after reset, because the bins have no reset of their own
  reg vx_init;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vx_init <= 1'b1;
    end else begin
      vx_init <= 1'b0;
    end
  end

  // HISTOGRAM BANKS
  reg                   vx_v_s1;
  reg                   vx_first_s1;
  reg                   vx_last_s1;
  reg  [    BEAT_W-1:0] vx_beat_s1;
  reg                   vx_set_s1;
  reg  [     TAG_W-1:0] vx_tag_s1;

  wire [LANES*RD_W-1:0] vx_rd_bins;

  genvar bank;

  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      avp_hist_bank #(
        .BINS  (BINS),
        .BIN_W (BIN_W),
        .RDBINS(RDBINS)
      ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .vx_wr_en   (rx_hist_we[bank]),
        .vx_wr_bin  (rx_hist_bin[bank*BIN_IDX_W+:BIN_IDX_W]),
        .vx_wr_inc  (rx_hist_inc[bank*BIN_W+:BIN_W]),
        .vx_wr_set  (rx_hist_set),
        .vx_rd_set  (vx_rd_set),
        .vx_rd_beat (vx_rd_beat),
        .vx_rd_bins (vx_rd_bins[bank*RD_W+:RD_W]),
        .vx_clr_en  (vx_v_s1),
        .vx_clr_set (vx_set_s1),
        .vx_clr_beat(vx_beat_s1),
        .vx_clr_all (vx_init)
      );
    end
  endgenerate

  // STAGE 1, LANE PAIR SUMS
  reg [PAIR_W-1:0] vx_pair_s1[0:PAIRS*(RDBINS+1)-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vx_v_s1 <= 1'b0;
    end else begin
      vx_v_s1 <= vx_rd_v;
    end
  end

  always @(posedge clk) begin
    vx_first_s1 <= sq_vtx_v;
    vx_last_s1  <= vx_rd_last;
    vx_beat_s1  <= vx_rd_beat;
    vx_set_s1   <= vx_rd_set;
    vx_tag_s1   <= vx_rd_tag;
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      for (slot = 0; slot <= RDBINS; slot = slot + 1) begin
        if (2 * pair + 1 < LANES) begin
          vx_pair_s1[pair*(RDBINS+1)+slot] <=
            {1'b0, vx_rd_bins[(2*pair)*RD_W+slot*BIN_W+:BIN_W]}
            + {1'b0, vx_rd_bins[(2*pair+1)*RD_W+slot*BIN_W+:BIN_W]};
        end else begin
          vx_pair_s1[pair*(RDBINS+1)+slot] <= {1'b0, vx_rd_bins[(2*pair)*RD_W+slot*BIN_W+:BIN_W]};
        end
      end
    end
  end

  // STAGE 2, BANK MERGE
  reg              vx_v_s2;
  reg              vx_first_s2;
  reg              vx_last_s2;
  reg [BEAT_W-1:0] vx_beat_s2;
  reg [ TAG_W-1:0] vx_tag_s2;
  reg [ SUM_W-1:0] vx_merge_s2                                  [0:RDBINS];
  reg [ SUM_W-1:0] vx_below_s2;  // top bin of the previous beat
  reg [ SUM_W-1:0] vx_merge_sum                                 [0:RDBINS];

  always @(*) begin
    for (slot = 0; slot <= RDBINS; slot = slot + 1) begin
      vx_merge_sum[slot] = {SUM_W{1'b0}};
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        vx_merge_sum[slot] = vx_merge_sum[slot] + {{(SUM_W - PAIR_W) {1'b0}}, vx_pair_s1[pair*(RDBINS+1)+slot]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vx_v_s2 <= 1'b0;
    end else begin
      vx_v_s2 <= vx_v_s1;
    end
  end

  always @(posedge clk) begin
    vx_first_s2 <= vx_first_s1;
    vx_last_s2  <= vx_last_s1;
    vx_beat_s2  <= vx_beat_s1;
    vx_tag_s2   <= vx_tag_s1;
    vx_below_s2 <= vx_first_s1 ? {SUM_W{1'b0}} : vx_merge_s2[RDBINS-1];
    for (slot = 0; slot <= RDBINS; slot = slot + 1) begin
      vx_merge_s2[slot] <= vx_merge_sum[slot];
    end
  end

  // STAGE 3, THREE BIN WINDOW
  reg                    vx_v_s3;
  reg [      SIDE_W-1:0] vx_side_s3;
  reg [RDBINS*WIN_W-1:0] vx_window_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vx_v_s3 <= 1'b0;
    end else begin
      vx_v_s3 <= vx_v_s2;
    end
  end

  always @(posedge clk) begin
    vx_side_s3 <= {vx_first_s2, vx_last_s2, vx_beat_s2, vx_tag_s2};
    for (slot = 0; slot < RDBINS; slot = slot + 1) begin
      vx_window_s3[slot*WIN_W+:WIN_W] <=
        {2'b00, (slot == 0) ? vx_below_s2 : vx_merge_s2[slot-1]}
        + {2'b00, vx_merge_s2[slot]}
        + {2'b00, vx_merge_s2[slot+1]};
    end
  end

  // BEAT ARGMAX
  wire              vx_arg_v;
  wire [SIDE_W-1:0] vx_arg_side;
  wire [ WIN_W-1:0] vx_arg_val;
  wire [SLOT_W-1:0] vx_arg_idx;

  avp_vertex_argmax #(
    .N     (RDBINS),
    .VAL_W (WIN_W),
    .SIDE_W(SIDE_W)
  ) u_argmax (
    .clk        (clk),
    .rst_n      (rst_n),
    .vx_in_v    (vx_v_s3),
    .vx_in_side (vx_side_s3),
    .vx_in_val  (vx_window_s3),
    .vx_out_v   (vx_arg_v),
    .vx_out_side(vx_arg_side),
    .vx_out_val (vx_arg_val),
    .vx_out_idx (vx_arg_idx)
  );

  wire                 vx_arg_first = vx_arg_side[SIDE_W-1];
  wire                 vx_arg_last = vx_arg_side[SIDE_W-2];
  wire [   BEAT_W-1:0] vx_arg_beat = vx_arg_side[TAG_W+:BEAT_W];
  wire [    TAG_W-1:0] vx_arg_tag = vx_arg_side[0+:TAG_W];

  // RUNNING MAXIMUM OVER BEATS
  reg                  vx_done_s7;
  reg  [    TAG_W-1:0] vx_tag_s7;
  reg  [    WIN_W-1:0] vx_best_val_s7;
  reg  [BIN_IDX_W-1:0] vx_best_bin_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vx_done_s7 <= 1'b0;
    end else begin
      vx_done_s7 <= vx_arg_v & vx_arg_last;
    end
  end

  // Beats arrive in bin order, so a later beat must be strictly larger to win
  always @(posedge clk) begin
    vx_tag_s7 <= vx_arg_tag;
    if (vx_arg_v && (vx_arg_first || vx_arg_val > vx_best_val_s7)) begin
      vx_best_val_s7 <= vx_arg_val;
      vx_best_bin_s7 <= {vx_arg_beat, vx_arg_idx};
    end
  end

  // OUTPUT ALIGNMENT
  reg [OUT_STAGES-1:0] vx_out_v;
  reg [     TAG_W-1:0] vx_out_tag[0:OUT_STAGES-1];
  reg [ BIN_IDX_W-1:0] vx_out_bin[0:OUT_STAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vx_out_v <= {OUT_STAGES{1'b0}};
    end else begin
      vx_out_v[0] <= vx_done_s7;
      for (stage = 1; stage < OUT_STAGES; stage = stage + 1) begin
        vx_out_v[stage] <= vx_out_v[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    vx_out_tag[0] <= vx_tag_s7;
    vx_out_bin[0] <= vx_best_bin_s7;
    for (stage = 1; stage < OUT_STAGES; stage = stage + 1) begin
      vx_out_tag[stage] <= vx_out_tag[stage-1];
      vx_out_bin[stage] <= vx_out_bin[stage-1];
    end
  end

  assign vx_valid = vx_out_v[OUT_STAGES-1];
  assign vx_tag   = vx_out_tag[OUT_STAGES-1];
  assign vx_bin   = vx_out_bin[OUT_STAGES-1];

endmodule
