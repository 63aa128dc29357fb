// Input and output frame fields

// Input header
localparam integer AVP_HDR_REGNUM_LSB = 0;

// Recovery windows
localparam integer AVP_BEHIND_MAX = 8;  // frames a lane may repeat or replay
localparam integer AVP_LOSS_MAX = 8;  // consecutive frames a lane may lose and realign

// Input trailer
localparam integer AVP_TRL_CRC_LSB = 0;
localparam integer AVP_CRC_W = 32;
localparam [31:0] AVP_CRC_POLY_REFL = 32'hEDB88320;
localparam [31:0] AVP_CRC_INIT = 32'hFFFFFFFF;
localparam [31:0] AVP_CRC_XOROUT = 32'hFFFFFFFF;

// Output trailer
localparam integer AVP_OTR_REGNUM_LSB = 0;  // 7:0 region number
localparam integer AVP_OTR_LCNT_LSB = 8;  // 15:8 candidate words sent on this lane
localparam integer AVP_OTR_RCNT_LSB = 16;  // 23:16 candidates sent on both lanes, min(K, passed)
localparam integer AVP_OTR_PASS_LSB = 24;  // 31:24 candidates that passed the weight stage
localparam integer AVP_OTR_CNT_W = 8;
localparam integer AVP_OTR_FLAG_LSB = 32;  // 41:32 status flags
localparam integer AVP_OTR_FLAG_W = 10;

// Status flag bits, offsets from AVP_OTR_FLAG_LSB
localparam integer AVP_FLG_CH_TRUNC = 0;
localparam integer AVP_FLG_NE_TRUNC = 1;
localparam integer AVP_FLG_CAPPED = 2;
localparam integer AVP_FLG_CRC = 3;
localparam integer AVP_FLG_REGNUM = 4;
localparam integer AVP_FLG_TIMEOUT = 5;
localparam integer AVP_FLG_BYPASS = 6;
localparam integer AVP_FLG_DROPPED = 7;
localparam integer AVP_FLG_LOST = 8;
localparam integer AVP_FLG_BP = 9;
