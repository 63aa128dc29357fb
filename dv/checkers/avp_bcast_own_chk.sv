// Neighbor and row slot buffer ownership of the broadcast scheduler
module avp_bcast_own_chk #(
  parameter int COLS    = 8,
  parameter int ROWS    = 16,
  parameter int BEATS   = 12,
  parameter int SLOTS   = 48,
  parameter int TAG_W   = 3
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic                         sq_cls_v,
  input logic [TAG_W-1:0]             sq_cls_tag,
  input logic [COLS-1:0]              nbr_we,        // third stage of the list pipeline
  input logic [COLS*$clog2(BEATS)-1:0] nbr_we_row,
  input logic                         nbr_we_buf,
  input logic                         nbr_rd_buf,
  input logic [$clog2(BEATS)-1:0]     nbr_rd_row,
  input logic                         ne_we,
  input logic [1:0]                   ne_buf,
  input logic [$clog2(SLOTS/COLS)-1:0] ne_row,
  input logic [COLS-1:0]              ne_mask,
  input logic [COLS-1:0]              pu_we,
  input logic [1:0]                   pu_buf,
  input logic [COLS*$clog2(SLOTS/COLS)-1:0] pu_row,
  input logic                         p1_v,
  input logic [TAG_W-1:0]             p1_tag,
  input logic [COLS-1:0]              col_used,
  input logic                         group_start,
  input logic [TAG_W-1:0]             beat_tag,
  input logic [1:0]                   grp_buf,
  input logic [1:0]                   grp,
  input logic [ROWS-1:0]              row_used,
  input logic                         slot_read,
  input logic [TAG_W-1:0]             slot_tag,
  input logic [1:0]                   pair_buf,
  input logic [$clog2(SLOTS/2)-1:0]   pair,
  input logic [3:0]                   pair_kind,
  input logic                         append_v,
  input logic [TAG_W-1:0]             build_tag,
  input logic [1:0]                   row_buf,
  input logic [$clog2(SLOTS/COLS)-1:0] row,
  input logic [COLS-1:0]              append_used
);

  localparam int NBR_MAX  = COLS * BEATS;
  localparam int ROW_W    = $clog2(BEATS);
  localparam int SROW_W   = $clog2(SLOTS / COLS);

  // REGION NUMBERS
  // Each region gets a serial number at its cls strobe. Every buffer entry
  // keeps the serial of its last writer.
  int serial;
  int tag_serial [1 << TAG_W];
  int nbr_owner  [2*NBR_MAX];
  int slot_owner [3*SLOTS];
  int writer_q   [3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial <= 0;
      for (int tag = 0; tag < (1 << TAG_W); tag++) tag_serial[tag] <= -1;
      for (int entry = 0; entry < 2 * NBR_MAX; entry++) nbr_owner[entry] <= -1;
      for (int entry = 0; entry < 3 * SLOTS; entry++) slot_owner[entry] <= -1;
      for (int stage = 0; stage < 3; stage++) writer_q[stage] <= -1;
    end else begin
      if (sq_cls_v) begin
        serial <= serial + 1;
        tag_serial[sq_cls_tag] <= serial + 1;
      end
      writer_q <= '{serial, writer_q[0], writer_q[1]};
      for (int col = 0; col < COLS; col++) begin
        if (nbr_we[col]) begin
          nbr_owner[(int'(nbr_we_buf) * BEATS + int'(nbr_we_row[col*ROW_W+:ROW_W])) * COLS + col] <= writer_q[2];
        end
        if (ne_we && ne_mask[col] && ne_buf < 2'd3) begin
          slot_owner[int'(ne_buf) * SLOTS + int'(ne_row) * COLS + col] <= serial;
        end
        if (pu_we[col] && pu_buf < 2'd3) begin
          slot_owner[int'(pu_buf) * SLOTS + int'(pu_row[col*SROW_W+:SROW_W]) * COLS + col] <= serial;
        end
      end
    end
  end

  // READS
  logic [COLS-1:0] nbr_bad;
  logic [ROWS-1:0] grp_bad;
  logic [1:0]      pair_bad;
  logic [COLS-1:0] append_bad;

  always_comb begin
    for (int col = 0; col < COLS; col++) begin
      nbr_bad[col] = p1_v && col_used[col]
        && nbr_owner[(int'(nbr_rd_buf) * BEATS + int'(nbr_rd_row)) * COLS + col] != tag_serial[p1_tag];
      append_bad[col] = append_v && append_used[col]
        && (row_buf == 2'd3 || slot_owner[int'(row_buf) * SLOTS + int'(row) * COLS + col] != tag_serial[build_tag]);
    end
    for (int lane = 0; lane < ROWS; lane++) begin
      grp_bad[lane] = group_start && row_used[lane]
        && (grp_buf == 2'd3 || slot_owner[int'(grp_buf) * SLOTS + int'(grp) * ROWS + lane] != tag_serial[beat_tag]);
    end
    for (int half = 0; half < 2; half++) begin
      pair_bad[half] = slot_read && pair_kind[half*2+:2] != 2'd0
        && (pair_buf == 2'd3 || slot_owner[int'(pair_buf) * SLOTS + int'(pair) * 2 + half] != tag_serial[slot_tag]);
    end
  end

  a_nbr_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) nbr_bad == '0)
  else $error("neighbor entry of region tag %0d read after another region wrote it (columns %b)", p1_tag, nbr_bad);

  a_row_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) grp_bad == '0)
  else $error("row slot of region tag %0d read after another region wrote it (rows %b)", beat_tag, grp_bad);

  a_pair_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pair_bad == '0)
  else $error("slot information of region tag %0d read after another region wrote it", slot_tag);

  a_append_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) append_bad == '0)
  else $error("neutral appended to the list of region tag %0d from another region's slot", build_tag);

endmodule

bind avp_bcast avp_bcast_own_chk #(
  .COLS (COLS),
  .ROWS (ROWS),
  .BEATS(NBR_MAX / COLS),
  .SLOTS(SLOTS),
  .TAG_W(TAG_W)
) u_own_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .sq_cls_v   (sq_cls_v),
  .sq_cls_tag (sq_cls_tag),
  .nbr_we     (u_nbr.we_s3),
  .nbr_we_row (u_nbr.row_s3),
  .nbr_we_buf (u_nbr.stage_buf[2]),
  .nbr_rd_buf (u_nbr.nb_rd_buf),
  .nbr_rd_row (u_nbr.nb_rd_row),
  .ne_we      (u_slot.sl_ne_we),
  .ne_buf     (u_slot.sl_ne_buf),
  .ne_row     (u_slot.sl_ne_row),
  .ne_mask    (u_slot.sl_ne_mask),
  .pu_we      (u_slot.sl_pu_we),
  .pu_buf     (u_slot.sl_pu_buf),
  .pu_row     (u_slot.sl_pu_row),
  .p1_v       (u_beat.p1_v),
  .p1_tag     (u_beat.p1_tag),
  .col_used   (u_beat.col_v_next),
  .group_start(u_beat.group_start),
  .beat_tag   (u_beat.beat_tag),
  .grp_buf    (u_slot.sl_grp_buf),
  .grp        (u_slot.sl_grp),
  .row_used   (u_beat.beat_row_v),
  .slot_read  (u_beat.slot_read),
  .slot_tag   (u_beat.slot_tag),
  .pair_buf   (u_slot.sl_pair_buf),
  .pair       (u_slot.sl_pair),
  .pair_kind  (u_beat.slot_kind_next),
  .append_v   (append_v),
  .build_tag  (build_tag),
  .row_buf    (u_slot.sl_row_buf),
  .row        (u_slot.sl_row),
  .append_used(nbr_in_mask)
);
