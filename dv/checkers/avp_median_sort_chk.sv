// Median sample array: dense prefix, ascending keys, entry count and clear
module avp_median_sort_chk #(
  parameter int SLOTS = 48,
  parameter int KEY_W = 18,
  parameter int INS   = 2
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [        INS-1:0] ms_in_v,
  input logic                   ms_clear,
  input logic [      SLOTS-1:0] ms_arr_v,
  input logic [SLOTS*KEY_W-1:0] ms_arr_key
);

  // SAMPLE COUNT
  // A batch offered in one cycle is compared in that cycle and lands in the
  // array at the end of the next, so the expected count lags the offer by two.
  int unsigned           offered;
  int unsigned           inserted;
  logic        [INS-1:0] offered_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered   <= 0;
      inserted  <= 0;
      offered_v <= '0;
    end else begin
      offered   <= $countones(ms_in_v);
      offered_v <= ms_in_v;
      inserted  <= ms_clear ? 0 : inserted + offered;
    end
  end

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ms_arr_v) == inserted)
  else $error("median array holds %0d entries after %0d samples", $countones(ms_arr_v), inserted);

  // CLEAR
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ms_clear |-> ms_in_v == '0 && offered_v == '0)
  else $error("median array cleared with a batch in flight");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) ms_clear |=> ms_arr_v == '0);

  // ORDER
  for (genvar p = 1; p < SLOTS; p++) begin : g_entry
    a_prefix :
    assert property (@(posedge clk) disable iff (!rst_n) ms_arr_v[p] |-> ms_arr_v[p-1])
    else $error("median array entry %0d valid above an empty one", p);

    a_ascending :
    assert property (@(posedge clk) disable iff (!rst_n)
      ms_arr_v[p] |-> ms_arr_key[(p-1)*KEY_W+:KEY_W] <= ms_arr_key[p*KEY_W+:KEY_W])
    else $error("median array out of order at entry %0d", p);
  end

endmodule

bind avp_median_sort avp_median_sort_chk #(
  .SLOTS(SLOTS),
  .KEY_W(KEY_W),
  .INS  (INS)
) u_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .ms_in_v   (ms_in_v),
  .ms_clear  (ms_clear),
  .ms_arr_v  (ms_arr_v),
  .ms_arr_key(ms_arr_key)
);
