// Schedule, set ownership and pipeline clock gates of the vertex finder
module avp_vertex_chk #(
  parameter int LANES      = 6,
  parameter int TAG_W      = 3,
  parameter int BIN_IDX_W  = 8,
  parameter int VTX_LAT    = 16,
  parameter int ARG_LAT    = 3,
  parameter int OUT_STAGES = 2
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [    LANES-1:0] rx_hist_we,
  input logic                 rx_hist_set,
  input logic                 sq_vtx_v,
  input logic [    TAG_W-1:0] sq_vtx_tag,
  input logic                 vx_rd_v,
  input logic                 vx_rd_busy,
  input logic                 vx_rd_set,
  input logic                 vx_rd_last,
  input logic                 vx_clr_en,
  input logic                 vx_valid,
  input logic [    TAG_W-1:0] vx_tag,
  input logic [BIN_IDX_W-1:0] vx_bin
);

  `include "avp_params.vh"

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = VTX_LAT > OUT_STAGES ? VTX_LAT : OUT_STAGES;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // VERTEX OFFSET
  /* verilator lint_off TICKCOUNT */
  a_valid_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_vtx_v |-> ##VTX_LAT(out_of_reset < VTX_LAT || vx_valid && vx_tag == $past(
    sq_vtx_tag, VTX_LAT
  )));

  a_valid_cause :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= VTX_LAT && vx_valid |-> $past(
    sq_vtx_v, VTX_LAT
  ));

  // The result is not delayed with its valid, so it must hold until then
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset >= OUT_STAGES && vx_valid |-> vx_bin == $past(
    vx_bin, OUT_STAGES
  ) && vx_tag == $past(
    vx_tag, OUT_STAGES
  ));
  /* verilator lint_on TICKCOUNT */

  a_strobe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sq_vtx_v |-> !vx_rd_busy);

  // SET OWNERSHIP
  // A write reaches its bin one cycle after the port, so the last write of a
  // region comes before the cycle of the strobe.
  a_write_before_readout :
  assert property (@(posedge clk) disable iff (!rst_n) sq_vtx_v |-> !($past(
    |rx_hist_we
  ) && $past(
    rx_hist_set
  ) == sq_vtx_tag[0]));

  a_no_write_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n) vx_rd_v |-> !((|rx_hist_we) && rx_hist_set == vx_rd_set));

  a_clear_at_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) vx_clr_en == (vx_rd_v && vx_rd_last));

  // PIPELINE GATES
  // Each gate is open exactly in the cycles in which its stage loads an item.
  // The need of a stage is the strobe delayed by its place in the pipeline:
  // BEATS readout beats, three registered stages, then ARG_STAGES stages of
  // the argmax tree, two comparison levels each.
  localparam int BEATS = AVP_BINS / AVP_RDBINS;
  localparam int ARG_STAGES = ($clog2(AVP_RDBINS) + 1) / 2;
  localparam int DEPTH = BEATS + 2 + ARG_STAGES;

  logic [      DEPTH:1] strobe_d;
  logic [4+ARG_LAT-1:0] gate_open;
  logic [4+ARG_LAT-1:0] gate_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) strobe_d <= '0;
    else strobe_d <= {strobe_d[DEPTH-1:1], sq_vtx_v};
  end

  assign gate_open[0] = avp_vertex.u_gate_s1.en_latch;
  assign gate_open[1] = avp_vertex.u_gate_s2.en_latch;
  assign gate_open[2] = avp_vertex.u_gate_s3.en_latch;
  assign gate_open[3] = avp_vertex.u_gate_first.en_latch;
  assign gate_need[0] = |strobe_d[BEATS-1:1];
  assign gate_need[1] = |strobe_d[BEATS:1];
  assign gate_need[2] = |strobe_d[BEATS+1:2];
  assign gate_need[3] = sq_vtx_v;

  for (genvar stage = 0; stage < ARG_LAT; stage++) begin : g_arg
    assign gate_open[4+stage] = avp_vertex.u_argmax.g_stage[stage].u_gate.en_latch;
    assign gate_need[4+stage] = |strobe_d[BEATS+2+stage:3+stage];
  end

  initial begin
    a_argmax_depth : assert (ARG_LAT == ARG_STAGES);
  end

  a_stage_gates :
  assert property (@(posedge clk) disable iff (!rst_n) gate_open == gate_need)
  else $error("vertex stage gates open %b, loads %b", gate_open, gate_need);

  a_result_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    avp_vertex.u_gate_s7.en_latch == |strobe_d[BEATS+2+ARG_STAGES:3+ARG_STAGES])
  else $error("vertex result gate open %b", avp_vertex.u_gate_s7.en_latch);

endmodule

bind avp_vertex avp_vertex_chk #(
  .LANES     (LANES),
  .TAG_W     (TAG_W),
  .BIN_IDX_W (BIN_IDX_W),
  .VTX_LAT   (VTX_LAT),
  .ARG_LAT   (ARG_LAT),
  .OUT_STAGES(OUT_STAGES)
) u_chk (.*);
