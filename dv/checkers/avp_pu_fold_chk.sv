// Shared reciprocal table of the fold datapath
module avp_pu_fold_chk #(
  parameter int LAST = 14
) (
  input logic          clk,
  input logic          rst_n,
  input logic [LAST:1] pf_v_pipe
);

  // Restart reads the table in stage 2 and the fold in stage 12
  a_table_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(pf_v_pipe[2] && pf_v_pipe[12]))
  else $error("restart and fold read the reciprocal table in the same cycle");

endmodule

bind avp_pu_fold avp_pu_fold_chk #(
  .LAST(LAST)
) u_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .pf_v_pipe(pf_v_pipe)
);
