// Formal harness for the per-entry ownership of the alpha delay buffer
module avp_alpha_dly_fv #(
  parameter integer FULL     = 0,  // groups, pairs, delay and interval of the design
  parameter integer LANES    = 1,
  parameter integer ALPHA_W  = 2,
  parameter integer DATA_W   = 2,
  parameter integer IDX_W    = 1
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     start,
  input logic [LANES*ALPHA_W-1:0] al_alpha,
  input logic [LANES-1:0]         al_incone,
  input logic [LANES*2-1:0]       bc_slot_kind,
  input logic [LANES*DATA_W-1:0]  bc_slot_word,
  input logic [LANES*IDX_W-1:0]   bc_slot_idx
);

  `include "avp_params.vh"
  `include "avp_sched.vh"

  localparam integer GROUPS   = FULL ? AVP_GROUPS : 2;
  localparam integer PAIRS    = FULL ? AVP_ROWS / 2 : 2;
  localparam integer PITCH    = FULL ? AVP_BEATS : 3;
  localparam integer DELAY    = FULL ? AVP_SCH_ADLY : 8;
  localparam integer INTERVAL = FULL ? AVP_INTERVAL : 6;
  localparam integer TAG_W    = 3;
  localparam integer GROUP_W  = $clog2(GROUPS);
  localparam integer PAIR_W   = $clog2(PAIRS);
  localparam integer ENTRIES  = 2 * GROUPS * PAIRS;
  localparam integer SPAN     = (GROUPS - 1) * PITCH + PAIRS;  // cycles from the first to the last pair
  localparam integer REGIONS  = 3;                              // regions that can hold entries at once
  localparam integer NONE     = 8'hFF;

  logic               al_v;
  logic [TAG_W-1:0]   al_tag;
  logic [GROUP_W-1:0] al_group;
  logic [PAIR_W-1:0]  al_pair;
  logic               sq_walpha_v;
  logic [TAG_W-1:0]   sq_walpha_tag;
  logic               ad_v;
  logic [TAG_W-1:0]   ad_tag;

  avp_alpha_dly #(
    .LANES  (LANES),
    .TAG_W  (TAG_W),
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W),
    .PAIRS  (PAIRS),
    .PAIR_W (PAIR_W),
    .PITCH  (PITCH),
    .ALPHA_W(ALPHA_W),
    .KIND_W (2),
    .DATA_W (DATA_W),
    .IDX_W  (IDX_W),
    .DELAY  (DELAY),
    .INTERVAL(INTERVAL)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .ad_test_en   (1'b0),
    .al_v         (al_v),
    .al_tag       (al_tag),
    .al_group     (al_group),
    .al_pair      (al_pair),
    .al_alpha     (al_alpha),
    .al_incone    (al_incone),
    .bc_slot_v    (al_v),
    .bc_slot_tag  (al_tag),
    .bc_slot_kind (bc_slot_kind),
    .bc_slot_word (bc_slot_word),
    .bc_slot_idx  (bc_slot_idx),
    .sq_walpha_v  (sq_walpha_v),
    .sq_walpha_tag(sq_walpha_tag),
    .ad_v         (ad_v),
    .ad_tag       (ad_tag),
    .ad_alpha     (),
    .ad_incone    (),
    .ad_kind      (),
    .ad_word      (),
    .ad_idx       ()
  );

  // ENVIRONMENT
  // Reset is held in the first cycle. Regions start at least INTERVAL cycles
  // apart with tags counting up. Pair k of group g of a region is written at
  // age 1 + PITCH * g + k, and the sequencer gives the delayed alpha strobe at
  // age 1 + DELAY, which the buffer does not use. Region 0 of the arrays is
  // the latest.
  logic             started;
  logic             seen;
  logic [      7:0] age[REGIONS];
  logic [TAG_W-1:0] tag[REGIONS];

  initial started = 1'b0;
  initial seen = 1'b0;
  initial for (int r = 0; r < REGIONS; r++) age[r] = NONE;
  initial tag[0] = 3'd7;

  function automatic logic [7:0] older(input logic [7:0] value);
    older = (value == NONE) ? NONE : value + 8'd1;
  endfunction

  wire go = rst_n && start;

  always @(posedge clk) begin
    started <= 1'b1;
    if (go) begin
      seen   <= 1'b1;
      age[0] <= 8'd1;
      tag[0] <= tag[0] + 3'd1;
      for (int r = 1; r < REGIONS; r++) begin
        age[r] <= older(age[r-1]);
        tag[r] <= tag[r-1];
      end
    end else begin
      for (int r = 0; r < REGIONS; r++) age[r] <= older(age[r]);
    end
  end

  always @(*) begin
    assume (rst_n == started);
    if (start) assume (age[0] >= INTERVAL);
  end

  // Place of a slot pair in the write or read sequence at an offset, if any
  function automatic logic in_pattern(input int offset);
    in_pattern = offset >= 0 && offset < GROUPS * PITCH && offset % PITCH < PAIRS;
  endfunction

  always @(*) begin
    al_v     = rst_n && age[0] != NONE && in_pattern(int'(age[0]) - 1);
    al_tag   = tag[0];
    al_group = GROUP_W'((int'(age[0]) - 1) / PITCH);
    al_pair  = PAIR_W'((int'(age[0]) - 1) % PITCH);
    sq_walpha_v   = 1'b0;
    sq_walpha_tag = '0;
    for (int r = 0; r < REGIONS; r++) begin
      if (rst_n && age[r] == 1 + DELAY) begin
        sq_walpha_v   = 1'b1;
        sq_walpha_tag = tag[r];
      end
    end
  end

  // EXCLUSIVE OWNERSHIP
  // An entry is held from its write to its read. A write finds its entry
  // free, a read finds it held, and the reads reach the outputs at the write
  // places DELAY cycles later with the region's tag.
  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] read_q;  // entries read in the previous cycle

  initial valid = '0;
  initial read_q = '0;

  always @(posedge clk) begin
    if (!rst_n) valid <= '0;
    else valid <= (valid & ~dut.ad_re) | dut.ad_we;
    read_q <= rst_n ? dut.ad_re : '0;
  end

  logic             read_want;
  logic [TAG_W-1:0] read_tag;
  int               read_offset;

  always @(*) begin
    read_want   = 1'b0;
    read_tag    = '0;
    read_offset = 0;
    for (int r = 0; r < REGIONS; r++) begin
      if (age[r] != NONE && in_pattern(int'(age[r]) - 1 - DELAY)) begin
        read_want   = 1'b1;
        read_tag    = tag[r];
        read_offset = int'(age[r]) - 1 - DELAY;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (dut.ad_we[e]) assert (!valid[e]);
        if (dut.ad_re[e]) assert (valid[e]);
      end
      assert (ad_v == read_want);
      if (read_want) begin
        assert (ad_tag == read_tag);
        assert (read_q == ENTRIES'(1) << ((int'(read_tag[0]) * GROUPS + read_offset / PITCH) * PAIRS + read_offset % PITCH));
      end
    end
  end

  // INDUCTION STRENGTHENING
  // An entry is valid from its write to its read select, one cycle before
  // the outputs. Each half waits from the first write of its region, and the
  // read counter follows the region in its read sequence.
  function automatic logic [7:0] gap(input logic [7:0] value);
    gap = (value + INTERVAL > NONE) ? NONE : value + INTERVAL;
  endfunction

  logic [ENTRIES-1:0] held;
  logic [1:0]         wait_want;
  logic [TAG_W-1:0]   wait_tag   [2];
  int                 wait_count [2];
  logic               run_want;
  logic [TAG_W-1:0]   run_tag;
  int                 run_offset;

  always @(*) begin
    wait_want = '0;
    for (int h = 0; h < 2; h++) begin
      wait_tag[h]   = '0;
      wait_count[h] = 0;
    end
    run_want   = 1'b0;
    run_tag    = '0;
    run_offset = 0;
    for (int r = 0; r < REGIONS; r++) begin
      if (age[r] != NONE && int'(age[r]) >= 2 && int'(age[r]) <= DELAY - 1) begin
        wait_want[tag[r][0]]  = 1'b1;
        wait_tag[tag[r][0]]   = tag[r];
        wait_count[tag[r][0]] = int'(age[r]) - 1;
      end
      if (age[r] != NONE && int'(age[r]) - DELAY >= 0 && int'(age[r]) - DELAY < SPAN) begin
        run_want   = 1'b1;
        run_tag    = tag[r];
        run_offset = int'(age[r]) - DELAY;
      end
    end
    held = '0;
    for (int r = 0; r < REGIONS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int k = 0; k < PAIRS; k++) begin
          if (age[r] != NONE && int'(age[r]) > 1 + PITCH * g + k && int'(age[r]) <= PITCH * g + k + DELAY) begin
            held[(int'(tag[r][0]) * GROUPS + g) * PAIRS + k] = 1'b1;
          end
        end
      end
    end
  end

  always @(*) begin
    if (!started) assert (!seen && age[0] == NONE && age[1] == NONE && age[2] == NONE);
    if (rst_n) begin
      for (int r = 0; r < REGIONS; r++) assert (age[r] != 8'd0);
      if (!seen) assert (age[0] == NONE);
      for (int r = 1; r < REGIONS; r++) begin
        if (age[r] != NONE) assert (seen && age[r] >= gap(age[r-1]) && tag[r] == tag[0] - 3'(r));
        else if (r + 1 < REGIONS) assert (age[r+1] == NONE);
      end
      assert (valid == held);
      assert (dut.g_wait[0].run == wait_want[0] && dut.g_wait[1].run == wait_want[1]);
      if (wait_want[0]) assert (dut.g_wait[0].tag == wait_tag[0] && int'(dut.g_wait[0].count) == wait_count[0]);
      if (wait_want[1]) assert (dut.g_wait[1].tag == wait_tag[1] && int'(dut.g_wait[1].count) == wait_count[1]);
      assert (dut.ad_rd_run == run_want);
      if (run_want) begin
        assert (dut.ad_rd_tag_q == run_tag && dut.ad_rd_group_q == GROUP_W'(run_offset / PITCH));
        assert (int'(dut.ad_rd_beat_q) == run_offset % PITCH);
      end
    end
  end

  // REACHABILITY
  // Region n + 2 writes its half while region n still reads it.
  always @(*) begin
    if (rst_n) begin
      cover (ad_v && al_v && ad_tag[0] == al_tag[0] && ad_tag != al_tag);
    end
  end

endmodule
