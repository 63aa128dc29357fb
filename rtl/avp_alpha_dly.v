// Alpha delay buffer, slot pairs held for the weight window of their region
module avp_alpha_dly (
  clk,
  rst_n,
  ad_test_en,
  al_v,
  al_tag,
  al_group,
  al_pair,
  al_alpha,
  al_incone,
  bc_slot_v,
  bc_slot_tag,
  bc_slot_kind,
  bc_slot_word,
  bc_slot_idx,
  sq_walpha_v,
  sq_walpha_tag,
  ad_v,
  ad_tag,
  ad_alpha,
  ad_incone,
  ad_kind,
  ad_word,
  ad_idx
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"
  `include "avp_sched.vh"

  parameter integer LANES = AVP_OUT_LANES;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer GROUPS = AVP_GROUPS;
  parameter integer GROUP_W = AVP_GROUP_W;
  parameter integer PAIRS = AVP_ROWS / 2;  // slot pairs of a group
  parameter integer PAIR_W = AVP_PAIR_W;
  parameter integer PITCH = AVP_BEATS;  // cycles from one group to the next
  parameter integer ALPHA_W = AVP_ALPHA_W;
  parameter integer KIND_W = AVP_KIND_W;
  parameter integer DATA_W = AVP_DATA_W;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer DELAY = AVP_SCH_ADLY;  // al_v to ad_v
  parameter integer INTERVAL = AVP_INTERVAL;  // least cycles from one region to the next

  localparam integer HALVES = 2;  // entries of tag bit 0 and 1
  localparam integer ENTRIES = HALVES * GROUPS * PAIRS;
  localparam integer ENT_W = LANES * (ALPHA_W + 1 + KIND_W + DATA_W + IDX_W);
  localparam integer BEAT_W = $clog2(PITCH);

  localparam integer PITCH_LAST_AT = PITCH - 1;
  localparam [BEAT_W-1:0] PITCH_LAST = PITCH_LAST_AT[BEAT_W-1:0];
  localparam integer PAIR_LAST_AT = PAIRS - 1;
  localparam [BEAT_W-1:0] PAIR_LAST = PAIR_LAST_AT[BEAT_W-1:0];
  localparam integer PAIRS_AT = PAIRS;
  localparam [BEAT_W-1:0] BEAT_PAIRS = PAIRS_AT[BEAT_W-1:0];
  localparam integer WAIT_W = $clog2(DELAY);
  localparam integer WAIT_LAST_AT = DELAY - 2;  // count in the cycle before the first read
  localparam [WAIT_W-1:0] WAIT_LAST = WAIT_LAST_AT[WAIT_W-1:0];
  localparam integer GROUP_LAST_AT = GROUPS - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = GROUP_LAST_AT[GROUP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ad_test_en;
  input wire al_v;
  input wire [TAG_W-1:0] al_tag;
  input wire [GROUP_W-1:0] al_group;
  input wire [PAIR_W-1:0] al_pair;
  input wire [LANES*ALPHA_W-1:0] al_alpha;
  input wire [LANES-1:0] al_incone;
  input wire bc_slot_v;
  input wire [TAG_W-1:0] bc_slot_tag;
  input wire [LANES*KIND_W-1:0] bc_slot_kind;
  input wire [LANES*DATA_W-1:0] bc_slot_word;
  input wire [LANES*IDX_W-1:0] bc_slot_idx;
  input wire sq_walpha_v;
  input wire [TAG_W-1:0] sq_walpha_tag;
  output wire ad_v;
  output wire [TAG_W-1:0] ad_tag;
  output wire [LANES*ALPHA_W-1:0] ad_alpha;
  output wire [LANES-1:0] ad_incone;
  output wire [LANES*KIND_W-1:0] ad_kind;
  output wire [LANES*DATA_W-1:0] ad_word;
  output wire [LANES*IDX_W-1:0] ad_idx;

  // The bound checker compares the slot valid and tag with al_v and al_tag,
  // and the delayed alpha strobe with the first read of each region.
  wire ad_unused = &{1'b0, bc_slot_v, bc_slot_tag, sq_walpha_v, sq_walpha_tag};

  // DELAY RANGE
  // The wait counter needs a delay of at least 3. An entry is read DELAY - 1
  // cycles after its write, and region n + 2 may write it again two intervals
  // after region n did, so a later read would take the newer slot pair.
  generate
    if (DELAY < 3) begin : g_delay_low_check
      avp_alpha_dly_needs_a_delay_of_at_least_3 u_stop ();
    end

    if (DELAY - 1 > 2 * INTERVAL) begin : g_delay_high_check
      avp_alpha_dly_needs_each_read_before_region_n_plus_2_writes u_stop ();
    end
  endgenerate

  // READ START
  // Each half counts from the write of pair 0 of group 0 of its region, and
  // loads the read counter DELAY - 1 cycles after that write, so that the
  // registered read reaches the outputs exactly DELAY cycles after it.
  wire [      HALVES-1:0] ad_start;
  wire [HALVES*TAG_W-1:0] ad_start_tags;
  wire [       TAG_W-1:0] ad_start_tag;

  genvar h;
  generate
    for (h = 0; h < HALVES; h = h + 1) begin : g_wait
      wire              first;
      reg               run;
      reg  [WAIT_W-1:0] count;
      reg  [ TAG_W-1:0] tag;

      assign first = al_v && (al_tag[0] == h) && (al_group == {GROUP_W{1'b0}}) && (al_pair == {PAIR_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run   <= 1'b0;
          count <= {WAIT_W{1'b0}};
          tag   <= {TAG_W{1'b0}};
        end else if (first) begin
          run   <= 1'b1;
          count <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
          tag   <= al_tag;
        end else if (run) begin
          count <= count + 1'b1;
          if (count == WAIT_LAST) begin
            run <= 1'b0;
          end
        end
      end

      assign ad_start[h]                   = run && (count == WAIT_LAST);
      assign ad_start_tags[h*TAG_W+:TAG_W] = tag;
    end
  endgenerate

  // Halves start at least one region interval apart
  assign ad_start_tag = ad_start[1] ? ad_start_tags[TAG_W+:TAG_W] : ad_start_tags[0+:TAG_W];

  // READ SEQUENCE
  reg                ad_rd_run;
  reg  [  TAG_W-1:0] ad_rd_tag_q;
  reg  [GROUP_W-1:0] ad_rd_group_q;
  reg  [ BEAT_W-1:0] ad_rd_beat_q;
  wire               ad_rd;
  wire [  TAG_W-1:0] ad_rd_tag;
  wire [GROUP_W-1:0] ad_rd_group;
  wire [ PAIR_W-1:0] ad_rd_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_rd_run     <= 1'b0;
      ad_rd_tag_q   <= {TAG_W{1'b0}};
      ad_rd_group_q <= {GROUP_W{1'b0}};
      ad_rd_beat_q  <= {BEAT_W{1'b0}};
    end else if (|ad_start) begin
      ad_rd_run     <= 1'b1;
      ad_rd_tag_q   <= ad_start_tag;
      ad_rd_group_q <= {GROUP_W{1'b0}};
      ad_rd_beat_q  <= {BEAT_W{1'b0}};
    end else if (ad_rd_run) begin
      if (ad_rd_beat_q == PITCH_LAST) begin
        ad_rd_beat_q  <= {BEAT_W{1'b0}};
        ad_rd_group_q <= ad_rd_group_q + 1'b1;
      end else begin
        ad_rd_beat_q <= ad_rd_beat_q + 1'b1;
      end
      if ((ad_rd_group_q == GROUP_LAST) && (ad_rd_beat_q == PAIR_LAST)) begin
        ad_rd_run <= 1'b0;
      end
    end
  end

  assign ad_rd       = ad_rd_run && (ad_rd_beat_q < BEAT_PAIRS);
  assign ad_rd_tag   = ad_rd_tag_q;
  assign ad_rd_group = ad_rd_group_q;
  assign ad_rd_pair  = ad_rd_beat_q[PAIR_W-1:0];

  // ENTRIES
  // Entry (h, g, k) holds pair k of group g of the region whose tag bit 0 is
  // h. Region n + 2 writes its half while region n still reads the last pairs
  // of it, which the read sequence allows for as long as DELAY is at most two
  // region intervals.
  wire [        ENT_W-1:0] ad_wdata;
  wire [ENTRIES*ENT_W-1:0] ad_store;
  wire [      ENTRIES-1:0] ad_we;
  wire [      ENTRIES-1:0] ad_re;

  assign ad_wdata = {bc_slot_idx, bc_slot_word, bc_slot_kind, al_incone, al_alpha};

  genvar g;
  genvar k;
  generate
    for (h = 0; h < HALVES; h = h + 1) begin : g_half
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        for (k = 0; k < PAIRS; k = k + 1) begin : g_pair
          localparam integer E = (h * GROUPS + g) * PAIRS + k;

          wire             entry_gclk;
          reg  [ENT_W-1:0] entry_q;

          assign ad_we[E] = al_v && (al_tag[0] == h) && (al_group == g) && (al_pair == k);
          assign ad_re[E] = ad_rd && (ad_rd_tag[0] == h) && (ad_rd_group == g) && (ad_rd_pair == k);

          avp_clock_gate u_gate (
            .clk    (clk),
            .rst_n  (1'b1),
            .en     (ad_we[E]),
            .test_en(ad_test_en),
            .gclk   (entry_gclk)
          );

          always @(posedge entry_gclk) begin
            entry_q <= ad_wdata;
          end

          assign ad_store[E*ENT_W+:ENT_W] = entry_q;
        end
      end
    end
  endgenerate

  // READ SELECT
  reg     [ENT_W-1:0] ad_rdata;
  integer             entry;

  always @(*) begin
    ad_rdata = {ENT_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      ad_rdata = ad_rdata | (ad_store[entry*ENT_W+:ENT_W] & {ENT_W{ad_re[entry]}});
    end
  end

  // READ REGISTER
  wire             ad_rd_gclk;
  reg              ad_v_q;
  reg  [TAG_W-1:0] ad_tag_q;
  reg  [ENT_W-1:0] ad_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_v_q <= 1'b0;
    end else begin
      ad_v_q <= ad_rd;
    end
  end

  avp_clock_gate u_gate_read (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (ad_rd),
    .test_en(ad_test_en),
    .gclk   (ad_rd_gclk)
  );

  always @(posedge ad_rd_gclk or negedge rst_n) begin
    if (!rst_n) begin
      ad_tag_q <= {TAG_W{1'b0}};
    end else begin
      ad_tag_q <= ad_rd_tag;
    end
  end

  always @(posedge ad_rd_gclk) begin
    ad_data_q <= ad_rdata;
  end

  assign ad_v                                            = ad_v_q;
  assign ad_tag                                          = ad_tag_q;
  assign {ad_idx, ad_word, ad_kind, ad_incone, ad_alpha} = ad_data_q;

endmodule
