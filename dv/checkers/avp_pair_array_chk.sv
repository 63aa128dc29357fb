// Latency and gating checks of the pair array
module avp_pair_array_chk #(
  parameter int ROWS    = 16,
  parameter int COLS    = 8,
  parameter int TAG_W   = 3,
  parameter int GROUP_W = 2,
  parameter int SUM_W   = 40,
  parameter int LATENCY = 14
) (
  input wire                  clk,
  input wire                  rst_n,
  input wire                  bc_beat_v,
  input wire [     TAG_W-1:0] bc_tag,
  input wire [   GROUP_W-1:0] bc_group,
  input wire                  bc_first,
  input wire                  bc_last,
  input wire [      ROWS-1:0] bc_row_v,
  input wire [      COLS-1:0] bc_col_v,
  input wire [      ROWS-1:0] pw_row_en,
  input wire                  pw_array_en,
  input wire                  ar_v,
  input wire [     TAG_W-1:0] ar_tag,
  input wire [   GROUP_W-1:0] ar_group,
  input wire                  ar_first,
  input wire                  ar_last,
  input wire [ROWS*SUM_W-1:0] ar_row_sum,
  input wire [      ROWS-1:0] ar_row_incone
);

  // BEAT HISTORY
  // Kept as shift registers because $past deeper than ten cycles is slow in Verilator.
  localparam int META_W = 1 + TAG_W + GROUP_W + 2;

  logic [META_W-1:0] meta_hist[LATENCY];
  logic [ROWS-1:0] part_hist[LATENCY];
  int unsigned settled;

  wire [ROWS-1:0] takes_part = {ROWS{bc_beat_v && pw_array_en && (bc_col_v != '0)}} & pw_row_en & bc_row_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < LATENCY) begin
      settled <= settled + 1;
    end
  end

  always @(posedge clk) begin
    meta_hist[0] <= {bc_beat_v, bc_tag, bc_group, bc_first, bc_last};
    part_hist[0] <= takes_part;
    for (int i = 1; i < LATENCY; i++) begin
      meta_hist[i] <= meta_hist[i-1];
      part_hist[i] <= part_hist[i-1];
    end
  end

  wire              ready = (settled == LATENCY);
  wire [META_W-1:0] meta_then = meta_hist[LATENCY-1];
  wire [  ROWS-1:0] part_then = part_hist[LATENCY-1];

  // FIXED LATENCY
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> (ar_v == meta_then[META_W-1]));

  a_beat_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready && ar_v |-> ({ar_tag, ar_group, ar_first, ar_last} == meta_then[META_W-2:0]));

  // GATED OR EMPTY ROWS GIVE ZERO
  genvar row;
  generate
    for (row = 0; row < ROWS; row++) begin : g_row
      a_idle_row_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
        ready && ar_v && !part_then[row] |-> (ar_row_sum[row*SUM_W+:SUM_W] == '0) && !ar_row_incone[row]);

      // The accumulators load a row sum only with its in-cone bit
      a_sum_needs_incone :
      assert property (@(posedge clk) disable iff (!rst_n)
        ar_v && (ar_row_sum[row*SUM_W+:SUM_W] != '0) |-> ar_row_incone[row]);
    end
  endgenerate

endmodule

bind avp_pair_array avp_pair_array_chk #(
  .ROWS   (ROWS),
  .COLS   (COLS),
  .TAG_W  (TAG_W),
  .GROUP_W(GROUP_W),
  .SUM_W  (SUM_W),
  .LATENCY(LATENCY)
) u_chk (.*);
