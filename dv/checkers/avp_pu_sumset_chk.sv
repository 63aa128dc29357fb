// Carry bound of the split square sums
module avp_pu_sumset_chk #(
  parameter int SETS      = 2,
  parameter int LANES     = 2,
  parameter int ZONES     = 4,
  parameter int T_CARRY_W = 2
) (
  input logic                            rst_n,
  input logic [                SETS-1:0] clear,
  input logic [                SETS-1:0] t_gclk,
  input logic [SETS*ZONES*T_CARRY_W-1:0] tcarry
);

  // The lower half takes at most LANES lower halves besides its own, so its
  // carry out of one add is at most LANES. The carry is checked only after
  // the first clear of its set, because a simulator that starts with rst_n
  // low sees no reset edge and the gates stay shut in reset.
  for (genvar s = 0; s < SETS; s++) begin : g_set
    /* verilator lint_off PROCASSINIT */
    logic cleared = 1'b0;
    /* verilator lint_on PROCASSINIT */

    always @(posedge t_gclk[s]) begin
      if (clear[s]) begin
        cleared <= 1'b1;
      end
    end

    for (genvar z = 0; z < ZONES; z++) begin : g_zone
      a_carry_bound :
      assert property (@(posedge t_gclk[s]) disable iff (!rst_n)
        cleared |-> int'(tcarry[(s*ZONES+z)*T_CARRY_W+:T_CARRY_W]) <= LANES)
      else $error("square sum carry of set %0d zone %0d above the lane count", s, z);
    end
  end

endmodule

bind avp_pu_sumset avp_pu_sumset_chk #(
  .SETS     (SETS),
  .LANES    (LANES),
  .ZONES    (ZONES),
  .T_CARRY_W(T_CARRY_W)
) u_chk (
  .rst_n (rst_n),
  .clear (ss_clear),
  .t_gclk(ss_t_gclk),
  .tcarry(ss_tcarry_flat)
);
