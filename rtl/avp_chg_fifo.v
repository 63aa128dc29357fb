// Charged holding FIFO, dense push of up to eight and pop of up to four per cycle
module avp_chg_fifo (
  clk,
  rst_n,
  test_en,
  cf_push_n,
  cf_push_tag,
  cf_push_word,
  cf_push_idx,
  cf_pop_en,
  cf_pop_tag,
  cf_pop_v,
  cf_pop_n,
  cf_pop_word,
  cf_pop_idx,
  cf_count
);

  `include "avp_params.vh"
  `include "avp_word.vh"

  parameter integer DEPTH = AVP_CHG_FIFO;
  parameter integer PUSH = AVP_COLS;  // banks, a power of two dividing DEPTH
  parameter integer POP = 4;  // at most PUSH / 2
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer DATA_W = AVP_DATA_W;

  localparam integer ROWS = DEPTH / PUSH;
  localparam integer BANK_W = $clog2(PUSH);
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer PN_W = $clog2(PUSH + 1);
  localparam integer QN_W = $clog2(POP + 1);
  localparam integer ENT_W = TAG_W + IDX_W + DATA_W;

  localparam integer ROW_LAST_AT = ROWS - 1;
  localparam [ROW_W-1:0] ROW_LAST = ROW_LAST_AT[ROW_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire [PN_W-1:0] cf_push_n;
  input wire [TAG_W-1:0] cf_push_tag;
  input wire [PUSH*DATA_W-1:0] cf_push_word;
  input wire [PUSH*IDX_W-1:0] cf_push_idx;
  input wire cf_pop_en;
  input wire [TAG_W-1:0] cf_pop_tag;
  output reg [POP-1:0] cf_pop_v;
  output reg [QN_W-1:0] cf_pop_n;
  output reg [POP*DATA_W-1:0] cf_pop_word;
  output reg [POP*IDX_W-1:0] cf_pop_idx;
  output reg [CNT_W-1:0] cf_count;

  // POINTERS
  reg     [      BANK_W-1:0] cf_wr_bank;
  reg     [       ROW_W-1:0] cf_wr_row;
  reg     [      BANK_W-1:0] cf_rd_bank;
  reg     [       ROW_W-1:0] cf_rd_row;

  // STORAGE
  wire    [ DEPTH*ENT_W-1:0] cf_store;
  wire    [        ROWS-1:0] cf_row_gclk;
  reg     [        ROWS-1:0] cf_row_en;

  // WRITE SIDE
  reg     [        PUSH-1:0] cf_bank_we;
  reg     [  ROW_W*PUSH-1:0] cf_bank_wrow;
  reg     [  ENT_W*PUSH-1:0] cf_bank_wdata;
  reg     [      BANK_W-1:0] cf_offset;
  reg     [       ROW_W-1:0] cf_wr_row_next;

  // READ SIDE
  reg     [  ENT_W*PUSH-1:0] cf_bank_rdata;
  reg     [  ROW_W*PUSH-1:0] cf_bank_rrow;
  reg     [       ROW_W-1:0] cf_rd_row_next;
  reg     [      BANK_W-1:0] cf_head_bank;
  reg     [IDX_W+DATA_W-1:0] cf_head;
  reg                        cf_run;

  // HEAD TAGS
  reg     [  TAG_W*PUSH-1:0] cf_bank_tag;  // tag at the read row of each bank
  reg     [  TAG_W*PUSH-1:0] cf_bank_tag_next;
  reg     [       TAG_W-1:0] cf_head_tag;

  // POINTER UPDATE
  reg     [        BANK_W:0] cf_wr_sum;
  reg     [        BANK_W:0] cf_rd_sum;
  reg     [       CNT_W-1:0] cf_base;  // count before the pops of the last cycle
  reg     [        QN_W-1:0] cf_popped;

  integer                    b;
  integer                    j;
  integer                    k;

  always @(*) begin
    cf_wr_row_next = (cf_wr_row == ROW_LAST) ? {ROW_W{1'b0}} : cf_wr_row + 1'b1;
    cf_rd_row_next = (cf_rd_row == ROW_LAST) ? {ROW_W{1'b0}} : cf_rd_row + 1'b1;
  end

  // BANK WRITE STEERING
  always @(*) begin
    cf_bank_we    = {PUSH{1'b0}};
    cf_bank_wrow  = {ROW_W * PUSH{1'b0}};
    cf_bank_wdata = {ENT_W * PUSH{1'b0}};
    cf_row_en     = {ROWS{1'b0}};
    for (b = 0; b < PUSH; b = b + 1) begin
      cf_offset                    = b[BANK_W-1:0] - cf_wr_bank;
      cf_bank_we[b]                = ({1'b0, cf_offset} < cf_push_n);
      cf_bank_wrow[b*ROW_W+:ROW_W] = (b[BANK_W-1:0] >= cf_wr_bank) ? cf_wr_row : cf_wr_row_next;
      for (k = 0; k < PUSH; k = k + 1) begin
        if (cf_offset == k[BANK_W-1:0]) begin
          cf_bank_wdata[b*ENT_W+:ENT_W] = {cf_push_tag, cf_push_idx[k*IDX_W+:IDX_W], cf_push_word[k*DATA_W+:DATA_W]};
        end
      end
      for (j = 0; j < ROWS; j = j + 1) begin
        if (cf_bank_we[b] && cf_bank_wrow[b*ROW_W+:ROW_W] == j[ROW_W-1:0]) begin
          cf_row_en[j] = 1'b1;
        end
      end
    end
  end

  // Each row of PUSH entries has its own clock gate, open only in a cycle that
  // writes the row, because held entries would otherwise clock every cycle.
  genvar row;
  genvar bank;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (cf_row_en[row]),
        .test_en(test_en),
        .gclk   (cf_row_gclk[row])
      );

      for (bank = 0; bank < PUSH; bank = bank + 1) begin : g_bank
        reg [ENT_W-1:0] cf_entry;

        always @(posedge cf_row_gclk[row]) begin
          if (cf_bank_we[bank] && cf_bank_wrow[bank*ROW_W+:ROW_W] == row) begin
            cf_entry <= cf_bank_wdata[bank*ENT_W+:ENT_W];
          end
        end

        assign cf_store[(row*PUSH+bank)*ENT_W+:ENT_W] = cf_entry;
      end
    end
  endgenerate

  // BANK READ
  // Banks below the head bank hold the entries after the wrap, in the next row.
  always @(*) begin
    cf_bank_rdata = {ENT_W * PUSH{1'b0}};
    for (b = 0; b < PUSH; b = b + 1) begin
      cf_bank_rrow[b*ROW_W+:ROW_W] = (b[BANK_W-1:0] >= cf_rd_bank) ? cf_rd_row : cf_rd_row_next;
      for (j = 0; j < ROWS; j = j + 1) begin
        if (cf_bank_rrow[b*ROW_W+:ROW_W] == j[ROW_W-1:0]) begin
          cf_bank_rdata[b*ENT_W+:ENT_W] = cf_store[(j*PUSH+b)*ENT_W+:ENT_W];
        end
      end
    end
  end

  // HEAD TAGS
  // The read rows cover the PUSH entries from the head, and a pop moves the
  // head by at most PUSH / 2, so the next heads are among them. Their tags
  // are registered with this cycle's writes folded in, which keeps the row
  // select and the tag compare out of the pop and count path.
  always @(*) begin
    for (b = 0; b < PUSH; b = b + 1) begin
      if (cf_bank_we[b] && cf_bank_wrow[b*ROW_W+:ROW_W] == cf_bank_rrow[b*ROW_W+:ROW_W]) begin
        cf_bank_tag_next[b*TAG_W+:TAG_W] = cf_push_tag;
      end else begin
        cf_bank_tag_next[b*TAG_W+:TAG_W] = cf_bank_rdata[b*ENT_W+ENT_W-TAG_W+:TAG_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_bank_tag <= {TAG_W * PUSH{1'b0}};
    end else begin
      cf_bank_tag <= cf_bank_tag_next;
    end
  end

  // HEAD ENTRIES AND POP
  always @(*) begin
    cf_pop_v    = {POP{1'b0}};
    cf_pop_n    = {QN_W{1'b0}};
    cf_pop_word = {POP * DATA_W{1'b0}};
    cf_pop_idx  = {POP * IDX_W{1'b0}};
    cf_run      = cf_pop_en;
    for (j = 0; j < POP; j = j + 1) begin
      cf_head_bank                  = cf_rd_bank + j[BANK_W-1:0];
      cf_head                       = cf_bank_rdata[cf_head_bank*ENT_W+:IDX_W+DATA_W];
      cf_head_tag                   = cf_bank_tag[cf_head_bank*TAG_W+:TAG_W];
      cf_run                        = cf_run && (cf_count > j[CNT_W-1:0]) && (cf_head_tag == cf_pop_tag);
      cf_pop_v[j]                   = cf_run;
      cf_pop_word[j*DATA_W+:DATA_W] = cf_head[DATA_W-1:0];
      cf_pop_idx[j*IDX_W+:IDX_W]    = cf_head[DATA_W+:IDX_W];
      if (cf_run) begin
        cf_pop_n = j[QN_W-1:0] + 1'b1;
      end
    end
  end

  // POINTERS AND COUNT
  // The pop bits settle last, at the end of the tag compare. They are
  // registered as they are, and the count is taken from the count before
  // the pop in the next cycle, so no adder follows them.
  always @(*) begin
    cf_wr_sum = {1'b0, cf_wr_bank} + cf_push_n;
    cf_count  = cf_base - {{(CNT_W - QN_W) {1'b0}}, cf_popped};
    cf_rd_sum = {1'b0, cf_rd_bank};
    for (j = 0; j < POP; j = j + 1) begin
      if (cf_pop_v[j]) begin
        cf_rd_sum = {1'b0, cf_rd_bank} + j[BANK_W:0] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_wr_bank <= {BANK_W{1'b0}};
      cf_wr_row  <= {ROW_W{1'b0}};
      cf_rd_bank <= {BANK_W{1'b0}};
      cf_rd_row  <= {ROW_W{1'b0}};
      cf_base    <= {CNT_W{1'b0}};
      cf_popped  <= {QN_W{1'b0}};
    end else begin
      cf_wr_bank <= cf_wr_sum[BANK_W-1:0];
      if (cf_wr_sum[BANK_W]) begin
        cf_wr_row <= cf_wr_row_next;
      end
      cf_rd_bank <= cf_rd_sum[BANK_W-1:0];
      if (cf_rd_sum[BANK_W]) begin
        cf_rd_row <= cf_rd_row_next;
      end
      cf_base   <= cf_count + {{(CNT_W - PN_W) {1'b0}}, cf_push_n};
      cf_popped <= cf_pop_n;
    end
  end

endmodule
