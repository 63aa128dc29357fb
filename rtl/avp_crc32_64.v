// Running CRC-32 of one lane, 64 bits per word
module avp_crc32_64 (
  clk,
  rst_n,
  crc_test_en,
  crc_in_valid,
  crc_in_first,
  crc_in_data,
  crc_value
);

  `include "avp_params.vh"
  `include "avp_frame.vh"

  parameter integer WORD_W = AVP_WORD_W;
  parameter integer CRC_W = AVP_CRC_W;

  input wire clk;
  input wire rst_n;
  input wire crc_test_en;  // opens the clock gate for scan
  input wire crc_in_valid;  // word enters the CRC this cycle
  input wire crc_in_first;  // word starts a new frame
  input wire [WORD_W-1:0] crc_in_data;
  output wire [CRC_W-1:0] crc_value;  // over every word before this cycle, final XOR applied

  // Reflected CRC over the word bits in order, bit 0 first. The map is linear,
  // so the data term and the state term are computed apart and XORed.
  function [CRC_W-1:0] crc_advance;
    input [CRC_W-1:0] start;
    input [WORD_W-1:0] data;
    reg     [CRC_W-1:0] next;
    reg                 feedback;
    integer             i;
    begin
      next = start;
      for (i = 0; i < WORD_W; i = i + 1) begin
        feedback = next[0] ^ data[i];
        next     = (next >> 1) ^ (AVP_CRC_POLY_REFL & {CRC_W{feedback}});
      end
      crc_advance = next;
    end
  endfunction

  // XOR MASKS
  // Bit b of each term is the parity of the masked input. Written this way,
  // synthesis builds one shallow tree per bit instead of a deep shared chain.
  function [WORD_W*CRC_W-1:0] data_masks;
    input integer unused;
    reg     [CRC_W-1:0] column;
    integer             i;
    integer             b;
    begin
      data_masks = {WORD_W * CRC_W{1'b0}};
      for (i = 0; i < WORD_W; i = i + 1) begin
        column = crc_advance({CRC_W{1'b0}}, {{(WORD_W - 1) {1'b0}}, 1'b1} << i);
        for (b = 0; b < CRC_W; b = b + 1) begin
          data_masks[b*WORD_W+i] = column[b];
        end
      end
    end
  endfunction

  function [CRC_W*CRC_W-1:0] state_masks;
    input integer unused;
    reg     [CRC_W-1:0] column;
    integer             i;
    integer             b;
    begin
      state_masks = {CRC_W * CRC_W{1'b0}};
      for (i = 0; i < CRC_W; i = i + 1) begin
        column = crc_advance({{(CRC_W - 1) {1'b0}}, 1'b1} << i, {WORD_W{1'b0}});
        for (b = 0; b < CRC_W; b = b + 1) begin
          state_masks[b*CRC_W+i] = column[b];
        end
      end
    end
  endfunction

  localparam [WORD_W*CRC_W-1:0] DATA_MASK = data_masks(0);
  localparam [CRC_W*CRC_W-1:0] STATE_MASK = state_masks(0);
  localparam [CRC_W-1:0] INIT_TERM = crc_advance(AVP_CRC_INIT, {WORD_W{1'b0}});

  // DATA AND STATE TERMS
  // The word comes from the lane's input buffer register, so the data term is
  // formed in the cycle the word is taken, and the trailer compare of a later
  // cycle starts from the state register alone.
  reg  [CRC_W-1:0] crc_state_q;
  wire [CRC_W-1:0] data_term;
  wire [CRC_W-1:0] state_advance;
  wire [CRC_W-1:0] state_term;
  wire             state_gclk;

  genvar b;
  generate
    for (b = 0; b < CRC_W; b = b + 1) begin : g_term
      assign data_term[b]     = ^(crc_in_data & DATA_MASK[b*WORD_W+:WORD_W]);
      assign state_advance[b] = ^(crc_state_q & STATE_MASK[b*CRC_W+:CRC_W]);
    end
  endgenerate

  // STATE LOOP
  assign state_term = crc_in_first ? INIT_TERM : state_advance;

  // State clock gate, without a reset because crc_in_valid is low in reset
  avp_clock_gate u_gate_state (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (crc_in_valid),
    .test_en(crc_test_en),
    .gclk   (state_gclk)
  );

  always @(posedge state_gclk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state_q <= AVP_CRC_INIT;
    end else if (crc_in_valid) begin
      crc_state_q <= state_term ^ data_term;
    end
  end

  assign crc_value = crc_state_q ^ AVP_CRC_XOROUT;

endmodule
