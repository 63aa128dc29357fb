// Input lane parser with frame states, CRC check and input register
module avp_lane_rx (
  clk,
  rst_n,
  ln_test_en,
  ln_tdata,
  ln_tvalid,
  ln_tlast,
  ln_tready,
  ln_enable,
  ln_trailer_ok,
  ln_ref_valid,
  ln_ref_num,
  ln_exp_num,
  ln_hold_num,
  ln_settled_valid,
  ln_settled_num,
  ln_settled_exp,
  ln_settled_hold,
  ln_option_num,
  ln_option_pick,
  ln_region_end,
  ln_region_end_s1,
  ln_watchdog_close,
  ln_first,
  ln_first_settled,
  ln_done,
  ln_clean,
  ln_frame_clean,
  ln_frame_crc_err,
  ln_frame_held,
  ln_hdr_seen,
  ln_hdr_num,
  ln_hdr_exp,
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
  parameter integer LATE_W = 7;
  parameter integer OPTIONS = 8;  // values R can take in the cycle after T0

  localparam [LATE_W-1:0] LATE_MAX = 126;

  input wire clk;
  input wire rst_n;
  input wire ln_test_en;  // opens the clock gates for scan

  input wire [WORD_W-1:0] ln_tdata;
  input wire ln_tvalid;
  input wire ln_tlast;
  output wire ln_tready;

  input wire ln_enable;  // lane mask bit in force
  input wire ln_trailer_ok;  // interval since the last T0 is over
  input wire ln_ref_valid;  // reference R
  input wire [REGNUM_W-1:0] ln_ref_num;
  input wire [REGNUM_W-1:0] ln_exp_num;  // R + 1
  input wire [REGNUM_W-1:0] ln_hold_num;  // R + 2
  input wire ln_settled_valid;  // R, R + 1 and R + 2 from registers
  input wire [REGNUM_W-1:0] ln_settled_num;
  input wire [REGNUM_W-1:0] ln_settled_exp;
  input wire [REGNUM_W-1:0] ln_settled_hold;
  input wire [OPTIONS*REGNUM_W-1:0] ln_option_num;
  input wire [OPTIONS-1:0] ln_option_pick;  // one-hot in the cycle after T0, else zero
  input wire ln_region_end;  // T0 of the open region
  input wire ln_region_end_s1;  // cycle after the T0
  input wire ln_watchdog_close;  // the watchdog ends the region unless it completes

  output wire ln_first;  // header taken or held, or a one-word frame, which can open a region
  output wire ln_first_settled;  // ln_first against R from registers
  output wire ln_done;  // trailer delivered or header held, this cycle or before, not masked
  output wire ln_clean;  // delivered frame passed its CRC, this cycle or before
  output wire ln_frame_clean;  // delivered frame passed its CRC, registered
  output wire ln_frame_crc_err;  // delivered frame failed its CRC or had one word, registered
  output wire ln_frame_held;  // header held in the region, registered
  output reg ln_hdr_seen;  // header of the region taken, T0 cycle included
  output reg [REGNUM_W-1:0] ln_hdr_num;  // number of the last header taken or held
  output reg ln_hdr_exp;  // that number was R + 1

  output reg ln_cand_valid_s1;
  output reg [DATA_W-1:0] ln_cand_data_s1;

  output reg ln_ev_discard;

  // STATE ENCODING
  localparam [2:0] ST_DISABLED = 3'd0;  // outside the lane mask
  localparam [2:0] ST_DISCARD = 3'd1;  // drop words through the next tlast
  localparam [2:0] ST_IDLE = 3'd2;  // waiting for a header
  localparam [2:0] ST_BODY = 3'd3;  // candidates or trailer
  localparam [2:0] ST_DONE = 3'd4;  // trailer delivered, held to T0
  localparam [2:0] ST_HOLD = 3'd5;  // header held for the next region, held to T0

  reg  [       2:0] state_q;
  reg               running_q;
  reg               pass_q;  // takes every word, outside the mask or discarding
  reg               idle_q;
  reg               body_q;
  reg               delivered_q;  // in ST_DONE or ST_HOLD
  reg               clean_q;
  reg               crc_err_q;
  reg               held_q;
  reg               held_once_q;  // the header at the head was held once
  reg  [LATE_W-1:0] late_q;  // lateness count m

  // Effective state, because a mask change takes effect in its first cycle
  wire [       2:0] state;

  assign state = !ln_enable ? ST_DISABLED : (state_q == ST_DISABLED) ? ST_DISCARD : state_q;

  // HEADER CLASS
  // Every rule on the header number sits here. A header is behind when its
  // number lies in [R - m, R], and one ahead when it is R + 2 and was not
  // held before. When the window wraps past zero (m > R) its complement is
  // [E, R - m - 1], so the header is then behind below E or from R - m up.
  // Every bound is compared with the word directly.
  //
  // Two judgements are made. The settled one takes R from the registers and
  // feeds ln_done and ln_first_settled, which decide the region end. It
  // differs from the other only in the cycle after T0, where the interval
  // rule keeps every delivery and the region end low. In that cycle R is
  // selected from several options, so R - m is formed for each option and the
  // window is selected after the subtracts.
  wire    [REGNUM_W-1:0] late_num;
  wire    [  REGNUM_W:0] settled_window;  // borrow and R - m
  reg     [  REGNUM_W:0] window;
  wire    [REGNUM_W-1:0] number;
  wire                   behind;
  wire                   ahead_one;
  wire                   settled_behind;
  wire                   settled_ahead_one;
  integer                option;

  assign late_num       = {{(REGNUM_W - LATE_W) {1'b0}}, late_q};
  assign settled_window = {1'b0, ln_settled_num} - {1'b0, late_num};

  always @(*) begin
    window = ln_region_end_s1 ? {(REGNUM_W + 1) {1'b0}} : settled_window;
    for (option = 0; option < OPTIONS; option = option + 1) begin
      if (ln_option_pick[option]) begin
        window = window | ({1'b0, ln_option_num[option*REGNUM_W+:REGNUM_W]} - {1'b0, late_num});
      end
    end
  end

  assign number = ln_tdata[AVP_HDR_REGNUM_LSB+:REGNUM_W];

  assign behind = ln_ref_valid && (window[REGNUM_W] ?
    (number < ln_exp_num) || (number >= window[REGNUM_W-1:0]) :
    (number <= ln_ref_num) && (number >= window[REGNUM_W-1:0]));
  assign ahead_one = ln_ref_valid && !held_once_q && (number == ln_hold_num);

  assign settled_behind = ln_settled_valid && (settled_window[REGNUM_W] ?
    (number < ln_settled_exp) || (number >= settled_window[REGNUM_W-1:0]) :
    (number <= ln_settled_num) && (number >= settled_window[REGNUM_W-1:0]));
  assign settled_ahead_one = ln_settled_valid && !held_once_q && (number == ln_settled_hold);

  // READY AND WORD KINDS
  // tready looks at tlast so that candidates flow while an early trailer
  // waits, and a header one ahead waits in the buffer, held or not. The word
  // kinds repeat the terms of tready per state, which keeps the header class
  // off the trailer and candidate paths.
  wire in_discard;
  wire in_idle;
  wire in_body;
  wire judged;
  wire header;
  wire single_word;
  wire stale_header;
  wire stale_single;
  wire hold;
  wire candidate;
  wire trailer;
  wire discard_last;

  assign ln_tready = (running_q && !ln_enable) || pass_q || (body_q && (!ln_tlast || ln_trailer_ok)) ||
    (idle_q && !ahead_one && (behind || !ln_tlast || ln_trailer_ok));

  assign in_discard = ln_tvalid && pass_q && (state == ST_DISCARD);
  assign in_idle = ln_tvalid && (state == ST_IDLE);
  assign in_body = ln_tvalid && (state == ST_BODY);

  assign judged = in_idle && !behind && !ahead_one;
  assign header = judged && !ln_tlast;
  assign single_word = judged && ln_tlast && ln_trailer_ok;
  assign stale_header = in_idle && behind && !ln_tlast;
  assign stale_single = in_idle && behind && ln_tlast;
  assign hold = in_idle && ahead_one && ln_trailer_ok;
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

  assign crc_match = (crc_value == ln_tdata[AVP_TRL_CRC_LSB+:CRC_W]);

  // FRAME RESULT
  wire deliver;
  wire crc_err;

  // The header class arrives last, so the outputs that reach the region
  // control are written with behind in the final term. They equal
  // header || single_word || hold and the delivered or held states, and
  // ln_done comes from the state registers alone, so that the receiver applies
  // the lane mask after it. ln_done can take the settled judgement because a
  // lane delivers only with ln_trailer_ok, which is low in the cycle after T0.
  assign ln_first = in_idle && !behind && (ln_trailer_ok || (!ahead_one && !ln_tlast));
  assign ln_first_settled = in_idle && !settled_behind && (ln_trailer_ok || (!settled_ahead_one && !ln_tlast));
  assign deliver = single_word || trailer;
  assign ln_done          = delivered_q || (ln_tvalid && ln_trailer_ok && ((body_q && ln_tlast) ||
    (idle_q && (settled_ahead_one || (ln_tlast && !settled_behind)))));
  assign ln_clean = (state == ST_DONE) ? clean_q : (trailer && crc_match);
  assign crc_err = single_word || (trailer && !crc_match);

  assign ln_frame_clean = clean_q;
  assign ln_frame_crc_err = crc_err_q;
  assign ln_frame_held = held_q;

  // STATE UPDATE
  reg [2:0] state_next;

  always @(*) begin
    state_next = state;
    case (state)
      ST_DISCARD: if (discard_last) state_next = ST_IDLE;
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
      ST_BODY:    if (trailer) state_next = ST_DONE;
      default:    state_next = state;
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
  reg  [LATE_W-1:0] late_next;

  reg  [LATE_W-1:0] late_step;
  wire              late_close;

  assign late_close = ln_watchdog_close && !ln_done;

  always @(*) begin
    late_step = (late_q == LATE_MAX) ? LATE_MAX : late_q + 1'b1;
    if (state == ST_DISABLED) begin
      late_next = {LATE_W{1'b0}};
    end else if (ln_first) begin
      late_next = {{(LATE_W - 1) {1'b0}}, late_close};
    end else if (late_close) begin
      late_next = late_step;
    end else begin
      late_next = late_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      state_q     <= ST_DISCARD;
      pass_q      <= 1'b0;
      idle_q      <= 1'b0;
      body_q      <= 1'b0;
      delivered_q <= 1'b0;
      clean_q     <= 1'b0;
      crc_err_q   <= 1'b0;
      held_q      <= 1'b0;
      held_once_q <= 1'b0;
      late_q      <= {LATE_W{1'b0}};
      ln_hdr_seen <= 1'b0;
      ln_hdr_num  <= {REGNUM_W{1'b0}};
      ln_hdr_exp  <= 1'b0;
    end else begin
      running_q   <= 1'b1;
      state_q     <= state_next;
      pass_q      <= (state_next == ST_DISABLED) || (state_next == ST_DISCARD);
      idle_q      <= (state_next == ST_IDLE);
      body_q      <= (state_next == ST_BODY);
      delivered_q <= (state_next == ST_DONE) || (state_next == ST_HOLD);
      late_q      <= late_next;

      // The frame results and header flag of a region are read by the receiver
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

      // A held header stays at the head of the buffer until a later judgement
      // takes or discards it
      if (hold) begin
        held_once_q <= 1'b1;
      end else if (ln_tvalid && ln_tready) begin
        held_once_q <= 1'b0;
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
