// Running CRC-32 of one lane, 64 bits per word in two stages
module avp_crc32_64 (
  clk,
  rst_n,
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
  input wire crc_in_valid;  // word enters the CRC this cycle
  input wire crc_in_first;  // word starts a new frame
  input wire [WORD_W-1:0] crc_in_data;
  output wire [CRC_W-1:0] crc_value;  // over every word before this cycle, final XOR applied

  // Reflected CRC over the word bits in order, bit 0 first. The map is linear,
  // so the data term and the state term are computed apart and XORed.
  function [CRC_W-1:0] crc_advance;
    input [CRC_W-1:0] start;
    input [WORD_W-1:0] data;
    reg [CRC_W-1:0] next;
    reg feedback;
    integer i;
    begin
      next = start;
      for (i = 0; i < WORD_W; i = i + 1) begin
        feedback = next[0] ^ data[i];
        next = (next >> 1) ^ (AVP_CRC_POLY_REFL & {CRC_W{feedback}});
      end
      crc_advance = next;
    end
  endfunction

  // DATA TERM STAGE
  reg             data_valid_s1;
  reg             data_first_s1;
  reg [CRC_W-1:0] data_term_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_s1 <= 1'b0;
      data_first_s1 <= 1'b0;
    end else begin
      data_valid_s1 <= crc_in_valid;
      data_first_s1 <= crc_in_first;
    end
  end

  always @(posedge clk) begin
    if (crc_in_valid) begin
      data_term_s1 <= crc_advance({CRC_W{1'b0}}, crc_in_data);
    end
  end

  // STATE LOOP
  reg  [CRC_W-1:0] crc_state_q;
  wire [CRC_W-1:0] state_term;
  wire [CRC_W-1:0] crc_current;

  assign state_term = data_first_s1 ? crc_advance(
    AVP_CRC_INIT, {WORD_W{1'b0}}
  ) : crc_advance(
    crc_state_q, {WORD_W{1'b0}}
  );
  assign crc_current = data_valid_s1 ? (state_term ^ data_term_s1) : crc_state_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state_q <= AVP_CRC_INIT;
    end else begin
      crc_state_q <= crc_current;
    end
  end

  assign crc_value = crc_current ^ AVP_CRC_XOROUT;

endmodule
