// Packs the marked lanes of a beat into consecutive columns from a start column
module avp_bcast_place (
  pl_mask,
  pl_data,
  pl_start,
  pl_col_v,
  pl_col_data,
  pl_count
);

  `include "avp_params.vh"

  parameter integer LANES = AVP_COLS;
  parameter integer DATA_W = 8;

  localparam integer SEL_W = $clog2(LANES);

  input wire [LANES-1:0] pl_mask;
  input wire [LANES*DATA_W-1:0] pl_data;
  input wire [SEL_W-1:0] pl_start;
  output wire [LANES-1:0] pl_col_v;
  output wire [LANES*DATA_W-1:0] pl_col_data;
  output wire [SEL_W:0] pl_count;

  // LANE RANKS
  // Rank i counts the marked lanes below lane i, so the marked lanes keep their order. Each
  // rank is its own count rather than one running sum, which would chain the adders.
  reg     [LANES*SEL_W-1:0] rank;
  reg     [        SEL_W:0] below;
  integer                   lane;
  integer                   other;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      below = {(SEL_W + 1) {1'b0}};
      for (other = 0; other < lane; other = other + 1) begin
        below = below + {{SEL_W{1'b0}}, pl_mask[other]};
      end
      rank[lane*SEL_W+:SEL_W] = below[SEL_W-1:0];
    end
  end

  reg [SEL_W:0] total;

  always @(*) begin
    total = {(SEL_W + 1) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      total = total + {{SEL_W{1'b0}}, pl_mask[lane]};
    end
  end

  assign pl_count = total;

  // COLUMN SELECT
  genvar col;
  generate
    for (col = 0; col < LANES; col = col + 1) begin : g_col
      wire    [ SEL_W-1:0] want = col[SEL_W-1:0] - pl_start;
      reg     [DATA_W-1:0] picked;
      reg                  hit;
      integer              src;

      always @(*) begin
        picked = {DATA_W{1'b0}};
        hit    = 1'b0;
        for (src = 0; src < LANES; src = src + 1) begin
          if (pl_mask[src] && (rank[src*SEL_W+:SEL_W] == want)) begin
            picked = picked | pl_data[src*DATA_W+:DATA_W];
            hit    = 1'b1;
          end
        end
      end

      assign pl_col_v[col]                   = hit;
      assign pl_col_data[col*DATA_W+:DATA_W] = picked;
    end
  endgenerate

endmodule
