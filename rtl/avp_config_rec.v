// Per-region configuration records and the regions in flight of the configuration unit
module avp_config_rec (
  clk,
  rst_n,
  cfg_test_en,
  cfg_init,
  rx_open,
  rx_open_tag,
  sq_drain_v,
  sq_drain_tag,
  cfg_commit_fire,
  cfg_live_rec,
  cfg_reset_rec,
  cfg_active_bank,
  cfg_rec_flat,
  cfg_bank_busy
);

  `include "avp_params.vh"
  `include "avp_rec.vh"

  parameter integer TAGS = AVP_TAGS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer REC_W = AVP_REC_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_test_en;
  input wire cfg_init;
  input wire rx_open;
  input wire [TAG_W-1:0] rx_open_tag;
  input wire sq_drain_v;
  input wire [TAG_W-1:0] sq_drain_tag;
  input wire cfg_commit_fire;
  input wire [REC_W-1:0] cfg_live_rec;
  input wire [REC_W-1:0] cfg_reset_rec;
  input wire cfg_active_bank;
  output wire [TAGS*REC_W-1:0] cfg_rec_flat;
  output wire cfg_bank_busy;

  reg     [ TAGS-1:0] cfg_inflight;
  reg     [REC_W-1:0] cfg_live_prev;  // configuration in force one cycle before
  reg                 cfg_fired_q;  // commit took effect at the end of the cycle before
  reg                 cfg_open_q;  // region opened in the cycle before
  reg     [TAG_W-1:0] cfg_open_tag_q;
  wire                cfg_prev_gclk;
  wire    [ TAGS-1:0] cfg_region_bank;

  integer             tag;

  // REGIONS READING THE SHADOW BANK
  genvar region;
  generate
    for (region = 0; region < TAGS; region = region + 1) begin : g_region_bank
      assign cfg_region_bank[region] = cfg_rec_flat[region*REC_W+AVP_REC_CDFBANK];
    end
  endgenerate

  assign cfg_bank_busy = |(cfg_inflight & (cfg_region_bank ^{TAGS{cfg_active_bank}}));

  // REGION RECORDS
  // A record is written in the cycle after its region opens, from a copy of
  // the configuration in force one cycle behind, so that the record gates
  // take their enables from registers and no receiver output reaches a latch.
  // The copy follows a commit one cycle late, so it keeps the configuration
  // of the opening cycle also when a commit takes effect at its end. Until
  // the record is written, the copy is presented in its place.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_open_q     <= 1'b0;
      cfg_open_tag_q <= {TAG_W{1'b0}};
      cfg_fired_q    <= 1'b0;
      cfg_inflight   <= {TAGS{1'b0}};
    end else begin
      cfg_open_q     <= rx_open;
      cfg_open_tag_q <= rx_open_tag;
      cfg_fired_q    <= cfg_commit_fire;
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (rx_open && rx_open_tag == tag[TAG_W-1:0]) begin
          cfg_inflight[tag] <= 1'b1;
        end else if (sq_drain_v && sq_drain_tag == tag[TAG_W-1:0]) begin
          cfg_inflight[tag] <= 1'b0;
        end
      end
    end
  end

  // The gates below are also open from reset to the first clock after it,
  // because a simulation that starts with rst_n already low sees no falling
  // edge and applies the reset value only at a clock edge.
  avp_clock_gate u_gate_prev (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (cfg_init || cfg_fired_q),
    .test_en(cfg_test_en),
    .gclk   (cfg_prev_gclk)
  );

  always @(posedge cfg_prev_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_live_prev <= cfg_reset_rec;
    end else begin
      cfg_live_prev <= cfg_live_rec;
    end
  end

  genvar record;
  generate
    for (record = 0; record < TAGS; record = record + 1) begin : g_record
      wire             rec_fresh;
      wire             rec_en;
      wire             rec_gclk;
      reg  [REC_W-1:0] rec_q;

      assign rec_fresh = cfg_open_q && (cfg_open_tag_q == record[TAG_W-1:0]);
      assign rec_en    = cfg_init || rec_fresh;

      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (rec_en),
        .test_en(cfg_test_en),
        .gclk   (rec_gclk)
      );

      always @(posedge rec_gclk or negedge rst_n) begin
        if (!rst_n) begin
          rec_q <= cfg_reset_rec;
        end else begin
          rec_q <= cfg_live_prev;
        end
      end

      assign cfg_rec_flat[record*REC_W+:REC_W] = rec_fresh ? cfg_live_prev : rec_q;
    end
  endgenerate

endmodule
