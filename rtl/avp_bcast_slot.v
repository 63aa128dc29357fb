// Three row slot buffers holding neutrals and pileup charged of a region
module avp_bcast_slot (
  clk,
  rst_n,
  test_en,
  sl_ne_we,
  sl_ne_buf,
  sl_ne_row,
  sl_ne_mask,
  sl_ne_word,
  sl_pu_we,
  sl_pu_buf,
  sl_pu_row,
  sl_pu_data,
  sl_grp_buf,
  sl_grp,
  sl_grp_entry,
  sl_pair_buf,
  sl_pair,
  sl_pair_entry,
  sl_row_buf,
  sl_row,
  sl_row_entry
);

  `include "avp_params.vh"
  `include "avp_word.vh"

  parameter integer COLS = AVP_COLS;
  parameter integer ROWS = AVP_ROWS;
  parameter integer SLOTS = AVP_SLOTS;
  parameter integer NCH = AVP_NCH;
  parameter integer DATA_W = AVP_DATA_W;
  parameter integer IDX_W = AVP_IDX_W;

  localparam integer BUFS = AVP_SLOT_BUFS;
  localparam integer BUF_W = AVP_SLOT_BUF_W;
  localparam integer ENTRY_W = IDX_W + DATA_W;
  localparam integer ETA_W = AVP_ETA_W;
  localparam integer PHI_W = AVP_PHI_W;
  localparam integer OPER_W = IDX_W + PHI_W + ETA_W;
  localparam integer SLOT_ROWS = SLOTS / COLS;
  localparam integer GROUPS = SLOTS / ROWS;
  localparam integer PAIRS = SLOTS / 2;
  localparam integer ROW_W = $clog2(SLOT_ROWS);
  localparam integer GROUP_W = $clog2(GROUPS);
  localparam integer PAIR_W = $clog2(PAIRS);

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire sl_ne_we;
  input wire [BUF_W-1:0] sl_ne_buf;
  input wire [ROW_W-1:0] sl_ne_row;
  input wire [COLS-1:0] sl_ne_mask;
  input wire [COLS*DATA_W-1:0] sl_ne_word;
  input wire [COLS-1:0] sl_pu_we;
  input wire [BUF_W-1:0] sl_pu_buf;
  input wire [COLS*ROW_W-1:0] sl_pu_row;
  input wire [COLS*ENTRY_W-1:0] sl_pu_data;
  input wire [BUF_W-1:0] sl_grp_buf;
  input wire [GROUP_W-1:0] sl_grp;
  output reg [ROWS*OPER_W-1:0] sl_grp_entry;  // row operands {idx, phi, eta}
  input wire [BUF_W-1:0] sl_pair_buf;
  input wire [PAIR_W-1:0] sl_pair;
  output reg [2*ENTRY_W-1:0] sl_pair_entry;
  input wire [BUF_W-1:0] sl_row_buf;
  input wire [ROW_W-1:0] sl_row;
  output reg [COLS*ENTRY_W-1:0] sl_row_entry;

  // The row gates have no reset of their own, their enables are low in reset
  wire                          unused_rst_n = rst_n;

  // STORAGE
  // Each row of a bank has its own gate, which opens only when that row takes a neutral or a
  // pileup charged, so a region clocks only the rows it fills. Both writes name the bank of the
  // region being built, so an entry behind an open gate tests only its row and column, and the
  // bank selects stay on the gate enables alone.
  wire [BUFS*SLOTS*ENTRY_W-1:0] slot_q;

  genvar bank;
  genvar row;
  genvar col;
  generate
    for (bank = 0; bank < BUFS; bank = bank + 1) begin : g_bank
      wire ne_here = sl_ne_we && (sl_ne_buf == bank[BUF_W-1:0]);
      wire pu_here = sl_pu_buf == bank[BUF_W-1:0];

      for (row = 0; row < SLOT_ROWS; row = row + 1) begin : g_row
        wire            ne_row = sl_ne_we && (sl_ne_row == row[ROW_W-1:0]);
        wire [COLS-1:0] pu_row_hit;
        wire            clk_row;

        for (col = 0; col < COLS; col = col + 1) begin : g_hit
          assign pu_row_hit[col] = sl_pu_we[col] && (sl_pu_row[col*ROW_W+:ROW_W] == row[ROW_W-1:0]);
        end

        avp_clock_gate u_gate_row (
          .clk    (clk),
          .rst_n  (1'b1),
          .en     ((ne_here && ne_row) || (pu_here && (pu_row_hit != {COLS{1'b0}}))),
          .test_en(test_en),
          .gclk   (clk_row)
        );

        for (col = 0; col < COLS; col = col + 1) begin : g_entry
          localparam integer NE_IDX = NCH + row * COLS + col;
          localparam [IDX_W-1:0] NE_IDX_V = NE_IDX[IDX_W-1:0];

          reg [ENTRY_W-1:0] entry_q;

          // Neutrals fill slots below the neutral count and pileup charged the ones above,
          // so the two writes never meet on one entry.
          always @(posedge clk_row) begin
            if (ne_row && sl_ne_mask[col]) begin
              entry_q <= {NE_IDX_V, sl_ne_word[col*DATA_W+:DATA_W]};
            end else if (pu_row_hit[col]) begin
              entry_q <= sl_pu_data[col*ENTRY_W+:ENTRY_W];
            end
          end

          assign slot_q[((bank*SLOT_ROWS+row)*COLS+col)*ENTRY_W+:ENTRY_W] = entry_q;
        end
      end
    end
  endgenerate

  // READ PORTS
  wire [BUFS*SLOTS*OPER_W-1:0] oper_q;

  genvar slot;
  generate
    for (slot = 0; slot < BUFS * SLOTS; slot = slot + 1) begin : g_oper
      assign oper_q[slot*OPER_W+:OPER_W] = {
        slot_q[slot*ENTRY_W+DATA_W+:IDX_W],
        slot_q[slot*ENTRY_W+AVP_PHI_LSB+:PHI_W],
        slot_q[slot*ENTRY_W+AVP_ETA_LSB+:ETA_W]
      };
    end
  endgenerate

  integer rd_bank;
  integer rd_sel;

  always @(*) begin
    sl_grp_entry  = {(ROWS * OPER_W) {1'b0}};
    sl_pair_entry = {(2 * ENTRY_W) {1'b0}};
    sl_row_entry  = {(COLS * ENTRY_W) {1'b0}};
    for (rd_bank = 0; rd_bank < BUFS; rd_bank = rd_bank + 1) begin
      for (rd_sel = 0; rd_sel < GROUPS; rd_sel = rd_sel + 1) begin
        if ((sl_grp_buf == rd_bank[BUF_W-1:0]) && (sl_grp == rd_sel[GROUP_W-1:0])) begin
          sl_grp_entry = sl_grp_entry | oper_q[(rd_bank*SLOTS+rd_sel*ROWS)*OPER_W+:ROWS*OPER_W];
        end
      end
      for (rd_sel = 0; rd_sel < PAIRS; rd_sel = rd_sel + 1) begin
        if ((sl_pair_buf == rd_bank[BUF_W-1:0]) && (sl_pair == rd_sel[PAIR_W-1:0])) begin
          sl_pair_entry = sl_pair_entry | slot_q[(rd_bank*SLOTS+rd_sel*2)*ENTRY_W+:2*ENTRY_W];
        end
      end
      for (rd_sel = 0; rd_sel < SLOT_ROWS; rd_sel = rd_sel + 1) begin
        if ((sl_row_buf == rd_bank[BUF_W-1:0]) && (sl_row == rd_sel[ROW_W-1:0])) begin
          sl_row_entry = sl_row_entry | slot_q[(rd_bank*SLOTS+rd_sel*COLS)*ENTRY_W+:COLS*ENTRY_W];
        end
      end
    end
  end

endmodule
