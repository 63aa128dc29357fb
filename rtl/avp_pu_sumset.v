// Per-zone sample count, alpha sum and sum of squares, in two sets
module avp_pu_sumset (
  rst_n,
  ss_clear,
  ss_n_gclk,
  ss_ns_gclk,
  ss_t_gclk,
  ss_dn,
  ss_ds,
  ss_sq,
  ss_cnt_flat,
  ss_ssum_flat,
  ss_tsum_flat,
  ss_tcarry_flat
);

  `include "avp_params.vh"
  `include "avp_num.vh"

  parameter integer SETS = 2;
  parameter integer LANES = AVP_OUT_LANES;
  parameter integer ZONES = AVP_ZONES;
  parameter integer ALPHA_W = AVP_ALPHA_W;
  parameter integer N_W = AVP_PE_N_W;
  parameter integer S_W = AVP_PE_S_W;
  parameter integer T_W = AVP_PE_T_W;

  localparam integer SQ_W = 2 * ALPHA_W;
  localparam integer DN_W = $clog2(LANES + 1);  // samples of one zone in one cycle
  localparam integer T_LO = T_W / 2;  // lower half of the square sum
  localparam integer T_HI = T_W - T_LO;
  localparam integer T_CARRY_W = $clog2(LANES + 1);  // lower half carry of one add

  input wire rst_n;
  input wire [SETS-1:0] ss_clear;  // set cleared at its next clock edges
  input wire [SETS-1:0] ss_n_gclk;  // count
  input wire [SETS-1:0] ss_ns_gclk;  // alpha sum
  input wire [SETS-1:0] ss_t_gclk;  // square sum
  input wire [ZONES*DN_W-1:0] ss_dn;
  input wire [ZONES*(ALPHA_W+1)-1:0] ss_ds;
  input wire [LANES*ZONES*SQ_W-1:0] ss_sq;  // lane l, zone z at l * ZONES + z
  output wire [SETS*ZONES*N_W-1:0] ss_cnt_flat;
  output wire [SETS*ZONES*S_W-1:0] ss_ssum_flat;
  output wire [SETS*ZONES*T_W-1:0] ss_tsum_flat;  // without the carry of the last add
  output wire [SETS*ZONES*T_CARRY_W-1:0] ss_tcarry_flat;

  // SETS AND ZONES
  // The square sum is kept in two halves, and the carry out of the lower half
  // enters the upper half with the next add, because a 36-bit add behind the
  // lane sum does not fit in one cycle. The reader adds the carry of the last
  // add.
  genvar s;
  genvar z;
  generate
    for (s = 0; s < SETS; s = s + 1) begin : g_set
      for (z = 0; z < ZONES; z = z + 1) begin : g_zone
        reg     [           N_W-1:0] cnt_q;
        reg     [           S_W-1:0] ssum_q;
        reg     [          T_LO-1:0] tsum_lo_q;
        reg     [          T_HI-1:0] tsum_hi_q;
        reg     [     T_CARRY_W-1:0] tcarry_q;  // lower half carry of the last add
        reg     [T_LO+T_CARRY_W-1:0] tsum_lo_next;
        reg     [          T_HI-1:0] tsum_hi_next;
        reg     [          SQ_W-1:0] lane_sq;
        integer                      lane;
        wire    [         ALPHA_W:0] ds = ss_ds[z*(ALPHA_W+1)+:ALPHA_W+1];

        // The squares are zero outside their zone
        always @(*) begin
          tsum_lo_next = {{T_CARRY_W{1'b0}}, tsum_lo_q};
          tsum_hi_next = tsum_hi_q + {{(T_HI - T_CARRY_W) {1'b0}}, tcarry_q};
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            lane_sq      = ss_sq[(lane*ZONES+z)*SQ_W+:SQ_W];
            tsum_lo_next = tsum_lo_next + {{T_CARRY_W{1'b0}}, lane_sq[T_LO-1:0]};
            tsum_hi_next = tsum_hi_next + {{(T_W - SQ_W) {1'b0}}, lane_sq[SQ_W-1:T_LO]};
          end
        end

        // COUNT
        always @(posedge ss_n_gclk[s] or negedge rst_n) begin
          if (!rst_n) begin
            cnt_q <= {N_W{1'b0}};
          end else if (ss_clear[s]) begin
            cnt_q <= {N_W{1'b0}};
          end else begin
            cnt_q <= cnt_q + {{(N_W - DN_W) {1'b0}}, ss_dn[z*DN_W+:DN_W]};
          end
        end

        // ALPHA SUM
        always @(posedge ss_ns_gclk[s]) begin
          if (ss_clear[s]) begin
            ssum_q <= {S_W{1'b0}};
          end else begin
            ssum_q <= ssum_q + {{(S_W - ALPHA_W - 1) {ds[ALPHA_W]}}, ds};
          end
        end

        // SQUARE SUM
        always @(posedge ss_t_gclk[s] or negedge rst_n) begin
          if (!rst_n) begin
            tcarry_q <= {T_CARRY_W{1'b0}};
          end else if (ss_clear[s]) begin
            tcarry_q <= {T_CARRY_W{1'b0}};
          end else begin
            tcarry_q <= tsum_lo_next[T_LO+:T_CARRY_W];
          end
        end

        always @(posedge ss_t_gclk[s]) begin
          if (ss_clear[s]) begin
            tsum_lo_q <= {T_LO{1'b0}};
            tsum_hi_q <= {T_HI{1'b0}};
          end else begin
            tsum_lo_q <= tsum_lo_next[T_LO-1:0];
            tsum_hi_q <= tsum_hi_next;
          end
        end

        assign ss_cnt_flat[(s*ZONES+z)*N_W+:N_W]                = cnt_q;
        assign ss_ssum_flat[(s*ZONES+z)*S_W+:S_W]               = ssum_q;
        assign ss_tsum_flat[(s*ZONES+z)*T_W+:T_W]               = {tsum_hi_q, tsum_lo_q};
        assign ss_tcarry_flat[(s*ZONES+z)*T_CARRY_W+:T_CARRY_W] = tcarry_q;
      end
    end
  endgenerate

endmodule
