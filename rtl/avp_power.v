// Engine row enables and engine-cycle counts for the pair array
module avp_power (
  bc_beat_v,
  bc_row_v,
  bc_col_v,
  pw_row_en,
  pw_array_en,
  pw_eng_inc,
  pw_arr_inc
);

  `include "avp_params.vh"

  parameter integer ROWS = AVP_ROWS;
  parameter integer COLS = AVP_COLS;

  localparam integer INC_W = 8;  // holds ROWS * COLS
  localparam integer ROW_N_W = 5;  // holds ROWS

  input wire bc_beat_v;
  input wire [ROWS-1:0] bc_row_v;
  input wire [COLS-1:0] bc_col_v;
  output wire [ROWS-1:0] pw_row_en;
  output wire pw_array_en;
  output wire [INC_W-1:0] pw_eng_inc;
  output wire pw_arr_inc;

  reg     [ROW_N_W-1:0] pw_rows_on;
  integer               row;

  assign pw_row_en   = (bc_beat_v && (|bc_col_v)) ? bc_row_v : {ROWS{1'b0}};
  assign pw_array_en = |pw_row_en;

  // ENGINE-CYCLE COUNTS
  always @(*) begin
    pw_rows_on = {ROW_N_W{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      pw_rows_on = pw_rows_on + {{(ROW_N_W - 1) {1'b0}}, pw_row_en[row]};
    end
  end

  assign pw_eng_inc = pw_rows_on * COLS[INC_W-1:0];
  assign pw_arr_inc = bc_beat_v;

endmodule
