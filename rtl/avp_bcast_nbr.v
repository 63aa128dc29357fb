// Neighbor list builder and its two list buffers
module avp_bcast_nbr (
  clk,
  rst_n,
  test_en,
  nb_clear,
  nb_in_v,
  nb_in_load,
  nb_in_buf,
  nb_in_mask,
  nb_in_pt,
  nb_in_eta,
  nb_in_phi,
  nb_in_idx,
  nb_count,
  nb_rd_buf,
  nb_rd_row,
  nb_rd_entry
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"

  parameter integer COLS = AVP_COLS;
  parameter integer NBR_MAX = AVP_NBR_MAX;
  parameter integer NCAND = AVP_NCAND;
  parameter integer PT_W = AVP_PT_W;
  parameter integer ETA_W = AVP_ETA_W;
  parameter integer PHI_W = AVP_PHI_W;
  parameter integer EBIN_W = AVP_ETA_BIN_W;
  parameter integer PBIN_W = AVP_PHI_BIN_W;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer PT2_W = AVP_PT2_W;

  localparam integer ROWS = NBR_MAX / COLS;
  localparam integer COL_W = $clog2(COLS);
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer COUNT_W = $clog2(NCAND + 1);
  localparam integer POS_ROW_W = COUNT_W - COL_W;
  localparam integer HALF_W = PT_W / 2;
  localparam integer SQ_W = 2 * PT_W;
  localparam integer MANT_W = AVP_PT2_MANT_W;
  localparam integer SHIFT_W = AVP_PT2_SHIFT_W;
  localparam integer MSB_W = $clog2(SQ_W);
  localparam integer RAW_W = IDX_W + PHI_W + ETA_W + PT_W;
  localparam integer ENTRY_W = IDX_W + PT2_W + PBIN_W + EBIN_W + PHI_W + ETA_W;
  localparam integer STAGES = 3;  // list stream stages
  localparam integer LIST_BUFS = 2;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire nb_clear;  // start of a region, count from zero
  input wire nb_in_v;
  input wire nb_in_load;  // nb_in_v with at least one marked lane, from registers
  input wire nb_in_buf;
  input wire [COLS-1:0] nb_in_mask;
  input wire [COLS*PT_W-1:0] nb_in_pt;
  input wire [COLS*ETA_W-1:0] nb_in_eta;
  input wire [COLS*PHI_W-1:0] nb_in_phi;
  input wire [COLS*IDX_W-1:0] nb_in_idx;
  output reg [COUNT_W-1:0] nb_count;  // entries offered, including those past the cap
  input wire nb_rd_buf;
  input wire [ROW_W-1:0] nb_rd_row;
  output wire [COLS*ENTRY_W-1:0] nb_rd_entry;

  // PLACEMENT
  wire [COLS*RAW_W-1:0] raw_in;

  genvar lane;
  generate
    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_raw
      assign raw_in[lane*RAW_W+:RAW_W] = {
        nb_in_idx[lane*IDX_W+:IDX_W],
        nb_in_phi[lane*PHI_W+:PHI_W],
        nb_in_eta[lane*ETA_W+:ETA_W],
        nb_in_pt[lane*PT_W+:PT_W]
      };
    end
  endgenerate

  wire [      COLS-1:0] placed_v;
  wire [COLS*RAW_W-1:0] placed_raw;
  wire [       COL_W:0] placed_count;
  wire [   COUNT_W-1:0] base = nb_count;
  wire [ POS_ROW_W-1:0] base_row = base[COUNT_W-1:COL_W];

  avp_bcast_place #(
    .LANES (COLS),
    .DATA_W(RAW_W)
  ) u_place (
    .pl_mask    (nb_in_mask & {COLS{nb_in_v}}),
    .pl_data    (raw_in),
    .pl_start   (base[COL_W-1:0]),
    .pl_col_v   (placed_v),
    .pl_col_data(placed_raw),
    .pl_count   (placed_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nb_count <= {COUNT_W{1'b0}};
    end else if (nb_clear) begin
      nb_count <= {COUNT_W{1'b0}};
    end else if (nb_in_v) begin
      nb_count <= base + {{(COUNT_W - COL_W - 1) {1'b0}}, placed_count};
    end
  end

  // A column below the start column wraps into the next list row
  reg     [      COLS-1:0] col_we;
  reg     [COLS*ROW_W-1:0] col_row;
  reg     [ POS_ROW_W-1:0] pos_row;
  integer                  col;

  always @(*) begin
    for (col = 0; col < COLS; col = col + 1) begin
      pos_row                   = (col[COL_W-1:0] < base[COL_W-1:0]) ? base_row + 1'b1 : base_row;
      col_we[col]               = placed_v[col] && (pos_row < ROWS[POS_ROW_W-1:0]);
      col_row[col*ROW_W+:ROW_W] = pos_row[ROW_W-1:0];
    end
  end

  // STREAM PIPELINE
  reg [STAGES-1:0] stage_v;
  reg [STAGES-1:0] stage_buf;
  reg [  COLS-1:0] we_s1;
  reg [  COLS-1:0] we_s2;
  reg [  COLS-1:0] we_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_v   <= {STAGES{1'b0}};
      stage_buf <= {STAGES{1'b0}};
      we_s1     <= {COLS{1'b0}};
      we_s2     <= {COLS{1'b0}};
      we_s3     <= {COLS{1'b0}};
    end else begin
      stage_v   <= {stage_v[1:0], nb_in_v && (col_we != {COLS{1'b0}})};
      stage_buf <= {stage_buf[1:0], nb_in_buf};
      we_s1     <= nb_in_v ? col_we : {COLS{1'b0}};
      we_s2     <= we_s1;
      we_s3     <= we_s2;
    end
  end

  // One clock gate per stage. Stage 1 takes its enable from registers, so it opens for every
  // beat with a marked lane, also one whose lanes all fall past the cap. Stages 2 and 3 open
  // only for a beat that places an entry.
  wire clk_s1;
  wire clk_s2;
  wire clk_s3;

  avp_clock_gate u_gate_s1 (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (nb_in_load),
    .test_en(test_en),
    .gclk   (clk_s1)
  );

  avp_clock_gate u_gate_s2 (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (stage_v[0]),
    .test_en(test_en),
    .gclk   (clk_s2)
  );

  avp_clock_gate u_gate_s3 (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (stage_v[1]),
    .test_en(test_en),
    .gclk   (clk_s3)
  );

  reg [COLS*RAW_W-1:0] raw_s1;
  reg [COLS*ROW_W-1:0] row_s1;
  reg [COLS*ROW_W-1:0] row_s2;
  reg [COLS*ROW_W-1:0] row_s3;

  always @(posedge clk_s1) begin
    raw_s1 <= placed_raw;
    row_s1 <= col_row;
  end

  always @(posedge clk_s2) begin
    row_s2 <= row_s1;
  end

  always @(posedge clk_s3) begin
    row_s3 <= row_s2;
  end

  // BINS AND PT SQUARED
  // The 16 x 16 square is split into three 8 x 8 products and summed one stage later.
  reg  [COLS*(ENTRY_W-PT2_W)-1:0] fields_s2;
  reg  [COLS*(ENTRY_W-PT2_W)-1:0] fields_s3;
  reg  [           COLS*PT_W-1:0] pp_high_s2;
  reg  [           COLS*PT_W-1:0] pp_mid_s2;
  reg  [           COLS*PT_W-1:0] pp_low_s2;
  reg  [           COLS*SQ_W-1:0] square_s3;
  wire [        COLS*ENTRY_W-1:0] entry_s3;

  genvar slot;
  generate
    for (slot = 0; slot < COLS; slot = slot + 1) begin : g_lane
      wire [  PT_W-1:0] pt = raw_s1[slot*RAW_W+:PT_W];
      wire [ ETA_W-1:0] eta = raw_s1[slot*RAW_W+PT_W+:ETA_W];
      wire [ PHI_W-1:0] phi = raw_s1[slot*RAW_W+PT_W+ETA_W+:PHI_W];
      wire [ IDX_W-1:0] idx = raw_s1[slot*RAW_W+PT_W+ETA_W+PHI_W+:IDX_W];
      wire [EBIN_W-1:0] ebin;
      wire [PBIN_W-1:0] pbin;

      avp_bcast_bins #(
        .ETA_W (ETA_W),
        .PHI_W (PHI_W),
        .EBIN_W(EBIN_W),
        .PBIN_W(PBIN_W)
      ) u_bins (
        .bn_eta (eta),
        .bn_phi (phi),
        .bn_ebin(ebin),
        .bn_pbin(pbin)
      );

      always @(posedge clk_s2) begin
        fields_s2[slot*(ENTRY_W-PT2_W)+:ENTRY_W-PT2_W] <= {idx, pbin, ebin, phi, eta};
        pp_high_s2[slot*PT_W+:PT_W]                    <= pt[PT_W-1:HALF_W] * pt[PT_W-1:HALF_W];
        pp_mid_s2[slot*PT_W+:PT_W]                     <= pt[PT_W-1:HALF_W] * pt[HALF_W-1:0];
        pp_low_s2[slot*PT_W+:PT_W]                     <= pt[HALF_W-1:0] * pt[HALF_W-1:0];
      end

      always @(posedge clk_s3) begin
        fields_s3[slot*(ENTRY_W-PT2_W)+:ENTRY_W-PT2_W] <= fields_s2[slot*(ENTRY_W-PT2_W)+:ENTRY_W-PT2_W];
        square_s3[slot*SQ_W+:SQ_W] <= {pp_high_s2[slot*PT_W+:PT_W], pp_low_s2[slot*PT_W+:PT_W]} +
                                      {{(HALF_W - 1) {1'b0}}, pp_mid_s2[slot*PT_W+:PT_W], {(HALF_W + 1) {1'b0}}};
      end

      // pT squared code at the write, shift = msb - 15 once the square reaches 2^16
      wire    [ SQ_W-1:0] square = square_s3[slot*SQ_W+:SQ_W];
      reg     [MSB_W-1:0] square_msb;
      integer             bit_pos;

      always @(*) begin
        square_msb = {MSB_W{1'b0}};
        for (bit_pos = MANT_W; bit_pos < SQ_W; bit_pos = bit_pos + 1) begin
          if (square[bit_pos]) begin
            square_msb = bit_pos[MSB_W-1:0] - (MANT_W[MSB_W-1:0] - 1'b1);
          end
        end
      end

      wire [   SQ_W-1:0] mant_wide = square >> square_msb;
      wire [SHIFT_W-1:0] shift = square_msb[SHIFT_W-1:0];
      wire               unused_mant = |mant_wide[SQ_W-1:MANT_W];

      assign entry_s3[slot*ENTRY_W+:ENTRY_W] = {
        fields_s3[slot*(ENTRY_W-PT2_W)+(ENTRY_W-PT2_W-IDX_W)+:IDX_W],
        shift,
        mant_wide[MANT_W-1:0],
        fields_s3[slot*(ENTRY_W-PT2_W)+:ENTRY_W-PT2_W-IDX_W]
      };
    end
  endgenerate

  // LIST BUFFERS
  wire [LIST_BUFS*ROWS*COLS*ENTRY_W-1:0] list_q;

  genvar bank;
  genvar row;
  genvar column;
  generate
    for (bank = 0; bank < LIST_BUFS; bank = bank + 1) begin : g_bank
      wire clk_bank;

      avp_clock_gate u_gate_bank (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (stage_v[2] && (stage_buf[2] == bank[0])),
        .test_en(test_en),
        .gclk   (clk_bank)
      );

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLS; column = column + 1) begin : g_entry
          reg [ENTRY_W-1:0] entry_q;

          always @(posedge clk_bank) begin
            if (we_s3[column] && (row_s3[column*ROW_W+:ROW_W] == row[ROW_W-1:0]) && (stage_buf[2] == bank[0])) begin
              entry_q <= entry_s3[column*ENTRY_W+:ENTRY_W];
            end
          end

          assign list_q[((bank*ROWS+row)*COLS+column)*ENTRY_W+:ENTRY_W] = entry_q;
        end
      end
    end
  endgenerate

  // READ PORT
  reg     [COLS*ENTRY_W-1:0] rd_entry;
  integer                    rd_bank;
  integer                    rd_row;

  always @(*) begin
    rd_entry = {(COLS * ENTRY_W) {1'b0}};
    for (rd_bank = 0; rd_bank < LIST_BUFS; rd_bank = rd_bank + 1) begin
      for (rd_row = 0; rd_row < ROWS; rd_row = rd_row + 1) begin
        if ((nb_rd_buf == rd_bank[0]) && (nb_rd_row == rd_row[ROW_W-1:0])) begin
          rd_entry = rd_entry | list_q[(rd_bank*ROWS+rd_row)*COLS*ENTRY_W+:COLS*ENTRY_W];
        end
      end
    end
  end

  assign nb_rd_entry = rd_entry;

endmodule
