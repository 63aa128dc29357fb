// Engine under test with every stage group on one clock
module tb_pair_engine (
  clk,
  rst_n,
  pe_row_v,
  pe_row_eta,
  pe_row_phi,
  pe_row_ebin,
  pe_row_pbin,
  pe_row_idx,
  pe_col_v,
  pe_col_eta,
  pe_col_phi,
  pe_col_ebin,
  pe_col_pbin,
  pe_col_idx,
  pe_cone2_s5,
  pe_floor2_s5,
  pe_pt2_s5,
  pe_term_s10,
  pe_incone_s10
);

  input wire clk;
  input wire rst_n;
  input wire pe_row_v;
  input wire [11:0] pe_row_eta;
  input wire [11:0] pe_row_phi;
  input wire [5:0] pe_row_ebin;
  input wire [3:0] pe_row_pbin;
  input wire [7:0] pe_row_idx;
  input wire pe_col_v;
  input wire [11:0] pe_col_eta;
  input wire [11:0] pe_col_phi;
  input wire [5:0] pe_col_ebin;
  input wire [3:0] pe_col_pbin;
  input wire [7:0] pe_col_idx;
  input wire [14:0] pe_cone2_s5;
  input wire [14:0] pe_floor2_s5;
  input wire [20:0] pe_pt2_s5;
  output wire [39:0] pe_term_s10;
  output wire pe_incone_s10;

  avp_pair_engine u_dut (
    .clk_capture(clk),
    .clk_front(clk),
    .clk_back(clk),
    .rst_n(rst_n),
    .pe_row_v(pe_row_v),
    .pe_row_eta(pe_row_eta),
    .pe_row_phi(pe_row_phi),
    .pe_row_ebin(pe_row_ebin),
    .pe_row_pbin(pe_row_pbin),
    .pe_row_idx(pe_row_idx),
    .pe_col_v(pe_col_v),
    .pe_col_eta(pe_col_eta),
    .pe_col_phi(pe_col_phi),
    .pe_col_ebin(pe_col_ebin),
    .pe_col_pbin(pe_col_pbin),
    .pe_col_idx(pe_col_idx),
    .pe_cone2_s5(pe_cone2_s5),
    .pe_floor2_s5(pe_floor2_s5),
    .pe_pt2_s5(pe_pt2_s5),
    .pe_term_s10(pe_term_s10),
    .pe_incone_s10(pe_incone_s10)
  );

endmodule
