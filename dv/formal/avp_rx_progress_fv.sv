// Formal harness for receiver progress once every source sends consecutive region numbers
module avp_rx_progress_fv #(
  parameter integer LANES     = 2,
  parameter integer NCH       = 2,
  parameter integer NNE       = 1,
  parameter integer INTERVAL  = 4,
  parameter integer WD_W      = 4,
  parameter integer WATCHDOG  = 12,  // cycles a region may stay open
  parameter integer FRAME_MAX = 1,   // candidates in a frame
  parameter integer STALL     = 1,   // cycles a source may leave tvalid low
  parameter integer BOUND     = 80,  // cycles to a completion without the watchdog
  parameter integer REGNUM_W  = 3,
  parameter integer LATE_W    = 2,   // lateness count, saturating at 2^LATE_W - 2
  parameter integer WORD_W    = 64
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

  // INPUT BUFFERS
  logic [LANES-1:0]        s_tready;
  logic [LANES*WORD_W-1:0] rx_tdata;
  logic [LANES-1:0]        rx_tvalid;
  logic [LANES-1:0]        rx_tlast;
  logic [LANES-1:0]        rx_tready;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_buf
    avp_axis_buf #(
      .WIDTH(WORD_W)
    ) u_in_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (1'b0),
      .in_data  (s_tdata[lane*WORD_W+:WORD_W]),
      .in_last  (s_tlast[lane]),
      .in_valid (s_tvalid[lane]),
      .in_ready (s_tready[lane]),
      .out_data (rx_tdata[lane*WORD_W+:WORD_W]),
      .out_last (rx_tlast[lane]),
      .out_valid(rx_tvalid[lane]),
      .out_ready(rx_tready[lane])
    );
  end

  // RECEIVER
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

  avp_link_rx #(
    .LANES   (LANES),
    .NCH     (NCH),
    .NNE     (NNE),
    .TAG_W   (TAG_W),
    .REGNUM_W(REGNUM_W),
    .INTERVAL(INTERVAL),
    .WD_W    (WD_W)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .rx_tdata      (rx_tdata),
    .rx_tvalid     (rx_tvalid),
    .rx_tlast      (rx_tlast),
    .rx_tready     (rx_tready),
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

  // The receiver keeps the lateness width of its lanes at the default, so
  // the small width is set here. A defparam cannot sit in a generate loop,
  // so the harness takes exactly two lanes.
  defparam dut.g_lane[0].u_lane.LATE_W = LATE_W;
  defparam dut.g_lane[1].u_lane.LATE_W = LATE_W;

  if (LANES != 2) begin : g_lanes_check
    $error("avp_rx_progress_fv sets LATE_W on two lanes only");
  end

  // ENVIRONMENT
  // Reset is held in the first cycle, then released for good. Before the
  // sources turn good they send anything, and the configuration changes only
  // where a commit can take effect. From the cycle after go, every lane is
  // enabled and the watchdog limit is WATCHDOG, so go comes only while that
  // configuration is in force.
  logic             started;
  logic             good;
  logic             cfg_open_q;
  logic [LANES-1:0] mask_q;
  logic [WD_W-1:0]  wd_limit_q;

  initial started = 1'b0;
  initial good = 1'b0;

  always @(posedge clk) begin
    started    <= 1'b1;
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
  // holds each word until it is taken and leaves tvalid low for at most
  // STALL cycles in a row. Whole frame k after go carries the same number on
  // every lane, one more than frame k - 1. The trailer of a frame that was
  // under way at go steps the number to that of whole frame 0. The region control
  // reads only tlast and the number field of a word, so a held word keeps
  // those, and its other bits are free in every cycle.
  logic [LANES*POS_W-1:0]    pos;     // words of the frame sent so far
  logic [LANES*REGNUM_W-1:0] number;  // number of the frame being sent
  logic [LANES*STALL_W-1:0]  idle;    // cycles in a row with tvalid low
  logic [LANES-1:0]          hold_q;
  logic [LANES*REGNUM_W-1:0] field_q;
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
      last_q[lane]                     <= s_tlast[lane];
    end
  end

  always @(*) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (good) begin
        assume (pos[lane*POS_W+:POS_W] <= FRAME_MAX + 1);
        assume (idle[lane*STALL_W+:STALL_W] < STALL || s_tvalid[lane]);
        if (hold_q[lane]) begin
          assume (s_tvalid[lane]);
          assume (s_tdata[lane*WORD_W+AVP_HDR_REGNUM_LSB+:REGNUM_W] == field_q[lane*REGNUM_W+:REGNUM_W]);
          assume (s_tlast[lane] == last_q[lane]);
        end else if (s_tvalid[lane]) begin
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
  // Bit 63 is reserved and ignored by the receiver, so it marks the words
  // sent by a good source. The CRC result of each lane (crc_match) is cut to
  // a free value, and a frame whose header and trailer both come from a good
  // source passes its CRC.
  logic [LANES-1:0] frame_good;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_crc
    wire good_word = rx_tdata[lane*WORD_W+WORD_W-1];

    always @(posedge clk) begin
      if (dut.g_lane[lane].u_lane.header) frame_good[lane] <= good_word;
    end

    always @(*) begin
      assume (s_tdata[lane*WORD_W+WORD_W-1] == good);
      if (dut.g_lane[lane].u_lane.trailer && frame_good[lane] && good_word) assume (dut.g_lane[lane].u_lane.crc_match);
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

  assign progress = rx_t0 && !dut.timeout;

  always @(posedge clk) begin
    if (!good || progress) waiting <= '0;
    else if (waiting <= BOUND) waiting <= waiting + 1'b1;
  end

  always @(*) begin
    if (good) assert (waiting < BOUND);
    cover (good && waiting == BOUND - 1);
  end

endmodule
