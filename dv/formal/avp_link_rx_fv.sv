// Formal harness for the receiver interval, bank ownership and latency
module avp_link_rx_fv #(
  parameter integer LANES    = 2,
  parameter integer NCH      = 2,
  parameter integer NNE      = 1,
  parameter integer INTERVAL = 6,
  parameter integer WD_W     = 4,
  parameter integer WORD_W   = 64,
  parameter integer LANE_W   = $clog2(LANES)
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [LANES*WORD_W-1:0] s_tdata,
  input logic [LANES-1:0]        s_tvalid,
  input logic [LANES-1:0]        s_tlast,
  input logic [LANES-1:0]        cfg_lane_mask,
  input logic [WD_W-1:0]         cfg_wd_limit,
  input logic                    pick_region,
  input logic                    pick_word,
  input logic [LANE_W-1:0]       watch_lane
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_frame.vh"
  `include "avp_sched.vh"
  `include "avp_rec.vh"

  localparam integer TAG_W  = 3;
  localparam integer IDX_W  = AVP_IDX_W;
  localparam integer DATA_W = AVP_DATA_W;
  localparam integer BIN_IDX_W = 8;
  localparam integer BIN_W  = AVP_BIN_W;
  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam integer HOLD_END = AVP_D_RX + INTERVAL - 1;  // last cycle of the compute side's hold

  logic [LANES-1:0]           s_tready;
  logic                       rx_open;
  logic [TAG_W-1:0]           rx_open_tag;
  logic                       rx_region_open;
  logic                       rx_t0;
  logic [TAG_W-1:0]           rx_t0_tag;
  logic [LANES-1:0]           rx_st_we;
  logic [LANES*IDX_W-1:0]     rx_st_addr;
  logic [LANES*DATA_W-1:0]    rx_st_data;
  logic                       rx_st_bank;
  logic [LANES-1:0]           rx_hist_we;
  logic [LANES*BIN_IDX_W-1:0] rx_hist_bin;
  logic [LANES*BIN_W-1:0]     rx_hist_inc;
  logic                       rx_hist_set;
  logic                       rx_stat_valid;
  logic [TAG_W-1:0]           rx_stat_tag;
  logic [AVP_RST_W-1:0]       rx_stat;
  logic [LANES-1:0]           rx_ev_crc;
  logic [LANES-1:0]           rx_ev_regnum;
  logic [LANES-1:0]           rx_ev_discard;
  logic                       rx_ev_watchdog;
  logic [LANE_CNT_W-1:0]      rx_ev_ch_drop;
  logic [LANE_CNT_W-1:0]      rx_ev_ne_drop;

  avp_link_rx_front #(
    .LANES   (LANES),
    .NCH     (NCH),
    .NNE     (NNE),
    .TAG_W   (TAG_W),
    .INTERVAL(INTERVAL),
    .WD_W    (WD_W)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .rx_test_en    (1'b0),
    .s_tdata       (s_tdata),
    .s_tvalid      (s_tvalid),
    .s_tlast       (s_tlast),
    .s_tready      (s_tready),
    .cfg_lane_mask (cfg_lane_mask),
    .cfg_wd_limit  (cfg_wd_limit),
    .rx_open       (rx_open),
    .rx_open_tag   (rx_open_tag),
    .rx_region_open(rx_region_open),
    .rx_t0         (rx_t0),
    .rx_t0_tag     (rx_t0_tag),
    .rx_st_we      (rx_st_we),
    .rx_st_addr    (rx_st_addr),
    .rx_st_data    (rx_st_data),
    .rx_st_bank    (rx_st_bank),
    .rx_hist_we    (rx_hist_we),
    .rx_hist_bin   (rx_hist_bin),
    .rx_hist_inc   (rx_hist_inc),
    .rx_hist_set   (rx_hist_set),
    .rx_stat_valid (rx_stat_valid),
    .rx_stat_tag   (rx_stat_tag),
    .rx_stat       (rx_stat),
    .rx_ev_crc     (rx_ev_crc),
    .rx_ev_regnum  (rx_ev_regnum),
    .rx_ev_discard (rx_ev_discard),
    .rx_ev_watchdog(rx_ev_watchdog),
    .rx_ev_ch_drop (rx_ev_ch_drop),
    .rx_ev_ne_drop (rx_ev_ne_drop)
  );

  // Words at the receiver, behind the input buffers
  wire [LANES*WORD_W-1:0] rx_tdata = dut.rx_tdata;
  wire [LANES-1:0]        rx_tvalid = dut.rx_tvalid;
  wire [LANES-1:0]        rx_tready = dut.rx_tready;

  // ENVIRONMENT
  // Reset is held in the first cycle, then released for good.
  logic                    started;
  logic [LANES-1:0]        stall_q;  // at the receiver
  logic [LANES-1:0]        source_stall_q;
  logic [LANES*WORD_W-1:0] data_q;
  logic [LANES-1:0]        last_q;
  logic                    cfg_open_q;
  logic [LANES-1:0]        mask_q;
  logic [WD_W-1:0]         wd_limit_q;

  initial started = 1'b0;
  initial stall_q = '0;
  initial source_stall_q = '0;
  initial cfg_open_q = 1'b1;

  always @(posedge clk) begin
    started    <= 1'b1;
    stall_q        <= rst_n ? (rx_tvalid & ~rx_tready) : '0;
    source_stall_q <= rst_n ? (s_tvalid & ~s_tready) : '0;
    data_q         <= s_tdata;
    last_q         <= s_tlast;
    cfg_open_q <= !rx_region_open || rx_t0;
    mask_q     <= cfg_lane_mask;
    wd_limit_q <= cfg_wd_limit;
  end

  // Sources hold a word until it is taken. The configuration changes only
  // where a commit can take effect, before a first word or at T0.
  always @(*) begin
    assume (rst_n == started);
    for (int lane = 0; lane < LANES; lane++) begin
      if (source_stall_q[lane]) begin
        assume (s_tvalid[lane]);
        assume (s_tdata[lane*WORD_W+:WORD_W] == data_q[lane*WORD_W+:WORD_W]);
        assume (s_tlast[lane] == last_q[lane]);
      end
    end
    if (!cfg_open_q) begin
      assume (cfg_lane_mask == mask_q);
      assume (cfg_wd_limit == wd_limit_q);
    end
  end

  // CANDIDATES TAKEN BY THE LANES
  logic [LANES-1:0] candidate;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cand
    assign candidate[lane] = dut.u_link_rx.g_lane[lane].u_lane.candidate;
  end

  // T0 SPACING
  logic [7:0] since_t0;
  logic       seen_t0;

  initial since_t0 = 8'd0;
  initial seen_t0 = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rx_t0) begin
      since_t0 <= 8'd1;
      seen_t0  <= 1'b1;
    end else if (since_t0 != 8'hFF) begin
      since_t0 <= since_t0 + 8'd1;
    end
  end

  always @(*) begin
    if (rst_n && rx_t0 && seen_t0) begin
      assert (since_t0 >= INTERVAL);
    end
  end

  // STATUS AT H
  logic [AVP_D_RX-1:0]       t0_pipe;
  logic [AVP_D_RX*TAG_W-1:0] t0_tag_pipe;

  initial t0_pipe = '0;

  always @(posedge clk) begin
    t0_pipe     <= {t0_pipe[AVP_D_RX-2:0], rst_n && rx_t0};
    t0_tag_pipe <= {t0_tag_pipe[(AVP_D_RX-1)*TAG_W-1:0], rx_t0_tag};
  end

  always @(*) begin
    if (rst_n) begin
      assert (rx_stat_valid == t0_pipe[AVP_D_RX-1]);
      if (rx_stat_valid) begin
        assert (rx_stat_tag == t0_tag_pipe[(AVP_D_RX-1)*TAG_W+:TAG_W]);
      end
    end
  end

  // REGION TAGS
  // The first region after reset has tag 0 and every later one the next tag.
  logic             seen_open;
  logic [TAG_W-1:0] open_tag_q;

  initial seen_open = 1'b0;
  initial open_tag_q = '0;

  always @(posedge clk) begin
    if (rst_n && rx_open) begin
      seen_open  <= 1'b1;
      open_tag_q <= rx_open_tag;
    end
  end

  always @(*) begin
    if (rst_n && rx_open) begin
      assert (rx_open_tag == (seen_open ? open_tag_q + 1'b1 : '0));
    end
    if (rst_n && rx_t0) begin
      assert (rx_t0_tag == (rx_open ? rx_open_tag : open_tag_q));
    end
    if (rst_n && |candidate) begin
      assert (rx_region_open && !rx_open);
    end
  end

  // WATCHED REGION FROM ITS T0
  logic             watching;
  logic [7:0]       age;
  logic [TAG_W-1:0] watch_tag;

  initial watching = 1'b0;
  initial age = 8'd0;
  initial watch_tag = '0;

  always @(posedge clk) begin
    if (!watching && rst_n && rx_t0 && pick_region) begin
      watching  <= 1'b1;
      age       <= 8'd1;
      watch_tag <= rx_t0_tag;
    end else if (watching && age != 8'hFF) begin
      age <= age + 8'd1;
    end
  end

  always @(*) begin
    if (watching && rst_n) begin
      if (age < AVP_D_RX) begin
        if (|rx_st_we) assert (rx_st_bank == watch_tag[0]);
        if (|rx_hist_we) assert (rx_hist_set == watch_tag[0]);
      end
      if (age >= AVP_D_RX && age <= HOLD_END) begin
        if (|rx_st_we) assert (rx_st_bank != watch_tag[0]);
        if (|rx_hist_we) assert (rx_hist_set != watch_tag[0]);
      end
    end
  end

  // WATCHED CANDIDATE
  // A candidate taken in cycle c is written in c + 2, to the bank of the
  // region that was open when it was taken, unless it was truncated.
  logic [LANE_W-1:0] watch_lane_q;

  logic [LANES-1:0]  cand_q1;
  logic [LANES-1:0]  cand_q2;
  logic [1:0]        word_pipe;
  logic [DATA_W-1:0] word_q1;
  logic [DATA_W-1:0] word_q2;
  logic [TAG_W-1:0]  word_tag_q1;
  logic [TAG_W-1:0]  word_tag_q2;
  logic              word_seen;

  initial cand_q1 = '0;
  initial cand_q2 = '0;
  initial word_pipe = 2'b00;
  initial word_seen = 1'b0;

  always @(posedge clk) begin
    watch_lane_q <= watch_lane;
  end

  always @(*) begin
    assume (watch_lane < LANES);
    if (started) assume (watch_lane == watch_lane_q);
  end

  always @(posedge clk) begin
    cand_q1     <= rst_n ? candidate : '0;
    cand_q2     <= cand_q1;
    word_q1     <= rx_tdata[watch_lane*WORD_W+:DATA_W];
    word_q2     <= word_q1;
    word_tag_q1 <= open_tag_q;
    word_tag_q2 <= word_tag_q1;
    word_pipe   <= {word_pipe[0], rst_n && !word_seen && candidate[watch_lane] && pick_word};
    if (rst_n && candidate[watch_lane] && pick_word) word_seen <= 1'b1;
  end

  always @(*) begin
    if (rst_n) begin
      assert ((rx_st_we & ~cand_q2) == '0);
      assert ((rx_hist_we & ~rx_st_we) == '0);
    end
    if (rst_n && word_pipe[1]) begin
      assert (rx_st_we[watch_lane] || rx_ev_ch_drop != '0 || rx_ev_ne_drop != '0);
      if (rx_st_we[watch_lane]) begin
        assert (rx_st_data[watch_lane*DATA_W+:DATA_W] == word_q2);
        assert (rx_st_bank == word_tag_q2[0]);
        assert (rx_hist_we[watch_lane] == !word_q2[AVP_ID_LSB+AVP_ID_NEUTRAL_BIT]);
        assert (rx_hist_set == word_tag_q2[0]);
      end
    end
  end

  // FAR BEHIND HEADERS
  // An unaligned lane decides a header beyond its behind window by what the
  // lanes of the mask did since the previous T0, up to two cycles before. A
  // take, hold, discard or deferral in a T0 cycle belongs to the closed
  // region. The decision is checked while the lane mask is the one of two
  // cycles before, because the note does not say which mask counts in the
  // cycles after a commit.
  localparam integer LATE_MAX = 128 - AVP_BEHIND_MAX;

  logic [LANES-1:0] far;         // far-behind header at the head
  logic [LANES-1:0] take;        // header or one-word frame taken
  logic [LANES-1:0] take_exp;
  logic [LANES-1:0] discard;
  logic [LANES-1:0] hold;
  logic [LANES-1:0] defer;
  logic [LANES-1:0] deferral;    // the lane's own deferral, which the flags record
  logic [LANES-1:0] vouch;       // took a frame at E or discarded one, this cycle or before
  logic [LANES-1:0] vouch_q;
  logic [LANES-1:0] shown;       // took, held or deferred, this cycle or before
  logic [LANES-1:0] shown_q;
  logic [LANES-1:0] exp_q;       // took a frame at E
  logic [1:0]       vouch_pipe;  // a lane of the mask vouched
  logic [1:0]       shown_pipe;  // every lane of the mask showed a header
  logic [1:0]       all_defer_pipe;
  logic [LANES-1:0] mask_q2;
  logic             steady;      // lane mask unchanged for two cycles
  logic             close_q;
  logic [LANES-1:0] far_hold;

  initial vouch_q = '0;
  initial shown_q = '0;
  initial exp_q = '0;
  initial vouch_pipe = '0;
  initial shown_pipe = '0;
  initial all_defer_pipe = '0;
  initial close_q = 1'b0;

  assign steady = started && cfg_lane_mask == mask_q && mask_q == mask_q2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_far
    wire       aligned = dut.u_link_rx.g_lane[lane].u_lane.aligned_q;
    wire [7:0] number = dut.u_link_rx.g_lane[lane].u_lane.number;
    wire [7:0] expected = dut.u_link_rx.g_lane[lane].u_lane.ln_exp_num;
    wire [7:0] d = number - expected;
    wire [8:0] back = 9'd256 - {1'b0, d};  // -d of a header behind E
    wire [6:0] late = dut.u_link_rx.g_lane[lane].u_lane.late_q;
    wire [8:0] reach = {2'b00, late} + 9'(AVP_BEHIND_MAX);
    logic      defer_q;
    logic [6:0] late_q;

    initial defer_q = 1'b0;

    assign far[lane] = dut.u_link_rx.ref_valid && dut.u_link_rx.g_lane[lane].u_lane.in_idle && !aligned &&
                       d[7] && back > reach;
    assign take[lane] = dut.u_link_rx.g_lane[lane].u_lane.header || dut.u_link_rx.g_lane[lane].u_lane.single_word;
    assign take_exp[lane] = take[lane] && dut.u_link_rx.ref_valid && number == expected;
    assign discard[lane] = dut.u_link_rx.g_lane[lane].u_lane.stale_header ||
                           dut.u_link_rx.g_lane[lane].u_lane.stale_single;
    assign hold[lane] = dut.u_link_rx.g_lane[lane].u_lane.hold;
    assign defer[lane] = far[lane] && !vouch_pipe[1] && !shown_pipe[1];
    assign vouch[lane] = vouch_q[lane] || take_exp[lane] || discard[lane];
    assign deferral[lane] = dut.u_link_rx.g_lane[lane].u_lane.defer;
    assign shown[lane] = shown_q[lane] || take[lane] || hold[lane] || deferral[lane];
    assign far_hold[lane] = hold[lane] && !aligned && !d[7] && d > AVP_LOSS_MAX &&
      (dut.u_link_rx.g_lane[lane].u_lane.confirm || dut.u_link_rx.g_lane[lane].u_lane.held_confirmed_q);

    // A deferral keeps m, and a watchdog close raises it
    always @(posedge clk) begin
      defer_q <= rst_n && steady && defer[lane];
      late_q  <= late;
    end

    always @(*) begin
      if (rst_n && defer_q) assert (late == late_q + 7'(close_q && late_q != LATE_MAX));
    end
  end

  always @(posedge clk) begin
    vouch_q        <= (rst_n && !rx_t0) ? vouch : '0;
    shown_q        <= (rst_n && !rx_t0) ? shown : '0;
    exp_q          <= (rst_n && !rx_t0) ? exp_q | take_exp : '0;
    vouch_pipe     <= {vouch_pipe[0] && !rx_t0, rst_n && !rx_t0 && (vouch & cfg_lane_mask) != '0};
    shown_pipe     <= {shown_pipe[0] && !rx_t0, rst_n && !rx_t0 && cfg_lane_mask != '0 && &(shown | ~cfg_lane_mask)};
    all_defer_pipe <= {all_defer_pipe[0] && !rx_t0,
                       rst_n && !rx_t0 && steady && cfg_lane_mask != '0 && &(defer | ~cfg_lane_mask) &&
                       (vouch & cfg_lane_mask) == '0};
    mask_q2        <= mask_q;
    close_q        <= rst_n && rx_t0;
  end

  // Decision two cycles after the events
  always @(*) begin
    if (rst_n) begin
      if (rx_open) assert (((take | hold) & cfg_lane_mask) != '0);
      for (int lane = 0; lane < LANES; lane++) begin
        if (far[lane]) assert (!hold[lane]);
        if (far[lane] && steady) begin
          assert (discard[lane] == vouch_pipe[1]);
          assert (take[lane] == (!vouch_pipe[1] && shown_pipe[1] && (!dut.rx_tlast[lane] || dut.u_link_rx.interval_ok_q)));
        end
        if (far[lane] && steady) assert (deferral[lane] == defer[lane]);
        if (defer[lane] && steady) begin
          assert (!rx_tready[lane]);
          if (rx_t0) assert (dut.u_link_rx.timeout);
        end

        // Every lane of the mask deferred two cycles before, and none vouched
        if (all_defer_pipe[1] && steady && far[lane]) begin
          assert (take[lane] || (dut.rx_tlast[lane] && !dut.u_link_rx.interval_ok_q));
        end
      end
    end
  end

  // REACHABILITY
  // Each bound above is met exactly by some trace.
  always @(*) begin
    if (rst_n) begin
      cover (rx_t0 && seen_t0 && since_t0 == INTERVAL);
      cover (watching && age == AVP_D_RX && |rx_st_we);
      cover (watching && age == HOLD_END + 1 && |rx_st_we && rx_st_bank == watch_tag[0]);
      cover (watching && age == HOLD_END + 1 && |rx_hist_we && rx_hist_set == watch_tag[0]);
      cover (watching && age == 2 && |rx_st_we);
      cover (word_pipe[1] && rx_st_we[watch_lane] && rx_hist_we[watch_lane]);
      cover (word_pipe[1] && !rx_st_we[watch_lane]);
      cover (|(far & discard));
      cover (|(far & discard) && exp_q == '0);
      cover (|(far & take));
      cover (far[0] && far[1] && take[0] && take[1]);
      cover (|defer && !rx_region_open);
      cover (|(defer & {LANES{vouch_pipe[0]}}));
      cover (|(defer & {LANES{shown_pipe[0]}}));
      cover (all_defer_pipe[1]);
      cover (|far_hold);
    end
  end

  // INDUCTION STRENGTHENING
  // Harness counters against the matching receiver registers
  logic             settled;
  logic [LANES*3-1:0] lane_state;
  logic [LANES-1:0] lane_running;
  logic [LANES-1:0] lane_pass;
  logic [LANES-1:0] lane_idle;
  logic [LANES-1:0] lane_body;
  logic [LANES-1:0] lane_delivered;
  logic [LANES*7-1:0] lane_late;
  logic [LANES*8-1:0] lane_behind;
  logic [LANES-1:0] lane_clean;
  logic [LANES-1:0] lane_held_once;
  logic [LANES-1:0] lane_held_confirmed;
  logic [LANES-1:0] lane_recorded;
  logic [LANES*8-1:0] lane_step;
  logic [LANES*8-1:0] lane_confirm;
  logic [LANES-1:0]   buf_valid;
  logic [LANES-1:0]   buf_skid;
  logic [LANES-1:0]   buf_ready;
  logic [LANES-1:0]   buf_arm;
  logic [LANES-1:0]   buf_last;
  logic [LANES-1:0]   lane_aligned;
  logic [LANES-1:0]   lane_frame_exp;
  logic [LANES*4-1:0] lane_way;
  logic [LANES*9-1:0] lane_start;
  logic [LANES*9-1:0] lane_wide_start;
  logic [LANES-1:0]   lane_vouched;
  logic [LANES-1:0]   lane_shown;

  initial settled = 1'b0;

  always @(posedge clk) begin
    settled <= started;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_state
    assign lane_state[lane*3+:3] = dut.u_link_rx.g_lane[lane].u_lane.state_q;
    assign lane_running[lane]    = dut.u_link_rx.g_lane[lane].u_lane.running_q;
    assign lane_pass[lane]       = dut.u_link_rx.g_lane[lane].u_lane.pass_q;
    assign lane_idle[lane]       = dut.u_link_rx.g_lane[lane].u_lane.idle_q;
    assign lane_body[lane]       = dut.u_link_rx.g_lane[lane].u_lane.body_q;
    assign lane_delivered[lane]  = dut.u_link_rx.g_lane[lane].u_lane.delivered_q;
    assign lane_late[lane*7+:7]  = dut.u_link_rx.g_lane[lane].u_lane.late_q;
    assign lane_behind[lane*8+:8] = dut.u_link_rx.g_lane[lane].u_lane.behind_q;
    assign lane_clean[lane]      = dut.u_link_rx.g_lane[lane].u_lane.clean_q;
    assign lane_held_once[lane]  = dut.u_link_rx.g_lane[lane].u_lane.held_once_q;
    assign lane_held_confirmed[lane] = dut.u_link_rx.g_lane[lane].u_lane.held_confirmed_q;
    assign lane_recorded[lane]   = dut.u_link_rx.g_lane[lane].u_lane.record_valid_q;
    assign lane_step[lane*8+:8]  = dut.u_link_rx.g_lane[lane].u_lane.record_step_q;
    assign lane_confirm[lane*8+:8] = dut.u_link_rx.g_lane[lane].u_lane.confirm_q;
    assign buf_valid[lane]         = dut.g_in_buf[lane].u_in_buf.out_valid;
    assign buf_skid[lane]          = dut.g_in_buf[lane].u_in_buf.skid_v;
    assign buf_ready[lane]         = dut.g_in_buf[lane].u_in_buf.in_ready;
    assign buf_arm[lane]           = dut.g_in_buf[lane].u_in_buf.skid_arm;
    assign buf_last[lane]          = dut.g_in_buf[lane].u_in_buf.out_last;
    assign lane_aligned[lane]      = dut.u_link_rx.g_lane[lane].u_lane.aligned_q;
    assign lane_frame_exp[lane]    = dut.u_link_rx.g_lane[lane].u_lane.frame_exp_q;
    assign lane_way[lane*4+:4]     = dut.u_link_rx.g_lane[lane].u_lane.behind_way_q;
    assign lane_start[lane*9+:9]   = dut.u_link_rx.g_lane[lane].u_lane.settled_start_q;
    assign lane_wide_start[lane*9+:9] = dut.u_link_rx.g_lane[lane].u_lane.settled_wide_q;
    assign lane_vouched[lane]      = dut.u_link_rx.g_lane[lane].u_lane.ln_vouched;
    assign lane_shown[lane]        = dut.u_link_rx.g_lane[lane].u_lane.ln_shown;

    always @(*) begin
      if (rst_n) begin
        assert (dut.u_link_rx.g_interval[lane].lane_ok_q == dut.u_link_rx.interval_ok_q);
        if (!dut.u_link_rx.end_s1 && mask_q == mask_q2) begin
          assert (dut.u_link_rx.g_far[lane].any_vouched_q == vouch_pipe[1]);
          if (mask_q != '0) assert (dut.u_link_rx.g_far[lane].all_shown_q == shown_pipe[1]);
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (dut.u_link_rx.next_tag_q == (seen_open ? open_tag_q + 1'b1 : '0));
      if (dut.u_link_rx.region_open_q) assert (seen_open && dut.u_link_rx.region_tag_q == open_tag_q);
      if (!seen_t0) begin
        assert (dut.u_link_rx.interval_ok_q);
      end else begin
        assert (dut.u_link_rx.interval_ok_q == (since_t0 >= INTERVAL));
        if (since_t0 < INTERVAL) assert (dut.u_link_rx.gap_q == since_t0);
      end
      assert ({dut.u_link_rx.end_s3, dut.u_link_rx.end_s2, dut.u_link_rx.end_s1} == t0_pipe[AVP_D_RX-2:0]);
      for (int stage = 0; stage < AVP_D_RX - 1; stage++) begin
        if (t0_pipe[stage]) assert (dut.u_link_rx.stat_tag_q == t0_tag_pipe[stage*TAG_W+:TAG_W]);
      end
      assert (dut.u_link_rx.cand_valid_s1 == cand_q1);
      assert (dut.u_link_rx.u_regnum.exp_q == dut.u_link_rx.u_regnum.ref_q + 8'd1);
      assert (dut.u_link_rx.u_regnum.hold_q == dut.u_link_rx.u_regnum.ref_q + 8'd2);
      if (dut.u_link_rx.end_s1) begin
        assert ((dut.u_link_rx.u_regnum.pick_q & ~dut.u_link_rx.u_regnum.voted_q) == '0);
        assert ((dut.u_link_rx.u_regnum.pick_q != '0) == (dut.u_link_rx.u_regnum.voted_q != '0));
      end
      assert (dut.u_link_rx.u_regnum.g_option[0].option_q == dut.u_link_rx.u_regnum.option_pick);
      assert (dut.u_link_rx.u_regnum.g_option[1].option_q == dut.u_link_rx.u_regnum.option_pick);
      for (int lane = 0; lane < LANES; lane++) begin
        assert (lane_state[lane*3+:3] <= 3'd5);
        assert (lane_running[lane] == settled);
        assert (lane_pass[lane] == (settled && lane_state[lane*3+:3] <= 3'd1));
        assert (lane_idle[lane] == (lane_state[lane*3+:3] == 3'd2));
        assert (lane_body[lane] == (lane_state[lane*3+:3] == 3'd3));
        assert (lane_delivered[lane] == (lane_state[lane*3+:3] >= 3'd4));
        assert (lane_late[lane*7+:7] <= 7'd120);
        assert (lane_behind[lane*8+:8] == {1'b0, lane_late[lane*7+:7]} + 8'd7);
        if (lane_held_confirmed[lane]) assert (lane_held_once[lane]);
        if (lane_held_once[lane]) assert (stall_q[lane]);

        // Input buffer
        if (settled) begin
          assert (buf_ready[lane] == !buf_skid[lane]);
          assert (buf_arm[lane] == (buf_ready[lane] && buf_valid[lane]));
        end
        if (buf_skid[lane]) assert (buf_valid[lane]);
        if (buf_last[lane]) assert (buf_valid[lane]);
        if (lane_recorded[lane]) begin
          assert (lane_step[lane*8+:8] >= 8'd2 && lane_step[lane*8+:8] <= (lane_aligned[lane] ? 8'd9 : 8'd128));
        end
        if (lane_recorded[lane] && lane_state[lane*3+:3] == 3'd2 && !dut.u_link_rx.end_s1) begin
          assert (lane_confirm[lane*8+:8] == dut.u_link_rx.u_regnum.ref_q + lane_step[lane*8+:8]);
        end
        if (!dut.u_link_rx.end_s1) begin
          if (lane_clean[lane] || dut.u_link_rx.frame_crc_err[lane]) assert (lane_state[lane*3+:3] == 3'd4);
          if (dut.u_link_rx.frame_held[lane]) assert (lane_state[lane*3+:3] == 3'd5);
        end
        if (lane_state[lane*3+:3] >= 3'd3) assert (dut.u_link_rx.region_open_q);

        // Alignment and the window start
        if (settled) assert ((lane_state[lane*3+:3] == 3'd0) == !mask_q[lane]);
        if (lane_aligned[lane]) assert (mask_q[lane]);
        if (lane_frame_exp[lane]) assert (lane_state[lane*3+:3] == 3'd3 && !lane_recorded[lane]);
        if (lane_state[lane*3+:3] >= 3'd3) assert (lane_late[lane*7+:7] == '0);
        assert ((lane_way[lane*4+:4] & (lane_way[lane*4+:4] - 1'b1)) == '0 && lane_way[lane*4+:4] != '0);
        assert (lane_start[lane*9+:9] == {1'b0, dut.u_link_rx.u_regnum.ref_q} - {1'b0, lane_behind[lane*8+:8]});
        assert (lane_wide_start[lane*9+:9] == {1'b0, dut.u_link_rx.u_regnum.ref_q} - 9'd127);

        // Far-behind flags of the open region
        if (!dut.u_link_rx.end_s1) assert (vouch_q[lane] == lane_vouched[lane] && shown_q[lane] == lane_shown[lane]);
        if (dut.u_link_rx.end_s1) assert (!vouch_q[lane] && !shown_q[lane]);
        if (lane_state[lane*3+:3] >= 3'd3) assert (shown_q[lane]);
      end
      if (settled) assert (dut.u_link_rx.u_regnum.mask_q == mask_q);
      if (word_pipe[0]) begin
        assert (dut.u_link_rx.cand_data_s1[watch_lane*DATA_W+:DATA_W] == word_q1);
        assert (dut.u_link_rx.bank_s1 == word_tag_q1[0]);
      end
    end
  end

endmodule
