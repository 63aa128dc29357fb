// Receiver handshake, interval and store ownership rules
module avp_link_rx_chk (
  clk,
  rst_n,
  rx_tdata,
  rx_tvalid,
  rx_tlast,
  rx_tready,
  rx_open,
  rx_open_tag,
  rx_region_open,
  rx_t0,
  rx_t0_tag,
  rx_st_we,
  rx_st_addr,
  rx_st_bank,
  rx_hist_we,
  rx_hist_set,
  rx_stat_valid,
  rx_stat_tag,
  rx_stat,
  rx_ev_crc,
  rx_ev_regnum,
  rx_ev_watchdog,
  rx_ev_ch_drop,
  rx_ev_ne_drop,
  cand_valid_s1,
  end_s1,
  settled_valid,
  settled_num,
  interval_ok_q,
  lane_trailer_ok,
  first,
  first_settled,
  vouched,
  shown,
  lane_any_vouched,
  lane_all_shown,
  cfg_lane_mask,
  cfg_wd_limit,
  region_open_q,
  gap_q,
  wd_limit_q,
  wd_count_q,
  wd_hit_q,
  frame_crc_err,
  frame_held
);

  `include "avp_params.vh"
  `include "avp_sched.vh"
  `include "avp_rec.vh"

  parameter int LANES = AVP_LANES;
  parameter int WORD_W = AVP_WORD_W;
  parameter int IDX_W = AVP_IDX_W;
  parameter int TAG_W = AVP_TAG_W;
  parameter int NCH = AVP_NCH;
  parameter int NNE = AVP_NNE;
  parameter int INTERVAL = AVP_INTERVAL;
  parameter int D_RX = AVP_D_RX;
  parameter int REGNUM_W = AVP_REGNUM_W;
  parameter int WD_W = 16;
  localparam int GAP_W = $clog2(INTERVAL + 1);

  input logic clk;
  input logic rst_n;
  input logic [LANES*WORD_W-1:0] rx_tdata;
  input logic [LANES-1:0] rx_tvalid;
  input logic [LANES-1:0] rx_tlast;
  input logic [LANES-1:0] rx_tready;
  input logic rx_open;
  input logic [TAG_W-1:0] rx_open_tag;
  input logic rx_region_open;
  input logic rx_t0;
  input logic [TAG_W-1:0] rx_t0_tag;
  input logic [LANES-1:0] rx_st_we;
  input logic [LANES*IDX_W-1:0] rx_st_addr;
  input logic rx_st_bank;
  input logic [LANES-1:0] rx_hist_we;
  input logic rx_hist_set;
  input logic rx_stat_valid;
  input logic [TAG_W-1:0] rx_stat_tag;
  input logic [AVP_RST_W-1:0] rx_stat;
  input logic [LANES-1:0] rx_ev_crc;
  input logic [LANES-1:0] rx_ev_regnum;
  input logic rx_ev_watchdog;
  input logic [$clog2(LANES+1)-1:0] rx_ev_ch_drop;
  input logic [$clog2(LANES+1)-1:0] rx_ev_ne_drop;
  input logic [LANES-1:0] cand_valid_s1;  // candidate taken in the previous cycle
  input logic end_s1;  // cycle after T0
  input logic settled_valid;  // reference R
  input logic [REGNUM_W-1:0] settled_num;
  input logic interval_ok_q;  // interval since the last T0 is over
  input logic [LANES-1:0] lane_trailer_ok;  // the lanes' copies of it
  input logic [LANES-1:0] first;  // first words judged against R in force
  input logic [LANES-1:0] first_settled;  // the same against R from registers
  input logic [LANES-1:0] vouched;  // lanes that took a frame at E or discarded one behind since T0
  input logic [LANES-1:0] shown;  // lanes that took, held or deferred a header since T0
  input logic [LANES-1:0] lane_any_vouched;  // the lanes' copies of the decision bits
  input logic [LANES-1:0] lane_all_shown;
  input logic [LANES-1:0] cfg_lane_mask;
  input logic [WD_W-1:0] cfg_wd_limit;
  input logic region_open_q;
  input logic [GAP_W-1:0] gap_q;  // cycles since T0 while the interval runs
  input logic [WD_W-1:0] wd_limit_q;
  input logic [WD_W-1:0] wd_count_q;
  input logic wd_hit_q;
  input logic [LANES-1:0] frame_crc_err;
  input logic [LANES-1:0] frame_held;

  // RESET
  // Sampled without disable, so the edges inside reset are checked too. The
  // check waits for an edge with the reset low, because a simulation that
  // starts in reset has no reset edge and its first clock edge samples the
  // random start values.
  logic started;
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_ready_in_reset :
  assert property (@(posedge clk) reset_seen && !started |-> rx_tready == '0)
  else $error("tready high in reset or in the first cycle after it");

  // AXI4-STREAM PER LANE
  // Lane conditions are folded into vectors first. A generate loop would also
  // do, because |=>, $past and $rose keep a history per copy in both simulators
  // (Verilator 5.052 included), as long as every signal they sample is declared
  // outside the loop.
  logic [       LANES-1:0] stall_q;
  logic [LANES*WORD_W-1:0] data_q;
  logic [       LANES-1:0] last_q;
  logic [       LANES-1:0] word_changed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_q <= '0;
    else stall_q <= rx_tvalid & ~rx_tready;
  end

  always @(posedge clk) begin
    data_q <= rx_tdata;
    last_q <= rx_tlast;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      word_changed[lane] = rx_tdata[lane*WORD_W+:WORD_W] != data_q[lane*WORD_W+:WORD_W] ||
          rx_tlast[lane] != last_q[lane];
    end
  end

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) (stall_q & ~rx_tvalid) == '0)
  else $error("tvalid dropped before the transfer on lanes %b", stall_q & ~rx_tvalid);

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) (stall_q & word_changed) == '0)
  else $error("word changed before the transfer on lanes %b", stall_q & word_changed);

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = D_RX;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // REGION EVENTS
  a_open_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) rx_open |-> rx_region_open)
  else $error("rx_open outside rx_region_open");

  a_t0_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) rx_t0 |-> rx_region_open)
  else $error("rx_t0 outside rx_region_open");

  a_region_ends_at_t0 :
  assert property (@(posedge clk) disable iff (!rst_n) rx_region_open && !rx_t0 |=> rx_region_open)
  else $error("region closed without a T0");

  a_region_starts_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_region_open || rx_t0 |=> rx_open == rx_region_open)
  else $error("rx_open does not match the start of rx_region_open");

  a_open_once :
  assert property (@(posedge clk) disable iff (!rst_n) rx_region_open && !rx_t0 |=> !rx_open)
  else $error("rx_open inside an open region");

  a_t0_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rx_open && rx_t0 |-> rx_t0_tag == rx_open_tag)
  else $error("T0 tag differs from the open tag in a one-cycle region");

  a_stat_at_h :
  assert property (@(posedge clk) disable iff (!rst_n) rx_t0 |-> ##D_RX(out_of_reset < D_RX || rx_stat_valid))
  else $error("no status at T0 + %0d", D_RX);

  a_stat_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= D_RX && rx_stat_valid |-> $past(
    rx_t0, D_RX
  ) && rx_stat_tag == $past(
    rx_t0_tag, D_RX
  ))
  else $error("status without a T0 %0d cycles before", D_RX);

  // REGION EVENTS AT H
  // The counters of a region count with its status, so its lane events
  // come in that cycle only and agree with the status flags. A region number
  // other than E sets the number flag without a lane event.
  a_events_at_h :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ev_crc != '0 || rx_ev_regnum != '0 || rx_ev_watchdog |-> rx_stat_valid)
  else $error("region event without a status");

  a_events_match_status :
  assert property (@(posedge clk) disable iff (!rst_n) rx_stat_valid |->
    (rx_ev_crc != '0) == rx_stat[AVP_RST_CRC] && (rx_ev_regnum == '0 || rx_stat[AVP_RST_REGNUM_ERR]) &&
      rx_ev_watchdog == rx_stat[AVP_RST_TIMEOUT])
  else $error("region events differ from the status flags");

  // REFERENCE
  // While R is valid it is the number of the last region at its H
  a_ref_is_region_number :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_stat_valid && settled_valid |-> rx_stat[AVP_RST_REGNUM+:REGNUM_W] == settled_num)
  else $error("region number %0d at H differs from R %0d", rx_stat[AVP_RST_REGNUM+:REGNUM_W], settled_num);

  // REGION AND WATCHDOG STATE
  // These hold in every reachable state, and the receiver progress proof
  // takes them as its strengthening. The limit of an open region is compared
  // with the configuration only while the configuration has not moved since
  // the region opened, because a unit testbench may move it at any time.
  logic wd_limit_moved;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wd_limit_moved <= 1'b0;
    else if (!region_open_q) wd_limit_moved <= 1'b0;
    else if (!$stable(cfg_wd_limit)) wd_limit_moved <= 1'b1;
  end

  a_closed_after_t0 :
  assert property (@(posedge clk) disable iff (!rst_n) end_s1 |-> !region_open_q && gap_q == 1)
  else $error("region open or interval count %0d in the cycle after T0", gap_q);

  a_interval_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    interval_ok_q ? (gap_q == 0 || 32'(gap_q) == INTERVAL) : (gap_q != 0 && 32'(gap_q) < INTERVAL))
  else $error("interval count %0d with the interval flag %0d", gap_q, interval_ok_q);

  a_interval_copies :
  assert property (@(posedge clk) disable iff (!rst_n) lane_trailer_ok == {LANES{interval_ok_q}})
  else $error("lane copies %b of the interval flag %0d", lane_trailer_ok, interval_ok_q);

  a_watchdog_hit :
  assert property (@(posedge clk) disable iff (!rst_n) region_open_q |->
    wd_limit_q != '0 && wd_count_q != '0 && wd_hit_q == (32'(wd_count_q) + 1 >= 32'(wd_limit_q)))
  else $error("watchdog flag %0d at count %0d of limit %0d", wd_hit_q, wd_count_q, wd_limit_q);

  a_watchdog_closes :
  assert property (@(posedge clk) disable iff (!rst_n) region_open_q |-> 32'(wd_count_q) <= 32'(wd_limit_q) + INTERVAL)
  else $error("region open for a count of %0d with a limit of %0d", wd_count_q, wd_limit_q);

  a_watchdog_limit :
  assert property (@(posedge clk) disable iff (!rst_n) region_open_q && !wd_limit_moved && $stable(
    cfg_wd_limit
  ) |-> wd_limit_q == ((cfg_wd_limit == '0) ? WD_W'(1) : cfg_wd_limit))
  else $error("watchdog limit %0d of the open region differs from %0d", wd_limit_q, cfg_wd_limit);

  a_frames_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) !end_s1 && (frame_crc_err | frame_held) != '0 |-> region_open_q)
  else $error("frame results %b and held headers %b outside an open region", frame_crc_err, frame_held);

  // SETTLED JUDGEMENT
  // The region end reads the first words judged against R from
  // registers, which is exact only if no lane can deliver in the cycle after T0
  a_interval_closed_after_t0 :
  assert property (@(posedge clk) disable iff (!rst_n) end_s1 |-> !interval_ok_q && !rx_t0)
  else $error("interval rule open in the cycle after T0");

  a_settled_first :
  assert property (@(posedge clk) disable iff (!rst_n) !end_s1 |-> first_settled == first)
  else $error("first words %b judged against R from registers, %b against R in force", first_settled, first);

  // FAR BEHIND DECISION
  // Each lane's copy of the decision bits is the OR of the lanes of the mask
  // that took a frame at E or discarded one behind and the AND of those that
  // showed a header, one cycle before. The bits loaded in the cycle after T0 are clear, because
  // the flags still hold the closed region there.
  logic any_vouched;
  logic all_shown;
  logic any_vouched_before;
  logic all_shown_before;

  assign any_vouched = !end_s1 && (vouched & cfg_lane_mask) != '0;
  assign all_shown   = !end_s1 && (shown | ~cfg_lane_mask) == '1;

  always @(posedge clk) begin
    any_vouched_before <= any_vouched;
    all_shown_before   <= all_shown;
  end

  a_far_bits :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= 2 |->
    lane_any_vouched == {LANES{any_vouched_before}} && lane_all_shown == {LANES{all_shown_before}})
  else
    $error(
      "decision bits %b %b, expected %0d %0d", lane_any_vouched, lane_all_shown, any_vouched_before, all_shown_before
    );

  // INTERVAL BETWEEN T0
  int unsigned since_t0;
  logic        seen_t0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_t0 <= 0;
      seen_t0  <= 1'b0;
    end else if (rx_t0) begin
      since_t0 <= 1;
      seen_t0  <= 1'b1;
    end else if (since_t0 < INTERVAL) begin
      since_t0 <= since_t0 + 1;
    end
  end

  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n) rx_t0 && seen_t0 |-> since_t0 >= INTERVAL)
  else $error("T0 closer than %0d cycles to the previous one", INTERVAL);

  // STORE WRITES
  logic [LANES-1:0] addr_bad;
  logic [LANES-1:0] addr_shared;

  always_comb begin
    addr_bad    = '0;
    addr_shared = '0;
    for (int a = 0; a < LANES; a++) begin
      if (rx_st_we[a] && 32'(rx_st_addr[a*IDX_W+:IDX_W]) >= NCH + NNE) addr_bad[a] = 1'b1;
      for (int b = a + 1; b < LANES; b++) begin
        if (rx_st_we[a] && rx_st_we[b] && rx_st_addr[a*IDX_W+:IDX_W] == rx_st_addr[b*IDX_W+:IDX_W]) begin
          addr_shared[a] = 1'b1;
          addr_shared[b] = 1'b1;
        end
      end
    end
  end

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) addr_bad == '0)
  else $error("store address out of range on lanes %b", addr_bad);

  a_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) addr_shared == '0)
  else $error("store address written twice in one cycle on lanes %b", addr_shared);

  // BANK OWNERSHIP
  // A bank is handed over at H and comes back when a region of the same
  // parity opens.
  logic [1:0] bank_closed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_closed <= 2'b00;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (rx_open && 32'(rx_open_tag[0]) == bank) bank_closed[bank] <= 1'b0;
        else if (rx_stat_valid && 32'(rx_stat_tag[0]) == bank) bank_closed[bank] <= 1'b1;
      end
    end
  end

  a_store_before_h :
  assert property (@(posedge clk) disable iff (!rst_n) |rx_st_we && rx_stat_valid |-> rx_st_bank != rx_stat_tag[0])
  else $error("store write to bank %0d at its H", rx_st_bank);

  a_store_owned :
  assert property (@(posedge clk) disable iff (!rst_n) |rx_st_we |-> !bank_closed[rx_st_bank])
  else $error("store write to bank %0d after its H", rx_st_bank);

  a_hist_owned :
  assert property (@(posedge clk) disable iff (!rst_n) |rx_hist_we |-> !bank_closed[rx_hist_set])
  else $error("histogram update to set %0d after its H", rx_hist_set);

  a_hist_kept_charged :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_hist_we & ~rx_st_we) == '0)
  else $error("histogram update without a store write");

  a_hist_set :
  assert property (@(posedge clk) disable iff (!rst_n) |rx_st_we |-> rx_hist_set == rx_st_bank)
  else $error("histogram set and store bank differ");

  // COMPUTE SIDE HOLD
  // The compute side reads a bank from H to H + INTERVAL - 1 whatever the
  // next regions do, so this window is checked apart from the reopen rule.
  int unsigned       hold_left [2];
  logic        [1:0] bank_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left[0] <= 0;
      hold_left[1] <= 0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (rx_stat_valid && 32'(rx_stat_tag[0]) == bank) hold_left[bank] <= INTERVAL - 1;
        else if (hold_left[bank] != 0) hold_left[bank] <= hold_left[bank] - 1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_held[bank] = hold_left[bank] != 0 || (rx_stat_valid && 32'(rx_stat_tag[0]) == bank);
    end
  end

  a_store_hold :
  assert property (@(posedge clk) disable iff (!rst_n) |rx_st_we |-> !bank_held[rx_st_bank])
  else $error("store write to bank %0d inside the compute hold", rx_st_bank);

  a_hist_hold :
  assert property (@(posedge clk) disable iff (!rst_n) |rx_hist_we |-> !bank_held[rx_hist_set])
  else $error("histogram update to set %0d inside the compute hold", rx_hist_set);

  // REGION TAIL
  // Writes in the three cycles after T0 are the region's last ones.
  logic [2:0] tail_q;
  logic [2:0] tail_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q      <= '0;
      tail_bank_q <= '0;
    end else begin
      tail_q      <= {tail_q[1:0], rx_t0};
      tail_bank_q <= {tail_bank_q[1:0], rx_t0_tag[0]};
    end
  end

  a_tail_store_bank :
  assert property (@(posedge clk) disable iff (!rst_n) |tail_q && |rx_st_we |-> rx_st_bank == |(tail_q & tail_bank_q))
  else $error("store write after T0 not in the bank of the closed region");

  a_tail_hist_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      |tail_q && |rx_hist_we |-> rx_hist_set == |(tail_q & tail_bank_q))
  else $error("histogram update after T0 not in the set of the closed region");

  // CANDIDATE TO WRITE
  logic [LANES-1:0] cand_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cand_q <= '0;
    else cand_q <= cand_valid_s1;
  end

  a_write_from_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_st_we & ~cand_q) == '0)
  else $error("store write on lanes %b without a candidate two cycles before", rx_st_we & ~cand_q);

  a_candidate_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cand_q & ~rx_st_we) != '0 |-> rx_ev_ch_drop != '0 || rx_ev_ne_drop != '0)
  else $error("candidate on lanes %b neither written nor dropped", cand_q & ~rx_st_we);

  // REGION TAGS
  logic             seen_open;
  logic [TAG_W-1:0] open_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_open  <= 1'b0;
      open_tag_q <= '0;
    end else if (rx_open) begin
      seen_open  <= 1'b1;
      open_tag_q <= rx_open_tag;
    end
  end

  a_first_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rx_open && !seen_open |-> rx_open_tag == '0)
  else $error("first region after reset has tag %0d", rx_open_tag);

  a_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_open && seen_open |-> rx_open_tag == TAG_W'(open_tag_q + 1'b1))
  else $error("region tag %0d does not follow %0d", rx_open_tag, open_tag_q);

  a_t0_tag_open :
  assert property (@(posedge clk) disable iff (!rst_n) rx_t0 && !rx_open |-> rx_t0_tag == open_tag_q)
  else $error("T0 tag %0d differs from the open tag %0d", rx_t0_tag, open_tag_q);

  // DROP COUNTS
  // Every candidate of the previous cycle is either written or dropped, so the
  // drop counts add up to the unwritten candidates, also in the first cycle
  // after reset.
  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rx_ev_ch_drop) + 32'(rx_ev_ne_drop) == $countones(
    cand_q & ~rx_st_we
  ))
  else
    $error(
      "drop counts %0d + %0d for %0d unwritten candidates", rx_ev_ch_drop, rx_ev_ne_drop, $countones(cand_q & ~rx_st_we)
    );

endmodule

bind avp_link_rx avp_link_rx_chk #(
  .LANES   (LANES),
  .WORD_W  (WORD_W),
  .IDX_W   (IDX_W),
  .TAG_W   (TAG_W),
  .NCH     (NCH),
  .NNE     (NNE),
  .INTERVAL(INTERVAL),
  .REGNUM_W(REGNUM_W),
  .WD_W    (WD_W)
) u_chk (.*);
