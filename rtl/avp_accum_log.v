// Slot sum accumulators and the two-slot log unit
module avp_accum_log (
  clk,
  rst_n,
  al_test_en,
  sq_acc_v,
  sq_acc_tag,
  ar_v,
  ar_tag,
  ar_group,
  ar_first,
  ar_last,
  ar_row_sum,
  ar_row_incone,
  al_v,
  al_tag,
  al_group,
  al_pair,
  al_alpha,
  al_incone
);

  `include "avp_params.vh"
  `include "avp_num.vh"

  parameter integer ROWS = AVP_ROWS;
  parameter integer GROUPS = AVP_GROUPS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer SUM_W = AVP_SUM_W;
  parameter integer ALPHA_W = AVP_ALPHA_W;
  parameter integer FRAC_W = AVP_LOG_IDX_W;
  parameter integer MSB_W = AVP_LOG_MSB_W;
  parameter integer GROUP_W = AVP_GROUP_W;
  parameter integer PAIR_W = AVP_PAIR_W;

  localparam integer SLOTS = ROWS * GROUPS;
  localparam integer LOW_W = SUM_W / 2;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer PAIRS = ROWS / 2;
  localparam integer LANES = 2;
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};
  localparam integer LAST_PAIR_I = PAIRS - 1;
  localparam integer TOP_BIT_I = SUM_W - 1;
  localparam [PAIR_W-1:0] LAST_PAIR = LAST_PAIR_I[PAIR_W-1:0];
  localparam [MSB_W-1:0] TOP_BIT = TOP_BIT_I[MSB_W-1:0];
  localparam [MSB_W-1:0] HIGH_LSB = LOW_W[MSB_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire al_test_en;
  input wire sq_acc_v;
  input wire [TAG_W-1:0] sq_acc_tag;
  input wire ar_v;
  input wire [TAG_W-1:0] ar_tag;
  input wire [GROUP_W-1:0] ar_group;
  input wire ar_first;
  input wire ar_last;
  input wire [ROWS*SUM_W-1:0] ar_row_sum;
  input wire [ROWS-1:0] ar_row_incone;
  output reg al_v;
  output reg [TAG_W-1:0] al_tag;
  output reg [GROUP_W-1:0] al_group;
  output reg [PAIR_W-1:0] al_pair;
  output reg [LANES*ALPHA_W-1:0] al_alpha;
  output reg [LANES-1:0] al_incone;

  // The beats carry their own group and first flags, so the acc strobe is only checked
  wire                     al_unused = &{1'b0, sq_acc_v, sq_acc_tag};

  // INPUT REGISTER
  // The row sums come straight from the array output stage. They are registered here so that
  // the split add starts at a register.
  reg                      in_v_q;
  reg     [     TAG_W-1:0] in_tag_q;
  reg     [   GROUP_W-1:0] in_group_q;
  reg                      in_first_q;
  reg                      in_last_q;
  reg     [      ROWS-1:0] in_incone_q;
  reg     [      ROWS-1:0] in_load_q;  // first beat, or a pair of the row in the cone
  reg     [    GROUPS-1:0] in_group_sel_q;
  wire    [ROWS*SUM_W-1:0] in_sum_q;
  integer                  in_group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_v_q         <= 1'b0;
      in_tag_q       <= {TAG_W{1'b0}};
      in_group_q     <= {GROUP_W{1'b0}};
      in_first_q     <= 1'b0;
      in_last_q      <= 1'b0;
      in_incone_q    <= {ROWS{1'b0}};
      in_load_q      <= {ROWS{1'b0}};
      in_group_sel_q <= {GROUPS{1'b0}};
    end else begin
      in_v_q      <= ar_v;
      in_tag_q    <= ar_tag;
      in_group_q  <= ar_group;
      in_first_q  <= ar_first;
      in_last_q   <= ar_last;
      in_incone_q <= ar_row_incone;
      in_load_q   <= (ar_row_incone | {ROWS{ar_first}}) & {ROWS{ar_v}};
      for (in_group = 0; in_group < GROUPS; in_group = in_group + 1) begin
        in_group_sel_q[in_group] <= (ar_group == in_group[GROUP_W-1:0]);
      end
    end
  end

  // Each row sum loads only with its in-cone bit, through a gate that takes the port with nothing
  // in front of the latch. The array gives a zero sum to every row without a pair in the cone,
  // so the slot takes zero in place of the held sum at the first beat of such a row.
  genvar in_row;
  generate
    for (in_row = 0; in_row < ROWS; in_row = in_row + 1) begin : g_in
      wire             in_gclk;
      reg  [SUM_W-1:0] sum_q;

      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (ar_row_incone[in_row]),
        .test_en(al_test_en),
        .gclk   (in_gclk)
      );

      always @(posedge in_gclk) begin
        sum_q <= ar_row_sum[in_row*SUM_W+:SUM_W];
      end

      assign in_sum_q[in_row*SUM_W+:SUM_W] = sum_q;
    end
  endgenerate

  // SLOT SUMS
  // A slot loads at the first beat of its group, so that it never keeps the previous region,
  // and after that only on a beat that adds to it. A skipped beat leaves the carry pending,
  // which the read adds as for the last beat.

  wire [ SLOTS*LOW_W-1:0] al_slot_low;
  wire [SLOTS*HIGH_W-1:0] al_slot_high;
  wire [       SLOTS-1:0] al_slot_carry;
  wire [       SLOTS-1:0] al_slot_over;
  wire [       SLOTS-1:0] al_slot_incone;

  genvar g;
  genvar r;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        reg  [ LOW_W-1:0] low_q;
        reg  [HIGH_W-1:0] high_q;
        reg               carry_q;
        reg               over_q;
        reg               incone_q;
        wire [ LOW_W-1:0] row_low;
        wire [HIGH_W-1:0] row_high;
        wire [   LOW_W:0] low_add;
        wire [  HIGH_W:0] high_add;
        wire              slot_en;
        wire              slot_gclk;

        // Slot clock gate. Its enable comes from registers of its own, because in_first_q
        // drives the load select of every slot.
        assign slot_en = in_load_q[r] && in_group_sel_q[g];

        avp_clock_gate u_gate (
          .clk    (clk),
          .rst_n  (1'b1),
          .en     (slot_en),
          .test_en(al_test_en),
          .gclk   (slot_gclk)
        );

        assign row_low  = in_sum_q[r*SUM_W+:LOW_W];
        assign row_high = in_sum_q[r*SUM_W+LOW_W+:HIGH_W];

        // Split add
        // The carry out of the low half is registered and enters the high half on the next
        // beat that adds, to keep a full-width carry chain off this loop. The carry still
        // pending at the end is added at the read.
        assign low_add  = {1'b0, low_q} + {1'b0, row_low};
        assign high_add = {1'b0, high_q} + {1'b0, row_high} + {{HIGH_W{1'b0}}, carry_q};

        // Overflow is kept as a sticky bit and applied at the read to keep the saturation
        // mux out of this loop. Terms are never negative, so the result is the same.
        always @(posedge slot_gclk) begin
          if (in_first_q) begin
            low_q  <= row_low & {LOW_W{in_incone_q[r]}};
            high_q <= row_high & {HIGH_W{in_incone_q[r]}};
          end else begin
            low_q  <= low_add[LOW_W-1:0];
            high_q <= high_add[HIGH_W-1:0];
          end
        end

        always @(posedge slot_gclk or negedge rst_n) begin
          if (!rst_n) begin
            carry_q  <= 1'b0;
            over_q   <= 1'b0;
            incone_q <= 1'b0;
          end else if (in_first_q) begin
            carry_q  <= 1'b0;
            over_q   <= 1'b0;
            incone_q <= in_incone_q[r];
          end else begin
            carry_q  <= low_add[LOW_W];
            over_q   <= over_q | high_add[HIGH_W];
            incone_q <= incone_q | in_incone_q[r];
          end
        end

        assign al_slot_low[(g*ROWS+r)*LOW_W+:LOW_W]    = low_q;
        assign al_slot_high[(g*ROWS+r)*HIGH_W+:HIGH_W] = high_q;
        assign al_slot_carry[g*ROWS+r]                 = carry_q;
        assign al_slot_over[g*ROWS+r]                  = over_q;
        assign al_slot_incone[g*ROWS+r]                = incone_q;
      end
    end
  endgenerate

  // PAIR READ SEQUENCE

  reg               al_rd_v;
  reg [  TAG_W-1:0] al_rd_tag;
  reg [GROUP_W-1:0] al_rd_group;
  reg [ PAIR_W-1:0] al_rd_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_rd_v     <= 1'b0;
      al_rd_tag   <= {TAG_W{1'b0}};
      al_rd_group <= {GROUP_W{1'b0}};
      al_rd_pair  <= {PAIR_W{1'b0}};
    end else if (in_v_q && in_last_q) begin
      al_rd_v     <= 1'b1;
      al_rd_tag   <= in_tag_q;
      al_rd_group <= in_group_q;
      al_rd_pair  <= {PAIR_W{1'b0}};
    end else if (al_rd_v) begin
      al_rd_v    <= (al_rd_pair != LAST_PAIR);
      al_rd_pair <= al_rd_pair + 1'b1;
    end
  end

  // STAGE 1 SELECT AND LEADING ONE

  reg               al_v_s1;
  reg [  TAG_W-1:0] al_tag_s1;
  reg [GROUP_W-1:0] al_group_s1;
  reg [ PAIR_W-1:0] al_pair_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_v_s1     <= 1'b0;
      al_tag_s1   <= {TAG_W{1'b0}};
      al_group_s1 <= {GROUP_W{1'b0}};
      al_pair_s1  <= {PAIR_W{1'b0}};
    end else begin
      al_v_s1     <= al_rd_v;
      al_tag_s1   <= al_rd_tag;
      al_group_s1 <= al_rd_group;
      al_pair_s1  <= al_rd_pair;
    end
  end

  // STAGES 2 AND 3 AND OUTPUT CONTROL

  reg               al_v_s2;
  reg [  TAG_W-1:0] al_tag_s2;
  reg [GROUP_W-1:0] al_group_s2;
  reg [ PAIR_W-1:0] al_pair_s2;
  reg               al_v_s3;
  reg [  TAG_W-1:0] al_tag_s3;
  reg [GROUP_W-1:0] al_group_s3;
  reg [ PAIR_W-1:0] al_pair_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_v_s2     <= 1'b0;
      al_tag_s2   <= {TAG_W{1'b0}};
      al_group_s2 <= {GROUP_W{1'b0}};
      al_pair_s2  <= {PAIR_W{1'b0}};
      al_v_s3     <= 1'b0;
      al_tag_s3   <= {TAG_W{1'b0}};
      al_group_s3 <= {GROUP_W{1'b0}};
      al_pair_s3  <= {PAIR_W{1'b0}};
      al_v        <= 1'b0;
      al_tag      <= {TAG_W{1'b0}};
      al_group    <= {GROUP_W{1'b0}};
      al_pair     <= {PAIR_W{1'b0}};
    end else begin
      al_v_s2     <= al_v_s1;
      al_tag_s2   <= al_tag_s1;
      al_group_s2 <= al_group_s1;
      al_pair_s2  <= al_pair_s1;
      al_v_s3     <= al_v_s2;
      al_tag_s3   <= al_tag_s2;
      al_group_s3 <= al_group_s2;
      al_pair_s3  <= al_pair_s2;
      al_v        <= al_v_s3;
      al_tag      <= al_tag_s3;
      al_group    <= al_group_s3;
      al_pair     <= al_pair_s3;
    end
  end

  // LOG STAGE CLOCK GATES
  wire s1_gclk;
  wire s2_gclk;
  wire s3_gclk;
  wire out_gclk;

  avp_clock_gate u_gate_s1 (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (al_rd_v),
    .test_en(al_test_en),
    .gclk   (s1_gclk)
  );

  avp_clock_gate u_gate_s2 (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (al_v_s1),
    .test_en(al_test_en),
    .gclk   (s2_gclk)
  );

  avp_clock_gate u_gate_s3 (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (al_v_s2),
    .test_en(al_test_en),
    .gclk   (s3_gclk)
  );

  avp_clock_gate u_gate_out (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (al_v_s3),
    .test_en(al_test_en),
    .gclk   (out_gclk)
  );

  // LOG LANES

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      integer               group_index;
      reg     [  LOW_W-1:0] pick_low;
      reg     [ HIGH_W-1:0] pick_high;
      reg                   pick_carry;
      reg                   pick_over;
      reg                   pick_incone;
      wire    [ HIGH_W-1:0] high_sum;
      wire                  slot_over;
      wire    [  SUM_W-1:0] slot_total;
      wire    [  SUM_W-1:0] slot_sum;
      wire                  carry_run;
      reg     [  MSB_W-1:0] lead;
      reg     [  MSB_W-1:0] lead_carry;
      reg     [  MSB_W-1:0] lead_total;
      integer               bit_pos;

      reg     [  SUM_W-1:0] sum_s1;
      reg     [  MSB_W-1:0] msb_s1;
      reg                   incone_s1;

      wire    [  SUM_W-1:0] norm;
      wire                  unused_norm;
      reg     [ FRAC_W-1:0] frac_s2;
      reg     [  MSB_W-1:0] msb_s2;
      reg                   zero_s2;
      reg                   incone_s2;

      wire    [ALPHA_W-1:0] plog;
      wire    [ALPHA_W-1:0] mlog;
      reg     [ALPHA_W-1:0] plog_s3;
      reg     [ALPHA_W-1:0] mlog_s3;
      reg                   zero_s3;
      reg                   incone_s3;

      // Pair select
      // Groups are compared one by one so that no read passes the end of the slot arrays.
      // A read group of 3 never occurs and gives zero.
      always @(*) begin
        pick_low    = {LOW_W{1'b0}};
        pick_high   = {HIGH_W{1'b0}};
        pick_carry  = 1'b0;
        pick_over   = 1'b0;
        pick_incone = 1'b0;
        for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
          if (al_rd_group == group_index[GROUP_W-1:0]) begin
            pick_low    = al_slot_low[(group_index*ROWS+2*al_rd_pair+l)*LOW_W+:LOW_W];
            pick_high   = al_slot_high[(group_index*ROWS+2*al_rd_pair+l)*HIGH_W+:HIGH_W];
            pick_carry  = al_slot_carry[group_index*ROWS+2*al_rd_pair+l];
            pick_over   = al_slot_over[group_index*ROWS+2*al_rd_pair+l];
            pick_incone = al_slot_incone[group_index*ROWS+2*al_rd_pair+l];
          end
        end
      end

      // Carry of the last beat and saturation
      assign high_sum   = pick_high + {{(HIGH_W - 1) {1'b0}}, pick_carry};
      assign slot_over  = pick_over | (pick_carry & (&pick_high));
      assign slot_total = slot_over ? SUM_MAX : {high_sum, pick_low};

      // Leading one
      // It is taken from the stored sum, before the carry of the last beat, so
      // that the carry add stays off this path. The carry only moves it when the
      // high half is a run of ones from bit 0, and then to the bit above the run.
      assign slot_sum   = {pick_high, pick_low};
      assign carry_run  = pick_carry && ((pick_high[HIGH_W-1:1] & ~pick_high[HIGH_W-2:0]) == {(HIGH_W - 1) {1'b0}});

      always @(*) begin
        lead = {MSB_W{1'b0}};
        for (bit_pos = 0; bit_pos < SUM_W; bit_pos = bit_pos + 1) begin
          if (slot_sum[bit_pos]) begin
            lead = bit_pos[MSB_W-1:0];
          end
        end

        lead_carry = HIGH_LSB;
        for (bit_pos = 0; bit_pos < HIGH_W; bit_pos = bit_pos + 1) begin
          if (pick_high[bit_pos]) begin
            lead_carry = HIGH_LSB + bit_pos[MSB_W-1:0] + 1'b1;
          end
        end

        if (slot_over) begin
          lead_total = TOP_BIT;
        end else if (carry_run) begin
          lead_total = lead_carry;
        end else begin
          lead_total = lead;
        end
      end

      always @(posedge s1_gclk) begin
        sum_s1    <= slot_total;
        msb_s1    <= lead_total;
        incone_s1 <= pick_incone;
      end

      // Normalize, the ten bits below the leading one
      assign norm        = sum_s1 << (TOP_BIT - msb_s1);
      assign unused_norm = &{1'b0, norm[SUM_W-1], norm[SUM_W-2-FRAC_W:0]};

      always @(posedge s2_gclk) begin
        frac_s2   <= norm[SUM_W-2-:FRAC_W];
        msb_s2    <= msb_s1;
        zero_s2   <= (sum_s1 == {SUM_W{1'b0}});
        incone_s2 <= incone_s1;
      end

      // Table lookup
      avp_ptab_rom u_ptab (
        .al_msb (msb_s2),
        .al_plog(plog)
      );

      avp_log_rom u_ltab (
        .al_frac(frac_s2),
        .al_log (mlog)
      );

      always @(posedge s3_gclk) begin
        plog_s3   <= plog;
        mlog_s3   <= mlog;
        zero_s3   <= zero_s2;
        incone_s3 <= incone_s2;
      end

      // Alpha
      always @(posedge out_gclk) begin
        al_alpha[l*ALPHA_W+:ALPHA_W] <= zero_s3 ? AVP_ALPHA_MIN : plog_s3 + mlog_s3;
      end

      always @(posedge out_gclk or negedge rst_n) begin
        if (!rst_n) begin
          al_incone[l] <= 1'b0;
        end else begin
          al_incone[l] <= incone_s3;
        end
      end
    end
  endgenerate

endmodule
