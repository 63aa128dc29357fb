// Write port and bank ownership checks on the event store
module avp_event_store_chk #(
  parameter int LANES     = 6,
  parameter int IDX_W     = 8,
  parameter int NCAND     = 144,
  parameter int CH_BEATS  = 12,
  parameter int NE_BEATS  = 6,
  parameter int CS_BEAT_W = 4,
  parameter int NS_BEAT_W = 3,
  parameter int NCH       = 96,
  parameter int WORDS     = 8,
  parameter int DATA_W    = 58
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [       LANES-1:0] rx_st_we,
  input logic [ LANES*IDX_W-1:0] rx_st_addr,
  input logic                    rx_st_bank,
  input logic [LANES*DATA_W-1:0] rx_st_data,
  input logic [       LANES-1:0] st_we_s1,
  input logic                    st_bank_s1,
  input logic                    cs_rd_en,
  input logic                    cs_rd_bank,
  input logic [   CS_BEAT_W-1:0] cs_rd_beat,
  input logic                    ns_rd_en,
  input logic                    ns_rd_bank,
  input logic [   NS_BEAT_W-1:0] ns_rd_beat,
  input logic [WORDS*DATA_W-1:0] cs_rd_data,
  input logic [WORDS*DATA_W-1:0] ns_rd_data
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
  assert property (@(posedge clk) disable iff (!rst_n) cs_rd_en |-> int'(cs_rd_beat) < CH_BEATS);

  a_ns_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) ns_rd_en |-> int'(ns_rd_beat) < NE_BEATS);

  // BANK OWNERSHIP
  a_cs_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    cs_rd_en |-> !((|rx_st_we) && rx_st_bank == cs_rd_bank)
                 && !((|st_we_s1) && st_bank_s1 == cs_rd_bank));

  a_ns_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ns_rd_en |-> !((|rx_st_we) && rx_st_bank == ns_rd_bank)
                 && !((|st_we_s1) && st_bank_s1 == ns_rd_bank));

  // READ-BACK
  // A shadow of both banks is written one cycle after the write port, as
  // the store does, and entries never written since reset are not compared.
  logic [      DATA_W-1:0] shadow [2] [NCAND];
  logic [       NCAND-1:0] written[2];
  logic [       LANES-1:0] we_q;
  logic [ LANES*IDX_W-1:0] addr_q;
  logic [LANES*DATA_W-1:0] data_q;
  logic                    bank_q;

  always @(posedge clk) begin
    addr_q <= rx_st_addr;
    data_q <= rx_st_data;
    bank_q <= rx_st_bank;
    for (int lane = 0; lane < LANES; lane++) begin
      if (we_q[lane] && int'(addr_q[lane*IDX_W+:IDX_W]) < NCAND) begin
        shadow[bank_q][addr_q[lane*IDX_W+:IDX_W]] <= data_q[lane*DATA_W+:DATA_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_q       <= '0;
      written[0] <= '0;
      written[1] <= '0;
    end else begin
      we_q <= rx_st_we;
      for (int lane = 0; lane < LANES; lane++) begin
        if (we_q[lane] && int'(addr_q[lane*IDX_W+:IDX_W]) < NCAND) begin
          written[bank_q][addr_q[lane*IDX_W+:IDX_W]] <= 1'b1;
        end
      end
    end
  end

  logic                    cs_check_q;
  logic                    ns_check_q;
  logic [WORDS*DATA_W-1:0] cs_expect_q;
  logic [WORDS*DATA_W-1:0] ns_expect_q;
  logic [       WORDS-1:0] cs_known_q;
  logic [       WORDS-1:0] ns_known_q;
  logic [       WORDS-1:0] cs_bad;
  logic [       WORDS-1:0] ns_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_check_q <= 1'b0;
      ns_check_q <= 1'b0;
    end else begin
      cs_check_q <= cs_rd_en && int'(cs_rd_beat) < CH_BEATS;
      ns_check_q <= ns_rd_en && int'(ns_rd_beat) < NE_BEATS;
    end
  end

  always @(posedge clk) begin
    for (int word = 0; word < WORDS; word++) begin
      int cs_entry;
      int ns_entry;
      cs_entry = int'(cs_rd_beat) * WORDS + word;
      ns_entry = NCH + int'(ns_rd_beat) * WORDS + word;
      if (cs_entry < NCAND) begin
        cs_expect_q[word*DATA_W+:DATA_W] <= shadow[cs_rd_bank][cs_entry];
        cs_known_q[word]                 <= written[cs_rd_bank][cs_entry];
      end
      if (ns_entry < NCAND) begin
        ns_expect_q[word*DATA_W+:DATA_W] <= shadow[ns_rd_bank][ns_entry];
        ns_known_q[word]                 <= written[ns_rd_bank][ns_entry];
      end
    end
  end

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      cs_bad[word] = cs_check_q && cs_known_q[word] &&
          cs_rd_data[word*DATA_W+:DATA_W] != cs_expect_q[word*DATA_W+:DATA_W];
      ns_bad[word] = ns_check_q && ns_known_q[word] &&
          ns_rd_data[word*DATA_W+:DATA_W] != ns_expect_q[word*DATA_W+:DATA_W];
    end
  end

  a_cs_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) cs_bad == '0)
  else $error("charged read differs from the last write in words %b", cs_bad);

  a_ns_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) ns_bad == '0)
  else $error("neutral read differs from the last write in words %b", ns_bad);

endmodule

bind avp_event_store avp_event_store_chk #(
  .LANES    (LANES),
  .IDX_W    (IDX_W),
  .NCAND    (NCAND),
  .CH_BEATS (CH_BEATS),
  .NE_BEATS (NE_BEATS),
  .CS_BEAT_W(CS_BEAT_W),
  .NS_BEAT_W(NS_BEAT_W),
  .NCH      (NCH),
  .WORDS    (WORDS),
  .DATA_W   (DATA_W)
) u_chk (.*);
