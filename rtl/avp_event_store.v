// Ping-pong store of the charged and neutral words of a region
module avp_event_store (
  clk,
  rst_n,
  st_test_en,
  rx_st_we,
  rx_st_addr,
  rx_st_data,
  rx_st_bank,
  cs_rd_en,
  cs_rd_bank,
  cs_rd_beat,
  cs_rd_data,
  ns_rd_en,
  ns_rd_bank,
  ns_rd_beat,
  ns_rd_data
);

  `include "avp_params.vh"
  `include "avp_word.vh"

  parameter integer LANES = AVP_LANES;
  parameter integer NCH = AVP_NCH;
  parameter integer NNE = AVP_NNE;
  parameter integer WORDS = AVP_COLS;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer DATA_W = AVP_DATA_W;

  localparam integer BANKS = 2;
  localparam integer NCAND = NCH + NNE;
  localparam integer CH_BEATS = NCH / WORDS;
  localparam integer NE_BEATS = NNE / WORDS;
  localparam integer CS_BEAT_W = (CH_BEATS > 1) ? $clog2(CH_BEATS) : 1;
  localparam integer NS_BEAT_W = (NE_BEATS > 1) ? $clog2(NE_BEATS) : 1;

  input wire clk;
  input wire rst_n;
  input wire st_test_en;
  input wire [LANES-1:0] rx_st_we;
  input wire [LANES*IDX_W-1:0] rx_st_addr;
  input wire [LANES*DATA_W-1:0] rx_st_data;
  input wire rx_st_bank;
  input wire cs_rd_en;
  input wire cs_rd_bank;
  input wire [CS_BEAT_W-1:0] cs_rd_beat;
  output reg [WORDS*DATA_W-1:0] cs_rd_data;
  input wire ns_rd_en;
  input wire ns_rd_bank;
  input wire [NS_BEAT_W-1:0] ns_rd_beat;
  output reg [WORDS*DATA_W-1:0] ns_rd_data;

  integer                    lane;
  integer                    beat;
  integer                    word;

  // WRITE INPUT REGISTER
  reg     [       LANES-1:0] st_we_s1;
  wire    [ LANES*IDX_W-1:0] st_addr_s1;
  wire    [LANES*DATA_W-1:0] st_data_s1;
  reg                        st_bank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_we_s1   <= {LANES{1'b0}};
      st_bank_s1 <= 1'b0;
    end else begin
      st_we_s1   <= rx_st_we;
      st_bank_s1 <= rx_st_bank;
    end
  end

  // Each lane loads its address and data only with its own write enable, through a gate whose
  // latch takes the enable port with no logic in front of it. The ports come straight from
  // registers of the receiver on the free-running clock.
  genvar in_lane;

  generate
    for (in_lane = 0; in_lane < LANES; in_lane = in_lane + 1) begin : g_in
      wire              in_gclk;
      reg  [ IDX_W-1:0] addr_q;
      reg  [DATA_W-1:0] data_q;

      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (rx_st_we[in_lane]),
        .test_en(st_test_en),
        .gclk   (in_gclk)
      );

      always @(posedge in_gclk) begin
        addr_q <= rx_st_addr[in_lane*IDX_W+:IDX_W];
        data_q <= rx_st_data[in_lane*DATA_W+:DATA_W];
      end

      assign st_addr_s1[in_lane*IDX_W+:IDX_W]   = addr_q;
      assign st_data_s1[in_lane*DATA_W+:DATA_W] = data_q;
    end
  endgenerate

  // ADDRESS DECODE
  // A lane without a write decodes to zero by selection, not by shifting a zero, because its
  // address register is unknown in simulation until the lane first writes.
  reg [LANES*NCAND-1:0] st_onehot;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      st_onehot[lane*NCAND+:NCAND] = st_we_s1[lane] ?
        {{(NCAND - 1) {1'b0}}, 1'b1} << st_addr_s1[lane*IDX_W+:IDX_W] : {NCAND{1'b0}};
    end
  end

  // BANKS, ONE CLOCK GATE EACH
  // The gates of the store have no reset of their own. Their enables are low in reset, and a
  // reset on the latch would put the reset net on every enable path.
  wire [BANKS*NCAND*DATA_W-1:0] st_words;

  genvar bank;
  genvar entry;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_wr = (|st_we_s1) && (st_bank_s1 == bank);
      wire bank_clk;

      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (bank_wr),
        .test_en(st_test_en),
        .gclk   (bank_clk)
      );

      for (entry = 0; entry < NCAND; entry = entry + 1) begin : g_entry
        reg     [DATA_W-1:0] word_q;
        reg     [DATA_W-1:0] word_in;
        reg                  hit;
        integer              port;

        // Addresses of one cycle are distinct, so at most one lane hits
        always @(*) begin
          hit     = 1'b0;
          word_in = {DATA_W{1'b0}};
          for (port = 0; port < LANES; port = port + 1) begin
            hit     = hit | st_onehot[port*NCAND+entry];
            word_in = word_in | (st_data_s1[port*DATA_W+:DATA_W] & {DATA_W{st_onehot[port*NCAND+entry]}});
          end
        end

        always @(posedge bank_clk) begin
          if (bank_wr && hit) begin
            word_q <= word_in;
          end
        end

        assign st_words[(bank*NCAND+entry)*DATA_W+:DATA_W] = word_q;
      end
    end
  endgenerate

  // CHARGED READ PORT
  wire [    CH_BEATS-1:0] cs_beat_onehot = {{(CH_BEATS - 1) {1'b0}}, 1'b1} << cs_rd_beat;
  reg  [WORDS*DATA_W-1:0] cs_rd_word;

  always @(*) begin
    cs_rd_word = {(WORDS * DATA_W) {1'b0}};
    for (beat = 0; beat < CH_BEATS; beat = beat + 1) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        cs_rd_word[word*DATA_W+:DATA_W] = cs_rd_word[word*DATA_W+:DATA_W]
          | (st_words[(beat*WORDS+word)*DATA_W+:DATA_W]
             & {DATA_W{cs_beat_onehot[beat] & !cs_rd_bank}})
          | (st_words[(NCAND+beat*WORDS+word)*DATA_W+:DATA_W]
             & {DATA_W{cs_beat_onehot[beat] & cs_rd_bank}});
      end
    end
  end

  // Read word clock gate
  wire cs_rd_gclk;

  // The read enable reaches the latch with no other load, so the read word does not test it
  avp_clock_gate u_gate_cs_rd (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (cs_rd_en),
    .test_en(st_test_en),
    .gclk   (cs_rd_gclk)
  );

  always @(posedge cs_rd_gclk) begin
    cs_rd_data <= cs_rd_word;
  end

  // NEUTRAL READ PORT
  wire [    NE_BEATS-1:0] ns_beat_onehot = {{(NE_BEATS - 1) {1'b0}}, 1'b1} << ns_rd_beat;
  reg  [WORDS*DATA_W-1:0] ns_rd_word;

  always @(*) begin
    ns_rd_word = {(WORDS * DATA_W) {1'b0}};
    for (beat = 0; beat < NE_BEATS; beat = beat + 1) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        ns_rd_word[word*DATA_W+:DATA_W] = ns_rd_word[word*DATA_W+:DATA_W]
          | (st_words[(NCH+beat*WORDS+word)*DATA_W+:DATA_W]
             & {DATA_W{ns_beat_onehot[beat] & !ns_rd_bank}})
          | (st_words[(NCAND+NCH+beat*WORDS+word)*DATA_W+:DATA_W]
             & {DATA_W{ns_beat_onehot[beat] & ns_rd_bank}});
      end
    end
  end

  // Read word clock gate
  wire ns_rd_gclk;

  avp_clock_gate u_gate_ns_rd (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (ns_rd_en),
    .test_en(st_test_en),
    .gclk   (ns_rd_gclk)
  );

  always @(posedge ns_rd_gclk) begin
    ns_rd_data <= ns_rd_word;
  end

endmodule
