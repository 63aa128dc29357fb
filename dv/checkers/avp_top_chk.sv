// Fixed latency from T0 to the first output word of every region
module avp_top_chk (
  clk,
  sys_rst_n,
  rx_t0,
  m0_axis_tvalid,
  m0_axis_tready,
  m0_axis_tlast,
  m1_axis_tvalid,
  m1_axis_tready,
  m1_axis_tlast,
  pw_eng_inc
);

  `include "avp_params.vh"
  `include "avp_sched.vh"

  // T0 of the receiver is one cycle after the T0 the interface names
  localparam int FIRST_AT = AVP_LATENCY - AVP_IN_BUF_LAT;

  input logic clk;
  input logic sys_rst_n;
  input logic rx_t0;
  input logic m0_axis_tvalid;
  input logic m0_axis_tready;
  input logic m0_axis_tlast;
  input logic m1_axis_tvalid;
  input logic m1_axis_tready;
  input logic m1_axis_tlast;
  input logic [AVP_ENG_INC_W-1:0] pw_eng_inc;

  wire  [ 1:0] tvalid = {m1_axis_tvalid, m0_axis_tvalid};
  wire  [ 1:0] tready = {m1_axis_tready, m0_axis_tready};
  wire  [ 1:0] tlast = {m1_axis_tlast, m0_axis_tlast};

  // FRAMES SINCE RESET
  logic [ 7:0] t0_count;
  logic [15:0] ends;  // trailers transferred, lane 1 in the upper byte
  logic [ 1:0] mid;  // a candidate word left since the last trailer
  logic [ 1:0] unheld;  // no cycle with tvalid high and tready low since reset

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      t0_count <= '0;
      ends     <= '0;
      mid      <= '0;
      unheld   <= '1;
    end else begin
      t0_count <= t0_count + 8'(rx_t0);
      for (int lane = 0; lane < 2; lane++) begin
        if (tvalid[lane] && tready[lane]) begin
          ends[lane*8+:8] <= ends[lane*8+:8] + 8'(tlast[lane]);
          mid[lane]       <= !tlast[lane];
        end
      end
      unheld <= unheld & ~(tvalid & ~tready);
    end
  end

  function automatic logic [1:0] ends_at(input logic [15:0] lane_ends, input logic [7:0] count);
    ends_at = {lane_ends[15:8] == count, lane_ends[7:0] == count};
  endfunction

  // CYCLES OUT OF RESET
  // A property that looks back N cycles is enabled from the N-th cycle after
  // reset, so that it never takes a sample from before the reset.
  localparam int LOOKBACK_MAX = FIRST_AT;

  int out_of_reset;  // 1 in the first cycle after reset, held at LOOKBACK_MAX

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) out_of_reset <= 1;
    else if (out_of_reset < LOOKBACK_MAX) out_of_reset <= out_of_reset + 1;
  end

  // FIRST WORD AT T0 + 180
  // On a lane never held since reset, the first word of the k-th region after
  // reset is shown exactly FIRST_AT cycles after the receiver's T0, after the
  // trailers of the k - 1 regions before it and no other word of its frame.
  /* verilator lint_off TICKCOUNT */
  a_first_word_latency :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
    rx_t0 |-> ##FIRST_AT(out_of_reset < FIRST_AT || (~unheld | (tvalid & ~mid & ends_at(
    ends, $past(t0_count, FIRST_AT)
  ))) == '1))
  else $error("first word of a region not shown %0d cycles after T0 on a lane never held", FIRST_AT + 1);
  /* verilator lint_on TICKCOUNT */

  // ENGINE DUTY
  // The engine counter must add COLS engine-cycles for every engine row whose
  // capture gate is open. The increment is not a port of the pair array, so
  // the gates are counted here rather than in the array's own checker.
  logic [AVP_ROWS-1:0] row_gate_open;

  for (genvar row = 0; row < AVP_ROWS; row++) begin : g_row_gate
    assign row_gate_open[row] = avp_top.u_pair_array.g_row[row].u_row.u_gate_capture.en_latch;
  end

  a_engine_count_gates :
  assert property (@(posedge clk) disable iff (!sys_rst_n) int'(pw_eng_inc) == AVP_COLS * $countones(row_gate_open))
  else $error("engine increment %0d with %0d row gates open", pw_eng_inc, $countones(row_gate_open));

endmodule

bind avp_top avp_top_chk u_chk (.*);
