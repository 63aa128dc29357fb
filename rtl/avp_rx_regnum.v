// Region number of the receiver, by plurality of the clean frames, and the reference R
module avp_rx_regnum (
  clk,
  rst_n,
  rn_test_en,
  rn_region_end,
  rn_region_end_s1,
  rn_clean,
  rn_frame_crc_err,
  rn_frame_held,
  rn_hdr_seen,
  rn_hdr_num,
  rn_hdr_exp,
  rn_lane_mask,
  rn_aligned,
  rn_ref_valid,
  rn_settled_valid,
  rn_settled_num,
  rn_settled_exp,
  rn_settled_hold,
  rn_option_num,
  rn_lane_options,
  rn_lane_ref_num,
  rn_lane_exp_num,
  rn_option_items,
  rn_num,
  rn_num_err,
  rn_err_lanes
);

  `include "avp_params.vh"

  parameter integer LANES = AVP_LANES;
  parameter integer REGNUM_W = AVP_REGNUM_W;

  localparam [LANES-1:0] ONE_LANE = 1;
  localparam integer OPTIONS = LANES + 1;  // values of R in the cycle after T0
  localparam integer OPTION_EXP = LANES;  // E stays R + 1
  localparam integer ITEM_W = 3 * REGNUM_W;  // R, R + 1 and R + 2 of an option
  localparam integer PAIR_W = 2 * REGNUM_W;  // R and R + 1 of an option
  localparam [REGNUM_W-1:0] HOLD_STEP = 2;  // a header at R + 2 is one ahead of E

  input wire clk;
  input wire rst_n;
  input wire rn_test_en;  // opens the clock gate for scan

  input wire rn_region_end;  // T0
  input wire rn_region_end_s1;  // cycle after T0
  input wire [LANES-1:0] rn_clean;
  input wire [LANES-1:0] rn_frame_crc_err;
  input wire [LANES-1:0] rn_frame_held;
  input wire [LANES-1:0] rn_hdr_seen;
  input wire [LANES*REGNUM_W-1:0] rn_hdr_num;
  input wire [LANES-1:0] rn_hdr_exp;
  input wire [LANES-1:0] rn_lane_mask;  // in force
  input wire [LANES-1:0] rn_aligned;

  output wire rn_ref_valid;  // R in force
  output wire rn_settled_valid;
  output wire [REGNUM_W-1:0] rn_settled_num;
  output wire [REGNUM_W-1:0] rn_settled_exp;
  output wire [REGNUM_W-1:0] rn_settled_hold;
  output reg [OPTIONS*REGNUM_W-1:0] rn_option_num;
  output reg [LANES*OPTIONS-1:0] rn_lane_options;
  output reg [LANES*REGNUM_W-1:0] rn_lane_ref_num;
  output reg [LANES*REGNUM_W-1:0] rn_lane_exp_num;
  output wire [OPTIONS*ITEM_W-1:0] rn_option_items;  // registered at T0

  output wire [REGNUM_W-1:0] rn_num;
  output wire rn_num_err;  // status bit of a number error
  output wire [LANES-1:0] rn_err_lanes;

  // REFERENCE
  // R is formed in the cycle after T0 and used from that cycle on
  reg                       ref_valid_q;
  reg     [   REGNUM_W-1:0] ref_q;
  reg     [   REGNUM_W-1:0] exp_q;  // R + 1
  reg     [   REGNUM_W-1:0] hold_q;  // R + 2

  // HEADER RELATIONS
  // From the number registers, which hold the numbers of a region's frames
  // through the cycle after its T0
  reg     [LANES*LANES-1:0] same;  // bit i*LANES+j: lanes i and j carry one number
  reg     [LANES*LANES-1:0] ahead;  // bit i*LANES+j: the number of lane j is ahead of lane i
  reg     [   REGNUM_W-1:0] step;
  integer                   i;
  integer                   j;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        step             = rn_hdr_num[j*REGNUM_W+:REGNUM_W] - rn_hdr_num[i*REGNUM_W+:REGNUM_W];
        same[i*LANES+j]  = (step == {REGNUM_W{1'b0}});
        ahead[i*LANES+j] = (step != {REGNUM_W{1'b0}}) && !step[REGNUM_W-1];
      end
    end
  end

  // PLURALITY
  // The clean frames vote in the T0 cycle and the lanes whose number got the
  // most votes are registered. On a tie, a tied lane that no other tied lane
  // is ahead of wins, the lowest such lane first, and the lowest tied lane
  // when the numbers wrap.
  //
  // The votes of a lane are kept as a thermometer (bit v set for more than v
  // votes) from a sorting network of AND and OR pairs, because an adder tree
  // behind the CRC compare is too slow for 450 MHz.
  function [LANES-1:0] thermometer;
    input [LANES-1:0] ballots;
    reg     [LANES-1:0] sorted;
    reg                 high;
    integer             round;
    integer             slot;
    begin
      sorted = ballots;
      for (round = 0; round < LANES; round = round + 1) begin
        for (slot = round % 2; slot + 1 < LANES; slot = slot + 2) begin
          high           = sorted[slot] | sorted[slot+1];
          sorted[slot+1] = sorted[slot] & sorted[slot+1];
          sorted[slot]   = high;
        end
      end
      thermometer = sorted;
    end
  endfunction

  reg     [LANES*LANES-1:0] votes;
  reg     [      LANES-1:0] tied;
  reg     [      LANES-1:0] top;
  reg     [      LANES-1:0] pick;
  integer                   voter;
  integer                   rival;
  integer                   contender;
  integer                   leader;

  always @(*) begin
    for (voter = 0; voter < LANES; voter = voter + 1) begin
      votes[voter*LANES+:LANES] = thermometer(rn_clean & same[voter*LANES+:LANES]);
    end

    for (voter = 0; voter < LANES; voter = voter + 1) begin
      tied[voter] = rn_clean[voter];
      for (rival = 0; rival < LANES; rival = rival + 1) begin
        if (rn_clean[rival] && |(votes[rival*LANES+:LANES] & ~votes[voter*LANES+:LANES])) begin
          tied[voter] = 1'b0;
        end
      end
    end
  end

  // PICK
  // The tie rule runs in the T0 cycle too, and the pick is registered, so
  // that the cycle after T0 starts from it. Tied lanes passed the CRC, so
  // their headers were taken before T0 and their relations hold.
  //
  // The clean frames that voted are registered with the pick, and the region
  // number reads them in place of the frame results of the lanes. Both are
  // then taken with the lane mask of the T0 cycle, so a commit at T0 cannot
  // leave a clean frame without a pick.
  reg [LANES-1:0] pick_q;
  reg [LANES-1:0] voted_q;

  always @(*) begin
    for (contender = 0; contender < LANES; contender = contender + 1) begin
      top[contender] = tied[contender];
      for (leader = 0; leader < LANES; leader = leader + 1) begin
        if (tied[leader] && ahead[contender*LANES+leader]) begin
          top[contender] = 1'b0;
        end
      end
    end

    pick = top & ~(top - ONE_LANE);
    if (top == {LANES{1'b0}}) begin
      pick = tied & ~(tied - ONE_LANE);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q  <= {LANES{1'b0}};
      voted_q <= {LANES{1'b0}};
    end else if (rn_region_end) begin
      pick_q  <= pick;
      voted_q <= rn_clean;
    end
  end

  // OPTIONS
  // In the cycle after T0 R, R + 1 and R + 2 are selected from one-hot
  // options, the lanes' numbers and E, so that the lanes can select their
  // windows with the same bits. The shared select and the option register of
  // each lane use the same two functions.
  function [OPTIONS-1:0] option_vector;
    input [LANES-1:0] lanes;  // one-hot pick
    input keep;  // E stays
    input active;  // cycle after T0
    begin
      option_vector = {OPTIONS{1'b0}};
      if (active) begin
        if (keep) begin
          option_vector[OPTION_EXP] = 1'b1;
        end else begin
          option_vector[LANES-1:0] = lanes;
        end
      end
    end
  endfunction

  function [ITEM_W-1:0] option_select;
    input [OPTIONS-1:0] options;
    input [OPTIONS*ITEM_W-1:0] items;
    integer option;
    begin
      option_select = {ITEM_W{1'b0}};
      for (option = 0; option < OPTIONS; option = option + 1) begin
        if (options[option]) begin
          option_select = option_select | items[option*ITEM_W+:ITEM_W];
        end
      end
    end
  endfunction

  // REGION NUMBER
  reg     [OPTIONS*ITEM_W-1:0] option_items;
  reg     [OPTIONS*ITEM_W-1:0] option_items_q;
  wire                         items_gclk;
  reg     [       OPTIONS-1:0] option_pick;
  reg     [        ITEM_W-1:0] next_item;
  wire                         next_valid;
  wire    [      REGNUM_W-1:0] next_num;
  wire    [      REGNUM_W-1:0] next_exp;
  wire    [      REGNUM_W-1:0] next_hold;
  reg     [         LANES-1:0] known;
  reg     [         LANES-1:0] known_first;
  reg     [         LANES-1:0] seen_first;
  reg     [      REGNUM_W-1:0] known_num;
  reg     [         LANES-1:0] mismatch;
  integer                      r;

  wire                         any_clean;
  wire                         any_exp;
  wire                         keep_exp;

  assign any_clean  = |voted_q;
  assign any_exp    = ref_valid_q && |(voted_q & rn_hdr_exp);
  assign next_valid = ref_valid_q || any_clean;
  assign keep_exp   = any_exp || !any_clean;

  always @(*) begin
    for (r = 0; r < LANES; r = r + 1) begin
      rn_option_num[r*REGNUM_W+:REGNUM_W] = rn_hdr_num[r*REGNUM_W+:REGNUM_W];
      option_items[r*ITEM_W+:ITEM_W] = {
        rn_hdr_num[r*REGNUM_W+:REGNUM_W] + HOLD_STEP,
        rn_hdr_num[r*REGNUM_W+:REGNUM_W] + 1'b1,
        rn_hdr_num[r*REGNUM_W+:REGNUM_W]
      };
    end
    rn_option_num[OPTION_EXP*REGNUM_W+:REGNUM_W] = exp_q;
    option_items[OPTION_EXP*ITEM_W+:ITEM_W]      = {hold_q + 1'b1, hold_q, exp_q};

    option_pick                                  = option_vector(pick_q, keep_exp, rn_region_end_s1);
    next_item                                    = option_select(option_pick, option_items_q);

    // Without a clean frame and without R, the region takes the number of the
    // lowest lane that delivered or holds a header, else of the lowest header
    known                                        = voted_q | rn_frame_crc_err | rn_frame_held;
    known_first                                  = known & ~(known - ONE_LANE);
    seen_first                                   = rn_hdr_seen & ~(rn_hdr_seen - ONE_LANE);
    if (known == {LANES{1'b0}}) begin
      known_first = seen_first;
    end
    known_num = {REGNUM_W{1'b0}};
    for (r = 0; r < LANES; r = r + 1) begin
      if (known_first[r]) begin
        known_num = known_num | rn_hdr_num[r*REGNUM_W+:REGNUM_W];
      end
    end

    for (r = 0; r < LANES; r = r + 1) begin
      mismatch[r] = voted_q[r] && !(any_exp ? rn_hdr_exp[r] : |(pick_q & same[r*LANES+:LANES]));
    end
  end

  // OPTION ITEMS AT T0
  // The items are registered at T0 and read in the next cycle, which takes
  // the increments off the paths from the header numbers to the lanes. The
  // picked lane delivered before T0 and takes no header at T0, and E changes
  // only in the cycle after T0, so a selected item keeps its value.
  avp_clock_gate u_gate_items (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (rn_region_end),
    .test_en(rn_test_en),
    .gclk   (items_gclk)
  );

  // The gate alone loads the items, to keep their loads off the region end
  always @(posedge items_gclk) begin
    option_items_q <= option_items;
  end

  assign rn_option_items = option_items_q;

  assign next_num        = next_item[0+:REGNUM_W];
  assign next_exp        = next_item[REGNUM_W+:REGNUM_W];
  assign next_hold       = next_item[2*REGNUM_W+:REGNUM_W];

  // MASK CHANGE
  // R is dropped by a mask change that leaves no aligned lane in the mask.
  // A lane that enters the mask was outside it in the cycle before, so it is
  // unaligned. At a commit at T0 the mask changes in the cycle after T0, and
  // the drop then wins over the load of R. The lanes already judge the words
  // of that first cycle of the new mask without R, so the drop also gates
  // both valid outputs.
  reg  [LANES-1:0] mask_q;
  wire             ref_drop;

  assign ref_drop = (rn_lane_mask != mask_q) && !(|(rn_lane_mask & rn_aligned));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {LANES{1'b0}};
    end else begin
      mask_q <= rn_lane_mask;
    end
  end

  // R, R + 1 AND R + 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= 1'b0;
    end else if (ref_drop) begin
      ref_valid_q <= 1'b0;
    end else if (rn_region_end_s1) begin
      ref_valid_q <= next_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q  <= {REGNUM_W{1'b0}};
      exp_q  <= {{(REGNUM_W - 1) {1'b0}}, 1'b1};
      hold_q <= HOLD_STEP;
    end else if (rn_region_end_s1) begin
      ref_q  <= next_num;
      exp_q  <= next_exp;
      hold_q <= next_hold;
    end
  end

  assign rn_ref_valid     = (rn_region_end_s1 ? next_valid : ref_valid_q) && !ref_drop;
  assign rn_settled_valid = ref_valid_q && !ref_drop;
  assign rn_settled_num   = ref_q;
  assign rn_settled_exp   = exp_q;
  assign rn_settled_hold  = hold_q;

  // LANE REFERENCES
  // Each lane selects R and E with its own option vector, loaded at T0 and
  // clear in every other cycle, so that these selects start from a register.
  // The lanes judge headers against the registered items of every option. At T0 the vector reads the clean frames in place of voted_q.
  // A lane with a clean frame takes no header at T0 and ref_valid_q changes
  // only in the cycle after T0, so both cycles give the same E term.
  wire               t0_any_clean;
  wire               t0_any_exp;
  wire               t0_keep_exp;
  wire [OPTIONS-1:0] t0_options;

  assign t0_any_clean = |rn_clean;
  assign t0_any_exp   = ref_valid_q && |(rn_clean & rn_hdr_exp);
  assign t0_keep_exp  = t0_any_exp || !t0_any_clean;
  assign t0_options   = option_vector(pick, t0_keep_exp, rn_region_end);

  genvar copy;
  generate
    for (copy = 0; copy < LANES; copy = copy + 1) begin : g_option
      (* keep *)
      reg     [OPTIONS-1:0] option_q;
      reg     [ PAIR_W-1:0] pair;
      integer               choice;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          option_q <= {OPTIONS{1'b0}};
        end else begin
          option_q <= t0_options;
        end
      end

      always @(*) begin
        pair = {exp_q, ref_q} & {PAIR_W{!rn_region_end_s1}};
        for (choice = 0; choice < OPTIONS; choice = choice + 1) begin
          if (option_q[choice]) begin
            pair = pair | option_items_q[choice*ITEM_W+:PAIR_W];
          end
        end
        rn_lane_options[copy*OPTIONS+:OPTIONS]   = option_q;
        rn_lane_ref_num[copy*REGNUM_W+:REGNUM_W] = pair[0+:REGNUM_W];
        rn_lane_exp_num[copy*REGNUM_W+:REGNUM_W] = pair[REGNUM_W+:REGNUM_W];
      end
    end
  endgenerate

  // NUMBER STATUS
  reg                flag_regnum_q;
  reg [REGNUM_W-1:0] stat_num_q;
  reg [   LANES-1:0] end_regnum_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_regnum_q <= 1'b0;
      stat_num_q    <= {REGNUM_W{1'b0}};
      end_regnum_q  <= {LANES{1'b0}};
    end else if (rn_region_end_s1) begin
      flag_regnum_q <= |(mismatch | rn_frame_held) || (ref_valid_q && any_clean && !any_exp);
      stat_num_q    <= next_valid ? next_num : known_num;
      end_regnum_q  <= mismatch | rn_frame_held;
    end
  end

  assign rn_num       = stat_num_q;
  assign rn_num_err   = flag_regnum_q;
  assign rn_err_lanes = end_regnum_q;

endmodule
