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
  input logic [INC_W-1:0] pw_eng_inc
);

  logic scheduled_beat;

  assign scheduled_beat = bc_beat_v && bc_col_v != '0;

  // The unit has no clock, so these are deferred checks that see settled values.
  always_comb begin
    a_row_needs_slot : assert final ((pw_row_en & ~bc_row_v) == '0);
    a_idle_beat_off : assert final (scheduled_beat || pw_row_en == '0);
    a_valid_rows_on : assert final (!scheduled_beat || pw_row_en == bc_row_v);
    a_array_enable : assert final (pw_array_en == (pw_row_en != '0));
    a_engine_count : assert final (pw_eng_inc == INC_W'(COLS * $countones(pw_row_en)));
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
  .pw_eng_inc (pw_eng_inc)
);
