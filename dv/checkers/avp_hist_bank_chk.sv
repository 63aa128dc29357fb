// Histogram group clock gates, valid bits and readout against a bin model
module avp_hist_bank_chk #(
  parameter int BINS       = 256,
  parameter int BIN_W      = 12,
  parameter int RDBINS     = 32,
  parameter int GROUP_BINS = 16
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          vx_wr_en,
  input logic [      $clog2(BINS)-1:0] vx_wr_bin,
  input logic [             BIN_W-1:0] vx_wr_inc,
  input logic                          vx_wr_set,
  input logic                          wr_en_s1,
  input logic [ 2*BINS/GROUP_BINS-1:0] wr_group_s1,
  input logic [        GROUP_BINS-1:0] wr_slot_s1,
  input logic [ 2*BINS/GROUP_BINS-1:0] valid_q,
  input logic [       BINS/RDBINS-1:0] vx_rd_onehot,
  input logic [2*(RDBINS+1)*BIN_W-1:0] vx_rd_bins,
  input logic                          vx_clr_en,
  input logic                          vx_clr_set
);

  localparam int GROUPS = BINS / GROUP_BINS;
  localparam int BEATS = BINS / RDBINS;
  localparam int RD_W = (RDBINS + 1) * BIN_W;

  // WRITE PORT
  // The write is taken from the ports and registered here, so the gates and
  // the bin model do not rely on the bank's own decode.
  logic             write_q;
  int               write_index_q;
  logic [BIN_W-1:0] write_inc_q;
  int               write_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_q <= 1'b0;
    else write_q <= vx_wr_en;
  end

  always_ff @(posedge clk) begin
    write_index_q <= int'(vx_wr_set) * BINS + int'(vx_wr_bin);
    write_inc_q   <= vx_wr_inc;
  end

  assign write_group = write_index_q / GROUP_BINS;

  a_write_register :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en_s1 == write_q);

  // GATES OPEN ONLY FOR THEIR OWN WRITES
  logic [2*GROUPS-1:0] gate_open;
  logic [2*GROUPS-1:0] gate_need;

  for (genvar set = 0; set < 2; set++) begin : g_set
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      assign gate_open[set*GROUPS+group] = avp_hist_bank.g_set[set].g_group[group].u_gate.en_latch;
    end
  end

  always_comb begin
    for (int group = 0; group < 2 * GROUPS; group++) gate_need[group] = write_q && write_group == group;
  end

  a_group_gate :
  assert property (@(posedge clk) disable iff (!rst_n) gate_open == gate_need)
  else $error("histogram group gates open %h, writes need %h", gate_open, gate_need);

  a_input_gate :
  assert property (@(posedge clk) disable iff (!rst_n) avp_hist_bank.u_gate_wr.en_latch == vx_wr_en);

  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en_s1 |-> $onehot(wr_group_s1) && $onehot(wr_slot_s1));

  // SET OWNERSHIP
  a_no_write_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) vx_clr_en |-> !(write_q && write_index_q / BINS == int'(vx_clr_set)))
  else $error("histogram set %0d updated in its clear cycle", vx_clr_set);

  // BIN MODEL
  // Bins saturate, and a clear empties the whole set at once. Every bin reads
  // back from the model, including bins of groups that are not valid.
  logic [ BIN_W-1:0] model       [2*BINS];
  logic [2*RD_W-1:0] model_rd;
  logic              model_hit;
  int                model_index;
  logic [   BIN_W:0] model_sum;

  always_comb begin
    model_hit   = write_q;
    model_index = write_index_q;
    model_sum   = {1'b0, model[model_index]} + {1'b0, write_inc_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bin = 0; bin < 2 * BINS; bin++) model[bin] <= '0;
    end else begin
      if (model_hit) begin
        model[model_index] <= model_sum[BIN_W] ? '1 : model_sum[BIN_W-1:0];
      end
      if (vx_clr_en) begin
        for (int bin = 0; bin < BINS; bin++) model[int'(vx_clr_set)*BINS+bin] <= '0;
      end
    end
  end

  int read_beat;

  always_comb begin
    read_beat = 0;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (vx_rd_onehot[beat]) read_beat = beat;
    end
    model_rd = '0;
    for (int set = 0; set < 2; set++) begin
      for (int slot = 0; slot <= RDBINS; slot++) begin
        if (read_beat * RDBINS + slot < BINS) begin
          model_rd[set*RD_W+slot*BIN_W+:BIN_W] = model[set*BINS+read_beat*RDBINS+slot];
        end
      end
    end
  end

  a_beat_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(vx_rd_onehot));

  a_readout_model :
  assert property (@(posedge clk) disable iff (!rst_n) vx_rd_bins == model_rd)
  else $error("histogram readout of beat %0d differs from the bin model", read_beat);

  // VALID BITS
  logic [2*GROUPS-1:0] model_valid;

  always_comb begin
    for (int group = 0; group < 2 * GROUPS; group++) begin
      model_valid[group] = 1'b0;
      for (int slot = 0; slot < GROUP_BINS; slot++) begin
        model_valid[group] = model_valid[group] | (model[group*GROUP_BINS+slot] != '0);
      end
    end
  end

  a_valid_covers_model :
  assert property (@(posedge clk) disable iff (!rst_n) (model_valid & ~valid_q) == '0)
  else $error("a histogram group holds counts without its valid bit");

endmodule

bind avp_hist_bank avp_hist_bank_chk #(
  .BINS      (BINS),
  .BIN_W     (BIN_W),
  .RDBINS    (RDBINS),
  .GROUP_BINS(GROUP_BINS)
) u_chk (.*);
