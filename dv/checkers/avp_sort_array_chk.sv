// Sorted array checks: order, one source per entry, clear with an empty pipeline
module avp_sort_array_chk #(
  parameter int KMAX  = 64,
  parameter int INS   = 6,
  parameter int KEY_W = 16,
  parameter int IDX_W = 8,
  parameter int SRC   = 13
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [       INS-1:0] sa_in_v,
  input logic                  sa_clear,
  input logic                  sa_busy,
  input logic [      KMAX-1:0] sa_arr_v,
  input logic [KMAX*KEY_W-1:0] sa_arr_key,
  input logic [KMAX*IDX_W-1:0] sa_arr_idx,
  input logic [  KMAX*SRC-1:0] sa_take
);

  // CLEAR
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sa_clear |-> !sa_busy && sa_in_v == '0)
  else $error("sorter array cleared with a batch in flight");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) sa_clear |=> sa_arr_v == '0);

  // BATCH ARRIVES SORTED
  a_batch_dense :
  assert property (@(posedge clk) disable iff (!rst_n) (sa_in_v & (sa_in_v + 1'b1)) == '0);

  // ORDER AND MOVES
  for (genvar p = 0; p < KMAX; p++) begin : g_entry
    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(sa_take[p*SRC+:SRC]));

    if (p > 0) begin : g_pair
      a_prefix :
      assert property (@(posedge clk) disable iff (!rst_n) sa_arr_v[p] |-> sa_arr_v[p-1]);

      a_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        sa_arr_v[p] |-> {sa_arr_key[(p-1)*KEY_W+:KEY_W], ~sa_arr_idx[(p-1)*IDX_W+:IDX_W]} >
                        {sa_arr_key[p*KEY_W+:KEY_W], ~sa_arr_idx[p*IDX_W+:IDX_W]})
      else $error("sorter array out of order at %0d", p);
    end
  end

endmodule

bind avp_sort_array avp_sort_array_chk #(
  .KMAX (KMAX),
  .INS  (INS),
  .KEY_W(KEY_W),
  .IDX_W(IDX_W),
  .SRC  (SRC)
) u_chk (.*);
