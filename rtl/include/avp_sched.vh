// Fixed schedule offsets and port buffer latencies

// Port buffers
localparam integer AVP_IN_BUF_LAT = 1;  // port accept to receiver take, lane not held
localparam integer AVP_OUT_BUF_LAT = 1;  // output FIFO head to port tvalid

// Fixed schedule, cycles after the bank handover H = T0 + AVP_D_RX

localparam integer AVP_D_RX = 4;  // T0 to H
localparam integer AVP_SCH_VTX_RD = 1;  // histogram readout beats 1..8
localparam integer AVP_SCH_VTX_VALID = 17;  // vertex bin valid
localparam integer AVP_SCH_CH_RD = 18;  // charged store reads 18..29, neutral 18..23
localparam integer AVP_SCH_CLS_OUT = 21;  // classified charged beats 21..32
localparam integer AVP_SCH_BC_INFO = 42;  // neighbor count, slot count and cap flag
localparam integer AVP_SCH_BC_START = 44;  // beat b of group g at 44 + 12g + b
localparam integer AVP_SCH_ARR_LAT = 14;  // array input beat to row sum out
localparam integer AVP_SCH_ACC = 58;  // first row sum out of the array
localparam integer AVP_SCH_ALPHA = 75;  // slot pair k of group g at 75 + 12g + k
localparam integer AVP_SCH_FOLD = 120;  // fold slot of the running estimate 120..143
localparam integer AVP_SCH_FOLD_END = 143;  // estimator state changes in this cycle only
localparam integer AVP_SCH_OUT_RD = 170;  // packer starts reading the delay buffers, first word at the FIFO head at 174
localparam integer AVP_SCH_LAST = 174;  // last strobe of a region

// Back end behind the alpha delay buffer
localparam integer AVP_SCH_ADLY = 47;  // alpha delay buffer, al_v to the delayed slot pair
localparam integer AVP_SCH_SAMPLE = AVP_SCH_ALPHA + 1;  // pileup sample of slot pair k of group g at 76 + 12g + k
localparam integer AVP_SCH_WALPHA = AVP_SCH_ALPHA + AVP_SCH_ADLY;  // delayed slot pair k of group g at 122 + 12g + k
localparam integer AVP_SCH_WGT_LAT = 10;  // delayed slot pair to weight out
localparam integer AVP_SCH_WGT = AVP_SCH_WALPHA + AVP_SCH_WGT_LAT;  // weight out for slot pair k of group g at 132 + 12g + k
localparam integer AVP_SCH_SORT_OPEN = AVP_SCH_WGT;  // sort window 132..167
localparam integer AVP_SCH_SORT_LEN = 36;
localparam integer AVP_SCH_DRAIN = AVP_SCH_SORT_OPEN + AVP_SCH_SORT_LEN;  // drain pair i at 168 + i
localparam integer AVP_SCH_MED_USE = AVP_SCH_WALPHA + 2;  // median constants of a region in use from here
localparam integer AVP_MD_BACK_STAGES = 15;  // median back stages from the index stage to the readback
localparam integer AVP_SCH_MED_INDEX = AVP_SCH_MED_USE - AVP_MD_BACK_STAGES;  // median index stage, counts read at 109
localparam integer AVP_SCH_MED_PUB = 124;  // median readback written and fallback zones counted

// Build steps of the broadcast scheduler, counted from its cls strobe
localparam integer AVP_BLD_IN_LAT = 1;  // classified beats registered on entry
localparam integer AVP_BLD_LAST = AVP_SCH_BC_START - AVP_SCH_CH_RD - 3;  // beat control load
localparam integer AVP_BLD_STEP_W = $clog2(AVP_BLD_LAST + 1);
