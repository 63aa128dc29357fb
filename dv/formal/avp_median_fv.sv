// Formal harness for the ownership of the median sum sets, sample array, back stages and results
module avp_median_fv #(
  parameter integer SLOTS    = 4,
  parameter integer INTERVAL = 36,
  parameter integer COVER    = 0
) (
  input logic        clk,
  input logic        rst_n,
  input logic        alpha_go,
  input logic [ 7:0] rec_median,  // median region, per tag
  input logic [ 7:0] stat_bad,  // bad status, per tag
  input logic [ 1:0] ps_take,
  input logic [31:0] ps_alpha,
  input logic [ 3:0] ps_zone
);

  `include "avp_params.vh"
  `include "avp_rec.vh"
  `include "avp_sched.vh"

  localparam integer SAMPLE_LAST = AVP_SCH_SAMPLE + AVP_BEATS * (AVP_GROUPS - 1) + AVP_ROWS / 2 - 1 - AVP_SCH_ALPHA;
  localparam integer START = AVP_SCH_MED_INDEX - AVP_SCH_ALPHA;  // index stage, cycles after the alpha strobe
  localparam integer PUB = AVP_SCH_MED_USE - 1 - AVP_SCH_ALPHA;  // results registered
  localparam integer READ = AVP_SCH_MED_PUB - AVP_SCH_ALPHA;  // readback written
  localparam integer USE_LAST = PUB + 32;  // last cycle of the weight window
  localparam integer BACK_LAST = 15;
  localparam integer S_READ = START + 4;  // calculator stage 2 reads S
  localparam integer T_READ = START + 6;  // calculator stage 4 reads T

  logic [8*AVP_REC_W-1:0] cfg_rec_flat;
  logic [8*AVP_RST_W-1:0] sq_stat_flat;
  logic                   sq_alpha_v;
  logic [            2:0] sq_alpha_tag;
  logic                   ps_v;
  logic                   md_run;
  logic [           63:0] md_mean;
  logic [           63:0] md_ivar;
  logic [           63:0] md_rd_mean;
  logic [           63:0] md_rd_ivar;
  logic [            3:0] md_rd_fall;
  logic [           23:0] md_rd_count;
  logic                   md_ev_v;
  logic [            2:0] md_ev_fall;

  always @(*) begin
    cfg_rec_flat = '0;
    sq_stat_flat = '0;
    for (int tag = 0; tag < 8; tag++) begin
      cfg_rec_flat[tag*AVP_REC_W+AVP_REC_PUMODE+:AVP_REC_PUMODE_W] = rec_median[tag] ? AVP_PUMODE_MEDIAN
                                                                                      : AVP_PUMODE_FIXED;
      sq_stat_flat[tag*AVP_RST_W+AVP_RST_CRC] = stat_bad[tag];
    end
  end

  // ENVIRONMENT
  // Alpha strobes come at least INTERVAL cycles apart with tags counting up
  // from 0, and every region has its 24 sample pairs at the fixed offsets
  // after its strobe. Records and status are free.
  logic       started;
  logic [7:0] since_cur;  // cycles since the last alpha strobe, 255 when none
  logic [7:0] since_prev;  // since the strobe before it
  logic [2:0] tag;  // tag of the next region
  logic       med_cur;
  logic       med_prev;
  logic [7:0] since_write;  // cycles since the last result write
  logic       seen_cur;  // a region has come since reset
  logic       seen_prev;  // two regions have

  initial started = 1'b0;
  initial since_cur = 8'hFF;
  initial since_prev = 8'hFF;
  initial tag = 3'd0;
  initial med_cur = 1'b0;
  initial med_prev = 1'b0;
  initial since_write = 8'hFF;
  initial seen_cur = 1'b0;
  initial seen_prev = 1'b0;

  wire [2:0] cur_tag = tag - 3'd1;
  wire [2:0] prev_tag = tag - 3'd2;
  wire       sample_slot = since_cur >= 8'd1 && since_cur <= SAMPLE_LAST && (since_cur - 8'd1) % 12 < 8;

  assign sq_alpha_v   = rst_n && alpha_go;
  assign sq_alpha_tag = tag;
  assign ps_v         = rst_n && sample_slot;

  always @(posedge clk) begin
    started <= 1'b1;
    if (sq_alpha_v) begin
      since_cur  <= 8'd1;
      since_prev <= (since_cur == 8'hFF) ? 8'hFF : since_cur + 8'd1;
      tag        <= tag + 3'd1;
      med_cur    <= rec_median[tag];
      med_prev   <= med_cur;
      seen_cur   <= 1'b1;
      seen_prev  <= seen_cur;
    end else begin
      if (since_cur != 8'hFF) since_cur <= since_cur + 8'd1;
      if (since_prev != 8'hFF) since_prev <= since_prev + 8'd1;
    end
  end

  always @(*) begin
    assume (rst_n == started);
    if (alpha_go) assume (since_cur >= INTERVAL);
  end

  // OWNERSHIP
  // Each store belongs to one region over a fixed span: a sum set from the
  // alpha strobe to the readback, the array from the strobe to the first
  // select stage, the back stages from the index stage to the readback and
  // the results from their write to the end of the weight window. A write
  // of a store comes only from its owner, and a read sees only its owner.
  logic [2:0] tag_s1;
  logic [2:0] tag_s2;
  logic [2:0] tag_s3;
  logic [2:0] tag_s4;
  logic [2:0] arr_owner;
  logic [2:0] set_owner [2];

  initial arr_owner = 3'd0;
  initial tag_s1 = 3'd0;
  initial tag_s2 = 3'd0;
  initial tag_s3 = 3'd0;
  initial tag_s4 = 3'd0;

  always @(posedge clk) begin
    if (rst_n) begin
      tag_s1 <= cur_tag;
      tag_s2 <= tag_s1;
      tag_s3 <= tag_s2;
      tag_s4 <= tag_s3;
    end
    if (sq_alpha_v) begin
      arr_owner           <= tag;
      set_owner[tag[0]]   <= tag;
    end
  end

  wire cur_back = since_cur >= START && since_cur <= READ;
  wire prev_back = since_prev >= START && since_prev <= READ;
  wire [2:0] back_tag = cur_back ? cur_tag : prev_tag;
  wire back_med = cur_back ? med_cur : med_prev;
  wire [7:0] back_step = cur_back ? since_cur : since_prev;

  for (genvar s = 0; s < 2; s++) begin : g_set
    wire clear = dut.g_set[s].clear;
    wire add_n = dut.g_set[s].add_n;
    wire add_ns = dut.g_set[s].add_ns;
    wire add_t = dut.g_set[s].add_t;

    always @(*) begin
      if (rst_n) begin
        if (clear) assert (sq_alpha_v && tag[0] == s && !(prev_back && prev_tag[0] == s));
        if (add_n) assert (med_cur && set_owner[s] == tag_s1 && since_cur >= 8'd2 && since_cur <= SAMPLE_LAST + 1);
        if (add_ns) assert (med_cur && set_owner[s] == tag_s2 && since_cur >= 8'd3 && since_cur <= SAMPLE_LAST + 2);
        if (add_t) assert (med_cur && set_owner[s] == tag_s4 && since_cur >= 8'd5 && since_cur <= SAMPLE_LAST + 4);
        if (add_n && (cur_back || prev_back)) assert (back_tag[0] != s);
        if (add_ns && (cur_back || prev_back)) assert (back_tag[0] != s || back_step < S_READ);
        if (add_t && (cur_back || prev_back)) assert (back_tag[0] != s || back_step < T_READ);
        if (dut.bk_pipe != '0 && dut.bk_med && dut.bk_tag[0] == s) assert (set_owner[s] == dut.bk_tag);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // Sample array
      if (dut.u_sort.ms_clear) assert (sq_alpha_v && !(seen_cur && since_cur <= START));
      if (dut.md_take_s1 != '0) assert (arr_owner == tag_s1 && !dut.bk_pipe[1] && !sq_alpha_v);
      if (dut.u_sort.ms_busy) assert (!dut.bk_pipe[1] && !sq_alpha_v && since_cur <= SAMPLE_LAST + 2);
      if (dut.bk_pipe[1] && dut.bk_med) assert (arr_owner == dut.bk_tag);

      // Back stages
      if (dut.md_start) assert (dut.bk_pipe == '0 && since_cur == START);
      if (dut.bk_pipe != '0) assert (dut.bk_tag == back_tag && dut.bk_med == back_med);

      // m is not loaded again before calculator stage 12 has read it
      if (dut.u_gate_b2.en) assert (!dut.u_calc.mc_v && dut.u_calc.mc_v_pipe[10:1] == '0);

      // Results, written once per region and held over the weight window
      if (dut.bk_pipe[BACK_LAST-1]) assert (back_step == PUB && since_write > USE_LAST - PUB);
      if (dut.u_calc.mc_v_pipe[11]) assert (dut.bk_pipe[BACK_LAST-1] && back_med);
      if (md_ev_v) assert (back_step == READ && back_med);
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.bk_pipe[BACK_LAST-1]) since_write <= 8'd1;
    else if (since_write != 8'hFF) since_write <= since_write + 8'd1;
  end

  // INDUCTION STRENGTHENING
  always @(*) begin
    if (!started) assert (!seen_cur && since_write == 8'hFF);
    if (!seen_cur) assert (since_cur == 8'hFF && tag == 3'd0 && !seen_prev);
    if (!seen_prev) assert (since_prev == 8'hFF);
    if (rst_n) begin
      assert (dut.fr_busy == (since_cur >= 8'd1 && since_cur <= START));
      if (dut.fr_busy) assert (dut.fr_step == since_cur[5:0] && dut.fr_tag == cur_tag && dut.fr_med == med_cur);
      for (int k = 1; k <= BACK_LAST; k++) begin
        assert (dut.bk_pipe[k] == (since_cur == START + k || since_prev == START + k));
      end
      for (int k = 1; k < 12; k++) begin
        assert (dut.u_calc.mc_v_pipe[k] == (dut.bk_pipe[k+3] && dut.bk_med));
      end
      assert (since_prev == 8'hFF || {1'b0, since_prev} >= {1'b0, since_cur} + INTERVAL);
      assert (since_cur != 8'd0 && since_prev != 8'd0);
      if (dut.md_take_s1 != '0) assert (since_cur >= 8'd2 && since_cur <= SAMPLE_LAST + 1 && med_cur);
      if (dut.md_take_s2 != '0) assert (since_cur >= 8'd3 && since_cur <= SAMPLE_LAST + 2 && med_cur);
      if (dut.md_take_s3 != '0) assert (since_cur >= 8'd4 && since_cur <= SAMPLE_LAST + 3 && med_cur);
      if (dut.md_take_s4 != '0) assert (since_cur >= 8'd5 && since_cur <= SAMPLE_LAST + 4 && med_cur);
      assert (dut.md_set_s1 == tag_s1[0] && dut.md_set_s2 == tag_s2[0]);
      assert (dut.md_set_s3 == tag_s3[0] && dut.md_set_s4 == tag_s4[0]);
      if (seen_cur) assert (tag_s1 == cur_tag || since_cur == 8'd1);
      if (seen_cur && since_cur >= 8'd3) assert (tag_s2 == cur_tag);
      if (seen_cur && since_cur >= 8'd4) assert (tag_s3 == cur_tag);
      if (seen_cur && since_cur >= 8'd5) assert (tag_s4 == cur_tag);
      if (seen_cur) assert (arr_owner == cur_tag && set_owner[cur_tag[0]] == cur_tag);
      if (seen_prev) assert (set_owner[prev_tag[0]] == prev_tag);
      assert (dut.u_sort.ms_busy == (dut.u_sort.ms_v_s2 != '0));
      if (dut.u_sort.ms_busy) assert (since_cur >= 8'd3 && since_cur <= SAMPLE_LAST + 2);
      if (seen_cur && since_cur > PUB) begin
        assert (since_cur == 8'hFF ? since_write >= 8'd200 : since_write == since_cur - PUB);
      end else if (seen_prev && since_prev > PUB) begin
        assert (since_prev == 8'hFF ? since_write >= 8'd200 : since_write == since_prev - PUB);
      end else if (!seen_prev) assert (since_write == 8'hFF);
      else assert ({1'b0, since_write} + PUB >= {1'b0, since_prev} + INTERVAL);
      if (md_ev_v) assert (dut.bk_pipe[BACK_LAST]);
    end
  end

  // COVER
  // A sample of a region is inserted while the back stages of the region
  // before it run, and two median regions at the shortest spacing both
  // reach their readback.
  generate
    if (COVER != 0) begin : g_cover
      logic published;

      initial published = 1'b0;

      always @(posedge clk) begin
        if (rst_n && md_ev_v) published <= 1'b1;
      end

      always @(*) begin
        if (rst_n) begin
          cover (dut.md_take_s1 != '0 && prev_back && dut.bk_med);
          cover (published && md_ev_v && since_prev == INTERVAL + READ);
        end
      end
    end
  endgenerate

  avp_median #(
    .SLOTS(SLOTS)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .md_test_en  (1'b0),
    .sq_alpha_v  (sq_alpha_v),
    .sq_alpha_tag(sq_alpha_tag),
    .cfg_rec_flat(cfg_rec_flat),
    .sq_stat_flat(sq_stat_flat),
    .ps_v        (ps_v),
    .ps_tag      (cur_tag),
    .ps_take     (ps_take),
    .ps_alpha    (ps_alpha),
    .ps_zone     (ps_zone),
    .md_run      (md_run),
    .md_mean     (md_mean),
    .md_ivar     (md_ivar),
    .md_rd_mean  (md_rd_mean),
    .md_rd_ivar  (md_rd_ivar),
    .md_rd_fall  (md_rd_fall),
    .md_rd_count (md_rd_count),
    .md_ev_v     (md_ev_v),
    .md_ev_fall  (md_ev_fall)
  );

endmodule
