// Formal harness for the charged holding FIFO order and entry count
module avp_chg_fifo_fv #(
  parameter integer DEPTH  = 8,
  parameter integer PUSH   = 4,
  parameter integer POP    = 2,
  parameter integer TAG_W  = 3,
  parameter integer IDX_W  = 2,
  parameter integer DATA_W = 3,
  parameter integer PN_W   = $clog2(PUSH + 1),
  parameter integer BANK_W = $clog2(PUSH)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [PN_W-1:0]        cf_push_n,
  input logic [TAG_W-1:0]       cf_push_tag,
  input logic [PUSH*DATA_W-1:0] cf_push_word,
  input logic [PUSH*IDX_W-1:0]  cf_push_idx,
  input logic                   cf_pop_en,
  input logic [TAG_W-1:0]       cf_pop_tag,
  input logic                   pick,
  input logic [BANK_W-1:0]      pick_slot
);

  localparam integer ROWS  = DEPTH / PUSH;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer QN_W  = $clog2(POP + 1);
  localparam integer POS_W = $clog2(DEPTH);
  localparam integer ENT_W = TAG_W + IDX_W + DATA_W;

  logic [POP-1:0]        cf_pop_v;
  logic [QN_W-1:0]       cf_pop_n;
  logic [POP*DATA_W-1:0] cf_pop_word;
  logic [POP*IDX_W-1:0]  cf_pop_idx;
  logic [CNT_W-1:0]      cf_count;

  avp_chg_fifo #(
    .DEPTH (DEPTH),
    .PUSH  (PUSH),
    .POP   (POP),
    .TAG_W (TAG_W),
    .IDX_W (IDX_W),
    .DATA_W(DATA_W)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_en     (1'b0),
    .cf_push_n   (cf_push_n),
    .cf_push_tag (cf_push_tag),
    .cf_push_word(cf_push_word),
    .cf_push_idx (cf_push_idx),
    .cf_pop_en   (cf_pop_en),
    .cf_pop_tag  (cf_pop_tag),
    .cf_pop_v    (cf_pop_v),
    .cf_pop_n    (cf_pop_n),
    .cf_pop_word (cf_pop_word),
    .cf_pop_idx  (cf_pop_idx),
    .cf_count    (cf_count)
  );

  // ENVIRONMENT
  // The scheduler never pushes into a full FIFO.
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
    assume (cf_push_n <= PUSH);
    assume (cf_count + cf_push_n - cf_pop_n <= DEPTH);
  end

  // WATCHED ENTRY
  // An entry picked at its push leaves exactly once, at the pop slot given
  // by the entries ahead of it, with its own word, index and tag.
  logic              watching;
  logic              popped;
  logic [CNT_W-1:0]  ahead;
  logic [TAG_W-1:0]  watch_tag;
  logic [IDX_W-1:0]  watch_idx;
  logic [DATA_W-1:0] watch_word;
  logic              taking;
  logic              leaving;

  initial watching = 1'b0;
  initial popped = 1'b0;
  initial ahead = '0;

  assign taking  = rst_n && !watching && pick && pick_slot < cf_push_n;
  assign leaving = rst_n && watching && !popped && cf_pop_n > ahead;

  always @(posedge clk) begin
    if (taking) begin
      watching   <= 1'b1;
      ahead      <= cf_count - cf_pop_n + pick_slot;
      watch_tag  <= cf_push_tag;
      watch_idx  <= cf_push_idx[pick_slot*IDX_W+:IDX_W];
      watch_word <= cf_push_word[pick_slot*DATA_W+:DATA_W];
    end else if (rst_n && watching && !popped) begin
      if (leaving) popped <= 1'b1;
      else ahead <= ahead - cf_pop_n;
    end
  end

  always @(*) begin
    if (leaving) begin
      assert (cf_pop_v[ahead]);
      assert (cf_pop_tag == watch_tag);
      assert (cf_pop_word[ahead*DATA_W+:DATA_W] == watch_word);
      assert (cf_pop_idx[ahead*IDX_W+:IDX_W] == watch_idx);
    end
    if (rst_n && watching && !popped) begin
      assert (ahead < cf_count);
    end
  end

  // Entries ahead with the same tag go first, so a head entry of the
  // watched tag always pops when popping is enabled for that tag.
  always @(*) begin
    if (rst_n && watching && !popped && ahead == 0 && cf_pop_en && cf_pop_tag == watch_tag) begin
      assert (leaving);
    end
  end

  // INDUCTION STRENGTHENING
  logic [POS_W-1:0] rd_pos;
  logic [POS_W-1:0] wr_pos;
  logic [POS_W-1:0] watch_pos;

  assign rd_pos    = POS_W'(dut.cf_rd_row * PUSH + dut.cf_rd_bank);
  assign wr_pos    = POS_W'(dut.cf_wr_row * PUSH + dut.cf_wr_bank);
  assign watch_pos = POS_W'(rd_pos + ahead);

  always @(*) begin
    if (rst_n) begin
      assert (dut.cf_count <= DEPTH);
      assert (dut.cf_rd_row < ROWS && dut.cf_wr_row < ROWS);
      assert (POS_W'(wr_pos - rd_pos) == POS_W'(dut.cf_count));
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar bank = 0; bank < PUSH; bank++) begin : g_bank
      always @(*) begin
        if (rst_n && watching && !popped && watch_pos == row * PUSH + bank) begin
          assert (dut.g_row[row].g_bank[bank].cf_entry == {watch_tag, watch_idx, watch_word});
        end
      end
    end
  end

  // REACHABILITY
  always @(*) begin
    if (rst_n) begin
      cover (leaving && ahead == POP - 1);
      cover (leaving && watch_pos == DEPTH - 1);
      cover (leaving && cf_count == DEPTH);
    end
  end

endmodule
