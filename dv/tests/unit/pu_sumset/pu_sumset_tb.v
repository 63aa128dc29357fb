// Sum sets clocked as in the median unit and as in the running estimator
module pu_sumset_tb (
  clk,
  rst_n,
  test_en,
  clear_v,
  clear_set,
  add_n_v,
  add_n_set,
  add_ns_v,
  add_ns_set,
  add_t_v,
  add_t_set,
  n_dn,
  dn,
  ds,
  sq,
  split_cnt,
  split_ssum,
  split_tsum,
  split_tcarry,
  shared_cnt,
  shared_ssum,
  shared_tsum,
  shared_tcarry
);

  `include "avp_params.vh"
  `include "avp_num.vh"

  localparam integer SETS = 2;
  localparam integer LANES = AVP_OUT_LANES;
  localparam integer ZONES = AVP_ZONES;
  localparam integer ALPHA_W = AVP_ALPHA_W;
  localparam integer N_W = AVP_PE_N_W;
  localparam integer S_W = AVP_PE_S_W;
  localparam integer T_W = AVP_PE_T_W;
  localparam integer SQ_W = 2 * ALPHA_W;
  localparam integer DN_W = $clog2(LANES + 1);
  localparam integer T_CARRY_W = $clog2(LANES + 1);

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire clear_v;
  input wire clear_set;
  input wire add_n_v;
  input wire add_n_set;
  input wire add_ns_v;
  input wire add_ns_set;
  input wire add_t_v;
  input wire add_t_set;
  input wire [ZONES*DN_W-1:0] n_dn;  // count increments of the split instance
  input wire [ZONES*DN_W-1:0] dn;
  input wire [ZONES*(ALPHA_W+1)-1:0] ds;
  input wire [LANES*ZONES*SQ_W-1:0] sq;
  output wire [SETS*ZONES*N_W-1:0] split_cnt;
  output wire [SETS*ZONES*S_W-1:0] split_ssum;
  output wire [SETS*ZONES*T_W-1:0] split_tsum;
  output wire [SETS*ZONES*T_CARRY_W-1:0] split_tcarry;
  output wire [SETS*ZONES*N_W-1:0] shared_cnt;
  output wire [SETS*ZONES*S_W-1:0] shared_ssum;
  output wire [SETS*ZONES*T_W-1:0] shared_tsum;
  output wire [SETS*ZONES*T_CARRY_W-1:0] shared_tcarry;

  wire [SETS-1:0] clear;
  wire [SETS-1:0] split_n_gclk;
  wire [SETS-1:0] split_ns_gclk;
  wire [SETS-1:0] split_t_gclk;
  wire [SETS-1:0] shared_gclk;

  // GATES PER SET
  // The split instance takes the count, the alpha sum and the square sum on
  // gates of their own, the shared one clocks all three from the alpha sum
  // gate.
  genvar s;
  generate
    for (s = 0; s < SETS; s = s + 1) begin : g_set
      wire add_n = add_n_v && (add_n_set == s);
      wire add_ns = add_ns_v && (add_ns_set == s);
      wire add_t = add_t_v && (add_t_set == s);

      assign clear[s] = clear_v && (clear_set == s);

      avp_clock_gate u_gate_n (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (clear[s] || add_n),
        .test_en(test_en),
        .gclk   (split_n_gclk[s])
      );

      avp_clock_gate u_gate_ns (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (clear[s] || add_ns),
        .test_en(test_en),
        .gclk   (split_ns_gclk[s])
      );

      avp_clock_gate u_gate_t (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (clear[s] || add_t),
        .test_en(test_en),
        .gclk   (split_t_gclk[s])
      );

      avp_clock_gate u_gate_shared (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (clear[s] || add_ns),
        .test_en(test_en),
        .gclk   (shared_gclk[s])
      );
    end
  endgenerate

  avp_pu_sumset #(
    .SETS   (SETS),
    .LANES  (LANES),
    .ZONES  (ZONES),
    .ALPHA_W(ALPHA_W),
    .N_W    (N_W),
    .S_W    (S_W),
    .T_W    (T_W)
  ) u_split (
    .rst_n         (rst_n),
    .ss_clear      (clear),
    .ss_n_gclk     (split_n_gclk),
    .ss_ns_gclk    (split_ns_gclk),
    .ss_t_gclk     (split_t_gclk),
    .ss_dn         (n_dn),
    .ss_ds         (ds),
    .ss_sq         (sq),
    .ss_cnt_flat   (split_cnt),
    .ss_ssum_flat  (split_ssum),
    .ss_tsum_flat  (split_tsum),
    .ss_tcarry_flat(split_tcarry)
  );

  avp_pu_sumset #(
    .SETS   (SETS),
    .LANES  (LANES),
    .ZONES  (ZONES),
    .ALPHA_W(ALPHA_W),
    .N_W    (N_W),
    .S_W    (S_W),
    .T_W    (T_W)
  ) u_shared (
    .rst_n         (rst_n),
    .ss_clear      (clear),
    .ss_n_gclk     (shared_gclk),
    .ss_ns_gclk    (shared_gclk),
    .ss_t_gclk     (shared_gclk),
    .ss_dn         (dn),
    .ss_ds         (ds),
    .ss_sq         (sq),
    .ss_cnt_flat   (shared_cnt),
    .ss_ssum_flat  (shared_ssum),
    .ss_tsum_flat  (shared_tsum),
    .ss_tcarry_flat(shared_tcarry)
  );

endmodule
