// Histogram set clock gates
module avp_hist_bank_chk (
  input logic       clk,
  input logic       rst_n,
  input logic       wr_en_s1,
  input logic       wr_set_s1,
  input logic       vx_clr_en,
  input logic       vx_clr_set,
  input logic       vx_clr_all,
  input logic [1:0] gate_open  // latched enable of each set gate
);

  logic [1:0] gate_need;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      gate_need[set] = (wr_en_s1 && 32'(wr_set_s1) == set)
                    || (vx_clr_en && 32'(vx_clr_set) == set)
                    || vx_clr_all;
    end
  end

  // GATE OPEN ONLY FOR WRITE OR CLEAR
  a_gate_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (gate_open & ~gate_need) == '0)
  else $error("histogram set gate open in an idle cycle (open %b, needed %b)", gate_open, gate_need);

endmodule

bind avp_hist_bank avp_hist_bank_chk u_chk (
  .gate_open({g_set[1].u_gate.en_latch, g_set[0].u_gate.en_latch}),
  .*
);
