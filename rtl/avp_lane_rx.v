// Input lane parser with frame states, CRC check and input register
module avp_lane_rx (
  clk,
  rst_n,
  ln_tdata,
  ln_tvalid,
  ln_tlast,
  ln_tready,
  ln_enable,
  ln_trailer_ok,
  ln_ref_valid,
  ln_ref_num,
  ln_region_end,
  ln_region_end_s1,
  ln_timeout,
  ln_take,
  ln_done,
  ln_clean,
  ln_frame_clean,
  ln_frame_crc_err,
  ln_hdr_seen,
  ln_hdr_num,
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

  input wire clk;
  input wire rst_n;

  input wire [WORD_W-1:0] ln_tdata;
  input wire ln_tvalid;
  input wire ln_tlast;
  output wire ln_tready;

  input wire ln_enable;  // lane mask bit in force
  input wire ln_trailer_ok;  // interval since the last T0 is over
  input wire ln_ref_valid;
  input wire [REGNUM_W-1:0] ln_ref_num;
  input wire ln_region_end;  // T0 of the open region
  input wire ln_region_end_s1;  // cycle after the T0
  input wire ln_timeout;  // the T0 is a watchdog close

  output wire ln_take;  // accepted word that is not discarded
  output wire ln_done;  // trailer delivered, this cycle or before
  output wire ln_clean;  // delivered frame passed its CRC
  output wire ln_frame_clean;  // delivered frame passed its CRC, registered
  output wire ln_frame_crc_err;  // delivered frame failed its CRC or had one word, registered
  output reg ln_hdr_seen;  // header of the region taken, T0 cycle included
  output reg [REGNUM_W-1:0] ln_hdr_num;

  output reg ln_cand_valid_s1;
  output reg [DATA_W-1:0] ln_cand_data_s1;

  output reg ln_ev_discard;

  // STATE ENCODING
  localparam [2:0] ST_DISABLED = 3'd0;  // outside the lane mask
  localparam [2:0] ST_DISCARD = 3'd1;  // drop words through the next tlast
  localparam [2:0] ST_IDLE = 3'd2;  // waiting for a header
  localparam [2:0] ST_BODY = 3'd3;  // candidates or trailer
  localparam [2:0] ST_DONE = 3'd4;  // trailer delivered, held to T0

  reg  [2:0] state_q;
  reg        running_q;
  reg        pass_q;  // takes every word, outside the mask or discarding
  reg        frame_q;  // waiting for a header or inside a frame
  reg        clean_q;
  reg        crc_err_q;

  // Effective state, because a mask change takes effect in its first cycle
  wire [2:0] state;

  assign state = !ln_enable ? ST_DISABLED : (state_q == ST_DISABLED) ? ST_DISCARD : state_q;

  // READY AND ACCEPT
  // tready looks at tlast so that candidates flow while an early trailer
  // waits. It is formed from the decoded state registers to keep the mask
  // and tlast a gate or two from the port.
  wire accept;

  assign ln_tready = (running_q && !ln_enable) || pass_q || (frame_q && (!ln_tlast || ln_trailer_ok));
  assign accept    = ln_tvalid && ln_tready;

  // HEADER CLASS
  // Every rule on the header number sits here. A header is behind when its
  // number is not ahead of the reference, and its frame is then discarded.
  wire [REGNUM_W-1:0] num_ahead;
  wire                behind;

  assign num_ahead = ln_tdata[AVP_HDR_REGNUM_LSB+:REGNUM_W] - ln_ref_num;
  assign behind    = ln_ref_valid && ((num_ahead == {REGNUM_W{1'b0}}) || num_ahead[REGNUM_W-1]);

  // WORD KINDS
  wire header;
  wire stale_header;
  wire single_word;
  wire candidate;
  wire trailer;
  wire discard_last;

  assign header       = accept && (state == ST_IDLE) && !ln_tlast && !behind;
  assign stale_header = accept && (state == ST_IDLE) && !ln_tlast && behind;
  assign single_word  = accept && (state == ST_IDLE) && ln_tlast;
  assign candidate    = accept && (state == ST_BODY) && !ln_tlast;
  assign trailer      = accept && (state == ST_BODY) && ln_tlast;
  assign discard_last = accept && (state == ST_DISCARD) && ln_tlast;

  // CRC
  wire [CRC_W-1:0] crc_value;
  wire             crc_match;

  avp_crc32_64 #(
    .WORD_W(WORD_W),
    .CRC_W (CRC_W)
  ) u_crc (
    .clk         (clk),
    .rst_n       (rst_n),
    .crc_in_valid(header || candidate),
    .crc_in_load (ln_tvalid),
    .crc_in_first(header),
    .crc_in_data (ln_tdata),
    .crc_value   (crc_value)
  );

  assign crc_match = (crc_value == ln_tdata[AVP_TRL_CRC_LSB+:CRC_W]);

  // FRAME RESULT
  wire deliver;
  wire crc_err;

  assign ln_take          = header || single_word || candidate || trailer;
  assign deliver          = single_word || trailer;
  assign ln_done          = (state == ST_DONE) || deliver;
  assign ln_clean         = (state == ST_DONE) ? clean_q : (trailer && crc_match);
  assign crc_err          = single_word || (trailer && !crc_match);

  assign ln_frame_clean   = clean_q;
  assign ln_frame_crc_err = crc_err_q;

  // STATE UPDATE
  reg [2:0] state_next;

  always @(*) begin
    state_next = state;
    case (state)
      ST_DISCARD: if (discard_last) state_next = ST_IDLE;
      ST_IDLE: begin
        if (deliver) state_next = ST_DONE;
        else if (header) state_next = ST_BODY;
        else if (stale_header) state_next = ST_DISCARD;
      end
      ST_BODY:    if (trailer) state_next = ST_DONE;
      default:    state_next = state;
    endcase

    // A delivered lane is released at T0. The others lose their frame when
    // the watchdog closes the region.
    if (ln_region_end) begin
      if (state_next == ST_DONE) state_next = ST_IDLE;
      else if (ln_timeout && (state_next == ST_IDLE || state_next == ST_BODY)) state_next = ST_DISCARD;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      state_q     <= ST_DISCARD;
      pass_q      <= 1'b0;
      frame_q     <= 1'b0;
      clean_q     <= 1'b0;
      crc_err_q   <= 1'b0;
      ln_hdr_seen <= 1'b0;
      ln_hdr_num  <= {REGNUM_W{1'b0}};
    end else begin
      running_q <= 1'b1;
      state_q   <= state_next;
      pass_q    <= (state_next == ST_DISABLED) || (state_next == ST_DISCARD);
      frame_q   <= (state_next == ST_IDLE) || (state_next == ST_BODY);

      // The frame result and header flag of a region are read by the receiver
      // in the cycle after T0 and cleared then, which keeps them off the T0
      // decision. A frame of the next region taken in that cycle sets them again.
      if (deliver) begin
        clean_q   <= ln_clean;
        crc_err_q <= crc_err;
      end else if (ln_region_end_s1) begin
        clean_q   <= 1'b0;
        crc_err_q <= 1'b0;
      end
      if (header) begin
        ln_hdr_seen <= 1'b1;
      end else if (ln_region_end_s1) begin
        ln_hdr_seen <= 1'b0;
      end

      if (header) begin
        ln_hdr_num <= ln_tdata[AVP_HDR_REGNUM_LSB+:REGNUM_W];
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
  // with ln_cand_valid_s1, so an ungated clock gives the same results.
  avp_clock_gate u_gate_cand (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (ln_tvalid),
    .test_en(1'b0),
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
      ln_ev_discard <= discard_last;
    end
  end

endmodule
