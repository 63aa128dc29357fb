// Median calculator: stage timing, fallback, median and saturated inverse variance
module avp_median_calc_chk #(
  parameter int ZONES     = 4,
  parameter int ALPHA_W   = 16,
  parameter int IVAR_W    = 16,
  parameter int N_W       = 6,
  parameter int S_W       = 22,
  parameter int T_W       = 36,
  parameter int T_CARRY_W = 2,
  parameter int LAST      = 12,
  parameter int V_ONE     = 20,
  parameter int FRAC_W    = 10,
  parameter int RECIP_W   = 16
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       mc_v,
  input logic [           LAST-1:1] mc_v_pipe,
  input logic [      ZONES*N_W-1:0] mc_n,
  input logic [      ZONES*S_W-1:0] mc_s,
  input logic [      ZONES*T_W-1:0] mc_t,
  input logic [ZONES*T_CARRY_W-1:0] mc_t_carry,
  input logic [  ZONES*ALPHA_W-1:0] mc_m,
  input logic [            N_W-1:0] mc_medmin,
  input logic [  ZONES*ALPHA_W-1:0] mc_pu_mean,
  input logic [   ZONES*IVAR_W-1:0] mc_pu_ivar,
  input logic [          ZONES-1:0] mc_fall,
  input logic [  ZONES*ALPHA_W-1:0] mc_mean,
  input logic [   ZONES*IVAR_W-1:0] mc_ivar
);

  localparam longint IVAR_MAX = (64'd1 << IVAR_W) - 1;

  wire [ZONES*(N_W+S_W+T_W+T_CARRY_W+3*ALPHA_W)+N_W-1:0] inputs = {
    mc_n, mc_s, mc_t, mc_t_carry, mc_m, mc_medmin, mc_pu_mean, mc_pu_ivar
  };

  // REFERENCE
  function automatic longint recip(longint frac);
    longint divisor = (64'd1 << FRAC_W) + frac;
    longint value = ((64'd1 << (RECIP_W + FRAC_W + 1)) + divisor) / (2 * divisor);
    return value > IVAR_MAX ? IVAR_MAX : value;
  endfunction

  function automatic int msb(longint value);
    int position = -1;
    for (int b = 0; b < 64; b++) begin
      if (value[b]) position = b;
    end
    return position;
  endfunction

  // Inverse variance before the saturation, from the spread about the median
  function automatic longint ivar_of(longint n, longint m, longint s, longint t);
    longint v = t - 2 * m * s + n * m * m;
    longint clamped = v > (n << V_ONE) ? v : (n << V_ONE);
    int     lead = msb(clamped);
    longint frac = (clamped >> (lead - FRAC_W)) & ((64'd1 << FRAC_W) - 1);
    return (n * recip(frac)) >> (lead - V_ONE);
  endfunction

  // STAGES
  // Bit k is set k cycles after the valid, when stage k has registered its result
  logic [LAST:1] stage_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_v <= '0;
    end else begin
      stage_v <= {stage_v[LAST-1:1], mc_v};
    end
  end

  a_valid_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) mc_v_pipe == stage_v[LAST-1:1])
  else $error("calculator valid pipe %b, expected %b", mc_v_pipe, stage_v[LAST-1:1]);

  a_one_region :
  assert property (@(posedge clk) disable iff (!rst_n) mc_v |-> stage_v == '0)
  else $error("calculator started while a region is in its stages");

  a_inputs_held :
  assert property (@(posedge clk) disable iff (!rst_n) stage_v[LAST-1:1] != '0 |-> $stable(inputs))
  else $error("calculator inputs changed while its stages run");

  // Stage 3 multiplies a copy of m taken in stage 2
  a_m_held_stage3 :
  assert property (@(posedge clk) disable iff (!rst_n) stage_v[2] |-> $stable(mc_m))
  else $error("median changed between calculator stages 2 and 3");

  a_results_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(mc_mean) || !$stable(mc_ivar) |-> stage_v[LAST])
  else $error("median results changed outside the cycle after stage %0d", LAST);

  a_fall_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(mc_fall) |-> stage_v[1])
  else $error("fallback bits changed outside the cycle after stage 1");

  // RESULTS OF EACH ZONE
  // The expected results are taken with the valid, from the inputs of stage 1
  for (genvar z = 0; z < ZONES; z++) begin : g_zone
    wire        [      N_W-1:0] n = mc_n[z*N_W+:N_W];
    wire signed [  ALPHA_W-1:0] m = mc_m[z*ALPHA_W+:ALPHA_W];
    wire signed [      S_W-1:0] s = mc_s[z*S_W+:S_W];
    wire        [      T_W-1:0] t = mc_t[z*T_W+:T_W];
    wire        [T_CARRY_W-1:0] t_carry = mc_t_carry[z*T_CARRY_W+:T_CARRY_W];
    wire                        fall = n == '0 || n < mc_medmin;
    wire        [  ALPHA_W-1:0] mean = mc_mean[z*ALPHA_W+:ALPHA_W];
    wire        [   IVAR_W-1:0] ivar = mc_ivar[z*IVAR_W+:IVAR_W];

    logic                       fall_expected;
    logic       [  ALPHA_W-1:0] mean_expected;
    logic       [   IVAR_W-1:0] pu_ivar;
    longint                     ivar_expected;

    always @(posedge clk) begin
      if (mc_v) begin
        fall_expected <= fall;
        mean_expected <= fall ? mc_pu_mean[z*ALPHA_W+:ALPHA_W] : m;
        pu_ivar <= mc_pu_ivar[z*IVAR_W+:IVAR_W];
        ivar_expected <= fall ? 0 : ivar_of(
          longint'(n), longint'(m), longint'(s), longint'(t) + (longint'(t_carry) << (T_W / 2))
        );
      end
    end

    a_fall :
    assert property (@(posedge clk) disable iff (!rst_n) stage_v[LAST] |-> mc_fall[z] == fall_expected)
    else $error("zone %0d fallback %0d, expected %0d", z, mc_fall[z], fall_expected);

    a_mean :
    assert property (@(posedge clk) disable iff (!rst_n) stage_v[LAST] |-> mean == mean_expected)
    else $error("zone %0d mean %0d, expected %0d", z, mean, mean_expected);

    a_fall_ivar :
    assert property (@(posedge clk) disable iff (!rst_n) stage_v[LAST] && fall_expected |-> ivar == pu_ivar)
    else $error("zone %0d fell back with inverse variance %0d, expected %0d", z, ivar, pu_ivar);

    a_ivar :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_v[LAST] && !fall_expected && ivar_expected <= IVAR_MAX |-> longint'(ivar) == ivar_expected)
    else $error("zone %0d inverse variance %0d, expected %0d", z, ivar, ivar_expected);

    a_ivar_saturated :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_v[LAST] && !fall_expected && ivar_expected > IVAR_MAX |-> longint'(ivar) == IVAR_MAX)
    else $error("zone %0d inverse variance %0d, expected saturation from %0d", z, ivar, ivar_expected);
  end

endmodule

bind avp_median_calc avp_median_calc_chk #(
  .ZONES    (ZONES),
  .ALPHA_W  (ALPHA_W),
  .IVAR_W   (IVAR_W),
  .N_W      (N_W),
  .S_W      (S_W),
  .T_W      (T_W),
  .T_CARRY_W(T_CARRY_W),
  .LAST     (LAST),
  .V_ONE    (AVP_MD_V_ONE),
  .FRAC_W   (AVP_RECIP_IDX_W),
  .RECIP_W  (AVP_RECIP_W)
) u_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .mc_v      (mc_v),
  .mc_v_pipe (mc_v_pipe),
  .mc_n      (mc_n),
  .mc_s      (mc_s),
  .mc_t      (mc_t),
  .mc_t_carry(mc_t_carry),
  .mc_m      (mc_m),
  .mc_medmin (mc_medmin),
  .mc_pu_mean(mc_pu_mean),
  .mc_pu_ivar(mc_pu_ivar),
  .mc_fall   (mc_fall),
  .mc_mean   (mc_mean),
  .mc_ivar   (mc_ivar)
);
