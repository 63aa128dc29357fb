// Formal harness for the event store bank rule and read-back
module avp_event_store_fv #(
  parameter integer LANES    = 2,
  parameter integer NCH      = 4,
  parameter integer NNE      = 2,
  parameter integer WORDS    = 2,
  parameter integer IDX_W    = 3,
  parameter integer DATA_W   = 4,
  parameter integer INTERVAL = 6,
  parameter integer RD_FIRST = 2   // first store read after H, 18 at full size
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [LANES-1:0]        rx_st_we,
  input logic [LANES*IDX_W-1:0]  rx_st_addr,
  input logic [LANES*DATA_W-1:0] rx_st_data,
  input logic                    rx_st_bank,
  input logic                    h_valid,
  input logic                    watch_bank,
  input logic [IDX_W-1:0]        watch_addr
);

  localparam integer NCAND     = NCH + NNE;
  localparam integer CH_BEATS  = NCH / WORDS;
  localparam integer NE_BEATS  = NNE / WORDS;
  localparam integer CS_BEAT_W = (CH_BEATS > 1) ? $clog2(CH_BEATS) : 1;
  localparam integer NS_BEAT_W = (NE_BEATS > 1) ? $clog2(NE_BEATS) : 1;

  logic                    cs_rd_en;
  logic                    cs_rd_bank;
  logic [CS_BEAT_W-1:0]    cs_rd_beat;
  logic [WORDS*DATA_W-1:0] cs_rd_data;
  logic                    ns_rd_en;
  logic                    ns_rd_bank;
  logic [NS_BEAT_W-1:0]    ns_rd_beat;
  logic [WORDS*DATA_W-1:0] ns_rd_data;

  avp_event_store #(
    .LANES (LANES),
    .NCH   (NCH),
    .NNE   (NNE),
    .WORDS (WORDS),
    .IDX_W (IDX_W),
    .DATA_W(DATA_W)
  ) dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .st_test_en(1'b0),
    .rx_st_we  (rx_st_we),
    .rx_st_addr(rx_st_addr),
    .rx_st_data(rx_st_data),
    .rx_st_bank(rx_st_bank),
    .cs_rd_en  (cs_rd_en),
    .cs_rd_bank(cs_rd_bank),
    .cs_rd_beat(cs_rd_beat),
    .cs_rd_data(cs_rd_data),
    .ns_rd_en  (ns_rd_en),
    .ns_rd_bank(ns_rd_bank),
    .ns_rd_beat(ns_rd_beat),
    .ns_rd_data(ns_rd_data)
  );

  // ENVIRONMENT
  // H comes at least INTERVAL cycles apart and the region tags count up.
  // The receiver rule is assumed: no write reaches the bank of a region
  // from its H to H + INTERVAL - 1.
  logic       started;
  logic       seen_h;
  logic [7:0] since_h;
  logic       bank;             // bank of the last region handed over
  logic [7:0] hold_left [2];
  logic       watch_bank_q;
  logic [IDX_W-1:0] watch_addr_q;

  initial started = 1'b0;
  initial seen_h = 1'b0;
  initial since_h = 8'hFF;
  initial bank = 1'b1;
  initial hold_left[0] = 8'd0;
  initial hold_left[1] = 8'd0;

  always @(posedge clk) begin
    started      <= 1'b1;
    watch_bank_q <= watch_bank;
    watch_addr_q <= watch_addr;
    if (rst_n && h_valid) begin
      seen_h  <= 1'b1;
      since_h <= 8'd1;
      bank    <= !bank;
    end else if (since_h != 8'hFF) begin
      since_h <= since_h + 8'd1;
    end
    for (int side = 0; side < 2; side++) begin
      if (rst_n && h_valid && side == !bank) hold_left[side] <= INTERVAL - 1;
      else if (hold_left[side] != 8'd0) hold_left[side] <= hold_left[side] - 8'd1;
    end
  end

  always @(*) begin
    assume (rst_n == started);
    if (started) assume (watch_bank == watch_bank_q && watch_addr == watch_addr_q);
    assume (watch_addr < NCAND);
    if (h_valid) assume (since_h >= INTERVAL);
    for (int lane = 0; lane < LANES; lane++) begin
      if (rx_st_we[lane]) begin
        assume (rx_st_addr[lane*IDX_W+:IDX_W] < NCAND);
        for (int other = lane + 1; other < LANES; other++) begin
          if (rx_st_we[other]) begin
            assume (rx_st_addr[lane*IDX_W+:IDX_W] != rx_st_addr[other*IDX_W+:IDX_W]);
          end
        end
      end
    end
    if (|rx_st_we) begin
      assume (hold_left[rx_st_bank] == 8'd0);
      assume (!(rst_n && h_valid && rx_st_bank == !bank));
    end
  end

  // READ SCHEDULE
  always @(*) begin
    cs_rd_en   = rst_n && seen_h && since_h >= RD_FIRST && since_h < RD_FIRST + CH_BEATS;
    cs_rd_bank = bank;
    cs_rd_beat = CS_BEAT_W'(since_h - RD_FIRST);
    ns_rd_en   = rst_n && seen_h && since_h >= RD_FIRST && since_h < RD_FIRST + NE_BEATS;
    ns_rd_bank = bank;
    ns_rd_beat = NS_BEAT_W'(since_h - RD_FIRST);
  end

  // NO WRITE INTO A BANK BEING READ
  always @(*) begin
    if (rst_n && (cs_rd_en || ns_rd_en)) begin
      assert (!(|rx_st_we && rx_st_bank == bank));
      assert (!(|dut.st_we_s1 && dut.st_bank_s1 == bank));
    end
  end

  // WATCHED ENTRY
  // The last word written to the watched entry is the word read back.
  logic              known;
  logic [DATA_W-1:0] shadow;
  logic              known_q;
  logic [DATA_W-1:0] shadow_q;    // the entry as the store holds it
  logic              hit;
  logic [DATA_W-1:0] hit_data;

  initial known = 1'b0;
  initial known_q = 1'b0;

  always @(*) begin
    hit      = 1'b0;
    hit_data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rx_st_we[lane] && rx_st_bank == watch_bank
          && rx_st_addr[lane*IDX_W+:IDX_W] == watch_addr) begin
        hit      = 1'b1;
        hit_data = rx_st_data[lane*DATA_W+:DATA_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && hit) begin
      known  <= 1'b1;
      shadow <= hit_data;
    end
    known_q  <= known;
    shadow_q <= shadow;
  end

  logic              cs_check;
  logic              ns_check;
  logic [DATA_W-1:0] expect_q;
  int                watch_word;

  initial cs_check = 1'b0;
  initial ns_check = 1'b0;

  assign watch_word = (watch_addr < NCH) ? (watch_addr % WORDS) : ((watch_addr - NCH) % WORDS);

  always @(posedge clk) begin
    cs_check <= rst_n && known_q && cs_rd_en && cs_rd_bank == watch_bank && watch_addr < NCH
                && cs_rd_beat == watch_addr / WORDS;
    ns_check <= rst_n && known_q && ns_rd_en && ns_rd_bank == watch_bank && watch_addr >= NCH
                && ns_rd_beat == (watch_addr - NCH) / WORDS;
    expect_q <= shadow_q;
  end

  always @(*) begin
    if (rst_n && cs_check) assert (cs_rd_data[watch_word*DATA_W+:DATA_W] == expect_q);
    if (rst_n && ns_check) assert (ns_rd_data[watch_word*DATA_W+:DATA_W] == expect_q);
  end

  // INDUCTION STRENGTHENING
  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar entry = 0; entry < NCAND; entry++) begin : g_entry
      always @(*) begin
        if (rst_n && known_q && watch_bank == side && watch_addr == entry) begin
          assert (dut.g_bank[side].g_entry[entry].word_q == shadow_q);
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (seen_h && since_h < INTERVAL) assert (hold_left[bank] == INTERVAL - since_h);
      if (since_h >= INTERVAL) assert (hold_left[bank] == 8'd0);
      assert (hold_left[!bank] == 8'd0);
      assert (since_h != 8'd0);
      if (!seen_h) assert (since_h == 8'hFF && bank);
      if (known_q) assert (known);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (rst_n) begin
      cover (cs_check && watch_addr == NCH - 1);
      cover (ns_check && watch_addr == NCAND - 1);
      cover (cs_rd_en && |rx_st_we && rx_st_bank != cs_rd_bank);
    end
  end

endmodule
