// Sorted candidate array with compare-ahead insertion of a pre-sorted batch
module avp_sort_array (
  clk,
  rst_n,
  test_en,
  sa_in_v,
  sa_in_key,
  sa_in_idx,
  sa_in_word,
  sa_clear,
  sa_arr_v,
  sa_arr_word,
  sa_busy
);

  `include "avp_params.vh"
  `include "avp_word.vh"

  parameter integer KMAX = AVP_KMAX;
  parameter integer INS = 6;  // insertions per cycle
  parameter integer KEY_W = AVP_PT_W;
  parameter integer IDX_W = AVP_IDX_W;
  parameter integer DATA_W = AVP_DATA_W;

  localparam integer SRC = 2 * INS + 1;  // old entries at shift 0..INS, then new items
  localparam integer ORD_W = KEY_W + IDX_W;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire [INS-1:0] sa_in_v;
  input wire [INS*KEY_W-1:0] sa_in_key;
  input wire [INS*IDX_W-1:0] sa_in_idx;
  input wire [INS*DATA_W-1:0] sa_in_word;
  input wire sa_clear;
  output reg [KMAX-1:0] sa_arr_v;
  output reg [KMAX*DATA_W-1:0] sa_arr_word;
  output wire sa_busy;

  // ARRAY
  reg     [ KMAX*KEY_W-1:0] sa_arr_key;
  reg     [ KMAX*IDX_W-1:0] sa_arr_idx;

  // BATCH BEING INSERTED
  reg     [        INS-1:0] sa_v_s4;
  reg     [  INS*KEY_W-1:0] sa_key_s4;
  reg     [  INS*IDX_W-1:0] sa_idx_s4;
  reg     [ INS*DATA_W-1:0] sa_word_s4;

  // RAW COMPARE BITS AND LAST MOVE
  reg     [   KMAX*INS-1:0] sa_cmp_arr_s4;  // [j*INS+k] item k beats the entry that was at j
  reg     [    INS*INS-1:0] sa_cmp_new_s4;  // [m*INS+k] item k beats item m of the last batch
  reg     [   KMAX*SRC-1:0] sa_move;  // source of each entry in the last batch update
  reg                       sa_moved;  // last update inserted a batch

  reg     [   KMAX*INS-1:0] sa_cmp_arr;
  reg     [    INS*INS-1:0] sa_cmp_new;
  reg     [   KMAX*INS-1:0] sa_beat;
  reg     [   KMAX*SRC-1:0] sa_take;
  reg     [   KMAX*SRC-1:0] sa_last_move;
  reg     [       KMAX-1:0] sa_next_v;
  reg     [ KMAX*KEY_W-1:0] sa_next_key;
  reg     [ KMAX*IDX_W-1:0] sa_next_idx;
  wire                      sa_batch_gclk;
  wire                      sa_arr_gclk;
  reg     [KMAX*DATA_W-1:0] sa_next_word;
  reg     [      ORD_W-1:0] sa_ord_a;
  reg     [      ORD_W-1:0] sa_ord_b;
  reg                       sa_hi;
  reg                       sa_lo;

  integer                   j;
  integer                   k;
  integer                   m;
  integer                   p;

  assign sa_busy = |sa_v_s4;

  // COMPARE STAGE
  // Keys are ordered on {key, ~idx}, so a tie goes to the lower index.
  always @(*) begin
    for (k = 0; k < INS; k = k + 1) begin
      sa_ord_a = {sa_in_key[k*KEY_W+:KEY_W], ~sa_in_idx[k*IDX_W+:IDX_W]};
      for (j = 0; j < KMAX; j = j + 1) begin
        sa_ord_b            = {sa_arr_key[j*KEY_W+:KEY_W], ~sa_arr_idx[j*IDX_W+:IDX_W]};
        sa_cmp_arr[j*INS+k] = sa_in_v[k] & (~sa_arr_v[j] | (sa_ord_a > sa_ord_b));
      end
      for (m = 0; m < INS; m = m + 1) begin
        sa_ord_b            = {sa_key_s4[m*KEY_W+:KEY_W], ~sa_idx_s4[m*IDX_W+:IDX_W]};
        sa_cmp_new[m*INS+k] = sa_in_v[k] & (~sa_v_s4[m] | (sa_ord_a > sa_ord_b));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_v_s4 <= {INS{1'b0}};
    end else begin
      sa_v_s4 <= sa_in_v;
    end
  end

  // The batch registers load only with a valid item. Items of a batch with
  // sa_v_s4 low are masked out of every compare and select, so what they hold
  // is never used.
  avp_clock_gate u_gate_batch (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (|sa_in_v),
    .test_en(test_en),
    .gclk   (sa_batch_gclk)
  );

  always @(posedge sa_batch_gclk) begin
    sa_key_s4     <= sa_in_key;
    sa_idx_s4     <= sa_in_idx;
    sa_word_s4    <= sa_in_word;
    sa_cmp_arr_s4 <= sa_cmp_arr;
    sa_cmp_new_s4 <= sa_cmp_new;
  end

  // COMPARE BITS FOLLOW THE LAST MOVE
  // The batch was compared with the array as it stood before the last update,
  // so its bits are steered like the entries. This keeps the 24-bit compare out
  // of the update loop, which then holds only the select. An update without a
  // batch leaves every entry in place, and sa_move is not clocked for it.
  always @(*) begin
    for (p = 0; p < KMAX; p = p + 1) begin
      sa_last_move[p*SRC] = sa_move[p*SRC] | ~sa_moved;
      for (m = 1; m < SRC; m = m + 1) begin
        sa_last_move[p*SRC+m] = sa_move[p*SRC+m] & sa_moved;
      end
    end
  end

  always @(*) begin
    sa_beat = {KMAX * INS{1'b0}};
    for (p = 0; p < KMAX; p = p + 1) begin
      for (m = 0; m <= INS; m = m + 1) begin
        if (p >= m && sa_last_move[p*SRC+m]) begin
          sa_beat[p*INS+:INS] = sa_beat[p*INS+:INS] | sa_cmp_arr_s4[(p-m)*INS+:INS];
        end
      end
      for (m = 0; m < INS; m = m + 1) begin
        if (sa_last_move[p*SRC+INS+1+m]) begin
          sa_beat[p*INS+:INS] = sa_beat[p*INS+:INS] | sa_cmp_new_s4[m*INS+:INS];
        end
      end
      sa_beat[p*INS+:INS] = sa_beat[p*INS+:INS] & sa_v_s4;
    end
  end

  // SELECT
  // An old entry at j moves down by the number of items that beat it, and item
  // k lands where its beat bits change from 0 to 1. Both are two-input terms.
  always @(*) begin
    sa_take = {KMAX * SRC{1'b0}};
    sa_hi   = 1'b0;
    sa_lo   = 1'b0;
    for (p = 0; p < KMAX; p = p + 1) begin
      for (m = 0; m <= INS; m = m + 1) begin
        if (p >= m) begin
          sa_hi            = (m == 0) ? 1'b1 : sa_beat[(p-m)*INS+m-1];
          sa_lo            = (m == INS) ? 1'b0 : sa_beat[(p-m)*INS+m];
          sa_take[p*SRC+m] = sa_hi & ~sa_lo;
        end
      end
      for (k = 0; k < INS; k = k + 1) begin
        if (p >= k) begin
          sa_hi                  = sa_beat[(p-k)*INS+k];
          sa_lo                  = (p == k) ? 1'b0 : sa_beat[(p-k-1)*INS+k];
          sa_take[p*SRC+INS+1+k] = sa_hi & ~sa_lo;
        end
      end
    end
  end

  always @(*) begin
    sa_next_v    = {KMAX{1'b0}};
    sa_next_key  = {KMAX * KEY_W{1'b0}};
    sa_next_idx  = {KMAX * IDX_W{1'b0}};
    sa_next_word = {KMAX * DATA_W{1'b0}};
    for (p = 0; p < KMAX; p = p + 1) begin
      for (m = 0; m <= INS; m = m + 1) begin
        if (p >= m && sa_take[p*SRC+m]) begin
          sa_next_v[p]                   = sa_next_v[p] | sa_arr_v[p-m];
          sa_next_key[p*KEY_W+:KEY_W]    = sa_next_key[p*KEY_W+:KEY_W] | sa_arr_key[(p-m)*KEY_W+:KEY_W];
          sa_next_idx[p*IDX_W+:IDX_W]    = sa_next_idx[p*IDX_W+:IDX_W] | sa_arr_idx[(p-m)*IDX_W+:IDX_W];
          sa_next_word[p*DATA_W+:DATA_W] = sa_next_word[p*DATA_W+:DATA_W] | sa_arr_word[(p-m)*DATA_W+:DATA_W];
        end
      end
      for (k = 0; k < INS; k = k + 1) begin
        if (sa_take[p*SRC+INS+1+k]) begin
          sa_next_v[p]                   = sa_next_v[p] | sa_v_s4[k];
          sa_next_key[p*KEY_W+:KEY_W]    = sa_next_key[p*KEY_W+:KEY_W] | sa_key_s4[k*KEY_W+:KEY_W];
          sa_next_idx[p*IDX_W+:IDX_W]    = sa_next_idx[p*IDX_W+:IDX_W] | sa_idx_s4[k*IDX_W+:IDX_W];
          sa_next_word[p*DATA_W+:DATA_W] = sa_next_word[p*DATA_W+:DATA_W] | sa_word_s4[k*DATA_W+:DATA_W];
        end
      end
    end
  end

  // UPDATE
  // A clear leaves every entry in place with no move, so a batch compared
  // against the old contents would be misplaced. The schedule keeps the
  // pipeline empty on a clear and the checker holds it to that.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_arr_v <= {KMAX{1'b0}};
      sa_moved <= 1'b0;
    end else if (sa_clear) begin
      sa_arr_v <= {KMAX{1'b0}};
      sa_moved <= 1'b0;
    end else begin
      sa_arr_v <= sa_next_v;
      sa_moved <= sa_busy;
    end
  end

  // Without a valid item in the batch every entry selects itself, so the
  // entries are clocked only while a batch is inserted.
  avp_clock_gate u_gate_array (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (sa_busy),
    .test_en(test_en),
    .gclk   (sa_arr_gclk)
  );

  always @(posedge sa_arr_gclk) begin
    if (sa_busy) begin
      sa_arr_key  <= sa_next_key;
      sa_arr_idx  <= sa_next_idx;
      sa_arr_word <= sa_next_word;
    end
  end

  always @(posedge sa_arr_gclk or negedge rst_n) begin
    if (!rst_n) begin
      sa_move <= {(KMAX * SRC) {1'b0}};
    end else if (sa_busy) begin
      sa_move <= sa_take;
    end
  end

endmodule
