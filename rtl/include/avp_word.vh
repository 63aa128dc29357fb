// Candidate word fields

localparam integer AVP_PT_LSB = 0;
localparam integer AVP_PT_W = 16;
localparam integer AVP_ETA_LSB = 16;
localparam integer AVP_ETA_W = 12;
localparam integer AVP_PHI_LSB = 28;
localparam integer AVP_PHI_W = 12;
localparam integer AVP_Z0_LSB = 40;
localparam integer AVP_Z0_W = 10;
localparam integer AVP_ID_LSB = 50;
localparam integer AVP_ID_W = 3;
localparam integer AVP_QUAL_LSB = 53;
localparam integer AVP_QUAL_W = 5;
localparam integer AVP_RSV_LSB = 58;
localparam integer AVP_RSV_W = 6;
localparam integer AVP_DATA_W = 58;  // bits 57:0 carried through the pipeline

// Identity codes, charged when bit 2 is clear
localparam [2:0] AVP_ID_CHHAD = 3'd0;
localparam [2:0] AVP_ID_ELE = 3'd1;
localparam [2:0] AVP_ID_MU = 3'd2;
localparam [2:0] AVP_ID_CHRSV = 3'd3;
localparam [2:0] AVP_ID_PHOTON = 3'd4;
localparam [2:0] AVP_ID_NEHAD = 3'd5;
localparam [2:0] AVP_ID_NERSV6 = 3'd6;
localparam [2:0] AVP_ID_NERSV7 = 3'd7;
localparam integer AVP_ID_NEUTRAL_BIT = 2;

// Angular units, pi/720 per LSB
localparam integer AVP_PHI_HALF = 720;
localparam integer AVP_PHI_FULL = 1440;
localparam integer AVP_COARSE = 120;  // coarse bin width in eta and phi
localparam integer AVP_PHI_BINS = 12;
localparam integer AVP_ETA_BIN_W = 6;
localparam integer AVP_PHI_BIN_W = 4;
localparam integer AVP_CONE2_MAX = 14400;  // largest cone radius squared

// Output word, neutral weight in the z0 field
localparam integer AVP_WGT_W = 9;
localparam integer AVP_WGT_ONE = 256;
