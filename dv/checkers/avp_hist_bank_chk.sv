// Histogram set clock gates, set ownership and readout against a bin model
module avp_hist_bank_chk #(
  parameter int BINS   = 256,
  parameter int BIN_W  = 12,
  parameter int RDBINS = 32
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           wr_en_s1,
  input logic                           wr_set_s1,
  input logic [       $clog2(BINS)-1:0] wr_bin_s1,
  input logic [              BIN_W-1:0] wr_inc_s1,
  input logic                           vx_rd_set,
  input logic [$clog2(BINS/RDBINS)-1:0] vx_rd_beat,
  input logic [   (RDBINS+1)*BIN_W-1:0] vx_rd_bins,
  input logic                           vx_clr_en,
  input logic                           vx_clr_set,
  input logic                           vx_clr_all,
  input logic [                    1:0] gate_open    // latched enable of each set gate
);

  localparam int BEATS = BINS / RDBINS;

  logic [1:0] gate_need;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      gate_need[set] = (wr_en_s1 && 32'(wr_set_s1) == set) || (vx_clr_en && 32'(vx_clr_set) == set) || vx_clr_all;
    end
  end

  // GATE OPEN ONLY FOR WRITE OR CLEAR
  a_gate_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (gate_open & ~gate_need) == '0)
  else $error("histogram set gate open in an idle cycle (open %b, needed %b)", gate_open, gate_need);

  // SET OWNERSHIP
  // A clear follows every readout by one cycle with the same set and beat, so
  // the pair of cycles is judged at the clear.
  a_no_write_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n)
    vx_clr_en && !vx_clr_all |-> !(wr_en_s1 && wr_set_s1 == vx_clr_set)
                                 && !($past(
    wr_en_s1
  ) && $past(
    wr_set_s1
  ) == vx_clr_set))
  else $error("histogram set %0d updated during its readout", vx_clr_set);

  // BIN MODEL
  // Bins saturate and return to zero once they are read out.
  logic [           BIN_W-1:0] model       [2*BINS];
  logic [(RDBINS+1)*BIN_W-1:0] model_rd;
  logic                        model_known;
  logic [             BIN_W:0] model_sum;

  assign model_sum = {1'b0, model[{wr_set_s1, wr_bin_s1}]} + {1'b0, wr_inc_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_known <= 1'b0;
    end else if (vx_clr_all) begin
      model_known <= 1'b1;
      for (int bin = 0; bin < 2 * BINS; bin++) model[bin] <= '0;
    end else begin
      if (wr_en_s1) begin
        model[{wr_set_s1, wr_bin_s1}] <= model_sum[BIN_W] ? '1 : model_sum[BIN_W-1:0];
      end
      if (vx_clr_en) begin
        for (int slot = 0; slot < RDBINS; slot++) begin
          model[{vx_clr_set, $clog2(BINS)'(int'($past(vx_rd_beat))*RDBINS+slot)}] <= '0;
        end
      end
    end
  end

  always_comb begin
    model_rd = '0;
    for (int slot = 0; slot < RDBINS; slot++) begin
      model_rd[slot*BIN_W+:BIN_W] = model[{vx_rd_set, $clog2(BINS)'(int'(vx_rd_beat)*RDBINS+slot)}];
    end
    if (int'(vx_rd_beat) < BEATS - 1) begin
      model_rd[RDBINS*BIN_W+:BIN_W] = model[{vx_rd_set, $clog2(BINS)'((int'(vx_rd_beat)+1)*RDBINS)}];
    end
  end

  a_readout_model :
  assert property (@(posedge clk) disable iff (!rst_n) vx_clr_en && !vx_clr_all && model_known |-> $past(
    vx_rd_bins
  ) == $past(
    model_rd
  ))
  else $error("histogram readout of set %0d differs from the bin model", vx_clr_set);

endmodule

bind avp_hist_bank avp_hist_bank_chk #(
  .BINS  (BINS),
  .BIN_W (BIN_W),
  .RDBINS(RDBINS)
) u_chk (
  .gate_open({g_set[1].u_gate.en_latch, g_set[0].u_gate.en_latch}),
  .*
);
