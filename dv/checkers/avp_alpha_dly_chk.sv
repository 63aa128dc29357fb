// Entry ownership and fixed delay of the alpha delay buffer
module avp_alpha_dly_chk #(
  parameter int TAG_W   = 3,
  parameter int ENTRIES = 48
) (
  input logic               clk,
  input logic               rst_n,
  input logic               al_v,
  input logic [  TAG_W-1:0] al_tag,
  input logic               bc_slot_v,
  input logic [  TAG_W-1:0] bc_slot_tag,
  input logic               sq_walpha_v,
  input logic [  TAG_W-1:0] sq_walpha_tag,
  input logic [ENTRIES-1:0] ad_we,
  input logic [ENTRIES-1:0] ad_re,
  input logic               ad_v,
  input logic [  TAG_W-1:0] ad_tag
);

  `include "avp_sched.vh"

  localparam int DELAY = AVP_SCH_ADLY;
  localparam int REGION_PAIRS = ENTRIES / 2;

  // SLOT INPUT
  a_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) al_v == bc_slot_v);

  a_slot_tag :
  assert property (@(posedge clk) disable iff (!rst_n) al_v |-> bc_slot_tag == al_tag);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ad_we) && (al_v == (ad_we != '0)))
  else $error("slot pair with a group or pair outside the buffer");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ad_re));

  // OWNERSHIP
  // An entry is held from its write to its read
  logic [ENTRIES-1:0] held;
  logic [ENTRIES-1:0] read_q;  // entries read in the previous cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held   <= '0;
      read_q <= '0;
    end else begin
      held   <= (held & ~ad_re) | ad_we;
      read_q <= ad_re;
    end
  end

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) (ad_we & held) == '0)
  else $error("write to entries %h that still hold a slot pair", ad_we & held);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) (ad_re & ~held) == '0)
  else $error("read of entries %h that hold no slot pair", ad_re & ~held);

  a_read_out :
  assert property (@(posedge clk) disable iff (!rst_n) ad_v == (read_q != '0));

  // FIXED DELAY
  // Cycles are counted here, because long $past delays are slow in Verilator
  logic [31:0] cycle;
  logic [31:0] write_cycle[ENTRIES];
  logic [31:0] write_tag  [ENTRIES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (ad_we[entry]) begin
        write_cycle[entry] <= cycle;
        write_tag[entry]   <= 32'(al_tag);
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    a_delay :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_q[entry] |-> cycle - write_cycle[entry] == DELAY && write_tag[entry] == 32'(ad_tag))
    else $error("entry %0d at the outputs %0d cycles after its write", entry, cycle - write_cycle[entry]);
  end

  // The buffer starts its reads on its own, in step with the sequencer
  localparam int COUNT_W = $clog2(REGION_PAIRS);
  localparam logic [COUNT_W-1:0] COUNT_LAST = COUNT_W'(REGION_PAIRS - 1);

  logic [COUNT_W-1:0] pair_count;  // delayed slot pairs of the region so far

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count <= '0;
    end else if (ad_v) begin
      pair_count <= (pair_count == COUNT_LAST) ? '0 : pair_count + 1'b1;
    end
  end

  a_walpha :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_walpha_v == (ad_v && pair_count == '0) && (sq_walpha_v -> ad_tag == sq_walpha_tag))
  else $error("first delayed slot pair and delayed alpha strobe apart");

  // Region n + 2 writes a half while region n still reads it
  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) ad_v && al_v && (ad_tag != al_tag) && (ad_tag[0] == al_tag[0]));

endmodule

bind avp_alpha_dly avp_alpha_dly_chk #(
  .TAG_W  (TAG_W),
  .ENTRIES(ENTRIES)
) u_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .al_v         (al_v),
  .al_tag       (al_tag),
  .bc_slot_v    (bc_slot_v),
  .bc_slot_tag  (bc_slot_tag),
  .sq_walpha_v  (sq_walpha_v),
  .sq_walpha_tag(sq_walpha_tag),
  .ad_we        (ad_we),
  .ad_re        (ad_re),
  .ad_v         (ad_v),
  .ad_tag       (ad_tag)
);
