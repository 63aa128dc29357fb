// Pipelined argmax over one readout beat, ties to the lowest index
module avp_vertex_argmax (
  clk,
  rst_n,
  vx_test_en,
  vx_in_v,
  vx_in_side,
  vx_in_val,
  vx_out_v,
  vx_out_side,
  vx_out_val,
  vx_out_idx
);

  `include "avp_params.vh"

  parameter integer N = AVP_RDBINS;
  parameter integer VAL_W = 17;
  parameter integer SIDE_W = 1;

  localparam integer LEVELS = $clog2(N);
  localparam integer IDX_W = (LEVELS > 0) ? LEVELS : 1;
  localparam integer LAT = (LEVELS + 1) / 2;

  input wire clk;
  input wire rst_n;
  input wire vx_test_en;
  input wire vx_in_v;
  input wire [SIDE_W-1:0] vx_in_side;
  input wire [N*VAL_W-1:0] vx_in_val;
  output wire vx_out_v;
  output wire [SIDE_W-1:0] vx_out_side;
  output wire [VAL_W-1:0] vx_out_val;
  output wire [IDX_W-1:0] vx_out_idx;

  // Stage s reduces over levels 2s and 2s + 1 of the tree
  function integer stage_out;
    input integer stage;
    begin
      stage_out = N >> ((2 * stage + 2 < LEVELS) ? 2 * stage + 2 : LEVELS);
    end
  endfunction

  function integer stage_base;
    input integer stage;
    integer earlier;
    begin
      stage_base = 0;
      for (earlier = 0; earlier < stage; earlier = earlier + 1) begin
        stage_base = stage_base + stage_out(earlier);
      end
    end
  endfunction

  localparam integer SLOTS = stage_base(LAT);

  wire    [SLOTS*VAL_W-1:0] stage_val_q;
  wire    [SLOTS*IDX_W-1:0] stage_idx_q;
  reg     [SLOTS*VAL_W-1:0] stage_val;
  reg     [SLOTS*IDX_W-1:0] stage_idx;

  reg     [      VAL_W-1:0] work_val    [0:N-1];
  reg     [      IDX_W-1:0] work_idx    [0:N-1];

  integer                   stage;
  integer                   level;
  integer                   node;

  // COMPARE TREE
  always @(*) begin
    for (stage = 0; stage < LAT; stage = stage + 1) begin
      for (node = 0; node < N; node = node + 1) begin
        if (node >= (N >> (2 * stage))) begin
          work_val[node] = {VAL_W{1'b0}};
          work_idx[node] = {IDX_W{1'b0}};
        end else if (stage == 0) begin
          work_val[node] = vx_in_val[node*VAL_W+:VAL_W];
          work_idx[node] = node[IDX_W-1:0];
        end else begin
          work_val[node] = stage_val_q[(stage_base(stage-1)+node)*VAL_W+:VAL_W];
          work_idx[node] = stage_idx_q[(stage_base(stage-1)+node)*IDX_W+:IDX_W];
        end
      end

      for (level = 2 * stage; level < 2 * stage + 2 && level < LEVELS; level = level + 1) begin
        for (node = 0; node < (N >> (level + 1)); node = node + 1) begin
          // The right entry covers higher bins and must be strictly larger
          if (work_val[2*node+1] > work_val[2*node]) begin
            work_val[node] = work_val[2*node+1];
            work_idx[node] = work_idx[2*node+1];
          end else begin
            work_val[node] = work_val[2*node];
            work_idx[node] = work_idx[2*node];
          end
        end
      end

      for (node = 0; node < stage_out(stage); node = node + 1) begin
        stage_val[(stage_base(stage)+node)*VAL_W+:VAL_W] = work_val[node];
        stage_idx[(stage_base(stage)+node)*IDX_W+:IDX_W] = work_idx[node];
      end
    end
  end

  // STAGE REGISTERS
  // Each stage loads only when its input holds a beat, and its valid bit
  // stays on the free-running clock.
  reg  [       LAT-1:0] side_v_q;
  wire [       LAT-1:0] stage_load;
  wire [LAT*SIDE_W-1:0] side_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_v_q <= {LAT{1'b0}};
    end else begin
      side_v_q <= stage_load;
    end
  end

  genvar step;

  generate
    for (step = 0; step < LAT; step = step + 1) begin : g_stage
      localparam integer BASE = stage_base(step);
      localparam integer WIDTH = stage_out(step);

      wire                   stage_gclk;
      wire [     SIDE_W-1:0] side_in;
      reg  [WIDTH*VAL_W-1:0] val_q;
      reg  [WIDTH*IDX_W-1:0] idx_q;
      reg  [     SIDE_W-1:0] side_hold_q;

      if (step == 0) begin : g_first
        assign stage_load[step] = vx_in_v;
        assign side_in          = vx_in_side;
      end else begin : g_next
        assign stage_load[step] = side_v_q[step-1];
        assign side_in          = side_q[(step-1)*SIDE_W+:SIDE_W];
      end

      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (stage_load[step]),
        .test_en(vx_test_en),
        .gclk   (stage_gclk)
      );

      always @(posedge stage_gclk) begin
        if (stage_load[step]) begin
          val_q       <= stage_val[BASE*VAL_W+:WIDTH*VAL_W];
          idx_q       <= stage_idx[BASE*IDX_W+:WIDTH*IDX_W];
          side_hold_q <= side_in;
        end
      end

      assign stage_val_q[BASE*VAL_W+:WIDTH*VAL_W] = val_q;
      assign stage_idx_q[BASE*IDX_W+:WIDTH*IDX_W] = idx_q;
      assign side_q[step*SIDE_W+:SIDE_W]          = side_hold_q;
    end
  endgenerate

  assign vx_out_val  = stage_val_q[(SLOTS-1)*VAL_W+:VAL_W];
  assign vx_out_idx  = stage_idx_q[(SLOTS-1)*IDX_W+:IDX_W];
  assign vx_out_v    = side_v_q[LAT-1];
  assign vx_out_side = side_q[(LAT-1)*SIDE_W+:SIDE_W];

endmodule
