// Row enable and engine-cycle checks of the power unit
module avp_power_chk #(
  parameter int ROWS  = 16,
  parameter int COLS  = 8,
  parameter int INC_W = 8
) (
  input logic             bc_beat_v,
  input logic [ ROWS-1:0] bc_row_v,
  input logic [ COLS-1:0] bc_col_v,
  input logic [ ROWS-1:0] pw_row_en,
  input logic             pw_array_en,
  input logic [INC_W-1:0] pw_eng_inc,
  input logic             pw_arr_inc
);

  logic has_neighbor;
  int   engines_on;

  assign has_neighbor = bc_col_v != '0;

  // Every row enabled holds COLS engines.
  always_comb begin
    engines_on = 0;
    for (int row = 0; row < ROWS; row++) begin
      if (pw_row_en[row]) engines_on += COLS;
    end
  end

  // The unit has no clock, so these are deferred checks that see settled values.
  always_comb begin
    // ROW ENABLES
    a_row_needs_beat : assert final (bc_beat_v || pw_row_en == '0);
    a_row_needs_slot : assert final ((pw_row_en & ~bc_row_v) == '0);
    a_row_needs_neighbor : assert final (has_neighbor || pw_row_en == '0);
    a_slot_row_runs : assert final (!(bc_beat_v && has_neighbor) || (bc_row_v & ~pw_row_en) == '0);

    // WHOLE ARRAY
    a_array_enable : assert final (pw_array_en == (pw_row_en != '0));
    a_array_off_empty : assert final (bc_row_v != '0 && has_neighbor || !pw_array_en);

    // ENGINE-CYCLE COUNTS
    a_engine_count : assert final (int'(pw_eng_inc) == engines_on);
    a_array_count : assert final (pw_arr_inc == bc_beat_v);
  end

endmodule

bind avp_power avp_power_chk #(
  .ROWS (ROWS),
  .COLS (COLS),
  .INC_W(INC_W)
) u_chk (
  .bc_beat_v  (bc_beat_v),
  .bc_row_v   (bc_row_v),
  .bc_col_v   (bc_col_v),
  .pw_row_en  (pw_row_en),
  .pw_array_en(pw_array_en),
  .pw_eng_inc (pw_eng_inc),
  .pw_arr_inc (pw_arr_inc)
);
