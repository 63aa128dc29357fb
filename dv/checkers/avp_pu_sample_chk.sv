// Pileup sample tap: samples from kept PU charged in the cone, alpha and zone
module avp_pu_sample_chk #(
  parameter int                LANES   = 2,
  parameter int                TAGS    = 8,
  parameter int                TAG_W   = 3,
  parameter int                REC_W   = 320,
  parameter int                DATA_W  = 64,
  parameter int                ALPHA_W = 16,
  parameter int                ZONES   = 4,
  parameter int                ZONE_W  = 2,
  parameter int                KIND_W  = 2,
  parameter logic [KIND_W-1:0] KIND_PU = 2,
  parameter int                ETA_LSB = 16,
  parameter int                ETA_W   = 12,
  parameter int                ZB_LSB  = 41,
  parameter int                ZB_W    = 12
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     al_v,
  input logic [        TAG_W-1:0] al_tag,
  input logic [LANES*ALPHA_W-1:0] al_alpha,
  input logic [        LANES-1:0] al_incone,
  input logic [ LANES*KIND_W-1:0] bc_slot_kind,
  input logic [ LANES*DATA_W-1:0] bc_slot_word,
  input logic [   TAGS*REC_W-1:0] cfg_rec_flat,
  input logic                     ps_v,
  input logic [        TAG_W-1:0] ps_tag,
  input logic [        LANES-1:0] ps_take,
  input logic [LANES*ALPHA_W-1:0] ps_alpha,
  input logic [ LANES*ZONE_W-1:0] ps_zone
);

  // Zone of a slot, the number of boundaries of its record at or below |eta|
  function automatic int zone_of(logic [ETA_W-1:0] eta, logic [REC_W-1:0] record);
    int magnitude = int'($signed(eta));
    int zone = 0;
    if (magnitude < 0) magnitude = -magnitude;
    for (int b = 0; b < ZONES - 1; b++) begin
      if (int'(record[ZB_LSB+b*ZB_W+:ZB_W]) <= magnitude) zone++;
    end
    return zone;
  endfunction

  // SLOT PAIR AT THE TAP
  logic                     pair_v;
  logic [        TAG_W-1:0] pair_tag;
  logic [        LANES-1:0] sample_expected;
  logic [LANES*ALPHA_W-1:0] alpha_expected;
  logic [ LANES*ZONE_W-1:0] zone_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_v          <= 1'b0;
      sample_expected <= '0;
    end else begin
      pair_v <= al_v;
      for (int l = 0; l < LANES; l++) begin
        sample_expected[l] <= al_v && al_incone[l] && bc_slot_kind[l*KIND_W+:KIND_W] == KIND_PU;
      end
    end
  end

  always @(posedge clk) begin
    pair_tag       <= al_tag;
    alpha_expected <= al_alpha;
    for (int l = 0; l < LANES; l++) begin
      zone_expected[l*ZONE_W+:ZONE_W] <=
        ZONE_W'(zone_of(bc_slot_word[l*DATA_W+ETA_LSB+:ETA_W], cfg_rec_flat[al_tag*REC_W+:REC_W]));
    end
  end

  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n) ps_v == pair_v && (!ps_v || ps_tag == pair_tag))
  else $error("sample tap valid or tag out of step with the slot pair");

  // SAMPLES OF EACH LANE
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_take :
    assert property (@(posedge clk) disable iff (!rst_n) ps_take[l] == sample_expected[l])
    else $error("lane %0d sample %0d, expected %0d", l, ps_take[l], sample_expected[l]);

    a_alpha :
    assert property (@(posedge clk) disable iff (!rst_n)
      ps_take[l] |-> ps_alpha[l*ALPHA_W+:ALPHA_W] == alpha_expected[l*ALPHA_W+:ALPHA_W])
    else $error("lane %0d sample alpha differs from the slot alpha", l);

    a_zone :
    assert property (@(posedge clk) disable iff (!rst_n)
      ps_take[l] |-> ps_zone[l*ZONE_W+:ZONE_W] == zone_expected[l*ZONE_W+:ZONE_W])
    else
      $error("lane %0d sample zone %0d, expected %0d", l, ps_zone[l*ZONE_W+:ZONE_W], zone_expected[l*ZONE_W+:ZONE_W]);
  end

endmodule

bind avp_pu_sample avp_pu_sample_chk #(
  .LANES  (LANES),
  .TAGS   (TAGS),
  .TAG_W  (TAG_W),
  .REC_W  (REC_W),
  .DATA_W (DATA_W),
  .ALPHA_W(ALPHA_W),
  .ZONES  (ZONES),
  .ZONE_W (ZONE_W),
  .KIND_W (KIND_W),
  .KIND_PU(AVP_KIND_PU),
  .ETA_LSB(AVP_ETA_LSB),
  .ETA_W  (AVP_ETA_W),
  .ZB_LSB (AVP_REC_ZB),
  .ZB_W   (AVP_REC_ZB_W)
) u_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .al_v        (al_v),
  .al_tag      (al_tag),
  .al_alpha    (al_alpha),
  .al_incone   (al_incone),
  .bc_slot_kind(bc_slot_kind),
  .bc_slot_word(bc_slot_word),
  .cfg_rec_flat(cfg_rec_flat),
  .ps_v        (ps_v),
  .ps_tag      (ps_tag),
  .ps_take     (ps_take),
  .ps_alpha    (ps_alpha),
  .ps_zone     (ps_zone)
);
