// Coarse eta and phi bins of one candidate, without a divider
module avp_bcast_bins (
  bn_eta,
  bn_phi,
  bn_ebin,
  bn_pbin
);

  `include "avp_word.vh"

  parameter integer ETA_W = AVP_ETA_W;
  parameter integer PHI_W = AVP_PHI_W;
  parameter integer EBIN_W = AVP_ETA_BIN_W;
  parameter integer PBIN_W = AVP_PHI_BIN_W;

  // floor(x / 120) as (x * 4370) >> 19, exact for every x below 4096
  localparam integer RECIP_SHIFT = 19;
  localparam integer RECIP_MULT = ((1 << RECIP_SHIFT) + AVP_COARSE - 1) / AVP_COARSE;
  localparam integer MULT_W = 13;
  localparam integer ETA_PROD_W = ETA_W + MULT_W;
  localparam integer X_W = PHI_W + 1;
  localparam integer PHI_PROD_W = PHI_W + MULT_W;
  localparam integer QUOT_W = PHI_PROD_W - RECIP_SHIFT;
  localparam integer PBIN_LAST_I = AVP_PHI_BINS - 1;
  localparam [MULT_W-1:0] MULT = RECIP_MULT[MULT_W-1:0];
  localparam [X_W-1:0] PHI_OFS = AVP_PHI_HALF[X_W-1:0];
  localparam [QUOT_W-1:0] PBIN_LAST = PBIN_LAST_I[QUOT_W-1:0];

  input wire [ETA_W-1:0] bn_eta;
  input wire [PHI_W-1:0] bn_phi;
  output wire [EBIN_W-1:0] bn_ebin;
  output wire [PBIN_W-1:0] bn_pbin;

  // ETA BIN
  // Adding 2048 to a 12-bit signed eta only flips its sign bit
  wire [     ETA_W-1:0] eta_x = {~bn_eta[ETA_W-1], bn_eta[ETA_W-2:0]};
  wire [ETA_PROD_W-1:0] eta_prod = eta_x * MULT;

  assign bn_ebin = eta_prod[RECIP_SHIFT+:EBIN_W];

  // PHI BIN
  wire [       X_W-1:0] phi_x = {bn_phi[PHI_W-1], bn_phi} + PHI_OFS;
  wire [PHI_PROD_W-1:0] phi_prod = phi_x[PHI_W-1:0] * MULT;
  wire [    QUOT_W-1:0] phi_quot = phi_prod[PHI_PROD_W-1:RECIP_SHIFT];

  assign bn_pbin = phi_x[X_W-1] ? {PBIN_W{1'b0}} :
                   (phi_quot > PBIN_LAST) ? PBIN_LAST[PBIN_W-1:0] : phi_quot[PBIN_W-1:0];

  wire unused_low = |{eta_prod[RECIP_SHIFT-1:0], phi_prod[RECIP_SHIFT-1:0]};

endmodule
