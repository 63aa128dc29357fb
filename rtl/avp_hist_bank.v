// Saturating z0 histogram of one input lane, one set per region parity
module avp_hist_bank (
  clk,
  rst_n,
  vx_wr_en,
  vx_wr_bin,
  vx_wr_inc,
  vx_wr_set,
  vx_rd_set,
  vx_rd_beat,
  vx_rd_bins,
  vx_clr_en,
  vx_clr_set,
  vx_clr_beat,
  vx_clr_all
);

  `include "avp_params.vh"

  parameter integer BINS = AVP_BINS;
  parameter integer BIN_W = AVP_BIN_W;
  parameter integer RDBINS = AVP_RDBINS;

  localparam integer SETS = 2;
  localparam integer BIN_IDX_W = $clog2(BINS);
  localparam integer BEATS = BINS / RDBINS;
  localparam integer BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam [BIN_W-1:0] BIN_MAX = {BIN_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire vx_wr_en;
  input wire [BIN_IDX_W-1:0] vx_wr_bin;
  input wire [BIN_W-1:0] vx_wr_inc;
  input wire vx_wr_set;
  input wire vx_rd_set;
  input wire [BEAT_W-1:0] vx_rd_beat;
  output reg [(RDBINS+1)*BIN_W-1:0] vx_rd_bins;  // beat bins and the first of the next beat
  input wire vx_clr_en;
  input wire vx_clr_set;
  input wire [BEAT_W-1:0] vx_clr_beat;
  input wire vx_clr_all;

  integer                 beat;
  integer                 slot;
  integer                 bin;

  // UPDATE INPUT REGISTER
  reg                     wr_en_s1;
  reg     [BIN_IDX_W-1:0] wr_bin_s1;
  reg     [    BIN_W-1:0] wr_inc_s1;
  reg                     wr_set_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_s1 <= 1'b0;
    end else begin
      wr_en_s1 <= vx_wr_en;
    end
  end

  always @(posedge clk) begin
    wr_bin_s1 <= vx_wr_bin;
    wr_inc_s1 <= vx_wr_inc;
    wr_set_s1 <= vx_wr_set;
  end

  // DECODE
  wire [           BINS-1:0] wr_onehot = {{(BINS - 1) {1'b0}}, 1'b1} << wr_bin_s1;
  wire [          BEATS-1:0] rd_beat_onehot = {{(BEATS - 1) {1'b0}}, 1'b1} << vx_rd_beat;
  wire [          BEATS-1:0] clr_beat_onehot = {{(BEATS - 1) {1'b0}}, 1'b1} << vx_clr_beat;

  wire [SETS*BINS*BIN_W-1:0] bins_flat;

  // READ MODIFY WRITE
  reg  [          BIN_W-1:0] wr_old;

  always @(*) begin
    wr_old = {BIN_W{1'b0}};
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      wr_old = wr_old
        | (bins_flat[bin*BIN_W +: BIN_W] & {BIN_W{wr_onehot[bin] & !wr_set_s1}})
        | (bins_flat[(BINS+bin)*BIN_W +: BIN_W] & {BIN_W{wr_onehot[bin] & wr_set_s1}});
    end
  end

  wire [  BIN_W:0] wr_sum = {1'b0, wr_old} + {1'b0, wr_inc_s1};
  wire [BIN_W-1:0] wr_new = wr_sum[BIN_W] ? BIN_MAX : wr_sum[BIN_W-1:0];

  // READOUT
  always @(*) begin
    vx_rd_bins = {((RDBINS + 1) * BIN_W) {1'b0}};
    for (beat = 0; beat < BEATS; beat = beat + 1) begin
      for (slot = 0; slot < RDBINS; slot = slot + 1) begin
        vx_rd_bins[slot*BIN_W +: BIN_W] = vx_rd_bins[slot*BIN_W +: BIN_W]
          | (bins_flat[(beat*RDBINS+slot)*BIN_W +: BIN_W]
             & {BIN_W{rd_beat_onehot[beat] & !vx_rd_set}})
          | (bins_flat[(BINS+beat*RDBINS+slot)*BIN_W +: BIN_W]
             & {BIN_W{rd_beat_onehot[beat] & vx_rd_set}});
      end
    end

    // The last beat has no upper neighbor, so its extra bin stays zero
    for (beat = 0; beat < BEATS - 1; beat = beat + 1) begin
      vx_rd_bins[RDBINS*BIN_W +: BIN_W] = vx_rd_bins[RDBINS*BIN_W +: BIN_W]
        | (bins_flat[((beat+1)*RDBINS)*BIN_W +: BIN_W]
           & {BIN_W{rd_beat_onehot[beat] & !vx_rd_set}})
        | (bins_flat[(BINS+(beat+1)*RDBINS)*BIN_W +: BIN_W]
           & {BIN_W{rd_beat_onehot[beat] & vx_rd_set}});
    end
  end

  // STORAGE, ONE CLOCK GATE PER SET
  genvar set;
  genvar index;

  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      wire set_wr = wr_en_s1 && (wr_set_s1 == set);
      wire set_clr = vx_clr_en && (vx_clr_set == set);
      wire set_clk;

      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (set_wr | set_clr | vx_clr_all),
        .test_en(1'b0),
        .gclk   (set_clk)
      );

      for (index = 0; index < BINS; index = index + 1) begin : g_bin
        reg  [BIN_W-1:0] count_q;
        wire             clear = vx_clr_all | (set_clr & clr_beat_onehot[index/RDBINS]);
        wire             write = set_wr & wr_onehot[index];

        always @(posedge set_clk) begin
          if (clear) begin
            count_q <= {BIN_W{1'b0}};
          end else if (write) begin
            count_q <= wr_new;
          end
        end

        assign bins_flat[(set*BINS+index)*BIN_W+:BIN_W] = count_q;
      end
    end
  endgenerate

endmodule
