// Schedule and occupancy checks of the broadcast scheduler
module avp_bcast_chk #(
  parameter int COLS = 8,
  parameter int ROWS = 16,
  parameter int BEATS = 12,
  parameter int TAG_W = 3,
  parameter int NBR_MAX = 96,
  parameter int SLOTS = 48,
  parameter int INTERVAL = 36
) (
  input wire clk,
  input wire rst_n,
  input wire sq_cls_v,
  input wire sq_bc_v,
  input wire [TAG_W-1:0] sq_bc_tag,
  input wire sq_alpha_v,
  input wire [TAG_W-1:0] sq_alpha_tag,
  input wire ns_rd_en,
  input wire [2:0] ns_rd_beat,
  input wire bc_beat_v,
  input wire [TAG_W-1:0] bc_tag,
  input wire [1:0] bc_group,
  input wire [3:0] bc_beat,
  input wire bc_first,
  input wire bc_last,
  input wire [ROWS-1:0] bc_row_v,
  input wire [COLS-1:0] bc_col_v,
  input wire bc_info_v,
  input wire [6:0] bc_nbr_n,
  input wire [6:0] bc_pv_n,
  input wire [5:0] bc_slot_n,
  input wire bc_capped,
  input wire [3:0] bc_chg_n,
  input wire bc_slot_v,
  input wire [TAG_W-1:0] bc_slot_tag,
  input wire [3:0] bc_slot_kind,
  input wire nbr_in_v,
  input wire build_nbuf,
  input wire nbr_rd_buf,
  input wire ne_wr_v,
  input wire [COLS-1:0] pu_we_s1,
  input wire [1:0] build_sbuf,
  input wire [1:0] beat_sbuf,
  input wire [1:0] slot_sbuf
);

  // REGION SPACING
  int unsigned since_cls;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_cls <= INTERVAL;
    end else if (sq_cls_v) begin
      since_cls <= 1;
    end else if (since_cls < INTERVAL) begin
      since_cls <= since_cls + 1;
    end
  end

  a_region_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sq_cls_v |-> since_cls >= INTERVAL);

  // STROBES AGAINST THE SCHEDULE
  a_bc_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_bc_v |-> bc_beat_v && bc_first && (bc_group == 2'd0) && (bc_tag == sq_bc_tag));

  a_bc_first_has_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) bc_beat_v && bc_first && (bc_group == 2'd0) |-> sq_bc_v);

  a_alpha_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_alpha_v |-> bc_slot_v && (bc_slot_tag == sq_alpha_tag));

  // BEAT SEQUENCE
  a_first_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    bc_beat_v |-> (bc_first == (bc_beat == 4'd0)) && (bc_last == (bc_beat == 4'(BEATS - 1))));

  a_beat_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    bc_beat_v && !bc_last |=> bc_beat_v && (bc_beat == $past(bc_beat) + 4'd1) && (bc_group == $past(bc_group)) &&
                              (bc_tag == $past(bc_tag)));

  a_group_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    bc_beat_v && bc_last && (bc_group != 2'd2) |=> bc_beat_v && bc_first && (bc_group == $past(bc_group) + 2'd1));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !bc_beat_v |-> (bc_row_v == '0) && (bc_col_v == '0));

  // Valid neighbors always fill the low columns
  a_col_packed :
  assert property (@(posedge clk) disable iff (!rst_n) bc_beat_v |-> ((bc_col_v & (bc_col_v + 1'b1)) == '0));

  // OCCUPANCY
  a_info_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    bc_info_v |-> (bc_nbr_n <= 7'(NBR_MAX)) && (bc_pv_n <= 7'(NBR_MAX)) && (bc_slot_n <= 6'(SLOTS)) &&
                  (!bc_capped || (bc_nbr_n == 7'(NBR_MAX))));

  a_chg_range :
  assert property (@(posedge clk) disable iff (!rst_n) bc_chg_n <= 4'(COLS));

  a_neutral_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ns_rd_en |-> ns_rd_beat <= 3'd5);

  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    bc_slot_v |-> (bc_slot_kind[1:0] != 2'd3) && (bc_slot_kind[3:2] != 2'd3));

  // BUFFER OWNERSHIP
  // A region builds into buffers that no earlier region still reads
  wire slot_write = ne_wr_v || (pu_we_s1 != '0);

  a_nbr_buffer_apart :
  assert property (@(posedge clk) disable iff (!rst_n) nbr_in_v && bc_beat_v |-> nbr_rd_buf != build_nbuf);

  a_slot_buffer_apart_beats :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write && bc_beat_v |-> beat_sbuf != build_sbuf);

  a_slot_buffer_apart_info :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write && bc_slot_v |-> slot_sbuf != build_sbuf);

  a_slot_buffers_three :
  assert property (@(posedge clk) disable iff (!rst_n) build_sbuf != 2'd3);

endmodule

bind avp_bcast avp_bcast_chk #(
  .COLS(COLS),
  .ROWS(ROWS),
  .BEATS(BEATS),
  .TAG_W(TAG_W),
  .NBR_MAX(NBR_MAX),
  .SLOTS(SLOTS)
) u_chk (
  .*
);
