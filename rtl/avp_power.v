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

  localparam integer INC_W = AVP_ENG_INC_W;  // holds ROWS * COLS
  localparam integer ROW_N_W = $clog2(ROWS + 1);
  localparam integer QUAD_ROWS = 4;  // rows counted together
  localparam integer QUAD_N_W = $clog2(QUAD_ROWS + 1);

  input wire bc_beat_v;
  input wire [ROWS-1:0] bc_row_v;
  input wire [COLS-1:0] bc_col_v;
  output wire [ROWS-1:0] pw_row_en;
  output wire pw_array_en;
  output wire [INC_W-1:0] pw_eng_inc;
  output wire pw_arr_inc;

  localparam integer QUADS = ROWS / QUAD_ROWS;

  wire pw_beat_on = bc_beat_v && (|bc_col_v);

  assign pw_row_en   = pw_beat_on ? bc_row_v : {ROWS{1'b0}};
  assign pw_array_en = pw_beat_on && (|bc_row_v);

  // ENGINE-CYCLE COUNTS
  // The valid rows are counted in groups of four and the group counts added, and the beat
  // condition is applied last. This keeps the count within one 450 MHz cycle behind the input
  // delay of the unit, which a single adder chain over the enabled rows does not.
  reg     [ ROW_N_W-1:0] pw_rows_on;
  reg     [QUAD_N_W-1:0] pw_quad_n;
  integer                quad;
  integer                row;

  always @(*) begin
    pw_rows_on = {ROW_N_W{1'b0}};
    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      pw_quad_n = {QUAD_N_W{1'b0}};
      for (row = QUAD_ROWS * quad; row < QUAD_ROWS * (quad + 1); row = row + 1) begin
        pw_quad_n = pw_quad_n + {{(QUAD_N_W - 1) {1'b0}}, bc_row_v[row]};
      end
      pw_rows_on = pw_rows_on + {{(ROW_N_W - QUAD_N_W) {1'b0}}, pw_quad_n};
    end
  end

  assign pw_eng_inc = pw_beat_on ? pw_rows_on * COLS[INC_W-1:0] : {INC_W{1'b0}};
  assign pw_arr_inc = bc_beat_v;

endmodule
