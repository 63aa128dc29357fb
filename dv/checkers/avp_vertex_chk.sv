// Schedule and ownership checks on the vertex finder
module avp_vertex_chk #(
  parameter int LANES   = 6,
  parameter int TAG_W   = 3,
  parameter int VTX_LAT = 16
) (
  input logic             clk,
  input logic             rst_n,
  input logic [LANES-1:0] rx_hist_we,
  input logic             rx_hist_set,
  input logic             sq_vtx_v,
  input logic [TAG_W-1:0] sq_vtx_tag,
  input logic             vx_rd_v,
  input logic             vx_rd_busy,
  input logic             vx_rd_set,
  input logic             vx_valid,
  input logic [TAG_W-1:0] vx_tag
);

  // VERTEX OFFSET
  /* verilator lint_off TICKCOUNT */
  a_valid_offset :
  assert property (@(posedge clk) disable iff (!rst_n) sq_vtx_v |-> ##VTX_LAT(vx_valid && vx_tag == $past(
    sq_vtx_tag, VTX_LAT
  )));

  a_valid_cause :
  assert property (@(posedge clk) disable iff (!rst_n) vx_valid |-> $past(sq_vtx_v, VTX_LAT));
  /* verilator lint_on TICKCOUNT */

  a_strobe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sq_vtx_v |-> !vx_rd_busy);

  // SET OWNERSHIP
  a_write_before_readout :
  assert property (@(posedge clk) disable iff (!rst_n) sq_vtx_v |-> !($past(
    |rx_hist_we
  ) && $past(
    rx_hist_set
  ) == sq_vtx_tag[0]));

  a_no_write_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n) vx_rd_v |-> !((|rx_hist_we) && rx_hist_set == vx_rd_set));

endmodule

bind avp_vertex avp_vertex_chk #(
  .LANES  (LANES),
  .TAG_W  (TAG_W),
  .VTX_LAT(VTX_LAT)
) u_chk (.*);
