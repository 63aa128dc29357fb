// Clear and count order of the sum sets
module avp_pu_sumset_chk #(
  parameter int SETS      = 2,
  parameter int ZONES     = 4,
  parameter int N_W       = 6,
  parameter int S_W       = 22,
  parameter int T_W       = 36,
  parameter int T_CARRY_W = 2
) (
  input logic                            rst_n,
  input logic [                SETS-1:0] clear,
  input logic [                SETS-1:0] n_gclk,
  input logic [                SETS-1:0] ns_gclk,
  input logic [                SETS-1:0] t_gclk,
  input logic [      SETS*ZONES*N_W-1:0] cnt,
  input logic [      SETS*ZONES*S_W-1:0] ssum,
  input logic [      SETS*ZONES*T_W-1:0] tsum,
  input logic [SETS*ZONES*T_CARRY_W-1:0] tcarry
);

  // Each part of a set is checked on its own gated clock, which ticks on every
  // clear. A part holds its value between ticks, so the value sampled at the
  // next tick is the one read in the cycle after the clear.
  for (genvar s = 0; s < SETS; s++) begin : g_set
    logic                 armed;  // a clear since reset
    logic                 cleared;  // last count clock cleared the set
    logic [ZONES*N_W-1:0] count_q;  // counts before the last count clock

    // The state is cleared when reset is released, the one reset edge that
    // every simulator sees, and the gates are shut at that edge.
    always @(posedge n_gclk[s] or posedge rst_n) begin
      if (!n_gclk[s]) begin
        armed   <= 1'b0;
        cleared <= 1'b0;
        count_q <= '0;
      end else begin
        armed   <= armed || clear[s];
        cleared <= clear[s];
        count_q <= cnt[s*ZONES*N_W+:ZONES*N_W];
      end
    end

    for (genvar z = 0; z < ZONES; z++) begin : g_zone
      localparam int E = s * ZONES + z;

      wire [      N_W-1:0] count = cnt[E*N_W+:N_W];
      wire [      N_W-1:0] count_last = count_q[z*N_W+:N_W];
      wire [      S_W-1:0] alpha_sum = ssum[E*S_W+:S_W];
      wire [      T_W-1:0] square_sum = tsum[E*T_W+:T_W];
      wire [T_CARRY_W-1:0] carry = tcarry[E*T_CARRY_W+:T_CARRY_W];

      a_clear_count :
      assert property (@(posedge n_gclk[s]) disable iff (!rst_n) cleared |-> count == '0)
      else $error("count of set %0d zone %0d is %0d after its clear", s, z, count);

      a_count_rises :
      assert property (@(posedge n_gclk[s]) disable iff (!rst_n) armed && !cleared |-> count >= count_last)
      else $error("count of set %0d zone %0d fell from %0d to %0d without a clear", s, z, count_last, count);

      a_clear_alpha_sum :
      assert property (@(posedge ns_gclk[s]) disable iff (!rst_n) clear[s] |=> alpha_sum == '0)
      else $error("alpha sum of set %0d zone %0d not zero after its clear", s, z);

      a_clear_square_sum :
      assert property (@(posedge t_gclk[s]) disable iff (!rst_n) clear[s] |=> square_sum == '0 && carry == '0)
      else $error("square sum or carry of set %0d zone %0d not zero after its clear", s, z);
    end
  end

endmodule

bind avp_pu_sumset avp_pu_sumset_chk #(
  .SETS     (SETS),
  .ZONES    (ZONES),
  .N_W      (N_W),
  .S_W      (S_W),
  .T_W      (T_W),
  .T_CARRY_W(T_CARRY_W)
) u_chk (
  .rst_n  (rst_n),
  .clear  (ss_clear),
  .n_gclk (ss_n_gclk),
  .ns_gclk(ss_ns_gclk),
  .t_gclk (ss_t_gclk),
  .cnt    (ss_cnt_flat),
  .ssum   (ss_ssum_flat),
  .tsum   (ss_tsum_flat),
  .tcarry (ss_tcarry_flat)
);
