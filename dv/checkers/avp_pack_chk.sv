// Packer checks: frames do not overlap, buffer slots, output word format
module avp_pack_chk #(
  parameter int LANES    = 2,
  parameter int WORD_W   = 64,
  parameter int DATA_W   = 58,
  parameter int TAG_W    = 3,
  parameter int SLOT_W   = 2,
  parameter int PAIR_W   = 5,
  parameter int FLAG_END = 42
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     so_dr_v,
  input logic [        TAG_W-1:0] so_dr_tag,
  input logic [       PAIR_W-1:0] so_dr_pair,
  input logic                     so_dr_v0,
  input logic                     so_dr_v1,
  input logic [        LANES-1:0] pk_dr_lane_v_q,  // delay buffer write of each lane
  input logic [       SLOT_W-1:0] pk_dr_slot_q,
  input logic [       PAIR_W-1:0] pk_dr_pair_q,
  input logic                     sq_outrd_v,
  input logic [        TAG_W-1:0] sq_outrd_tag,
  input logic [        LANES-1:0] pk_rd_en,        // delay buffer read of each lane
  input logic [SLOT_W+PAIR_W-1:0] pk_raddr,
  input logic                     pk_rd_run,
  input logic                     pk_wr_run,
  input logic [       SLOT_W-1:0] pk_frame_slot,
  input logic [ LANES*WORD_W-1:0] m_tdata,
  input logic [        LANES-1:0] m_tvalid,
  input logic [        LANES-1:0] m_tready,
  input logic [        LANES-1:0] m_tlast,
  input logic [        LANES-1:0] pk_bp_flag,
  input logic [        LANES-1:0] pk_ev_bp,
  input logic [        LANES-1:0] pk_ev_drop,
  input logic [        LANES-1:0] pk_ev_lost
);

  `include "avp_frame.vh"

  localparam int FIRST_WORD_LAG = 5;  // outrd to the first word at the port

  // FRAMES
  a_frames_apart :
  assert property (@(posedge clk) disable iff (!rst_n) sq_outrd_v |-> !pk_rd_run && !pk_wr_run)
  else $error("output frame started while the previous one runs");

  // The drain of a region may still write its slot while the packer reads
  // it, but only ahead of the read
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pk_dr_lane_v_q != '0 && pk_rd_run && pk_dr_slot_q == pk_frame_slot |->
    pk_dr_pair_q > pk_raddr[PAIR_W-1:0])
  else $error("drain writes the delay buffer slot being read at or behind the read");

  // DELAY BUFFER OWNERSHIP
  // An entry forgets its writer when a new drain of its slot begins, so a read
  // passes only on a word that the drain of its own region wrote. The buffer
  // is written one cycle after the drain presents the pair.
  localparam int ENTRIES = 1 << (SLOT_W + PAIR_W);

  logic [LANES*ENTRIES-1:0] own_v;
  logic [        TAG_W-1:0] own_tag                                       [LANES*ENTRIES];
  logic [        TAG_W-1:0] frame_tag;
  logic [        TAG_W-1:0] drain_tag_q;  // tag of the pair being written
  logic [        LANES-1:0] read_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_v <= '0;
    end else begin
      if (so_dr_v && so_dr_pair == '0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int pair = 0; pair < (1 << PAIR_W); pair++) begin
            own_v[lane*ENTRIES+int'({so_dr_tag[SLOT_W-1:0], PAIR_W'(pair)})] <= 1'b0;
          end
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (pk_dr_lane_v_q[lane]) begin
          own_v[lane*ENTRIES+int'({pk_dr_slot_q, pk_dr_pair_q})]   <= 1'b1;
          own_tag[lane*ENTRIES+int'({pk_dr_slot_q, pk_dr_pair_q})] <= drain_tag_q;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (sq_outrd_v) frame_tag <= sq_outrd_tag;
    if (so_dr_v) drain_tag_q <= so_dr_tag;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      read_bad[lane] = pk_rd_en[lane]
        && !(own_v[lane*ENTRIES+int'(pk_raddr)] && own_tag[lane*ENTRIES+int'(pk_raddr)] == frame_tag);
    end
  end

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) read_bad == '0)
  else $error("delay buffer read of a word not written by the drain of its region on lanes %b", read_bad);

  // Judged only after the first rising edge, because registers power up random
  // and an asynchronous reset that starts low gives no edge to clear them
  logic chk_clocked;

  initial chk_clocked = 1'b0;

  always @(posedge clk) chk_clocked <= 1'b1;

  a_quiet_in_reset :
  assert property (@(negedge clk) chk_clocked && !rst_n |-> m_tvalid == '0);

  a_flag_clear_in_reset :
  assert property (@(negedge clk) chk_clocked && !rst_n |-> pk_bp_flag == '0)
  else $error("sustained-backpressure flag set during reset: %b", pk_bp_flag);

  // PER LANE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_candidate_format :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid[lane] && !m_tlast[lane] |-> m_tdata[lane*WORD_W+DATA_W+:WORD_W-DATA_W] == '0);

    a_trailer_format :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid[lane] && m_tlast[lane] |-> m_tdata[lane*WORD_W+FLAG_END+:WORD_W-FLAG_END] == '0);

    a_bp_event :
    assert property (@(posedge clk) disable iff (!rst_n) pk_ev_bp[lane] |-> pk_bp_flag[lane] && !$past(
      pk_bp_flag[lane]
    ));

    a_bp_rise_counted :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(pk_bp_flag[lane]) |-> pk_ev_bp[lane]);

    a_drop_or_lost :
    assert property (@(posedge clk) disable iff (!rst_n) !(pk_ev_drop[lane] && pk_ev_lost[lane]));
  end

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = FIRST_WORD_LAG;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // FIRST WORD
  // A lane without a word at the port four cycles after outrd shows the
  // frame's first word in the next cycle.
  a_first_word :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= FIRST_WORD_LAG && $past(
    sq_outrd_v, FIRST_WORD_LAG
  ) |-> (m_tvalid | $past(
    m_tvalid
  )) == '1)
  else $error("no word on lanes %b five cycles after outrd", ~(m_tvalid | $past(m_tvalid)));

  // A lane that was never held since reset shows the first word of every
  // frame exactly five cycles after outrd.
  logic [LANES-1:0] never_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) never_held <= '1;
    else never_held <= never_held & m_tready;
  end

  a_first_word_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= FIRST_WORD_LAG && $past(
    sq_outrd_v, FIRST_WORD_LAG
  ) |-> (m_tvalid | ~(never_held & m_tready)) == '1)
  else $error("lanes %b never held but without a word five cycles after outrd", ~m_tvalid & never_held);

  // WORDS AGAINST THE TRAILER
  // Candidate words that left since the previous trailer must match the
  // trailer count, and a count short of the lane share must carry the flag.
  logic [LANES*8-1:0] words_out;
  logic [  LANES-1:0] count_bad;
  logic [  LANES-1:0] flag_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_out <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (m_tvalid[lane] && m_tready[lane]) begin
          words_out[lane*8+:8] <= m_tlast[lane] ? 8'd0 : words_out[lane*8+:8] + 8'd1;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [7:0] sent;
      logic [7:0] total;
      logic [7:0] share;
      sent = m_tdata[lane*WORD_W+AVP_OTR_LCNT_LSB+:8];
      total = m_tdata[lane*WORD_W+AVP_OTR_RCNT_LSB+:8];
      share = (lane % 2 == 0) ? 8'((total + 8'd1) >> 1) : 8'(total >> 1);
      count_bad[lane] = m_tvalid[lane] && m_tready[lane] && m_tlast[lane] && sent != words_out[lane*8+:8];
      flag_bad[lane] = m_tvalid[lane] && m_tready[lane] && m_tlast[lane] &&
          m_tdata[lane*WORD_W+AVP_OTR_FLAG_LSB+AVP_FLG_DROPPED] != (sent != share);
    end
  end

  a_trailer_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_bad == '0)
  else $error("trailer word count differs from the words sent on lanes %b", count_bad);

  a_drop_flag :
  assert property (@(posedge clk) disable iff (!rst_n) flag_bad == '0)
  else $error("dropped flag does not match a short count on lanes %b", flag_bad);

endmodule

bind avp_pack avp_pack_chk #(
  .LANES   (LANES),
  .WORD_W  (WORD_W),
  .DATA_W  (DATA_W),
  .TAG_W   (TAG_W),
  .SLOT_W  (SLOT_W),
  .PAIR_W  (PAIR_W),
  .FLAG_END(AVP_OTR_FLAG_LSB + AVP_OTR_FLAG_W)
) u_chk (
  .pk_rd_en({g_lane[1].pk_rd_en, g_lane[0].pk_rd_en}),
  .*
);
