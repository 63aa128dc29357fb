// Formal harness for receiver progress once every source streams consecutive region numbers
module avp_rx_progress_fv #(
  parameter integer LANES      = 2,
  parameter integer NCH        = 2,
  parameter integer NNE        = 1,
  parameter integer INTERVAL   = 4,
  parameter integer WD_W       = 5,
  parameter integer WATCHDOG   = 20,  // cycles a region may stay open
  parameter integer FRAME_MAX  = 0,   // candidates in a frame
  parameter integer STALL      = 1,   // cycles a source may leave tvalid low inside a frame
  parameter integer GAPS       = 0,   // 1 lets a source stall between frames too
  parameter integer BOUND      = 45,  // cycles to a completion without the watchdog
  parameter integer REGNUM_W   = 3,
  parameter integer BEHIND_MAX = 2,
  parameter integer LOSS_MAX   = 2,
  parameter integer STRENGTHEN = 1,   // 0 leaves the strengthening out of a cover search
  parameter integer GUIDE      = 0,   // 1 pins go to the state of the watchdog 12 wait
  parameter integer WORD_W     = 64
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [LANES*WORD_W-1:0] s_tdata,
  input logic [LANES-1:0]        s_tvalid,
  input logic [LANES-1:0]        s_tlast,
  input logic [LANES-1:0]        cfg_lane_mask,
  input logic [WD_W-1:0]         cfg_wd_limit,
  input logic                    go,
  input logic [REGNUM_W-1:0]     start_number,  // number of the first whole frame after go
  input logic [LANES*$clog2(FRAME_MAX+2)-1:0] start_pos,  // words of the current frame sent before go
  input logic [LANES-1:0]        frame_end      // the source ends its frame with this candidate
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_frame.vh"
  `include "avp_rec.vh"

  localparam integer TAG_W      = 3;
  localparam integer IDX_W      = AVP_IDX_W;
  localparam integer DATA_W     = AVP_DATA_W;
  localparam integer BIN_W      = AVP_BIN_W;
  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam integer POS_W      = $clog2(FRAME_MAX + 2);
  localparam integer STALL_W    = $clog2(STALL + 2);
  localparam integer WAIT_W     = $clog2(BOUND + 2);
  localparam integer HALF       = 1 << (REGNUM_W - 1);
  localparam integer LATE_MAX   = HALF - BEHIND_MAX;  // lateness saturation

  // Reserved bits of a good word: its frame position and frame number
  localparam integer MARK_BIT = WORD_W - 1;
  localparam integer POS_LSB  = AVP_RSV_LSB;
  localparam integer NUM_LSB  = AVP_RSV_LSB + POS_W;

  if (POS_W + REGNUM_W > AVP_RSV_W - 1) begin : g_reserved_check
    $error("avp_rx_progress_fv needs POS_W + REGNUM_W reserved bits below bit 63");
  end

  // RECEIVER WITH ITS INPUT BUFFERS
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
  logic [LANES*8-1:0]         rx_hist_bin;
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
    .LANES     (LANES),
    .NCH       (NCH),
    .NNE       (NNE),
    .TAG_W     (TAG_W),
    .REGNUM_W  (REGNUM_W),
    .INTERVAL  (INTERVAL),
    .WD_W      (WD_W),
    .BEHIND_MAX(BEHIND_MAX),
    .LOSS_MAX  (LOSS_MAX)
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

  // Words at the receiver, behind the buffers
  wire [LANES*WORD_W-1:0] rx_tdata = dut.rx_tdata;

  if (LANES != 2) begin : g_lanes_check
    $error("avp_rx_progress_fv reads the state of two lanes only");
  end

  // ENVIRONMENT
  // Reset is held in the first cycle, then released for good. Before the
  // sources turn good they send anything, and the configuration changes only
  // where a commit can take effect. From the cycle after go, every lane is
  // enabled and the watchdog limit is WATCHDOG, so go comes only while that
  // configuration is in force.
  logic             started;
  logic             settled;
  logic             good;
  logic             cfg_open_q;
  logic [LANES-1:0] mask_q;
  logic [WD_W-1:0]  wd_limit_q;

  initial started = 1'b0;
  initial settled = 1'b0;
  initial good = 1'b0;

  always @(posedge clk) begin
    started    <= 1'b1;
    settled    <= started;
    good       <= good || (rst_n && go);
    cfg_open_q <= !rx_region_open || rx_t0;
    mask_q     <= cfg_lane_mask;
    wd_limit_q <= cfg_wd_limit;
  end

  always @(*) begin
    assume (rst_n == started);
    if (!cfg_open_q) begin
      assume (cfg_lane_mask == mask_q);
      assume (cfg_wd_limit == wd_limit_q);
    end
    if (good) begin
      assume (cfg_lane_mask == '1);
      assume (cfg_wd_limit == WATCHDOG);
    end
  end

  // SOURCES
  // A good source sends a header, up to FRAME_MAX candidates and a trailer,
  // and holds each word until it is taken. It streams, so it offers the next
  // header in the cycle after a trailer is accepted, and inside a frame it
  // leaves tvalid low for at most STALL cycles in a row (GAPS 1 allows that
  // between frames too). Whole frame k after go carries the same number on
  // every lane, one more than frame k - 1. The trailer of a frame that was
  // under way at go steps the number to that of whole frame 0. Bit 63 marks
  // a word sent after go, and the reserved bits below it carry the word's
  // frame position and frame number for the strengthening. The receiver
  // reads only tlast and the number field for its control, and the other
  // bits of a word are free.
  logic [LANES*POS_W-1:0]    pos;     // words of the frame sent so far
  logic [LANES*REGNUM_W-1:0] number;  // number of the frame being sent
  logic [LANES*STALL_W-1:0]  idle;    // cycles in a row with tvalid low
  logic [LANES-1:0]          hold_q;
  logic [LANES*REGNUM_W-1:0] field_q;
  logic [LANES*6-1:0]        reserved_q;
  logic [LANES-1:0]          last_q;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!good) begin
        pos[lane*POS_W+:POS_W]          <= start_pos[lane*POS_W+:POS_W];
        number[lane*REGNUM_W+:REGNUM_W] <= start_number - (start_pos[lane*POS_W+:POS_W] != '0);
        idle[lane*STALL_W+:STALL_W]     <= '0;
        hold_q[lane]                    <= 1'b0;
      end else begin
        hold_q[lane] <= s_tvalid[lane] && !s_tready[lane];
        if (s_tvalid[lane] && s_tready[lane]) begin
          if (s_tlast[lane]) begin
            pos[lane*POS_W+:POS_W]          <= '0;
            number[lane*REGNUM_W+:REGNUM_W] <= number[lane*REGNUM_W+:REGNUM_W] + 1'b1;
          end else begin
            pos[lane*POS_W+:POS_W] <= pos[lane*POS_W+:POS_W] + 1'b1;
          end
        end
        idle[lane*STALL_W+:STALL_W] <= s_tvalid[lane] ? '0 : idle[lane*STALL_W+:STALL_W] + 1'b1;
      end
      field_q[lane*REGNUM_W+:REGNUM_W] <= s_tdata[lane*WORD_W+AVP_HDR_REGNUM_LSB+:REGNUM_W];
      reserved_q[lane*6+:6]            <= s_tdata[lane*WORD_W+AVP_RSV_LSB+:6];
      last_q[lane]                     <= s_tlast[lane];
    end
  end

  always @(*) begin
    for (int lane = 0; lane < LANES; lane++) begin
      assume (s_tdata[lane*WORD_W+MARK_BIT] == good);
      if (good) begin
        assume (pos[lane*POS_W+:POS_W] <= FRAME_MAX + 1);
        assume (idle[lane*STALL_W+:STALL_W] < STALL || s_tvalid[lane]);
        if (!GAPS && pos[lane*POS_W+:POS_W] == '0) assume (s_tvalid[lane]);
        if (hold_q[lane]) begin
          assume (s_tvalid[lane]);
          assume (s_tdata[lane*WORD_W+AVP_HDR_REGNUM_LSB+:REGNUM_W] == field_q[lane*REGNUM_W+:REGNUM_W]);
          assume (s_tdata[lane*WORD_W+AVP_RSV_LSB+:6] == reserved_q[lane*6+:6]);
          assume (s_tlast[lane] == last_q[lane]);
        end else if (s_tvalid[lane]) begin
          assume (s_tdata[lane*WORD_W+POS_LSB+:POS_W] == pos[lane*POS_W+:POS_W]);
          assume (s_tdata[lane*WORD_W+NUM_LSB+:REGNUM_W] == number[lane*REGNUM_W+:REGNUM_W]);
          if (pos[lane*POS_W+:POS_W] == '0) begin
            assume (!s_tlast[lane]);
            assume (s_tdata[lane*WORD_W+AVP_HDR_REGNUM_LSB+:REGNUM_W] == number[lane*REGNUM_W+:REGNUM_W]);
          end else begin
            assume (s_tlast[lane] == (pos[lane*POS_W+:POS_W] == FRAME_MAX + 1 || frame_end[lane]));
          end
        end
      end
    end
  end

  // CRC
  // The CRC result of each lane (crc_match) is cut to a free value, and a
  // frame whose header and trailer are both marked passes its CRC.
  logic [LANES-1:0] frame_good;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_crc
    wire good_word = rx_tdata[lane*WORD_W+MARK_BIT];

    always @(posedge clk) begin
      if (dut.u_link_rx.g_lane[lane].u_lane.header) frame_good[lane] <= good_word;
    end

    always @(*) begin
      if (dut.u_link_rx.g_lane[lane].u_lane.trailer && frame_good[lane] && good_word) assume (dut.u_link_rx.g_lane[lane].u_lane.crc_match);
    end
  end

  // PROGRESS
  // A completion that is not a watchdog close is progress. Counting from
  // the first cycle with good sources, the first one must come within
  // BOUND - 1 cycles, which is BOUND cycles after go, and each later one
  // within BOUND cycles of the one before.
  logic              progress;
  logic [WAIT_W-1:0] waiting;  // cycles without progress

  initial waiting = '0;

  assign progress = rx_t0 && !dut.u_link_rx.timeout;

  always @(posedge clk) begin
    if (!good || progress) waiting <= '0;
    else if (waiting <= BOUND) waiting <= waiting + 1'b1;
  end

  always @(*) begin
    if (good) assert (waiting < BOUND);
    cover (good && waiting == BOUND - 1);
  end

  // ALIGNMENT AND WINDOWS
  // A lane becomes aligned when it delivers a CRC-clean trailer of a frame
  // whose header it took with R valid at d = 0, and every cycle outside the
  // mask leaves it unaligned. Every lane judges with the behind window
  // -BEHIND_MAX - m <= d <= -1. The loss window is 1 <= d <= LOSS_MAX on an
  // aligned lane and every positive d on an unaligned one, which at three-bit
  // numbers is 1 <= d <= 3. An unaligned lane decides a header below its
  // behind window with the other lanes (FAR BEHIND HEADERS). R is invalid for
  // the words taken under a new mask that leaves no aligned lane in the mask,
  // and from the cycle after the change on.
  logic [LANES-1:0]          taken_exp;  // frame in flight taken with R valid at d = 0
  logic [LANES-1:0]          aligned;
  logic [LANES-1:0]          in_behind;
  logic [LANES-1:0]          in_loss;
  logic [LANES-1:0]          far;        // far-behind header at the head
  logic [LANES-1:0]          far_hold;
  logic [LANES-1:0]          taken_q;
  logic [LANES-1:0]          loss_q;
  logic [LANES*REGNUM_W-1:0] distance_q;
  logic                      ref_valid;
  logic                      mask_drop;  // new mask without an aligned lane
  logic                      drop_q;
  logic [LANES-1:0]          entered;    // lane entered the mask beside an aligned lane
  logic [LANES-1:0]          take;       // header or one-word frame taken
  logic [LANES-1:0]          take_exp;
  logic [LANES-1:0]          discard;    // header judged behind
  logic [LANES-1:0]          hold;
  logic [LANES-1:0]          defer;
  logic [LANES-1:0]          deferral;   // the lane's own deferral, which the flags record

  initial aligned = '0;
  initial taken_q = '0;
  initial drop_q = 1'b0;
  initial entered = '0;

  assign ref_valid = dut.u_link_rx.ref_valid;
  assign mask_drop = started && cfg_lane_mask != mask_q && (cfg_lane_mask & aligned) == '0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_align
    wire                    header    = dut.u_link_rx.g_lane[lane].u_lane.header;
    wire                    single    = dut.u_link_rx.g_lane[lane].u_lane.single_word;
    wire                    trailer   = dut.u_link_rx.g_lane[lane].u_lane.trailer;
    wire                    crc_ok    = dut.u_link_rx.g_lane[lane].u_lane.crc_match;
    wire                    in_idle   = dut.u_link_rx.g_lane[lane].u_lane.in_idle;
    wire                    confirmed = dut.u_link_rx.g_lane[lane].u_lane.held_confirmed_q;
    wire                    recorded  = dut.u_link_rx.g_lane[lane].u_lane.record_valid_q;
    wire [REGNUM_W-1:0]     step      = dut.u_link_rx.g_lane[lane].u_lane.record_step_q;
    wire [6:0]              late      = dut.u_link_rx.g_lane[lane].u_lane.late_q;
    wire [REGNUM_W-1:0]     number    = dut.u_link_rx.g_lane[lane].u_lane.number;
    wire [REGNUM_W-1:0]     d         = number - dut.u_link_rx.g_lane[lane].u_lane.ln_exp_num;
    wire signed [REGNUM_W:0] signed_d = $signed({d[REGNUM_W-1], d});
    wire [8:0]              reach     = {2'b00, late} + 9'(BEHIND_MAX);  // BEHIND_MAX + m

    assign in_behind[lane] = signed_d < 0 && signed_d >= -$signed(reach);
    assign in_loss[lane]   = signed_d > 0 && (!aligned[lane] || signed_d <= LOSS_MAX);
    assign far[lane]       = ref_valid && in_idle && !aligned[lane] && signed_d < -$signed(reach);
    assign far_hold[lane]  = hold[lane] && !aligned[lane] && signed_d > LOSS_MAX &&
                             (dut.u_link_rx.g_lane[lane].u_lane.confirm || confirmed);
    assign take[lane]      = header || single;
    assign take_exp[lane]  = take[lane] && ref_valid && d == '0;
    assign discard[lane]   = dut.u_link_rx.g_lane[lane].u_lane.stale_header ||
                             dut.u_link_rx.g_lane[lane].u_lane.stale_single;
    assign hold[lane]      = dut.u_link_rx.g_lane[lane].u_lane.hold;
    assign deferral[lane]  = dut.u_link_rx.g_lane[lane].u_lane.defer;

    always @(posedge clk) begin
      if (header) taken_exp[lane] <= ref_valid && d == '0;
      aligned[lane] <= rst_n && cfg_lane_mask[lane] && (aligned[lane] || (trailer && crc_ok && taken_exp[lane]));
      taken_q[lane] <= rst_n && (header || single);
      loss_q[lane]  <= ref_valid && in_loss[lane];
      distance_q[lane*REGNUM_W+:REGNUM_W] <= d;
      entered[lane] <= entered[lane] || (settled && cfg_lane_mask[lane] && !mask_q[lane] &&
                                         (aligned & ~(LANES'(1) << lane)) != '0);
    end

    // Aligned state, judgement windows and the recorded distance
    always @(*) begin
      if (rst_n) begin
        assert (dut.u_link_rx.g_lane[lane].u_lane.aligned_q == aligned[lane]);
        if (in_idle && ref_valid) begin
          if (!far[lane]) assert (discard[lane] == in_behind[lane]);
          if (confirmed) assert (dut.u_link_rx.g_lane[lane].u_lane.ahead == in_loss[lane]);
        end
        if (taken_q[lane]) begin
          assert (recorded == loss_q[lane]);
          if (loss_q[lane]) assert (step == distance_q[lane*REGNUM_W+:REGNUM_W] + 1'b1);
        end
      end
    end
  end

  // FAR BEHIND HEADERS
  // A far-behind header is judged by what the lanes of the mask did since the
  // previous T0, up to two cycles before. A take, hold, discard or deferral
  // in a T0 cycle belongs to the closed region. The decision is checked while
  // the lane mask is the one of two cycles before.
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
  logic [LANES-1:0] deferred;    // the header at the head was deferred
  logic [LANES-1:0] held;        // the header at the head was held
  logic [LANES-1:0] again_one;   // deferred header judged again one ahead of E
  logic             close_q;

  initial vouch_q = '0;
  initial shown_q = '0;
  initial exp_q = '0;
  initial vouch_pipe = '0;
  initial shown_pipe = '0;
  initial all_defer_pipe = '0;
  initial close_q = 1'b0;

  assign steady = started && cfg_lane_mask == mask_q && mask_q == mask_q2;
  assign defer  = far & ~{LANES{vouch_pipe[1] || shown_pipe[1]}};
  assign vouch  = vouch_q | take_exp | discard;
  assign shown  = shown_q | take | hold | deferral;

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

  for (genvar lane = 0; lane < LANES; lane++) begin : g_far
    wire                last = dut.rx_tlast[lane];
    wire                ready = dut.rx_tready[lane];
    wire [6:0]          late = dut.u_link_rx.g_lane[lane].u_lane.late_q;
    wire [REGNUM_W-1:0] d = dut.u_link_rx.g_lane[lane].u_lane.number - dut.u_link_rx.g_lane[lane].u_lane.ln_exp_num;
    wire                in_idle = dut.u_link_rx.g_lane[lane].u_lane.in_idle;
    logic               defer_q;
    logic               deferred_q;
    logic               held_q;      // the header at the head was held
    logic [6:0]         late_q;

    initial defer_q = 1'b0;
    initial deferred_q = 1'b0;
    initial held_q = 1'b0;

    assign deferred[lane] = deferred_q;
    assign held[lane]     = held_q;
    assign again_one[lane] = deferred_q && !held_q && in_idle && ref_valid && d == 1;

    always @(posedge clk) begin
      defer_q <= rst_n && steady && defer[lane];
      late_q  <= late;
      if (!rst_n || (dut.rx_tvalid[lane] && ready)) begin
        deferred_q <= 1'b0;
        held_q     <= 1'b0;
      end else begin
        if (steady && defer[lane]) deferred_q <= 1'b1;
        if (hold[lane]) held_q <= 1'b1;
      end
    end

    // Decision two cycles after the events
    always @(*) begin
      if (rst_n) begin
        if (far[lane]) assert (!hold[lane]);
        if (far[lane] && steady) begin
          assert (discard[lane] == vouch_pipe[1]);
          assert (take[lane] == (!vouch_pipe[1] && shown_pipe[1] && (!last || dut.u_link_rx.interval_ok_q)));
        end
        if (far[lane] && steady) assert (deferral[lane] == defer[lane]);
        if (defer[lane] && steady) begin
          assert (!ready);
          if (rx_t0) assert (dut.u_link_rx.timeout);
        end
        if (defer_q) begin
          assert (late == late_q + 7'(close_q && late_q != LATE_MAX));
          assert (!dut.u_link_rx.g_lane[lane].u_lane.record_valid_q);
        end

        // A deferral is the first judgement of a header that was not held
        if (deferred_q && !held_q) assert (!hold[lane]);
        if (again_one[lane]) begin
          assert (take[lane] || (last && !dut.u_link_rx.interval_ok_q));
        end

        // Every lane of the mask deferred two cycles before, and none vouched
        if (all_defer_pipe[1] && steady && far[lane]) assert (take[lane] || (last && !dut.u_link_rx.interval_ok_q));

        if (STRENGTHEN && deferred_q) assert (dut.u_link_rx.g_lane[lane].u_lane.deferred_q);
        if (STRENGTHEN) assert (held_q == dut.u_link_rx.g_lane[lane].u_lane.held_once_q);
      end
    end
  end

  always @(*) begin
    if (rst_n && rx_open) assert (((take | hold) & cfg_lane_mask) != '0);
  end

  always @(posedge clk) begin
    drop_q <= rst_n && mask_drop;
  end

  // R dropped by a mask change, and the far-behind cases reached
  always @(*) begin
    if (rst_n && mask_drop) assert (!ref_valid && !dut.u_link_rx.settled_valid);
    if (rst_n && drop_q) assert (!dut.u_link_rx.u_regnum.ref_valid_q);
    if (!GUIDE) begin
      cover (|(far & discard));
      cover (|(far & discard) && exp_q == '0);
      cover (far == '1 && take == '1);
      cover (|defer && !rx_region_open);
      cover (|(again_one & take));
      cover (entered[1] && aligned[0] && far[1] && take[1]);
      cover (|far_hold);
      cover (mask_drop && dut.u_link_rx.u_regnum.ref_valid_q);
    end
  end

  // INDUCTION STRENGTHENING
  // Receiver registers against each other, the input buffers against the
  // words their sources sent, and the harness registers against the
  // assumptions that set them.
  logic [LANES*3-1:0] lane_state;
  logic [LANES-1:0]   lane_running;
  logic [LANES-1:0]   lane_pass;
  logic [LANES-1:0]   lane_idle;
  logic [LANES-1:0]   lane_body;
  logic [LANES-1:0]   lane_delivered;
  logic [LANES-1:0]   lane_held_once;
  logic [LANES*7-1:0] lane_late;
  logic [LANES*REGNUM_W-1:0] lane_behind;
  logic [LANES-1:0]   lane_clean;
  logic [LANES-1:0]   lane_held_confirmed;
  logic [LANES-1:0]   lane_recorded;
  logic [LANES*REGNUM_W-1:0] lane_step;
  logic [LANES*REGNUM_W-1:0] lane_confirm;
  logic [LANES-1:0]   buf_valid;
  logic [LANES-1:0]   buf_skid;
  logic [LANES-1:0]   buf_ready;
  logic [LANES-1:0]   buf_arm;
  logic [LANES-1:0]   buf_last;
  logic [LANES*WORD_W-1:0] buf_head;
  logic [LANES*(WORD_W+1)-1:0] buf_next;
  logic [LANES-1:0]   lane_aligned;
  logic [LANES-1:0]   lane_frame_exp;
  logic [LANES*4-1:0] lane_way;
  logic [LANES*(REGNUM_W+1)-1:0] lane_start;
  logic [LANES*(REGNUM_W+1)-1:0] lane_wide_start;
  logic [LANES-1:0]   lane_vouched;
  logic [LANES-1:0]   lane_shown;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_state
    assign lane_state[lane*3+:3] = dut.u_link_rx.g_lane[lane].u_lane.state_q;
    assign lane_running[lane]    = dut.u_link_rx.g_lane[lane].u_lane.running_q;
    assign lane_pass[lane]       = dut.u_link_rx.g_lane[lane].u_lane.pass_q;
    assign lane_idle[lane]       = dut.u_link_rx.g_lane[lane].u_lane.idle_q;
    assign lane_body[lane]       = dut.u_link_rx.g_lane[lane].u_lane.body_q;
    assign lane_delivered[lane]  = dut.u_link_rx.g_lane[lane].u_lane.delivered_q;
    assign lane_held_once[lane]  = dut.u_link_rx.g_lane[lane].u_lane.held_once_q;
    assign lane_late[lane*7+:7]  = dut.u_link_rx.g_lane[lane].u_lane.late_q;
    assign lane_behind[lane*REGNUM_W+:REGNUM_W] = dut.u_link_rx.g_lane[lane].u_lane.behind_q;
    assign lane_clean[lane]      = dut.u_link_rx.g_lane[lane].u_lane.clean_q;
    assign lane_held_confirmed[lane] = dut.u_link_rx.g_lane[lane].u_lane.held_confirmed_q;
    assign lane_recorded[lane]   = dut.u_link_rx.g_lane[lane].u_lane.record_valid_q;
    assign lane_step[lane*REGNUM_W+:REGNUM_W] = dut.u_link_rx.g_lane[lane].u_lane.record_step_q;
    assign lane_confirm[lane*REGNUM_W+:REGNUM_W] = dut.u_link_rx.g_lane[lane].u_lane.confirm_q;
    assign buf_valid[lane]       = dut.g_in_buf[lane].u_in_buf.out_valid;
    assign buf_skid[lane]        = dut.g_in_buf[lane].u_in_buf.skid_v;
    assign buf_ready[lane]       = dut.g_in_buf[lane].u_in_buf.in_ready;
    assign buf_arm[lane]         = dut.g_in_buf[lane].u_in_buf.skid_arm;
    assign buf_last[lane]        = dut.g_in_buf[lane].u_in_buf.out_last;
    assign lane_aligned[lane]    = dut.u_link_rx.g_lane[lane].u_lane.aligned_q;
    assign lane_frame_exp[lane]  = dut.u_link_rx.g_lane[lane].u_lane.frame_exp_q;
    assign lane_way[lane*4+:4]   = dut.u_link_rx.g_lane[lane].u_lane.behind_way_q;
    assign lane_start[lane*(REGNUM_W+1)+:REGNUM_W+1] = dut.u_link_rx.g_lane[lane].u_lane.settled_start_q;
    assign lane_wide_start[lane*(REGNUM_W+1)+:REGNUM_W+1] = dut.u_link_rx.g_lane[lane].u_lane.settled_wide_q;
    assign lane_vouched[lane]    = dut.u_link_rx.g_lane[lane].u_lane.ln_vouched;
    assign lane_shown[lane]      = dut.u_link_rx.g_lane[lane].u_lane.ln_shown;

    always @(*) begin
      if (STRENGTHEN && rst_n) begin
        assert (dut.u_link_rx.g_interval[lane].lane_ok_q == dut.u_link_rx.interval_ok_q);
        if (!dut.u_link_rx.end_s1 && mask_q == mask_q2) begin
          assert (dut.u_link_rx.g_far[lane].any_vouched_q == vouch_pipe[1]);
          if (mask_q != '0) assert (dut.u_link_rx.g_far[lane].all_shown_q == shown_pipe[1]);
        end
      end
    end

    // The buffers also carry a copy of the CRC field above each word
    assign buf_head[lane*WORD_W+:WORD_W] = dut.g_in_buf[lane].u_in_buf.head_q[WORD_W-1:0];
    assign buf_next[lane*(WORD_W+1)+:WORD_W+1] = {dut.g_in_buf[lane].u_in_buf.skid_q[WORD_W+AVP_CRC_W],
                                                  dut.g_in_buf[lane].u_in_buf.skid_q[WORD_W-1:0]};
  end

  // A marked word is one the source could send: its position is in range,
  // a header carries its number, and tlast ends the frame.
  function automatic logic word_ok(input logic [WORD_W-1:0] word, input logic last);
    logic [POS_W-1:0] at;
    at = word[POS_LSB+:POS_W];
    word_ok = at <= FRAME_MAX + 1 && (at != 0 || (!last && word[AVP_HDR_REGNUM_LSB+:REGNUM_W] == word[NUM_LSB+:REGNUM_W]))
      && (at == 0 || at != FRAME_MAX + 1 || last);
  endfunction

  // Position and frame number of the source after it sent a marked word
  function automatic logic word_after(input logic [WORD_W-1:0] word, input logic last,
                                      input logic [POS_W-1:0] at, input logic [REGNUM_W-1:0] num);
    word_after = last ? (at == 0 && num == word[NUM_LSB+:REGNUM_W] + 1'b1) :
      (at == word[POS_LSB+:POS_W] + 1'b1 && num == word[NUM_LSB+:REGNUM_W]);
  endfunction

  always @(*) begin
    if (STRENGTHEN && rst_n) begin
      assert (dut.u_link_rx.u_regnum.exp_q == dut.u_link_rx.u_regnum.ref_q + 1'b1);
      assert (dut.u_link_rx.u_regnum.hold_q == dut.u_link_rx.u_regnum.ref_q + 2'd2);
      assert (dut.u_link_rx.u_regnum.g_option[0].option_q == dut.u_link_rx.u_regnum.option_pick);
      assert (dut.u_link_rx.u_regnum.g_option[1].option_q == dut.u_link_rx.u_regnum.option_pick);
      if (dut.u_link_rx.end_s1) begin
        assert (!dut.u_link_rx.region_open_q && !dut.u_link_rx.interval_ok_q && dut.u_link_rx.gap_q == 1);
        assert ((dut.u_link_rx.u_regnum.pick_q & ~dut.u_link_rx.u_regnum.voted_q) == '0);
        assert ((dut.u_link_rx.u_regnum.pick_q != '0) == (dut.u_link_rx.u_regnum.voted_q != '0));
      end
      if (dut.u_link_rx.interval_ok_q) assert (dut.u_link_rx.gap_q == 0 || dut.u_link_rx.gap_q == INTERVAL);
      else assert (dut.u_link_rx.gap_q >= 1 && dut.u_link_rx.gap_q < INTERVAL);
      if (dut.u_link_rx.region_open_q) begin
        assert (dut.u_link_rx.wd_limit_q != '0 && dut.u_link_rx.wd_count_q != '0);
        assert (dut.u_link_rx.wd_hit_q == ({1'b0, dut.u_link_rx.wd_count_q} + 1'b1 >= {1'b0, dut.u_link_rx.wd_limit_q}));
        assert (dut.u_link_rx.wd_count_q <= dut.u_link_rx.wd_limit_q + INTERVAL);
        assert (!cfg_open_q);
        assert (dut.u_link_rx.wd_limit_q == ((wd_limit_q == '0) ? 1 : wd_limit_q));
      end

      for (int lane = 0; lane < LANES; lane++) begin
        assert (lane_state[lane*3+:3] <= 3'd5);
        assert (lane_running[lane] == settled);
        assert (lane_pass[lane] == (settled && lane_state[lane*3+:3] <= 3'd1));
        assert (lane_idle[lane] == (lane_state[lane*3+:3] == 3'd2));
        assert (lane_body[lane] == (lane_state[lane*3+:3] == 3'd3));
        assert (lane_delivered[lane] == (lane_state[lane*3+:3] >= 3'd4));
        assert (lane_late[lane*7+:7] <= LATE_MAX);
        assert (lane_behind[lane*REGNUM_W+:REGNUM_W] == REGNUM_W'(lane_late[lane*7+:7] + BEHIND_MAX - 1));
        if (lane_held_confirmed[lane]) assert (lane_held_once[lane]);
        if (lane_held_once[lane]) assert (buf_valid[lane]);
        if (lane_recorded[lane]) begin
          assert (lane_step[lane*REGNUM_W+:REGNUM_W] >= 2);
          assert ({1'b0, lane_step[lane*REGNUM_W+:REGNUM_W]} <= (lane_aligned[lane] ? LOSS_MAX + 1 : HALF));
          if (lane_state[lane*3+:3] == 3'd2 && !dut.u_link_rx.end_s1) begin
            assert (lane_confirm[lane*REGNUM_W+:REGNUM_W] == dut.u_link_rx.u_regnum.ref_q + lane_step[lane*REGNUM_W+:REGNUM_W]);
          end
        end
        if (!dut.u_link_rx.end_s1) begin
          if (lane_clean[lane] || dut.u_link_rx.frame_crc_err[lane]) assert (lane_state[lane*3+:3] == 3'd4);
          if (dut.u_link_rx.frame_held[lane]) assert (lane_state[lane*3+:3] == 3'd5);
        end
        if (lane_state[lane*3+:3] >= 3'd3) assert (dut.u_link_rx.region_open_q);
        if (lane_state[lane*3+:3] == 3'd5) assert (buf_valid[lane] && lane_held_once[lane]);

        // Alignment and the window start
        if (settled) assert ((lane_state[lane*3+:3] == 3'd0) == !mask_q[lane]);
        if (lane_aligned[lane]) assert (mask_q[lane]);
        if (lane_frame_exp[lane]) assert (lane_state[lane*3+:3] == 3'd3 && !lane_recorded[lane]);
        if (lane_state[lane*3+:3] >= 3'd3) assert (lane_late[lane*7+:7] == '0);
        if (lane_state[lane*3+:3] == 3'd3) assert (lane_frame_exp[lane] == taken_exp[lane]);
        assert ((lane_way[lane*4+:4] & (lane_way[lane*4+:4] - 1'b1)) == '0 && lane_way[lane*4+:4] != '0);
        assert (lane_start[lane*(REGNUM_W+1)+:REGNUM_W+1] == {1'b0, dut.u_link_rx.u_regnum.ref_q} -
                {1'b0, lane_behind[lane*REGNUM_W+:REGNUM_W]});
        assert (lane_wide_start[lane*(REGNUM_W+1)+:REGNUM_W+1] == {1'b0, dut.u_link_rx.u_regnum.ref_q} -
                {1'b0, REGNUM_W'(HALF - 1)});

        // Far-behind flags of the open region
        if (!dut.u_link_rx.end_s1) assert (vouch_q[lane] == lane_vouched[lane] && shown_q[lane] == lane_shown[lane]);
        if (dut.u_link_rx.end_s1) assert (!vouch_q[lane] && !shown_q[lane]);
        if (lane_state[lane*3+:3] >= 3'd3) assert (shown_q[lane]);

        // Input buffer
        if (settled) begin
          assert (buf_ready[lane] == !buf_skid[lane]);
          assert (buf_arm[lane] == (buf_ready[lane] && buf_valid[lane]));
        end
        if (buf_skid[lane]) assert (buf_valid[lane]);
        if (buf_last[lane]) assert (buf_valid[lane]);

        // Source
        if (good) begin
          assert (pos[lane*POS_W+:POS_W] <= FRAME_MAX + 1);
          assert (idle[lane*STALL_W+:STALL_W] <= STALL);
          if (hold_q[lane]) begin
            assert (reserved_q[lane*6+5] && reserved_q[lane*6+:POS_W] == pos[lane*POS_W+:POS_W]);
            assert (reserved_q[lane*6+POS_W+:REGNUM_W] == number[lane*REGNUM_W+:REGNUM_W]);
            if (pos[lane*POS_W+:POS_W] == '0) begin
              assert (!last_q[lane] && field_q[lane*REGNUM_W+:REGNUM_W] == number[lane*REGNUM_W+:REGNUM_W]);
            end else if (pos[lane*POS_W+:POS_W] == FRAME_MAX + 1) begin
              assert (last_q[lane]);
            end
          end
        end else begin
          assert (!buf_head[lane*WORD_W+MARK_BIT] || !buf_valid[lane]);
          assert (!buf_next[lane*(WORD_W+1)+MARK_BIT] || !buf_skid[lane]);
        end

        // Marked words in the buffer are the last words their source sent
        if (buf_valid[lane] && buf_head[lane*WORD_W+MARK_BIT]) begin
          assert (word_ok(buf_head[lane*WORD_W+:WORD_W], buf_last[lane]));
          if (!buf_skid[lane]) begin
            assert (word_after(buf_head[lane*WORD_W+:WORD_W], buf_last[lane], pos[lane*POS_W+:POS_W],
                               number[lane*REGNUM_W+:REGNUM_W]));
          end
        end
        if (buf_skid[lane] && buf_next[lane*(WORD_W+1)+MARK_BIT]) begin
          assert (word_ok(buf_next[lane*(WORD_W+1)+:WORD_W], buf_next[lane*(WORD_W+1)+WORD_W]));
          assert (word_after(buf_next[lane*(WORD_W+1)+:WORD_W], buf_next[lane*(WORD_W+1)+WORD_W],
                             pos[lane*POS_W+:POS_W], number[lane*REGNUM_W+:REGNUM_W]));
          if (buf_head[lane*WORD_W+MARK_BIT]) begin
            assert (word_after(buf_head[lane*WORD_W+:WORD_W], buf_last[lane],
                               buf_next[lane*(WORD_W+1)+POS_LSB+:POS_W], buf_next[lane*(WORD_W+1)+NUM_LSB+:REGNUM_W]));
          end
        end
      end
    end
    if (STRENGTHEN && settled) assert (dut.u_link_rx.u_regnum.mask_q == mask_q);
    if (!good) assert (waiting == '0);
  end

  // Window start of every option in the cycle after T0
  for (genvar lane = 0; lane < LANES; lane++) begin : g_option_start
    for (genvar option = 0; option <= LANES; option++) begin : g_option
      localparam integer SW = REGNUM_W + 1;
      wire [3:0] way = dut.u_link_rx.g_lane[lane].u_lane.behind_way_q;
      wire [SW-1:0] start =
        ({SW{way[0]}} & dut.u_link_rx.g_lane[lane].u_lane.start_keep_q[option*SW+:SW]) |
        ({SW{way[1]}} & dut.u_link_rx.g_lane[lane].u_lane.start_late_q[option*SW+:SW]) |
        ({SW{way[2]}} & dut.u_link_rx.g_lane[lane].u_lane.start_base_q[option*SW+:SW]) |
        ({SW{way[3]}} & dut.u_link_rx.g_lane[lane].u_lane.start_one_q[option*SW+:SW]);
      wire [REGNUM_W-1:0] option_ref = dut.u_link_rx.u_regnum.option_items_q[option*3*REGNUM_W+:REGNUM_W];

      always @(*) begin
        if (STRENGTHEN && rst_n && dut.u_link_rx.end_s1) begin
          assert (start == {1'b0, option_ref} - {1'b0, lane_behind[lane*REGNUM_W+:REGNUM_W]});
          assert (dut.u_link_rx.g_lane[lane].u_lane.start_wide_q[option*SW+:SW] == {1'b0, option_ref} - {1'b0, REGNUM_W'(HALF - 1)});
          assert (dut.u_link_rx.u_regnum.option_items_q[option*3*REGNUM_W+REGNUM_W+:REGNUM_W] == option_ref + 1'b1);
        end
      end
    end
  end

  // COVER GUIDE
  // The cover of the wait at WATCHDOG 12 takes go only in the state that the
  // induction counterexample at BOUND 48 has there, because the search without
  // it had not passed step 55 after 17 minutes. Lane 1 is inside a frame from
  // before go with number 2 and the region opened one cycle before go. Both
  // sources offer a header from before go, 3 on lane 0 and 6 on lane 1.
  if (GUIDE) begin : g_guide
    logic opened;  // region opened in the cycle before

    always @(posedge clk) opened <= rx_open;

    always @(*) begin
      if (!good && go) begin
        assume (rst_n && cfg_lane_mask == '1 && cfg_wd_limit == WATCHDOG);
        assume (dut.u_link_rx.u_regnum.ref_valid_q && dut.u_link_rx.u_regnum.ref_q == 6 && rx_region_open && opened);
        assume (dut.u_link_rx.g_lane[0].u_lane.state_q == 3'd2 && dut.u_link_rx.g_lane[0].u_lane.late_q == LATE_MAX);
        assume (dut.u_link_rx.g_lane[1].u_lane.state_q == 3'd3 && dut.u_link_rx.g_lane[1].u_lane.ln_hdr_num == 2);
        assume (!buf_valid[0] && buf_last[1] && !buf_skid[1]);
        assume (s_tvalid == '1 && s_tlast == '0);
        assume (s_tdata[AVP_HDR_REGNUM_LSB+:REGNUM_W] == 3);
        assume (s_tdata[WORD_W+AVP_HDR_REGNUM_LSB+:REGNUM_W] == 6);
      end
    end
  end

endmodule
