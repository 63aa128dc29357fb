// Input lane parser with frame states, CRC check and input register
module avp_lane_rx (
  clk,
  rst_n,
  ln_test_en,
  ln_tdata,
  ln_tcrc,
  ln_tvalid,
  ln_tlast,
  ln_tready,
  ln_enable,
  ln_trailer_ok,
  ln_ref_valid,
  ln_ref_num,
  ln_exp_num,
  ln_settled_valid,
  ln_settled_num,
  ln_settled_exp,
  ln_settled_hold,
  ln_option_num,
  ln_option_items,
  ln_option_pick,
  ln_region_end,
  ln_region_end_s1,
  ln_watchdog_close,
  ln_any_vouched,
  ln_all_shown,
  ln_first,
  ln_first_settled_ref,
  ln_first_no_ref,
  ln_done,
  ln_done_ref,
  ln_done_no_ref,
  ln_clean,
  ln_frame_crc_err,
  ln_frame_held,
  ln_hdr_seen,
  ln_hdr_num,
  ln_hdr_exp,
  ln_vouched,
  ln_shown,
  ln_aligned,
  ln_cand_valid_s1,
  ln_cand_data_s1,
  ln_ev_discard
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_frame.vh"

  parameter integer WORD_W = AVP_WORD_W;
  parameter integer DATA_W = AVP_DATA_W;
  parameter integer REGNUM_W = AVP_REGNUM_W;
  parameter integer CRC_W = AVP_CRC_W;
  parameter integer LATE_W = AVP_LATE_W;
  parameter integer BEHIND_MAX = AVP_BEHIND_MAX;
  parameter integer LOSS_MAX = AVP_LOSS_MAX;
  parameter integer OPTIONS = AVP_LANES + 1;  // values R can take in the cycle after T0

  // The behind window -BEHIND_MAX - m <= d <= -1 must stay inside the
  // negative half of the number space, which bounds m
  localparam integer LATE_FIELD_MAX = (1 << LATE_W) - 1;
  localparam integer LATE_ROOM = (1 << (REGNUM_W - 1)) - BEHIND_MAX;
  localparam integer LATE_LIMIT = (LATE_ROOM < LATE_FIELD_MAX) ? LATE_ROOM : LATE_FIELD_MAX;
  localparam [LATE_W-1:0] LATE_MAX = LATE_LIMIT[LATE_W-1:0];
  localparam integer BEHIND_SPAN = BEHIND_MAX - 1;
  localparam [REGNUM_W-1:0] BEHIND_BASE = BEHIND_SPAN[REGNUM_W-1:0];  // window start R - BEHIND_BASE at m = 0
  localparam integer LOSS_SPAN = LOSS_MAX + 1;
  localparam [REGNUM_W-1:0] LOSS_FIRST = 2;  // n - R at d = 1
  localparam [REGNUM_W-1:0] LOSS_LAST = LOSS_SPAN[REGNUM_W-1:0];  // n - R at d = LOSS_MAX
  localparam integer LATE_FIRST = (LATE_LIMIT > 0) ? 1 : 0;  // m after a close in the cycle of a first word
  localparam integer BEHIND_FIRST = BEHIND_SPAN + LATE_FIRST;
  localparam [LATE_W-1:0] LATE_ONE = LATE_FIRST[LATE_W-1:0];
  localparam [REGNUM_W-1:0] BEHIND_ONE = BEHIND_FIRST[REGNUM_W-1:0];
  localparam integer WIDE_SPAN = (1 << (REGNUM_W - 1)) - 1;
  localparam [REGNUM_W-1:0] BEHIND_WIDE = WIDE_SPAN[REGNUM_W-1:0];  // start R - 127 of the far-behind test
  localparam integer WIDE_STEP = WIDE_SPAN + 1;
  localparam [REGNUM_W-1:0] WIDE_LAST = WIDE_STEP[REGNUM_W-1:0];  // n - R at d = 127
  localparam integer START_W = REGNUM_W + 1;  // borrow and window start
  localparam integer ITEM_W = 3 * REGNUM_W;

  // Window start after a clock edge, one-hot, by the update of behind_q
  localparam integer BEHIND_WAYS = 4;
  localparam integer WAY_KEEP = 0;
  localparam integer WAY_LATE = 1;  // one more close
  localparam integer WAY_BASE = 2;  // m = 0
  localparam integer WAY_ONE = 3;  // first word in a closing cycle
  localparam integer BASE_BIT = 1 << WAY_BASE;
  localparam [BEHIND_WAYS-1:0] BASE_WAY = BASE_BIT[BEHIND_WAYS-1:0];

  input wire clk;
  input wire rst_n;
  input wire ln_test_en;  // opens the clock gates for scan

  input wire [WORD_W-1:0] ln_tdata;
  input wire [CRC_W-1:0] ln_tcrc;  // CRC field of the word again, for the CRC compare alone
  input wire ln_tvalid;
  input wire ln_tlast;
  output wire ln_tready;

  input wire ln_enable;  // lane mask bit in force
  input wire ln_trailer_ok;  // interval since the last T0 is over
  input wire ln_ref_valid;  // reference R
  input wire [REGNUM_W-1:0] ln_ref_num;
  input wire [REGNUM_W-1:0] ln_exp_num;  // R + 1
  input wire ln_settled_valid;  // R, R + 1 and R + 2 from registers
  input wire [REGNUM_W-1:0] ln_settled_num;
  input wire [REGNUM_W-1:0] ln_settled_exp;
  input wire [REGNUM_W-1:0] ln_settled_hold;
  input wire [OPTIONS*REGNUM_W-1:0] ln_option_num;
  input wire [OPTIONS*ITEM_W-1:0] ln_option_items;  // R, R + 1 and R + 2 of each option, registered at T0
  input wire [OPTIONS-1:0] ln_option_pick;  // one-hot in the cycle after T0, else zero
  input wire ln_region_end;  // T0 of the open region
  input wire ln_region_end_s1;  // cycle after the T0
  input wire ln_watchdog_close;  // the watchdog ends the region unless it completes
  input wire ln_any_vouched;  // a lane of the mask took a frame at E or discarded one behind, two cycles before
  input wire ln_all_shown;  // every lane of the mask took, held or deferred a header, two cycles before

  output wire ln_first;  // header taken or held, or a one-word frame, which can open a region
  output wire ln_first_settled_ref;  // ln_first against R from registers, R valid
  output wire ln_first_no_ref;  // ln_first without R
  output wire ln_done;  // trailer delivered or header held, this cycle or before, not masked
  output wire ln_done_ref;  // ln_done with R valid
  output wire ln_done_no_ref;  // ln_done without R
  output wire ln_clean;  // delivered frame passed its CRC, this cycle or before
  output wire ln_frame_crc_err;  // delivered frame failed its CRC or had one word, registered
  output wire ln_frame_held;  // header held in the region, registered
  output reg ln_hdr_seen;  // header of the region taken, T0 cycle included
  output reg [REGNUM_W-1:0] ln_hdr_num;  // number of the last header taken or held
  output reg ln_hdr_exp;  // that number was R + 1
  output reg ln_vouched;  // header or one-word frame at E taken, or a frame discarded behind, since T0
  output reg ln_shown;  // header taken, held or deferred since T0
  output wire ln_aligned;

  output reg ln_cand_valid_s1;
  output reg [DATA_W-1:0] ln_cand_data_s1;

  output reg ln_ev_discard;

  // Both windows must fit in their half of the number space
  generate
    if (BEHIND_MAX < 1 || LOSS_MAX < 1 || LATE_ROOM < 0 || LOSS_MAX >= (1 << (REGNUM_W - 1))) begin : g_window_check
      avp_lane_rx_needs_windows_inside_half_the_numbers u_stop ();
    end
  endgenerate

  // STATE ENCODING
  localparam integer STATE_W = 3;

  localparam [STATE_W-1:0] ST_DISABLED = 3'd0;  // outside the lane mask
  localparam [STATE_W-1:0] ST_DISCARD = 3'd1;  // drop words through the next tlast
  localparam [STATE_W-1:0] ST_IDLE = 3'd2;  // waiting for a header
  localparam [STATE_W-1:0] ST_BODY = 3'd3;  // candidates or trailer
  localparam [STATE_W-1:0] ST_DONE = 3'd4;  // trailer delivered, held to T0
  localparam [STATE_W-1:0] ST_HOLD = 3'd5;  // header held for the next region, held to T0

  reg  [ STATE_W-1:0] state_q;
  reg                 running_q;
  reg                 pass_q;  // takes every word, outside the mask or discarding
  reg                 idle_q;
  reg                 body_q;
  reg                 delivered_q;  // in ST_DONE or ST_HOLD
  reg                 clean_q;
  reg                 crc_err_q;
  reg                 held_q;
  reg                 held_once_q;  // the header at the head was held, of either kind
  reg                 held_confirmed_q;  // the header at the head is held by confirmation
  reg                 deferred_q;  // the header at the head was deferred
  reg  [  LATE_W-1:0] late_q;  // lateness count m
  reg  [REGNUM_W-1:0] behind_q;  // m + BEHIND_MAX - 1
  reg                 record_valid_q;  // recorded distance a
  reg  [REGNUM_W-1:0] record_step_q;  // a + 1
  reg  [REGNUM_W-1:0] confirm_q;  // E + a against the R in force one cycle before
  reg                 confirmed_loss_q;  // the header held by confirmation lies in the loss window
  reg                 aligned_q;
  reg                 frame_exp_q;  // the frame in its body was taken with R valid at d = 0

  // Effective state, because a mask change takes effect in its first cycle
  wire [ STATE_W-1:0] state;

  assign state = !ln_enable ? ST_DISABLED : (state_q == ST_DISABLED) ? ST_DISCARD : state_q;

  // HEADER CLASS
  // Every rule on the header number sits here. A header is behind when its
  // number lies in [R - m - BEHIND_MAX + 1, R]. On an unaligned lane the same
  // test against [R - 127, R] finds the far-behind headers, those in that
  // window but not in the behind one. When a window wraps past zero its
  // complement is [E, start - 1], so the header is then in it below E or from
  // the start up. Every bound is compared with the word directly.
  //
  // Two judgements are made. The settled one takes R from the registers and
  // feeds ln_done and the first word terms of the region end. It
  // differs from the other only in the cycle after T0, where the interval
  // rule keeps every delivery and the region end low. In that cycle R is
  // selected from several options, so the window starts and E + a of each
  // option are formed at T0 and registered.
  function behind_test;
    input [REGNUM_W-1:0] number;
    input [REGNUM_W:0] start;  // borrow and window start
    input [REGNUM_W-1:0] ref_num;
    input [REGNUM_W-1:0] exp_num;
    begin
      if (start[REGNUM_W]) begin
        behind_test = (number < exp_num) || (number >= start[REGNUM_W-1:0]);
      end else begin
        behind_test = (number <= ref_num) && (number >= start[REGNUM_W-1:0]);
      end
    end
  endfunction

  // The loss window 1 <= d <= LOSS_MAX, or 1 <= d <= 127 on an unaligned
  // lane, from the step n - R = d + 1
  function loss_test;
    input [REGNUM_W-1:0] step;
    input aligned;
    begin
      loss_test = (step >= LOSS_FIRST) && (aligned ? (step <= LOSS_LAST) : (step <= WIDE_LAST));
    end
  endfunction

  // A header is held at its first judgement one ahead (R + 2) or at the
  // recorded distance (E + a), and again while it is held by confirmation
  // and stays in the loss window
  function ahead_test;
    input [REGNUM_W-1:0] number;
    input [REGNUM_W-1:0] hold_num;
    input [REGNUM_W-1:0] confirm_num;  // E + a
    input recorded;
    input first;
    input confirmed_in_loss;
    begin
      ahead_test = confirmed_in_loss || (first && ((number == hold_num) || (recorded && (number == confirm_num))));
    end
  endfunction

  wire    [REGNUM_W-1:0] number;
  reg     [ START_W-1:0] settled_start_q;  // R - (m + BEHIND_MAX - 1) in force
  reg     [ START_W-1:0] settled_wide_q;  // R - 127 in force
  wire                   behind;
  wire                   wide;
  wire                   ahead;
  wire                   in_loss;
  wire                   confirm;
  wire    [REGNUM_W-1:0] step;
  reg     [ OPTIONS-1:0] option_loss;
  wire                   confirmed_in_loss;
  wire                   settled_behind;
  wire                   settled_wide;
  wire                   settled_ahead;
  wire                   first_judgement;
  integer                option;

  assign number          = ln_tdata[AVP_HDR_REGNUM_LSB+:REGNUM_W];

  // A deferral is a judgement too, so a header judged after it is not at its
  // first judgement
  assign first_judgement = !held_once_q && !deferred_q;

  // OPTION WINDOWS AT T0
  // The window starts, E + a and the loss window of every option are formed
  // in the T0 cycle and registered, so that the cycle after T0 only selects
  // registers. The picked option keeps its value across the T0 edge. The
  // lane registers can change there, so every value behind_q and a + 1 can
  // take at that edge gets its own register, and the update made at the edge
  // (behind_way_q, recorded_q) selects among them.
  reg  [ OPTIONS*START_W-1:0] start_keep;
  reg  [ OPTIONS*START_W-1:0] start_late;
  reg  [ OPTIONS*START_W-1:0] start_base;
  reg  [ OPTIONS*START_W-1:0] start_one;
  reg  [ OPTIONS*START_W-1:0] start_wide;
  reg  [OPTIONS*REGNUM_W-1:0] confirm_keep;
  reg  [OPTIONS*REGNUM_W-1:0] confirm_record;
  reg  [ OPTIONS*START_W-1:0] start_keep_q;
  reg  [ OPTIONS*START_W-1:0] start_late_q;
  reg  [ OPTIONS*START_W-1:0] start_base_q;
  reg  [ OPTIONS*START_W-1:0] start_one_q;
  reg  [ OPTIONS*START_W-1:0] start_wide_q;
  reg  [OPTIONS*REGNUM_W-1:0] confirm_keep_q;
  reg  [OPTIONS*REGNUM_W-1:0] confirm_record_q;
  reg  [         OPTIONS-1:0] option_loss_q;
  reg  [     BEHIND_WAYS-1:0] behind_way_q;
  reg                         recorded_q;  // a + 1 was loaded at the last edge
  wire [        REGNUM_W-1:0] behind_late;
  wire                        option_gclk;
  reg  [        REGNUM_W-1:0] option_value;

  assign behind_late = behind_q + 1'b1;

  always @(*) begin
    for (option = 0; option < OPTIONS; option = option + 1) begin
      option_value                              = ln_option_num[option*REGNUM_W+:REGNUM_W];
      start_keep[option*START_W+:START_W]       = {1'b0, option_value} - {1'b0, behind_q};
      start_late[option*START_W+:START_W]       = {1'b0, option_value} - {1'b0, behind_late};
      start_base[option*START_W+:START_W]       = {1'b0, option_value} - {1'b0, BEHIND_BASE};
      start_one[option*START_W+:START_W]        = {1'b0, option_value} - {1'b0, BEHIND_ONE};
      start_wide[option*START_W+:START_W]       = {1'b0, option_value} - {1'b0, BEHIND_WIDE};
      confirm_keep[option*REGNUM_W+:REGNUM_W]   = option_value + record_step_q;
      confirm_record[option*REGNUM_W+:REGNUM_W] = option_value + step;
      option_loss[option]                       = loss_test(number - option_value, aligned_q);
    end
  end

  avp_clock_gate u_gate_option (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (ln_region_end),
    .test_en(ln_test_en),
    .gclk   (option_gclk)
  );

  // The registers do not test the enable again, to keep their loads off the
  // region end, which is late. The gate alone loads them at T0. The loss
  // windows take the aligned state of the T0 cycle, which holds across the
  // edge for a lane that holds a header, because such a lane takes no trailer.
  always @(posedge option_gclk) begin
    start_keep_q     <= start_keep;
    start_late_q     <= start_late;
    start_base_q     <= start_base;
    start_one_q      <= start_one;
    start_wide_q     <= start_wide;
    confirm_keep_q   <= confirm_keep;
    confirm_record_q <= confirm_record;
    option_loss_q    <= option_loss;
  end

  // OPTION JUDGEMENTS
  // In the cycle after T0 the header is judged against every option from
  // registers, and the option vector selects the results
  reg     [ START_W-1:0] option_start;
  reg     [ START_W-1:0] option_wide_start;
  reg     [REGNUM_W-1:0] option_confirm;
  reg     [REGNUM_W-1:0] option_ref;
  reg     [REGNUM_W-1:0] option_exp;
  reg     [REGNUM_W-1:0] option_hold;
  reg     [ OPTIONS-1:0] option_behind;
  reg     [ OPTIONS-1:0] option_wide;
  reg     [ OPTIONS-1:0] option_ahead;
  reg     [ OPTIONS-1:0] option_confirmed;
  integer                selected;

  always @(*) begin
    for (selected = 0; selected < OPTIONS; selected = selected + 1) begin
      option_start =
        ({START_W{behind_way_q[WAY_KEEP]}} & start_keep_q[selected*START_W+:START_W]) |
        ({START_W{behind_way_q[WAY_LATE]}} & start_late_q[selected*START_W+:START_W]) |
        ({START_W{behind_way_q[WAY_BASE]}} & start_base_q[selected*START_W+:START_W]) |
        ({START_W{behind_way_q[WAY_ONE]}} & start_one_q[selected*START_W+:START_W]);
      option_wide_start = start_wide_q[selected*START_W+:START_W];
      option_confirm = recorded_q ? confirm_record_q[selected*REGNUM_W+:REGNUM_W] :
        confirm_keep_q[selected*REGNUM_W+:REGNUM_W];
      option_ref = ln_option_items[selected*ITEM_W+:REGNUM_W];
      option_exp = ln_option_items[selected*ITEM_W+REGNUM_W+:REGNUM_W];
      option_hold = ln_option_items[selected*ITEM_W+2*REGNUM_W+:REGNUM_W];
      option_behind[selected] = behind_test(number, option_start, option_ref, option_exp);
      option_wide[selected] = behind_test(number, option_wide_start, option_ref, option_exp);
      option_ahead[selected] = ahead_test(
        number,
        option_hold,
        option_confirm,
        record_valid_q,
        first_judgement,
        held_confirmed_q && option_loss_q[selected]
      );
      option_confirmed[selected] = (number == option_confirm);
    end
  end

  // A header held by confirmation waits at the input from its hold, at T0 at
  // the latest, to its next judgement after T0. Its loss window test in the
  // cycle after T0 is therefore the one made at T0 on the same word against
  // every option, selected with the option vector. The result holds to the
  // next T0, because neither R nor the header changes in between.
  assign confirmed_in_loss = held_confirmed_q &&
    (ln_region_end_s1 ? |(ln_option_pick & option_loss_q) : confirmed_loss_q);

  assign step = number - ln_ref_num;
  assign in_loss = ln_ref_valid && loss_test(step, aligned_q);

  // The valid of R comes late, from the lane mask compare of the region
  // number stages, so the settled tests leave it out and the terms that use
  // them apply it last
  assign settled_behind = behind_test(number, settled_start_q, ln_settled_num, ln_settled_exp);
  assign settled_wide = behind_test(number, settled_wide_q, ln_settled_num, ln_settled_exp);
  assign settled_ahead = ahead_test(
    number, ln_settled_hold, confirm_q, record_valid_q, first_judgement, held_confirmed_q && confirmed_loss_q
  );

  // Outside the cycle after T0 the values in force are the settled ones
  assign confirm = record_valid_q && (ln_region_end_s1 ? |(ln_option_pick & option_confirmed) : (number == confirm_q));
  assign behind = ln_region_end_s1 ? (ln_ref_valid && |(ln_option_pick & option_behind)) :
    (ln_settled_valid && settled_behind);
  assign wide = ln_region_end_s1 ? (ln_ref_valid && |(ln_option_pick & option_wide)) :
    (ln_settled_valid && settled_wide);
  assign ahead = ln_region_end_s1 ? (ln_ref_valid && |(ln_option_pick & option_ahead)) :
    (ln_settled_valid && settled_ahead);

  // FAR BEHIND
  // A far-behind header is discarded once a lane of the mask has taken a
  // frame at E or discarded one behind, taken once every lane of the mask has
  // shown a header, and deferred otherwise. The receiver registers both facts from the lanes'
  // flags, so they come late by two cycles and are ready early in the cycle.
  // In the cycle after T0 they still describe the closed region, which no
  // longer counts, so they are ignored there.
  wire far;
  wire settled_far;
  wire lanes_vouched;
  wire lanes_shown;
  wire far_taken;
  wire far_waits;

  assign far           = !aligned_q && wide && !behind;
  assign settled_far   = !aligned_q && settled_wide && !settled_behind;  // R taken as valid
  assign lanes_vouched = ln_any_vouched && !ln_region_end_s1;
  assign lanes_shown   = ln_all_shown && !ln_region_end_s1;
  assign far_taken     = !lanes_vouched && lanes_shown;
  assign far_waits     = !lanes_vouched && !lanes_shown;

  // READY AND WORD KINDS
  // tready looks at tlast so that candidates flow while an early trailer
  // waits, and a header that passes the ahead test waits in the buffer, held
  // or not, as does a deferred header. The word kinds repeat the terms of
  // tready per state, which keeps the header class off the trailer and
  // candidate paths.
  //
  // Behind takes precedence over far behind, and both over ahead, in every
  // term. They never hold together for one header, but the loss window result
  // of a header held by confirmation comes from the word of an earlier cycle,
  // so the precedence keeps every term consistent without relying on that.
  wire in_discard;
  wire in_idle;
  wire in_body;
  wire judged;
  wire header;
  wire single_word;
  wire stale_header;
  wire stale_single;
  wire hold;
  wire defer;
  wire candidate;
  wire trailer;
  wire discard_last;

  assign ln_tready = (running_q && !ln_enable) || pass_q || (body_q && (!ln_tlast || ln_trailer_ok)) ||
    (idle_q && (behind || (far ? (lanes_vouched || (lanes_shown && (!ln_tlast || ln_trailer_ok))) :
    (!ahead && (!ln_tlast || ln_trailer_ok)))));

  assign in_discard = ln_tvalid && pass_q && (state == ST_DISCARD);
  assign in_idle = ln_tvalid && (state == ST_IDLE);
  assign in_body = ln_tvalid && (state == ST_BODY);

  assign judged = in_idle && !behind && (far ? far_taken : !ahead);
  assign header = judged && !ln_tlast;
  assign single_word = judged && ln_tlast && ln_trailer_ok;
  assign stale_header = in_idle && (behind || (far && lanes_vouched)) && !ln_tlast;
  assign stale_single = in_idle && (behind || (far && lanes_vouched)) && ln_tlast;
  assign hold = in_idle && !behind && !far && ahead && ln_trailer_ok;
  assign defer = in_idle && far && far_waits;
  assign candidate = in_body && !ln_tlast;
  assign trailer = in_body && ln_tlast && ln_trailer_ok;
  assign discard_last = in_discard && ln_tlast;

  // CRC
  wire [CRC_W-1:0] crc_value;
  wire             crc_match;

  avp_crc32_64 #(
    .WORD_W(WORD_W),
    .CRC_W (CRC_W)
  ) u_crc (
    .clk         (clk),
    .rst_n       (rst_n),
    .crc_test_en (ln_test_en),
    .crc_in_valid(header || candidate),
    .crc_in_first(header),
    .crc_in_data (ln_tdata),
    .crc_value   (crc_value)
  );

  // The CRC field shares its bits with the header number and the candidate
  // fields, so it is read from its own copy, which has no other load
  assign crc_match = (crc_value == ln_tcrc);

  // FRAME RESULT
  wire deliver;
  wire crc_err;

  // The header class arrives late, so the outputs that reach the region
  // control are written with behind in the final term. They equal
  // header || single_word || hold and the delivered or held states, and
  // ln_done comes from the state registers alone, so that the receiver
  // applies the lane mask after it. A deferral is in none of them, because
  // it opens no region and delivers nothing. ln_done can take the settled
  // judgement because a lane delivers only with ln_trailer_ok, which is low in
  // the cycle after T0.
  //
  // The settled terms are given with R valid and without R, where every
  // header is taken, and the receiver selects them with the valid of R at
  // the region end. The lane selects ln_done itself for its lateness count.
  assign ln_first = in_idle && !behind &&
    (far ? (far_taken && (!ln_tlast || ln_trailer_ok)) : (ln_trailer_ok || (!ahead && !ln_tlast)));
  assign ln_first_settled_ref = in_idle && !settled_behind &&
    (settled_far ? (far_taken && (!ln_tlast || ln_trailer_ok)) : (ln_trailer_ok || (!settled_ahead && !ln_tlast)));
  assign ln_first_no_ref = in_idle && (ln_trailer_ok || !ln_tlast);
  assign deliver = single_word || trailer;
  assign ln_done_ref = delivered_q || (ln_tvalid && ln_trailer_ok && ((body_q && ln_tlast) ||
    (idle_q && !settled_behind && (settled_far ? (far_taken && ln_tlast) : (settled_ahead || ln_tlast)))));
  assign ln_done_no_ref = delivered_q || (ln_tvalid && ln_trailer_ok && ln_tlast && (body_q || idle_q));
  assign ln_done = ln_settled_valid ? ln_done_ref : ln_done_no_ref;
  assign ln_clean = (state == ST_DONE) ? clean_q : (trailer && crc_match);
  assign crc_err = single_word || (trailer && !crc_match);

  assign ln_frame_crc_err = crc_err_q;
  assign ln_frame_held = held_q;

  // ALIGNMENT
  // A lane aligns on the CRC-clean trailer of a frame whose header was taken
  // with R valid at d = 0, and it is unaligned while it is outside the mask
  wire align;
  wire aligned_next;

  assign align        = trailer && crc_match && frame_exp_q;
  assign aligned_next = ln_enable && (aligned_q || align);
  assign ln_aligned   = aligned_q;

  // STATE UPDATE
  reg [STATE_W-1:0] state_next;

  always @(*) begin
    state_next = state;
    case (state)
      ST_DISCARD: begin
        if (discard_last) begin
          state_next = ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (deliver) begin
          state_next = ST_DONE;
        end else if (hold) begin
          state_next = ST_HOLD;
        end else if (header) begin
          state_next = ST_BODY;
        end else if (stale_header) begin
          state_next = ST_DISCARD;
        end
      end
      ST_BODY: begin
        if (trailer) begin
          state_next = ST_DONE;
        end
      end
      default: state_next = state;
    endcase

    // A delivered or holding lane is released at T0. A lane inside a frame
    // loses that frame when the watchdog closes the region. Such a lane is
    // enabled and not done, so the region cannot complete and the watchdog
    // term alone decides.
    if (ln_region_end && (state_next == ST_DONE || state_next == ST_HOLD)) begin
      state_next = ST_IDLE;
    end else if (ln_watchdog_close && state_next == ST_BODY) begin
      state_next = ST_DISCARD;
    end
  end

  // LATENESS
  // A watchdog close counts against every lane that has not delivered, also
  // one that took its header in the closing cycle. An enabled lane that is
  // not done keeps the region from completing, so the watchdog term is used
  // without the completion of the other lanes.
  //
  // The window start offset m + BEHIND_MAX - 1 is kept in a register of its
  // own, so that the window start subtracts only registers.
  reg  [     LATE_W-1:0] late_next;
  reg  [   REGNUM_W-1:0] behind_next;
  reg  [BEHIND_WAYS-1:0] behind_way;
  wire                   late_full;
  wire                   late_close;

  assign late_full  = (late_q == LATE_MAX);
  assign late_close = ln_watchdog_close && !ln_done;

  always @(*) begin
    behind_way = {BEHIND_WAYS{1'b0}};
    if (state == ST_DISABLED) begin
      late_next            = {LATE_W{1'b0}};
      behind_next          = BEHIND_BASE;
      behind_way[WAY_BASE] = 1'b1;
    end else if (ln_first) begin
      late_next            = late_close ? LATE_ONE : {LATE_W{1'b0}};
      behind_next          = late_close ? BEHIND_ONE : BEHIND_BASE;
      behind_way[WAY_ONE]  = late_close;
      behind_way[WAY_BASE] = !late_close;
    end else if (late_close && !late_full) begin
      late_next            = late_q + 1'b1;
      behind_next          = behind_late;
      behind_way[WAY_LATE] = 1'b1;
    end else begin
      late_next            = late_q;
      behind_next          = behind_q;
      behind_way[WAY_KEEP] = 1'b1;
    end
  end

  // The settled window starts are registered from the R of the next cycle and
  // every offset the edge can load, so that the settled judgement has no
  // subtract after its registers
  reg  [START_W-1:0] settled_start_next;
  wire [START_W-1:0] next_start_keep;
  wire [START_W-1:0] next_start_late;
  wire [START_W-1:0] next_start_base;
  wire [START_W-1:0] next_start_one;
  wire [START_W-1:0] next_start_wide;

  assign next_start_keep = {1'b0, ln_ref_num} - {1'b0, behind_q};
  assign next_start_late = {1'b0, ln_ref_num} - {1'b0, behind_late};
  assign next_start_base = {1'b0, ln_ref_num} - {1'b0, BEHIND_BASE};
  assign next_start_one  = {1'b0, ln_ref_num} - {1'b0, BEHIND_ONE};
  assign next_start_wide = {1'b0, ln_ref_num} - {1'b0, BEHIND_WIDE};

  always @(*) begin
    settled_start_next = ({START_W{behind_way[WAY_KEEP]}} & next_start_keep) |
      ({START_W{behind_way[WAY_LATE]}} & next_start_late) | ({START_W{behind_way[WAY_BASE]}} & next_start_base) |
      ({START_W{behind_way[WAY_ONE]}} & next_start_one);
  end

  // RECORDED DISTANCE
  // A frame taken in the loss window records a + 1 = n - R. The first
  // judgement of the next header clears it, a hold or deferral included, so
  // only that judgement can use it. The settled E + a is formed from the R in
  // force one cycle late. It differs from the current value only in the cycle
  // after a record, and the lane judges no header in that cycle, because it
  // is then inside a frame or has delivered it.
  wire record;
  wire judgement;
  wire at_exp;

  assign record    = (header || single_word) && in_loss;
  assign judgement = header || single_word || stale_header || stale_single || hold || defer;
  assign at_exp    = ln_ref_valid && (number == ln_exp_num);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q        <= 1'b0;
      state_q          <= ST_DISCARD;
      pass_q           <= 1'b0;
      idle_q           <= 1'b0;
      body_q           <= 1'b0;
      delivered_q      <= 1'b0;
      clean_q          <= 1'b0;
      crc_err_q        <= 1'b0;
      held_q           <= 1'b0;
      held_once_q      <= 1'b0;
      held_confirmed_q <= 1'b0;
      deferred_q       <= 1'b0;
      late_q           <= {LATE_W{1'b0}};
      behind_q         <= BEHIND_BASE;
      behind_way_q     <= BASE_WAY;
      settled_start_q  <= {START_W{1'b0}} - {1'b0, BEHIND_BASE};
      settled_wide_q   <= {START_W{1'b0}} - {1'b0, BEHIND_WIDE};
      recorded_q       <= 1'b0;
      record_valid_q   <= 1'b0;
      record_step_q    <= {REGNUM_W{1'b0}};
      confirm_q        <= {REGNUM_W{1'b0}};
      confirmed_loss_q <= 1'b0;
      aligned_q        <= 1'b0;
      frame_exp_q      <= 1'b0;
      ln_hdr_seen      <= 1'b0;
      ln_hdr_num       <= {REGNUM_W{1'b0}};
      ln_hdr_exp       <= 1'b0;
      ln_vouched       <= 1'b0;
      ln_shown         <= 1'b0;
    end else begin
      running_q        <= 1'b1;
      state_q          <= state_next;
      pass_q           <= (state_next == ST_DISABLED) || (state_next == ST_DISCARD);
      idle_q           <= (state_next == ST_IDLE);
      body_q           <= (state_next == ST_BODY);
      delivered_q      <= (state_next == ST_DONE) || (state_next == ST_HOLD);
      late_q           <= late_next;
      behind_q         <= behind_next;
      behind_way_q     <= behind_way;
      settled_start_q  <= settled_start_next;
      settled_wide_q   <= next_start_wide;
      recorded_q       <= (state != ST_DISABLED) && record;
      confirm_q        <= ln_ref_num + record_step_q;
      confirmed_loss_q <= confirmed_in_loss;
      aligned_q        <= aligned_next;
      frame_exp_q      <= (state_next == ST_BODY) && (header ? at_exp : frame_exp_q);

      // The frame results and header flags of a region are read by the receiver
      // in the cycle after T0 and cleared then, which keeps them off the T0
      // decision. A frame of the next region taken in that cycle sets them again.
      if (deliver) begin
        clean_q   <= ln_clean;
        crc_err_q <= crc_err;
      end else if (ln_region_end_s1) begin
        clean_q   <= 1'b0;
        crc_err_q <= 1'b0;
      end
      if (hold) begin
        held_q <= 1'b1;
      end else if (ln_region_end_s1) begin
        held_q <= 1'b0;
      end
      if (header) begin
        ln_hdr_seen <= 1'b1;
      end else if (ln_region_end_s1) begin
        ln_hdr_seen <= 1'b0;
      end
      if (((header || single_word) && at_exp) || stale_header || stale_single) begin
        ln_vouched <= 1'b1;
      end else if (ln_region_end_s1) begin
        ln_vouched <= 1'b0;
      end
      if (ln_first || defer) begin
        ln_shown <= 1'b1;
      end else if (ln_region_end_s1) begin
        ln_shown <= 1'b0;
      end

      // A held header stays at the head of the buffer until a later judgement
      // takes or discards it. A first judgement at d = a that is also one
      // ahead holds by confirmation.
      if (hold) begin
        held_once_q      <= 1'b1;
        held_confirmed_q <= held_confirmed_q || confirm;
      end else if (ln_tvalid && ln_tready) begin
        held_once_q      <= 1'b0;
        held_confirmed_q <= 1'b0;
      end
      if (defer) begin
        deferred_q <= 1'b1;
      end else if (ln_tvalid && ln_tready) begin
        deferred_q <= 1'b0;
      end

      if (state == ST_DISABLED) begin
        record_valid_q <= 1'b0;
      end else if (record) begin
        record_valid_q <= 1'b1;
        record_step_q  <= step;
      end else if (judgement) begin
        record_valid_q <= 1'b0;
      end

      if (ln_first) begin
        ln_hdr_num <= number;
        ln_hdr_exp <= (number == ln_exp_num);
      end
    end
  end

  // INPUT REGISTER
  wire cand_gclk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_cand_valid_s1 <= 1'b0;
    end else begin
      ln_cand_valid_s1 <= candidate;
    end
  end

  // The candidate word is gated on the buffer's valid, which comes straight
  // from a register, so the gate enable settles early. The register does not
  // test the enable again, to keep 58 loads off tvalid. The word is read only
  // with ln_cand_valid_s1, so an ungated clock gives the same results. The
  // enable is low in reset through running_q, so the gate has no reset.
  avp_clock_gate u_gate_cand (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (ln_tvalid && running_q),
    .test_en(ln_test_en),
    .gclk   (cand_gclk)
  );

  always @(posedge cand_gclk) begin
    ln_cand_data_s1 <= ln_tdata[DATA_W-1:0];
  end

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_ev_discard <= 1'b0;
    end else begin
      ln_ev_discard <= discard_last || stale_single;
    end
  end

endmodule
