// Output FIFO checks: no write when full, count covers the words held, AXI4-Stream hold rules
module avp_out_fifo_chk #(
  parameter int DEPTH = 8,
  parameter int WIDTH = 64,
  parameter int CNT_W = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             of_wr_en,
  input logic [CNT_W-1:0] of_count,
  input logic [CNT_W-1:0] of_mem_count,
  input logic [WIDTH-1:0] of_tdata,
  input logic             of_tvalid,
  input logic             of_tready,
  input logic             of_tlast
);

  // OCCUPANCY
  a_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) of_wr_en |-> 32'(of_count) < DEPTH)
  else $error("output FIFO written while full");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(of_count) <= DEPTH);

  // The count lags the port by one transfer at most, so it covers every word
  // still in the memory or the output registers.
  a_count_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(of_mem_count) + 32'(of_tvalid) + 32'(u_out_buf.skid_v) <= 32'(of_count))
  else $error("output FIFO holds more words than its count");

  // STREAM
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) of_tvalid && !of_tready |=> of_tvalid && $stable(
    of_tdata
  ) && $stable(
    of_tlast
  ))
  else $error("output word changed before it was taken");

  // Judged only after the first rising edge, because registers power up random
  // and an asynchronous reset that starts low gives no edge to clear them
  logic chk_clocked;

  initial chk_clocked = 1'b0;

  always @(posedge clk) chk_clocked <= 1'b1;

  a_quiet_in_reset :
  assert property (@(negedge clk) chk_clocked && !rst_n |-> !of_tvalid);

endmodule

bind avp_out_fifo avp_out_fifo_chk #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH),
  .CNT_W(CNT_W)
) u_chk (.*);
