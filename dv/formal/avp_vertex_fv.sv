// Formal harness for the histogram set hand-over and valid timing of the vertex finder
module avp_vertex_fv #(
  parameter integer LANES    = 2,
  parameter integer BINS     = 16,
  parameter integer BIN_W    = 3,
  parameter integer RDBINS   = 2,
  parameter integer GROUP_BINS = 4,
  parameter integer INTERVAL = 36
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic [LANES-1:0]                 rx_hist_we,
  input logic [LANES*$clog2(BINS)-1:0]    rx_hist_bin,
  input logic [LANES*BIN_W-1:0]           rx_hist_inc,
  input logic                             rx_hist_set,
  input logic                             h_valid,
  input logic [$clog2(LANES)-1:0]         watch_lane,
  input logic                             watch_set,
  input logic [$clog2(BINS)-1:0]          watch_bin
);

  localparam integer BIN_IDX_W = $clog2(BINS);
  localparam integer BEATS     = BINS / RDBINS;
  localparam integer BEAT_W    = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam integer RD_W      = (RDBINS + 1) * BIN_W;
  localparam integer GROUPS    = BINS / GROUP_BINS;
  localparam integer ARG_LAT   = ($clog2(RDBINS) + 1) / 2;
  localparam integer OUT_STAGES = 16 - BEATS - 3 - ARG_LAT;
  localparam [BIN_W-1:0] BIN_MAX = {BIN_W{1'b1}};

  logic       sq_vtx_v;
  logic [2:0] sq_vtx_tag;
  logic       vx_valid;
  logic [2:0] vx_tag;
  logic [BIN_IDX_W-1:0] vx_bin;

  avp_vertex #(
    .LANES (LANES),
    .BINS  (BINS),
    .BIN_W (BIN_W),
    .RDBINS(RDBINS),
    .GROUP_BINS(GROUP_BINS)
  ) dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .vx_test_en (1'b0),
    .rx_hist_we (rx_hist_we),
    .rx_hist_bin(rx_hist_bin),
    .rx_hist_inc(rx_hist_inc),
    .rx_hist_set(rx_hist_set),
    .sq_vtx_v   (sq_vtx_v),
    .sq_vtx_tag (sq_vtx_tag),
    .vx_valid   (vx_valid),
    .vx_tag     (vx_tag),
    .vx_bin     (vx_bin)
  );

  // ENVIRONMENT
  // H comes at least INTERVAL cycles apart with tags counting up from 0, and
  // the sequencer gives the vtx strobe one cycle after H. The receiver rule is
  // assumed: no write reaches the set of a region from its H to
  // H + INTERVAL - 1.
  logic       started;
  logic [7:0] since_h;
  logic [2:0] tag;              // tag of the next region
  logic       seen_h;
  logic       set;              // set of the last region handed over
  logic [7:0] hold_left [2];

  initial started = 1'b0;
  initial since_h = 8'hFF;
  initial tag = 3'd0;
  initial seen_h = 1'b0;
  initial set = 1'b1;
  initial hold_left[0] = 8'd0;
  initial hold_left[1] = 8'd0;
  logic [$clog2(LANES)-1:0] watch_lane_q;
  logic                     watch_set_q;
  logic [BIN_IDX_W-1:0]     watch_bin_q;
  initial sq_vtx_v = 1'b0;
  initial sq_vtx_tag = 3'd0;

  always @(posedge clk) begin
    started    <= 1'b1;
    watch_lane_q <= watch_lane;
    watch_set_q  <= watch_set;
    watch_bin_q  <= watch_bin;
    sq_vtx_v   <= rst_n && h_valid;
    sq_vtx_tag <= tag;
    if (rst_n && h_valid) begin
      since_h <= 8'd1;
      seen_h  <= 1'b1;
      tag     <= tag + 3'd1;
      set     <= !set;
    end else if (since_h != 8'hFF) begin
      since_h <= since_h + 8'd1;
    end
    for (int side = 0; side < 2; side++) begin
      if (rst_n && h_valid && side == tag[0]) hold_left[side] <= INTERVAL - 1;
      else if (hold_left[side] != 8'd0) hold_left[side] <= hold_left[side] - 8'd1;
    end
  end

  always @(*) begin
    assume (rst_n == started);
    if (!rst_n) assume (!h_valid && rx_hist_we == '0);
    if (started) assume (watch_lane == watch_lane_q && watch_set == watch_set_q && watch_bin == watch_bin_q);
    assume (watch_lane < LANES);
    if (h_valid) assume (since_h >= INTERVAL);
    if (|rx_hist_we) begin
      assume (hold_left[rx_hist_set] == 8'd0);
      assume (!(h_valid && rx_hist_set == tag[0]));
    end
  end

  // SET OWNERSHIP
  // A set takes no update in a cycle in which it is read out or cleared.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wire wr_v   = dut.g_bank[lane].u_bank.wr_en_s1;
    wire wr_set = |dut.g_bank[lane].u_bank.wr_group_s1[GROUPS+:GROUPS];

    always @(*) begin
      if (rst_n && wr_v) begin
        assert (!(dut.vx_rd_v && dut.vx_rd_set == wr_set));
        assert (!(dut.vx_clr_en && dut.vx_rd_set == wr_set));
      end
    end
  end

  // WATCHED BIN
  // Every readout of the watched bin returns the saturated sum of the
  // increments written to it since the previous hand-over of its set.
  logic [BIN_W-1:0] model;
  logic [BIN_W-1:0] expect_count;
  logic [BIN_W-1:0] hit_inc;
  logic             hit;
  logic [BIN_W:0]   model_sum;

  initial model = '0;
  initial expect_count = '0;

  always @(*) begin
    hit     = rx_hist_we[watch_lane] && rx_hist_set == watch_set
              && rx_hist_bin[watch_lane*BIN_IDX_W+:BIN_IDX_W] == watch_bin;
    hit_inc = rx_hist_inc[watch_lane*BIN_W+:BIN_W];
    model_sum = {1'b0, model} + {1'b0, hit_inc};
  end

  always @(posedge clk) begin
    if (rst_n && h_valid && tag[0] == watch_set) begin
      model        <= '0;
      expect_count <= model;
    end else if (rst_n && hit) begin
      model <= model_sum[BIN_W] ? BIN_MAX : model_sum[BIN_W-1:0];
    end
  end

  logic [RD_W-1:0]  rd_bins;
  logic [BIN_W-1:0] rd_own;
  logic [BIN_W-1:0] rd_next;
  logic             own_beat;
  logic             next_beat;

  always @(*) begin
    rd_bins = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == watch_lane) rd_bins = dut.vx_rd_bins[(2*lane+watch_set)*RD_W+:RD_W];
    end
    rd_own    = rd_bins[(watch_bin % RDBINS)*BIN_W+:BIN_W];
    rd_next   = rd_bins[RDBINS*BIN_W+:BIN_W];
    own_beat  = dut.vx_rd_beat == watch_bin / RDBINS;
    next_beat = watch_bin % RDBINS == 0 && watch_bin != 0 && dut.vx_rd_beat == watch_bin / RDBINS - 1;
  end

  always @(*) begin
    if (rst_n && dut.vx_rd_v) begin
      assert (since_h >= 1 && since_h <= BEATS && dut.vx_rd_set == set);
      assert (dut.vx_rd_beat == since_h - 1);
      if (dut.vx_rd_set == watch_set) begin
        if (own_beat) assert (rd_own == expect_count);
        if (next_beat) assert (rd_next == expect_count);
      end
    end
  end

  // VERTEX VALID
  // The valid comes exactly 16 cycles after the strobe, with the tag of the
  // region handed over.
  always @(*) begin
    if (rst_n) begin
      assert (dut.vx_valid == (since_h == 8'd17));
      if (dut.vx_valid) assert (dut.vx_tag == tag - 3'd1);
    end
  end

  // INDUCTION STRENGTHENING
  logic [1:0]       age;
  logic [BIN_W-1:0] model_q;      // the watched bin as the bank holds it

  initial age = 2'd0;
  initial model_q = '0;

  always @(posedge clk) begin
    if (age != 2'd3) age <= age + 2'd1;
    model_q <= model;
  end

  always @(*) begin
    if (rst_n) begin
      assert (tag[0] == !set);
      assert (since_h != 8'd0);
      assert (sq_vtx_v == (since_h == 8'd1));
      if (since_h == 8'd1) assert (sq_vtx_tag[0] == set);
      if (seen_h && since_h >= 8'd2) assert (dut.vx_tag_q == tag - 3'd1);
      assert (dut.vx_rd_busy == (since_h >= 2 && since_h <= BEATS));
      if (dut.vx_rd_busy) assert (dut.vx_rd_onehot == BEATS'(1) << (since_h - 1) && dut.vx_rd_set_q == set);
      else assert (dut.vx_rd_onehot == BEATS'(1));
      assert (dut.vx_v_s1 == (since_h >= 2 && since_h <= BEATS + 1));
      assert (dut.vx_v_s2 == (since_h >= 3 && since_h <= BEATS + 2));
      assert (dut.vx_v_s3 == (since_h >= 4 && since_h <= BEATS + 3));
      for (int stage = 0; stage < ARG_LAT; stage++) begin
        assert (dut.u_argmax.side_v_q[stage] == (since_h >= 5 + stage && since_h <= BEATS + 4 + stage));
      end
      assert (dut.vx_done_s7 == (since_h == BEATS + 4 + ARG_LAT));
      for (int stage = 0; stage < OUT_STAGES; stage++) begin
        assert (dut.vx_out_v[stage] == (since_h == BEATS + 5 + ARG_LAT + stage));
      end
      if (since_h < INTERVAL) assert (hold_left[set] == INTERVAL - since_h);
      else assert (hold_left[set] == 8'd0);
      assert (hold_left[!set] == 8'd0);
      if (!seen_h) assert (set && since_h == 8'hFF);
      if (age != 2'd3) assert (since_h == 8'hFF || since_h < age);
      if (set == watch_set && since_h < INTERVAL) begin
        if (since_h >= 1) assert (model == '0);
        if (since_h >= 2) assert (model_q == '0);
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_hold_lane
    wire [2*GROUPS-1:0] wr_group = dut.g_bank[lane].u_bank.wr_group_s1;
    wire [GROUP_BINS-1:0] wr_slot = dut.g_bank[lane].u_bank.wr_slot_s1;

    always @(*) begin
      if (rst_n && dut.g_bank[lane].u_bank.wr_en_s1) begin
        assert (age >= 2'd2);
        assert (wr_group != '0 && (wr_group & (wr_group - 1'b1)) == '0);
        assert (wr_slot != '0 && (wr_slot & (wr_slot - 1'b1)) == '0);
        if (since_h <= INTERVAL) assert (wr_group[set*GROUPS+:GROUPS] == '0);
      end
    end

    // An invalid group reads as zero whatever its bins hold
    for (genvar side = 0; side < 2; side++) begin : g_hold_set
      for (genvar bin = 0; bin < BINS; bin++) begin : g_hold_bin
        wire [BIN_W-1:0] count = dut.g_bank[lane].u_bank.g_set[side].g_group[bin/GROUP_BINS].g_bin[bin%GROUP_BINS].count_q;
        wire             valid = dut.g_bank[lane].u_bank.valid_q[side*GROUPS+bin/GROUP_BINS];
        wire [BIN_W-1:0] held = valid ? count : '0;

        always @(*) begin
          if (rst_n && age >= 2'd2 && watch_lane == lane && watch_set == side && watch_bin == bin) begin
            if (set == watch_set && since_h < INTERVAL) begin
              if (since_h <= BEATS) assert (held == expect_count);
              else assert (!valid);
            end else begin
              assert (held == model_q);
            end
          end
        end
      end
    end
  end

  // REACHABILITY
  always @(*) begin
    if (rst_n) begin
      cover (dut.vx_rd_v && dut.vx_rd_set == watch_set && own_beat && expect_count == BIN_MAX
             && watch_bin == BINS - 1);
      cover (dut.vx_rd_v && dut.vx_rd_set == watch_set && next_beat && expect_count == 3'd2);
      cover (since_h == INTERVAL && |rx_hist_we && rx_hist_set == set && h_valid);
    end
  end

endmodule
