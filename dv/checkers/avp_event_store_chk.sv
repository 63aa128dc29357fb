// Write port and bank ownership checks on the event store
module avp_event_store_chk #(
  parameter int LANES     = 6,
  parameter int IDX_W     = 8,
  parameter int NCAND     = 144,
  parameter int CH_BEATS  = 12,
  parameter int NE_BEATS  = 6,
  parameter int CS_BEAT_W = 4,
  parameter int NS_BEAT_W = 3
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [LANES-1:0]       rx_st_we,
  input logic [LANES*IDX_W-1:0] rx_st_addr,
  input logic                   rx_st_bank,
  input logic [LANES-1:0]       st_we_s1,
  input logic                   st_bank_s1,
  input logic                   cs_rd_en,
  input logic                   cs_rd_bank,
  input logic [CS_BEAT_W-1:0]   cs_rd_beat,
  input logic                   ns_rd_en,
  input logic                   ns_rd_bank,
  input logic [NS_BEAT_W-1:0]   ns_rd_beat
);

  // WRITE ADDRESSES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_st_we[lane] |-> int'(rx_st_addr[lane*IDX_W+:IDX_W]) < NCAND);

    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      a_addr_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        (rx_st_we[lane] && rx_st_we[other])
        |-> rx_st_addr[lane*IDX_W+:IDX_W] != rx_st_addr[other*IDX_W+:IDX_W]);
    end
  end

  // READ BEATS
  a_cs_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cs_rd_en |-> int'(cs_rd_beat) < CH_BEATS);

  a_ns_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ns_rd_en |-> int'(ns_rd_beat) < NE_BEATS);

  // BANK OWNERSHIP
  a_cs_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    cs_rd_en |-> !((|rx_st_we) && rx_st_bank == cs_rd_bank)
                 && !((|st_we_s1) && st_bank_s1 == cs_rd_bank));

  a_ns_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ns_rd_en |-> !((|rx_st_we) && rx_st_bank == ns_rd_bank)
                 && !((|st_we_s1) && st_bank_s1 == ns_rd_bank));

endmodule

bind avp_event_store avp_event_store_chk #(
  .LANES    (LANES),
  .IDX_W    (IDX_W),
  .NCAND    (NCAND),
  .CH_BEATS (CH_BEATS),
  .NE_BEATS (NE_BEATS),
  .CS_BEAT_W(CS_BEAT_W),
  .NS_BEAT_W(NS_BEAT_W)
) u_chk (
  .*
);
