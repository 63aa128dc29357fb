// Formal harness for the fixed latency of the top from T0 to the first output word
module avp_latency_fv #(
  parameter bit COVER = 1'b0  // quiet inputs after the watched T0, for the cover task
) (
  input logic          clk,
  input logic          rst_n,
  input logic [6*64-1:0] s_tdata,
  input logic [5:0]    s_tvalid,
  input logic [5:0]    s_tlast,
  input logic [1:0]    m_tready,
  input logic          pick
);

  `include "avp_params.vh"
  `include "avp_sched.vh"

  localparam integer LANES    = AVP_LANES;
  localparam integer OLANES   = AVP_OUT_LANES;
  localparam integer WORD_W   = AVP_WORD_W;
  localparam integer INTERVAL = AVP_INTERVAL;
  localparam integer KMAX     = AVP_KMAX;
  localparam integer PAIRS    = KMAX / 2;
  localparam integer SLOTS    = 5;
  localparam integer SLOT_W   = 3;
  localparam integer CNT_W    = 8;
  localparam integer OFIFO    = AVP_OFIFO_DEPTH;
  localparam integer OCNT_W   = $clog2(OFIFO) + 1;
  localparam integer COUNT_W  = $clog2(KMAX + 1);

  // Cycles of the receiver from its T0, which is one cycle after the T0 the
  // interface names at the port
  localparam integer AT_H     = AVP_D_RX;
  localparam integer OUTRD    = AT_H + AVP_SCH_OUT_RD;       // strobe at the packer
  localparam integer SLOT_END = AT_H + AVP_SCH_LAST;         // last cycle of the sequencer slot
  localparam integer WRITE_AT = OUTRD + 3;                   // first FIFO write
  localparam integer FIRST_AT = AVP_LATENCY - AVP_IN_BUF_LAT; // first word at the port
  localparam integer CNT_OUTRD = AVP_SCH_OUT_RD;             // slot count in the outrd cycle
  localparam integer AGE_MAX  = 1023;

  logic [OLANES*WORD_W-1:0] m_tdata;
  logic [OLANES-1:0]        m_tvalid;
  logic [OLANES-1:0]        m_tlast;
  logic [LANES-1:0]         s_tready;
  logic [31:0]              apb_prdata;
  logic                     apb_pready;
  logic                     apb_pslverr;

  avp_top dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s0_axis_tdata (s_tdata[0*WORD_W+:WORD_W]),
    .s0_axis_tvalid(s_tvalid[0]),
    .s0_axis_tready(s_tready[0]),
    .s0_axis_tlast (s_tlast[0]),
    .s1_axis_tdata (s_tdata[1*WORD_W+:WORD_W]),
    .s1_axis_tvalid(s_tvalid[1]),
    .s1_axis_tready(s_tready[1]),
    .s1_axis_tlast (s_tlast[1]),
    .s2_axis_tdata (s_tdata[2*WORD_W+:WORD_W]),
    .s2_axis_tvalid(s_tvalid[2]),
    .s2_axis_tready(s_tready[2]),
    .s2_axis_tlast (s_tlast[2]),
    .s3_axis_tdata (s_tdata[3*WORD_W+:WORD_W]),
    .s3_axis_tvalid(s_tvalid[3]),
    .s3_axis_tready(s_tready[3]),
    .s3_axis_tlast (s_tlast[3]),
    .s4_axis_tdata (s_tdata[4*WORD_W+:WORD_W]),
    .s4_axis_tvalid(s_tvalid[4]),
    .s4_axis_tready(s_tready[4]),
    .s4_axis_tlast (s_tlast[4]),
    .s5_axis_tdata (s_tdata[5*WORD_W+:WORD_W]),
    .s5_axis_tvalid(s_tvalid[5]),
    .s5_axis_tready(s_tready[5]),
    .s5_axis_tlast (s_tlast[5]),
    .m0_axis_tdata (m_tdata[0+:WORD_W]),
    .m0_axis_tvalid(m_tvalid[0]),
    .m0_axis_tready(m_tready[0]),
    .m0_axis_tlast (m_tlast[0]),
    .m1_axis_tdata (m_tdata[WORD_W+:WORD_W]),
    .m1_axis_tvalid(m_tvalid[1]),
    .m1_axis_tready(m_tready[1]),
    .m1_axis_tlast (m_tlast[1]),
    .apb_psel      (1'b0),
    .apb_penable   (1'b0),
    .apb_pwrite    (1'b0),
    .apb_paddr     (13'd0),
    .apb_pwdata    (32'd0),
    .apb_pstrb     (4'd0),
    .apb_pprot     (3'd0),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr)
  );

  // INTERNAL RESET
  wire live = dut.sys_rst_n;

  logic started;
  logic settled;  // the cycle before was out of reset

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    settled <= live;
  end

  // Reset is held in the first cycle and may be asserted again at any time.
  always @(*) if (!started) assume (!rst_n);

  // CONFIGURATION
  // The configuration unit is cut. The lane mask and the watchdog limit
  // change only where a commit can take effect, in the cycle after one with
  // no region open or with T0 in the receiver's cycles.
  logic             cfg_open_q;
  logic [LANES-1:0] mask_q;
  logic [15:0]      wd_limit_q;

  always @(posedge clk) begin
    cfg_open_q <= !live || !dut.rx_region_open || dut.rx_t0;
    mask_q     <= dut.cfg_lane_mask;
    wd_limit_q <= dut.cfg_wd_limit;
  end

  always @(*) begin
    if (!cfg_open_q) begin
      assume (dut.cfg_lane_mask == mask_q);
      assume (dut.cfg_wd_limit == wd_limit_q);
    end
  end

  // The sorter is cut and holds at most KMAX entries.
  always @(*) assume (dut.so_dr_count <= KMAX);

  // REGION EVENTS
  wire t0 = live && dut.rx_t0;
  wire at_h = live && dut.rx_stat_valid;
  wire outrd = live && dut.sq_outrd_v;

  logic [9:0] since_t0;
  logic [9:0] since_h;
  logic [9:0] since_outrd;
  logic [AVP_D_RX-1:0] t0_pipe;
  logic [7:0] t0_count;

  always @(posedge clk) begin
    if (!live) begin
      since_t0    <= AGE_MAX;
      since_h     <= AGE_MAX;
      since_outrd <= AGE_MAX;
      t0_pipe     <= '0;
      t0_count    <= '0;
    end else begin
      since_t0    <= t0 ? 10'd1 : (since_t0 == AGE_MAX ? since_t0 : since_t0 + 10'd1);
      since_h     <= at_h ? 10'd1 : (since_h == AGE_MAX ? since_h : since_h + 10'd1);
      since_outrd <= outrd ? 10'd1 : (since_outrd == AGE_MAX ? since_outrd : since_outrd + 10'd1);
      t0_pipe     <= {t0_pipe[AVP_D_RX-2:0], t0};
      t0_count    <= t0_count + 8'(t0);
    end
  end

  // INPUT BUFFERS
  // A word accepted while the head of the buffer is free is presented to the
  // receiver in the next cycle, so the last trailer of a source that keeps
  // the interval gives the receiver's T0 one cycle after its acceptance.
  logic [LANES-1:0] passed_q;
  logic [LANES-1:0] passed_last_q;
  logic [LANES-1:0] deliver;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_in_lane
    assign deliver[lane] = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.deliver;
  end

  always @(posedge clk) begin
    passed_q      <= {LANES{live}} & s_tvalid & s_tready & (~dut.u_link_rx_front.rx_tvalid | dut.u_link_rx_front.rx_tready);
    passed_last_q <= s_tlast;
  end

  always @(*) begin
    if (live) begin
      assert ((passed_q & ~dut.u_link_rx_front.rx_tvalid) == '0);
      assert ((passed_q & (dut.u_link_rx_front.rx_tlast ^ passed_last_q)) == '0);
    end
  end

  // WATCHED REGION
  logic       watching;
  logic [9:0] age;
  logic [7:0] watch_index;  // regions before it since reset
  logic [7:0] newer;        // regions after it
  logic [SLOT_W-1:0] watch_slot;
  logic       watch_port;   // completed by a trailer taken one cycle after its acceptance

  always @(posedge clk) begin
    if (!live) begin
      watching <= 1'b0;
      age      <= '0;
      newer    <= '0;
    end else if (!watching && t0 && pick) begin
      watching    <= 1'b1;
      age         <= 10'd1;
      watch_index <= t0_count;
      newer       <= '0;
      watch_port  <= |(passed_q & passed_last_q & deliver);
    end else if (watching) begin
      if (age != AGE_MAX) age <= age + 10'd1;
      newer <= newer + 8'(t0);
    end
    if (watching && age == AT_H) watch_slot <= dut.u_seq.sq_next_slot;
  end

  // RECEIVER LANES
  logic [2:0]       lane_state [LANES];
  logic [LANES-1:0] lane_running;
  logic [LANES-1:0] lane_pass;
  logic [LANES-1:0] lane_idle;
  logic [LANES-1:0] lane_body;
  logic [LANES-1:0] lane_delivered;
  logic [6:0]       lane_late [LANES];
  logic [7:0]       lane_behind [LANES];
  logic [LANES-1:0] lane_clean;
  logic [LANES-1:0] lane_held_once;
  logic [LANES-1:0] lane_held_confirmed;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rx_lane
    assign lane_state[lane]     = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.state_q;
    assign lane_running[lane]   = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.running_q;
    assign lane_pass[lane]      = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.pass_q;
    assign lane_idle[lane]      = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.idle_q;
    assign lane_body[lane]      = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.body_q;
    assign lane_delivered[lane] = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.delivered_q;
    assign lane_late[lane]      = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.late_q;
    assign lane_behind[lane]    = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.behind_q;
    assign lane_clean[lane]     = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.clean_q;
    assign lane_held_once[lane] = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.held_once_q;
    assign lane_held_confirmed[lane] = dut.u_link_rx_front.u_link_rx.g_lane[lane].u_lane.held_confirmed_q;
  end

  logic [SLOTS-1:0] slot_at_outrd;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign slot_at_outrd[slot] = dut.u_seq.sq_slot_v[slot] && dut.u_seq.sq_slot_cnt[slot*CNT_W+:CNT_W] == CNT_OUTRD;
  end

  // SEQUENCER SLOTS
  function automatic int slot_back(input int back);
    slot_back = (int'(dut.u_seq.sq_next_slot) + SLOTS - back) % SLOTS;
  endfunction

  function automatic int slot_count(input int slot);
    slot_count = int'(dut.u_seq.sq_slot_cnt[slot*CNT_W+:CNT_W]);
  endfunction

  logic [3:0] pend_seq;      // regions between H and outrd
  logic [3:0] newer_in_seq;  // regions in the sequencer after the watched one

  always @(*) begin
    pend_seq     = '0;
    newer_in_seq = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (dut.u_seq.sq_slot_v[slot] && slot_count(slot) <= CNT_OUTRD) pend_seq = pend_seq + 4'd1;
      if (dut.u_seq.sq_slot_v[slot] && slot_count(slot) + AT_H < int'(age)) newer_in_seq = newer_in_seq + 4'd1;
    end
  end

  // INDUCTION STRENGTHENING
  // Harness counters against the receiver, sequencer and packer registers.
  // The region spacing comes from the receiver's interval rule and keeps at
  // most one region between T0 and H, one frame in the packer and the
  // sequencer slots in order.

  // Copies of the interval flag in the lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_interval_copy
    always @(*) begin
      if (live) assert (dut.u_link_rx_front.u_link_rx.g_interval[lane].lane_ok_q == dut.u_link_rx_front.u_link_rx.interval_ok_q);
    end
  end

  always @(*) begin
    if (live) begin
      assert (since_t0 != '0 && since_h != '0 && since_outrd != '0);
      for (int stage = 0; stage < AVP_D_RX; stage++) begin
        assert (t0_pipe[stage] == (since_t0 == stage + 1));
      end
      assert ({dut.rx_stat_valid, dut.u_link_rx_front.u_link_rx.end_s3, dut.u_link_rx_front.u_link_rx.end_s2, dut.u_link_rx_front.u_link_rx.end_s1} == t0_pipe);

      // receiver interval rule
      assert (dut.u_link_rx_front.u_link_rx.interval_ok_q == (since_t0 >= INTERVAL));
      if (since_t0 < INTERVAL) assert (dut.u_link_rx_front.u_link_rx.gap_q == since_t0);
      if (dut.u_link_rx_front.u_link_rx.region_open_q) assert (!cfg_open_q && mask_q != '0);
      assert (dut.u_link_rx_front.u_link_rx.u_regnum.exp_q == dut.u_link_rx_front.u_link_rx.u_regnum.ref_q + 8'd1);
      assert (dut.u_link_rx_front.u_link_rx.u_regnum.hold_q == dut.u_link_rx_front.u_link_rx.u_regnum.ref_q + 8'd2);
      if (dut.u_link_rx_front.u_link_rx.end_s1) begin
        assert ((dut.u_link_rx_front.u_link_rx.u_regnum.pick_q & ~dut.u_link_rx_front.u_link_rx.u_regnum.voted_q) == '0);
        assert ((dut.u_link_rx_front.u_link_rx.u_regnum.pick_q != '0) == (dut.u_link_rx_front.u_link_rx.u_regnum.voted_q != '0));
      end
      assert (dut.u_link_rx_front.u_link_rx.u_regnum.g_option[0].option_q == dut.u_link_rx_front.u_link_rx.u_regnum.option_pick);
      assert (dut.u_link_rx_front.u_link_rx.u_regnum.g_option[1].option_q == dut.u_link_rx_front.u_link_rx.u_regnum.option_pick);
      assert (dut.u_link_rx_front.u_link_rx.u_regnum.g_option[2].option_q == dut.u_link_rx_front.u_link_rx.u_regnum.option_pick);
      assert (dut.u_link_rx_front.u_link_rx.u_regnum.g_option[3].option_q == dut.u_link_rx_front.u_link_rx.u_regnum.option_pick);
      assert (dut.u_link_rx_front.u_link_rx.u_regnum.g_option[4].option_q == dut.u_link_rx_front.u_link_rx.u_regnum.option_pick);
      assert (dut.u_link_rx_front.u_link_rx.u_regnum.g_option[5].option_q == dut.u_link_rx_front.u_link_rx.u_regnum.option_pick);
      for (int lane = 0; lane < LANES; lane++) begin
        assert (lane_state[lane] <= 3'd5);
        assert (lane_running[lane] == settled);
        assert (lane_pass[lane] == (settled && lane_state[lane] <= 3'd1));
        assert (lane_idle[lane] == (lane_state[lane] == 3'd2));
        assert (lane_body[lane] == (lane_state[lane] == 3'd3));
        assert (lane_delivered[lane] == (lane_state[lane] >= 3'd4));
        assert (lane_late[lane] <= 7'd120);
        assert (lane_behind[lane] == {1'b0, lane_late[lane]} + 8'd7);
        if (lane_held_confirmed[lane]) assert (lane_held_once[lane]);
        if (!dut.u_link_rx_front.u_link_rx.end_s1) begin
          if (lane_clean[lane] || dut.u_link_rx_front.u_link_rx.frame_crc_err[lane]) assert (lane_state[lane] == 3'd4);
          if (dut.u_link_rx_front.u_link_rx.frame_held[lane]) assert (lane_state[lane] == 3'd5);
        end
        if (lane_state[lane] >= 3'd3) assert (dut.u_link_rx_front.u_link_rx.region_open_q);
        if (lane_state[lane] >= 3'd4) assert (dut.u_link_rx_front.u_link_rx.interval_ok_q);
      end

      // H follows T0
      if (since_t0 > AT_H && since_t0 != AGE_MAX) assert (since_h == since_t0 - AT_H);
      if (since_t0 == AGE_MAX) assert (since_h >= AGE_MAX - AT_H);
      if (since_t0 <= AT_H) assert (since_h >= since_t0 + INTERVAL - AT_H);

      // sequencer slots
      assert (dut.u_seq.sq_next_slot < SLOTS);
      assert (dut.u_seq.sq_slot_v[slot_back(1)] == (since_h <= AVP_SCH_LAST));
      if (since_h <= AVP_SCH_LAST) assert (slot_count(slot_back(1)) == since_h);
      for (int back = 1; back < SLOTS; back++) begin
        if (dut.u_seq.sq_slot_v[slot_back(back + 1)]) begin
          assert (dut.u_seq.sq_slot_v[slot_back(back)]);
          assert (slot_count(slot_back(back + 1)) >= slot_count(slot_back(back)) + INTERVAL);
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (dut.u_seq.sq_slot_v[slot]) begin
          assert (slot_count(slot) >= 1 && slot_count(slot) <= AVP_SCH_LAST);
          if (slot_count(slot) > CNT_OUTRD) assert (since_outrd == slot_count(slot) - CNT_OUTRD);
          if (slot_count(slot) < CNT_OUTRD) assert (slot_count(slot) + INTERVAL <= CNT_OUTRD + int'(since_outrd));
        end
      end
      assert (dut.sq_outrd_v == |slot_at_outrd);

      // packer steps
      assert (dut.u_pack.pk_go_s1 == (since_outrd == 1));
      assert (dut.u_pack.pk_rd_run == (since_outrd >= 2 && since_outrd <= 2 + PAIRS));
      assert (dut.u_pack.pk_wr_run == (since_outrd >= 3 && since_outrd <= 3 + PAIRS));
      if (dut.u_pack.pk_rd_run) assert (dut.u_pack.pk_rd_step == since_outrd - 2);
      if (dut.u_pack.pk_wr_run) assert (dut.u_pack.pk_wr_step == since_outrd - 3);
      if (dut.u_pack.pk_rd_run || dut.u_pack.pk_wr_run) assert (dut.u_pack.pk_frame_n <= KMAX);
      for (int tag = 0; tag < 8; tag++) begin
        assert (dut.u_pack.pk_tab_count[tag*COUNT_W+:COUNT_W] <= KMAX);
      end

      // watched region
      if (watching) begin
        assert (age != '0);
        assert (t0_count == watch_index + 8'd1 + newer);
        if (age <= FIRST_AT) assert ((newer == '0) == (since_t0 == age));
        if (age <= AT_H) assert (newer == '0);
        if (age > AT_H && age <= SLOT_END) begin
          assert (dut.u_seq.sq_slot_v[watch_slot] && slot_count(watch_slot) == age - AT_H);
          assert (newer == 8'(|t0_pipe) + 8'(newer_in_seq));
        end
        if (age > OUTRD && age <= OUTRD + INTERVAL) assert (since_outrd == age - OUTRD);
      end
    end
  end

  // OUTPUT LANES
  // A lane counts as held after a cycle with tvalid high and tready low.
  logic [OLANES-1:0] unheld;

  always @(posedge clk) begin
    if (!live) unheld <= '1;
    else unheld <= unheld & ~(m_tvalid & ~m_tready);
  end

  for (genvar lane = 0; lane < OLANES; lane++) begin : g_lane
    wire [COUNT_W-1:0] lane_n = (lane == 0) ? ((dut.u_pack.pk_frame_n + 1'b1) >> 1)
                                            : (dut.u_pack.pk_frame_n >> 1);
    wire               write  = dut.u_pack.g_lane[lane].pk_wr_en;
    wire               trl_step = dut.u_pack.pk_wr_run && dut.u_pack.pk_wr_step == lane_n;
    wire               sent   = m_tvalid[lane] && m_tready[lane];

    logic [7:0] writes;      // words written into the FIFO since reset
    logic [7:0] words_sent;  // words transferred at the port since reset
    logic [7:0] trl_steps;   // trailer steps of the packer since reset
    logic [7:0] trl_sent;    // trailers transferred at the port since reset
    logic [7:0] first_index; // write index of the watched frame's first word

    always @(posedge clk) begin
      if (!live) begin
        writes     <= '0;
        words_sent <= '0;
        trl_steps  <= '0;
        trl_sent   <= '0;
      end else begin
        writes     <= writes + 8'(write);
        words_sent <= words_sent + 8'(sent);
        trl_steps  <= trl_steps + 8'(trl_step);
        trl_sent   <= trl_sent + 8'(sent && m_tlast[lane]);
      end
      if (watching && age == WRITE_AT) first_index <= writes;
    end

    // FIRST WORD AT T0 + 180
    // The word shown is the watched frame's first, every word written before
    // it has left, and exactly the frames of the earlier regions have ended.
    always @(*) begin
      if (live && watching && unheld[lane]) begin
        if (age == WRITE_AT) begin
          assert (write && dut.u_pack.pk_wr_step == '0 && trl_steps == watch_index);
        end
        if (age == FIRST_AT) begin
          assert (m_tvalid[lane]);
          assert (words_sent == first_index);
          assert (trl_sent == watch_index);
        end
      end
    end

    // INDUCTION STRENGTHENING
    // Frames in flight against the region count, and the FIFO of a lane
    // that was never held against its last writes
    wire [OCNT_W-1:0] mem_count = dut.u_pack.g_lane[lane].u_ofifo.of_mem_count;
    wire [OCNT_W-1:0] count     = dut.u_pack.g_lane[lane].u_ofifo.of_count;
    wire              skid_v    = dut.u_pack.g_lane[lane].u_ofifo.u_out_buf.skid_v;
    wire              sent_q    = dut.u_pack.g_lane[lane].u_ofifo.of_sent_q;
    wire              in_ready  = dut.u_pack.g_lane[lane].u_ofifo.u_out_buf.in_ready;
    wire              head_last = dut.u_pack.g_lane[lane].u_ofifo.of_head[WORD_W];
    wire              pend_pack = dut.u_pack.pk_go_s1
                                  || (dut.u_pack.pk_rd_run && dut.u_pack.pk_rd_step <= lane_n)
                                  || (dut.u_pack.pk_wr_run && dut.u_pack.pk_wr_step == lane_n);

    logic write_q1;
    logic write_q2;
    logic trl_q1;
    logic trl_q2;

    always @(posedge clk) begin
      if (!live) begin
        write_q1 <= 1'b0;
        write_q2 <= 1'b0;
        trl_q1   <= 1'b0;
        trl_q2   <= 1'b0;
      end else begin
        write_q1 <= write;
        write_q2 <= write_q1;
        trl_q1   <= write && trl_step;
        trl_q2   <= trl_q1;
      end
    end

    always @(*) begin
      if (live) begin
        assert (t0_count - trl_steps == 8'(|t0_pipe) + 8'(pend_seq) + 8'(pend_pack));
        if (write) assert (dut.u_pack.pk_wr_run && dut.u_pack.pk_wr_step <= lane_n);
        assert (mem_count <= OFIFO && count <= OFIFO);
        assert (8'(count) == 8'(mem_count) + 8'(m_tvalid[lane]) + 8'(skid_v) + 8'(sent_q));
        assert (dut.u_pack.g_lane[lane].u_ofifo.of_wr_ptr - dut.u_pack.g_lane[lane].u_ofifo.of_rd_ptr
                == mem_count[OCNT_W-2:0]);
        assert (writes - words_sent == 8'(mem_count) + 8'(m_tvalid[lane]) + 8'(skid_v));
        if (skid_v) assert (m_tvalid[lane]);
        if (!m_tvalid[lane]) assert (!m_tlast[lane]);
        if (unheld[lane]) begin
          assert (write == (dut.u_pack.pk_wr_run && dut.u_pack.pk_wr_step <= lane_n));
          assert (!skid_v && in_ready == settled);
          assert (mem_count == OCNT_W'(write_q1) && m_tvalid[lane] == write_q2);
          if (write_q1) assert (head_last == trl_q1);
          if (m_tvalid[lane]) assert (m_tlast[lane] == trl_q2);
          assert (trl_steps - trl_sent == 8'(trl_q1) + 8'(trl_q2));
        end
      end
    end
  end

  // REACHABILITY
  logic in_region;        // a region was open in the cycle before
  logic reset_in_region;  // rst_n fell in such a cycle

  initial in_region = 1'b0;
  initial reset_in_region = 1'b0;

  always @(posedge clk) begin
    in_region <= live && dut.rx_region_open && !dut.rx_t0;
    if (!rst_n && in_region) reset_in_region <= 1'b1;
  end

  // The cover task keeps the inputs quiet once the watched region has
  // completed, which leaves the solver nothing to search in the 180 cycles.
  always @(*) begin
    if (COVER && watching) begin
      assume (rst_n && s_tvalid == '0 && m_tready == '1);
    end
  end

  always @(*) begin
    if (live) begin
      cover (reset_in_region && watching && watch_port && watch_index == '0 && age == FIRST_AT && unheld == '1);
    end
  end

endmodule
