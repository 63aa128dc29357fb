// Median spread and inverse variance of every zone, twelve stages
module avp_median_calc (
  clk,
  rst_n,
  test_en,
  mc_v,
  mc_n,
  mc_s,
  mc_t,
  mc_t_carry,
  mc_m,
  mc_medmin,
  mc_pu_mean,
  mc_pu_ivar,
  mc_fall,
  mc_mean,
  mc_ivar
);

  `include "avp_params.vh"
  `include "avp_num.vh"

  parameter integer ZONES = AVP_ZONES;
  parameter integer ALPHA_W = AVP_ALPHA_W;
  parameter integer IVAR_W = AVP_IVAR_W;
  parameter integer N_W = AVP_PE_N_W;
  parameter integer S_W = AVP_PE_S_W;
  parameter integer T_W = AVP_PE_T_W;
  parameter integer T_CARRY_W = 2;

  localparam integer LAST = 12;  // stage of the results
  localparam integer D_W = AVP_MD_D_W;
  localparam integer V_W = AVP_MD_V_W;
  localparam integer V_ONE = AVP_MD_V_ONE;
  localparam integer P_W = AVP_MD_P_W;
  localparam integer SH_W = AVP_MD_SH_W;
  localparam integer NR_W = AVP_MD_NR_W;
  localparam integer ROM_W = AVP_RECIP_W;
  localparam integer FRAC_W = AVP_RECIP_IDX_W;
  localparam integer N_LO = N_W / 2;  // n * m is formed from both halves of n
  localparam integer NM_W = N_LO + ALPHA_W + 2;  // half of n times m, signed
  localparam integer BYTE_W = 8;  // D is multiplied in three bytes
  localparam integer M_LO = ALPHA_W / 2;  // m is split into an unsigned low and a signed high byte
  localparam integer PH_W = 2 * BYTE_W;  // half of m times a byte of D, signed or unsigned
  localparam integer PB_W = ALPHA_W + BYTE_W + 2;  // m times an unsigned byte
  localparam integer PT_W = V_W - 2 * BYTE_W;  // m times the signed top byte, modulo 2^38
  localparam integer T_LO = T_W / 2;  // V is added in halves split like T
  localparam integer V_HI = V_W - T_LO;
  localparam integer V_CARRY_W = 2;
  localparam integer NV_HI = V_W - V_ONE;  // bits of Vc at and above 2^20

  localparam [P_W-1:0] P_BASE = V_ONE[P_W-1:0];
  localparam [IVAR_W-1:0] IVAR_MAX = {IVAR_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire mc_v;
  input wire [ZONES*N_W-1:0] mc_n;
  input wire [ZONES*S_W-1:0] mc_s;
  input wire [ZONES*T_W-1:0] mc_t;  // without the carry of the last add
  input wire [ZONES*T_CARRY_W-1:0] mc_t_carry;
  input wire [ZONES*ALPHA_W-1:0] mc_m;
  input wire [N_W-1:0] mc_medmin;
  input wire [ZONES*ALPHA_W-1:0] mc_pu_mean;
  input wire [ZONES*IVAR_W-1:0] mc_pu_ivar;
  output wire [ZONES-1:0] mc_fall;
  output wire [ZONES*ALPHA_W-1:0] mc_mean;
  output wire [ZONES*IVAR_W-1:0] mc_ivar;

  // STAGE VALID PIPE
  // The inputs hold still from stage 1 to stage 12, and each stage registers
  // its result once per region, so stage k reads earlier stages and inputs
  // directly rather than copying them down the pipe.
  reg  [LAST-1:1] mc_v_pipe;  // bit k: stage k + 1 computes in this cycle
  wire [  LAST:1] mc_gclk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_v_pipe <= {(LAST - 1) {1'b0}};
    end else begin
      mc_v_pipe <= {mc_v_pipe[LAST-2:1], mc_v};
    end
  end

  genvar k;
  generate
    for (k = 1; k <= LAST; k = k + 1) begin : g_gate
      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     ((k == 1) ? mc_v : mc_v_pipe[k-1]),
        .test_en(test_en),
        .gclk   (mc_gclk[k])
      );
    end
  endgenerate

  // ZONES
  genvar z;
  generate
    for (z = 0; z < ZONES; z = z + 1) begin : g_zone
      wire        [        N_W-1:0] n = mc_n[z*N_W+:N_W];
      wire signed [      ALPHA_W:0] m_ext = {mc_m[z*ALPHA_W+ALPHA_W-1], mc_m[z*ALPHA_W+:ALPHA_W]};
      wire signed [        S_W-1:0] s = mc_s[z*S_W+:S_W];
      wire        [        T_W-1:0] t = mc_t[z*T_W+:T_W];

      reg                           fall_s1;
      reg signed  [       NM_W-1:0] nm_lo_s1;
      reg signed  [       NM_W-1:0] nm_hi_s1;
      (* keep *)reg         [        N_W-1:0] n_s1;  // copies of n for the clamp and the product
      (* keep *)reg         [        N_W-1:0] n_r_s1;
      reg signed  [        D_W-1:0] d_s2;
      (* keep *)reg         [    ALPHA_W-1:0] m_s2;  // copy of m for the byte products
      reg         [       PH_W-1:0] md0_lo_s3;
      reg signed  [       PH_W-1:0] md0_hi_s3;
      reg         [       PH_W-1:0] md1_lo_s3;
      reg signed  [       PH_W-1:0] md1_hi_s3;
      reg signed  [       PH_W-1:0] md2_lo_s3;
      reg         [PT_W-BYTE_W-1:0] md2_hi_s3;  // modulo 2^14, as the top product
      reg signed  [       PB_W-1:0] pb0_s4;
      reg signed  [       PB_W-1:0] pb1_s4;
      reg signed  [       PT_W-1:0] pb2_s4;
      reg         [       T_LO-1:0] v_lo_s5;
      reg         [  V_CARRY_W-1:0] v_carry_s5;
      reg         [       V_HI-1:0] v_hi_a_s5;
      reg         [       V_HI-1:0] v_hi_b_s5;
      reg         [       V_HI-1:0] v_hi_s6;
      reg         [        V_W-1:0] vc_s7;
      reg         [        P_W-1:0] p_s7;
      reg         [     FRAC_W-1:0] f_s8;
      reg         [       SH_W-1:0] sh_s8;
      reg         [      ROM_W-1:0] recip_s9;
      reg         [  NR_W-N_LO-1:0] nr_lo_s10;
      reg         [  NR_W-N_LO-1:0] nr_hi_s10;
      reg         [       NR_W-1:0] nr_s11;
      reg         [    ALPHA_W-1:0] mean_s12;
      reg         [     IVAR_W-1:0] ivar_s12;

      // STAGE 1, HALVES OF n * m AND THE FALLBACK
      // The input n drives every zone stage, so the product with RECIP and
      // the clamp take registered copies of their own, kept apart because one
      // copy fanning out to both missed the clock.
      always @(posedge mc_gclk[1]) begin
        fall_s1  <= (n == {N_W{1'b0}}) || (n < mc_medmin);
        nm_lo_s1 <= $signed({1'b0, n[N_LO-1:0]}) * m_ext;
        nm_hi_s1 <= $signed({1'b0, n[N_W-1:N_LO]}) * m_ext;
        n_s1     <= n;
        n_r_s1   <= n;
      end

      // STAGE 2, D = n * m - 2 * S
      // Stage 3 multiplies a copy of m taken here, because the register
      // behind the input m also drives stages 1 and 12, and its paths into
      // stage 3 kept no steady margin in synthesis. The inputs hold from
      // stage 1 to stage 12, so the copy equals the input.
      always @(posedge mc_gclk[2]) begin
        d_s2 <= {{(D_W - NM_W) {nm_lo_s1[NM_W-1]}}, nm_lo_s1}
              + {nm_hi_s1[D_W-N_LO-1:0], {N_LO{1'b0}}}
              - {{(D_W - S_W - 1) {s[S_W-1]}}, s, 1'b0};
        m_s2 <= mc_m[z*ALPHA_W+:ALPHA_W];
      end

      // STAGE 3, EACH HALF OF m TIMES EACH BYTE OF D
      // A full 17 x 9 product per byte missed the clock, so m is split into
      // bytes here and stage 4 puts the two halves back together.
      wire        [BYTE_W-1:0] m_lo = m_s2[0+:M_LO];
      wire signed [BYTE_W-1:0] m_hi = m_s2[M_LO+:BYTE_W];
      wire        [BYTE_W-1:0] d_byte0 = d_s2[0+:BYTE_W];
      wire        [BYTE_W-1:0] d_byte1 = d_s2[BYTE_W+:BYTE_W];
      wire signed [BYTE_W-1:0] d_byte2 = d_s2[D_W-1:2*BYTE_W];

      always @(posedge mc_gclk[3]) begin
        md0_lo_s3 <= m_lo * d_byte0;
        md0_hi_s3 <= m_hi * $signed({1'b0, d_byte0});
        md1_lo_s3 <= m_lo * d_byte1;
        md1_hi_s3 <= m_hi * $signed({1'b0, d_byte1});
        md2_lo_s3 <= $signed({1'b0, m_lo}) * d_byte2;
        md2_hi_s3 <= m_hi * d_byte2;
      end

      // STAGE 4, m TIMES EACH BYTE OF D
      always @(posedge mc_gclk[4]) begin
        pb0_s4 <= {{(PB_W - PH_W) {1'b0}}, md0_lo_s3}
                + {{(PB_W - PH_W - BYTE_W) {md0_hi_s3[PH_W-1]}}, md0_hi_s3, {BYTE_W{1'b0}}};
        pb1_s4 <= {{(PB_W - PH_W) {1'b0}}, md1_lo_s3}
                + {{(PB_W - PH_W - BYTE_W) {md1_hi_s3[PH_W-1]}}, md1_hi_s3, {BYTE_W{1'b0}}};
        pb2_s4 <= {{(PT_W - PH_W) {md2_lo_s3[PH_W-1]}}, md2_lo_s3} + {md2_hi_s3, {BYTE_W{1'b0}}};
      end

      // STAGE 5, LOWER HALF OF V = T + m * D AND TWO UPPER PARTIAL SUMS
      // V lies in 0 .. 2^38 - 1, so every operand is taken modulo 2^38 and
      // the sign bits above it are dropped.
      wire [T_LO+V_CARRY_W-1:0] v_lo = {{V_CARRY_W{1'b0}}, t[T_LO-1:0]}
                                     + {{V_CARRY_W{1'b0}}, pb0_s4[T_LO-1:0]}
                                     + {{V_CARRY_W{1'b0}}, pb1_s4[T_LO-BYTE_W-1:0], {BYTE_W{1'b0}}}
                                     + {{V_CARRY_W{1'b0}}, pb2_s4[T_LO-2*BYTE_W-1:0], {(2 * BYTE_W) {1'b0}}};

      wire [V_HI-1:0] v_hi_t = {{(V_HI - T_W + T_LO) {1'b0}}, t[T_W-1:T_LO]};
      wire [V_HI-1:0] v_hi_p0 = {{(V_HI - PB_W + T_LO) {pb0_s4[PB_W-1]}}, pb0_s4[PB_W-1:T_LO]};
      wire [V_HI-1:0] v_hi_p1 = {{(V_HI - PB_W + T_LO - BYTE_W) {pb1_s4[PB_W-1]}}, pb1_s4[PB_W-1:T_LO-BYTE_W]};
      wire [V_HI-1:0] v_hi_p2 = pb2_s4[T_LO-2*BYTE_W+:V_HI];

      always @(posedge mc_gclk[5]) begin
        v_lo_s5    <= v_lo[T_LO-1:0];
        v_carry_s5 <= v_lo[T_LO+:V_CARRY_W];
        v_hi_a_s5  <= v_hi_t + v_hi_p0 + {{(V_HI - T_CARRY_W) {1'b0}}, mc_t_carry[z*T_CARRY_W+:T_CARRY_W]};
        v_hi_b_s5  <= v_hi_p1 + v_hi_p2;
      end

      // STAGE 6, UPPER HALF
      always @(posedge mc_gclk[6]) begin
        v_hi_s6 <= v_hi_a_s5 + v_hi_b_s5 + {{(V_HI - V_CARRY_W) {1'b0}}, v_carry_s5};
      end

      // STAGE 7, CLAMP AT n * 2^20 AND LEADING ONE
      // The leading one is searched in V and in n separately and picked with
      // the clamp, so the compare and the search run in parallel.
      wire    [V_W-1:0] v = {v_hi_s6, v_lo_s5};
      wire              v_small = (v[V_W-1:V_ONE] < {{(NV_HI - N_W) {1'b0}}, n_s1});

      reg     [P_W-1:0] p_v;
      reg     [P_W-1:0] p_n;
      integer           bit_pos;

      always @(*) begin
        p_v = P_BASE;
        for (bit_pos = V_ONE; bit_pos < V_W; bit_pos = bit_pos + 1) begin
          if (v[bit_pos]) begin
            p_v = bit_pos[P_W-1:0];
          end
        end
        p_n = P_BASE;
        for (bit_pos = 0; bit_pos < N_W; bit_pos = bit_pos + 1) begin
          if (n_s1[bit_pos]) begin
            p_n = P_BASE + bit_pos[P_W-1:0];
          end
        end
      end

      always @(posedge mc_gclk[7]) begin
        vc_s7 <= v_small ? {{(NV_HI - N_W) {1'b0}}, n_s1, {V_ONE{1'b0}}} : v;
        p_s7  <= v_small ? p_n : p_v;
      end

      // STAGE 8, TEN BITS BELOW THE LEADING ONE
      reg [FRAC_W-1:0] f;

      always @(*) begin
        f = {FRAC_W{1'b0}};
        for (bit_pos = V_ONE; bit_pos < V_W; bit_pos = bit_pos + 1) begin
          if (p_s7 == bit_pos[P_W-1:0]) begin
            f = vc_s7[bit_pos-1-:FRAC_W];
          end
        end
      end

      always @(posedge mc_gclk[8]) begin
        f_s8  <= f;
        sh_s8 <= p_s7[SH_W-1:0] - P_BASE[SH_W-1:0];
      end

      // STAGE 9, RECIPROCAL TABLE
      wire [ROM_W-1:0] recip;

      avp_recip_rom u_recip (
        .rr_index(f_s8),
        .rr_value(recip)
      );

      always @(posedge mc_gclk[9]) begin
        recip_s9 <= recip;
      end

      // STAGES 10 AND 11, n * RECIP FROM BOTH HALVES OF n
      always @(posedge mc_gclk[10]) begin
        nr_lo_s10 <= n_r_s1[N_LO-1:0] * recip_s9;
        nr_hi_s10 <= n_r_s1[N_W-1:N_LO] * recip_s9;
      end

      always @(posedge mc_gclk[11]) begin
        nr_s11 <= {{N_LO{1'b0}}, nr_lo_s10} + {nr_hi_s10, {N_LO{1'b0}}};
      end

      // STAGE 12, SHIFT, SATURATION AND FALLBACK
      wire [NR_W-1:0] q = nr_s11 >> sh_s8;

      always @(posedge mc_gclk[12]) begin
        mean_s12 <= fall_s1 ? mc_pu_mean[z*ALPHA_W+:ALPHA_W] : mc_m[z*ALPHA_W+:ALPHA_W];
        if (fall_s1) begin
          ivar_s12 <= mc_pu_ivar[z*IVAR_W+:IVAR_W];
        end else if (|q[NR_W-1:IVAR_W]) begin
          ivar_s12 <= IVAR_MAX;
        end else begin
          ivar_s12 <= q[IVAR_W-1:0];
        end
      end

      assign mc_fall[z]                  = fall_s1;
      assign mc_mean[z*ALPHA_W+:ALPHA_W] = mean_s12;
      assign mc_ivar[z*IVAR_W+:IVAR_W]   = ivar_s12;
    end
  endgenerate

endmodule
