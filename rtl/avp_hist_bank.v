// Saturating z0 histogram of one input lane, one set per region parity
module avp_hist_bank (
  clk,
  rst_n,
  vx_test_en,
  vx_wr_en,
  vx_wr_bin,
  vx_wr_inc,
  vx_wr_set,
  vx_rd_onehot,
  vx_rd_bins,
  vx_clr_en,
  vx_clr_set
);

  `include "avp_params.vh"

  parameter integer BINS = AVP_BINS;
  parameter integer BIN_W = AVP_BIN_W;
  parameter integer RDBINS = AVP_RDBINS;
  parameter integer GROUP_BINS = 16;  // bins behind one clock gate

  localparam integer SETS = 2;
  localparam integer GROUPS = BINS / GROUP_BINS;
  localparam integer BIN_IDX_W = $clog2(BINS);
  localparam integer SLOT_W = $clog2(GROUP_BINS);
  localparam integer BEATS = BINS / RDBINS;
  localparam integer RD_W = (RDBINS + 1) * BIN_W;
  localparam [BIN_W-1:0] BIN_MAX = {BIN_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire vx_test_en;
  input wire vx_wr_en;
  input wire [BIN_IDX_W-1:0] vx_wr_bin;
  input wire [BIN_W-1:0] vx_wr_inc;
  input wire vx_wr_set;
  input wire [BEATS-1:0] vx_rd_onehot;  // beat to read
  output reg [SETS*RD_W-1:0] vx_rd_bins;  // per set, beat bins and the first of the next beat
  input wire vx_clr_en;
  input wire vx_clr_set;

  integer                   set;
  integer                   group;
  integer                   beat;
  integer                   slot;
  integer                   bin;

  // UPDATE DECODE
  // The bin is decoded into a one-hot group per set and a one-hot slot in the
  // group before the input register, so that the read-modify-write cycle
  // starts from registered selects.
  wire    [    BIN_IDX_W:0] wr_set_bin = {vx_wr_set, vx_wr_bin};
  wire    [SETS*GROUPS-1:0] wr_group_in = {{(SETS * GROUPS - 1) {1'b0}}, 1'b1} << wr_set_bin[BIN_IDX_W:SLOT_W];
  wire    [ GROUP_BINS-1:0] wr_slot_in = {{(GROUP_BINS - 1) {1'b0}}, 1'b1} << wr_set_bin[SLOT_W-1:0];

  // UPDATE INPUT REGISTER
  reg                       wr_en_s1;
  reg     [SETS*GROUPS-1:0] wr_group_s1;
  reg     [ GROUP_BINS-1:0] wr_slot_s1;
  reg     [      BIN_W-1:0] wr_inc_s1;
  wire                      wr_gclk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_s1 <= 1'b0;
    end else begin
      wr_en_s1 <= vx_wr_en;
    end
  end

  // The gate takes the write enable port alone, because the input delay
  // leaves no time for logic in front of a gate latch, and for the same reason
  // the registers do not test the enable again. The gates of the bank take no
  // reset, since every enable is low in reset.
  avp_clock_gate u_gate_wr (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (vx_wr_en),
    .test_en(vx_test_en),
    .gclk   (wr_gclk)
  );

  always @(posedge wr_gclk) begin
    wr_group_s1 <= wr_group_in;
    wr_slot_s1  <= wr_slot_in;
    wr_inc_s1   <= vx_wr_inc;
  end

  // GROUP VALID BITS
  // A group is valid once written after the last clear of its set. An invalid
  // group reads as zero and is filled with zeros by its first write, so the
  // clear never has to touch the bins.
  reg [SETS*GROUPS-1:0] valid_q;
  reg [SETS*GROUPS-1:0] valid_clear;

  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        valid_clear[set*GROUPS+group] = vx_clr_en && (vx_clr_set == set[0]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {(SETS * GROUPS) {1'b0}};
    end else begin
      valid_q <= (valid_q | (wr_group_s1 & {(SETS * GROUPS) {wr_en_s1}})) & ~valid_clear;
    end
  end

  wire [SETS*BINS*BIN_W-1:0] bins_flat;

  // READ MODIFY WRITE
  reg  [          BIN_W-1:0] wr_old;
  reg  [          BIN_W-1:0] wr_group_word;

  always @(*) begin
    wr_old = {BIN_W{1'b0}};
    for (group = 0; group < SETS * GROUPS; group = group + 1) begin
      wr_group_word = {BIN_W{1'b0}};
      for (slot = 0; slot < GROUP_BINS; slot = slot + 1) begin
        wr_group_word = wr_group_word | (bins_flat[(group*GROUP_BINS+slot)*BIN_W+:BIN_W] & {BIN_W{wr_slot_s1[slot]}});
      end
      wr_old = wr_old | (wr_group_word & {BIN_W{wr_group_s1[group] & valid_q[group]}});
    end
  end

  wire [  BIN_W:0] wr_sum = {1'b0, wr_old} + {1'b0, wr_inc_s1};
  wire [BIN_W-1:0] wr_new = wr_sum[BIN_W] ? BIN_MAX : wr_sum[BIN_W-1:0];

  // READOUT OF BOTH SETS
  // The last beat has no upper neighbor, so its extra bin stays zero
  always @(*) begin
    vx_rd_bins = {(SETS * RD_W) {1'b0}};
    for (set = 0; set < SETS; set = set + 1) begin
      for (beat = 0; beat < BEATS; beat = beat + 1) begin
        for (slot = 0; slot <= RDBINS; slot = slot + 1) begin
          bin = beat * RDBINS + slot;
          if (bin < BINS) begin
            vx_rd_bins[set*RD_W+slot*BIN_W+:BIN_W] = vx_rd_bins[set*RD_W+slot*BIN_W+:BIN_W]
              | (bins_flat[(set*BINS+bin)*BIN_W+:BIN_W]
                 & {BIN_W{vx_rd_onehot[beat] & valid_q[set*GROUPS+(bin>>SLOT_W)]}});
          end
        end
      end
    end
  end

  // STORAGE, ONE CLOCK GATE PER GROUP
  genvar set_index;
  genvar group_index;
  genvar slot_index;

  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_set
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_group
        localparam integer FLAT = set_index * GROUPS + group_index;

        wire group_wr = wr_en_s1 & wr_group_s1[FLAT];
        wire group_valid = valid_q[FLAT];
        wire group_clk;

        avp_clock_gate u_gate (
          .clk    (clk),
          .rst_n  (1'b1),
          .en     (group_wr),
          .test_en(vx_test_en),
          .gclk   (group_clk)
        );

        for (slot_index = 0; slot_index < GROUP_BINS; slot_index = slot_index + 1) begin : g_bin
          reg [BIN_W-1:0] count_q;

          always @(posedge group_clk) begin
            if (group_wr) begin
              if (wr_slot_s1[slot_index]) begin
                count_q <= wr_new;
              end else if (!group_valid) begin
                count_q <= {BIN_W{1'b0}};
              end
            end
          end

          assign bins_flat[(FLAT*GROUP_BINS+slot_index)*BIN_W+:BIN_W] = count_q;
        end
      end
    end
  endgenerate

endmodule
