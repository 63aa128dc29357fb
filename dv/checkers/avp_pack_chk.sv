// Packer checks: frames do not overlap, buffer slots, output word format
module avp_pack_chk #(
  parameter int LANES  = 2,
  parameter int WORD_W = 64,
  parameter int DATA_W = 58,
  parameter int TAG_W  = 3,
  parameter int SLOT_W = 2,
  parameter int FLAG_END = 42
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    so_dr_v,
  input logic [TAG_W-1:0]        so_dr_tag,
  input logic                    sq_outrd_v,
  input logic                    pk_rd_run,
  input logic                    pk_wr_run,
  input logic [SLOT_W-1:0]       pk_slot_s1,
  input logic [LANES*WORD_W-1:0] m_tdata,
  input logic [LANES-1:0]        m_tvalid,
  input logic [LANES-1:0]        m_tlast,
  input logic [LANES-1:0]        pk_bp_flag,
  input logic [LANES-1:0]        pk_ev_bp,
  input logic [LANES-1:0]        pk_ev_drop,
  input logic [LANES-1:0]        pk_ev_lost
);

  // FRAMES
  a_frames_apart : assert property (@(posedge clk) disable iff (!rst_n)
    sq_outrd_v |-> !pk_rd_run && !pk_wr_run)
  else $error("output frame started while the previous one runs");

  a_slot_free : assert property (@(posedge clk) disable iff (!rst_n)
    so_dr_v && pk_rd_run |-> so_dr_tag[SLOT_W-1:0] != pk_slot_s1)
  else $error("drain writes the delay buffer slot being read");

  // Judged only after the first rising edge, because registers power up random
  // and an asynchronous reset that starts low gives no edge to clear them
  logic chk_clocked;

  initial chk_clocked = 1'b0;

  always @(posedge clk) chk_clocked <= 1'b1;

  a_quiet_in_reset : assert property (@(negedge clk) chk_clocked && !rst_n |-> m_tvalid == '0);

  // PER LANE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_candidate_format : assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid[lane] && !m_tlast[lane] |-> m_tdata[lane*WORD_W+DATA_W+:WORD_W-DATA_W] == '0);

    a_trailer_format : assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid[lane] && m_tlast[lane] |-> m_tdata[lane*WORD_W+FLAG_END+:WORD_W-FLAG_END] == '0);

    a_bp_event : assert property (@(posedge clk) disable iff (!rst_n)
      pk_ev_bp[lane] |-> pk_bp_flag[lane] && !$past(pk_bp_flag[lane]));

    a_bp_rise_counted : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(pk_bp_flag[lane]) |-> pk_ev_bp[lane]);

    a_drop_or_lost : assert property (@(posedge clk) disable iff (!rst_n)
      !(pk_ev_drop[lane] && pk_ev_lost[lane]));
  end

endmodule

bind avp_pack avp_pack_chk #(
  .LANES   (LANES),
  .WORD_W  (WORD_W),
  .DATA_W  (DATA_W),
  .TAG_W   (TAG_W),
  .SLOT_W  (SLOT_W),
  .FLAG_END(AVP_OTR_FLAG_LSB + AVP_OTR_FLAG_W)
) u_chk (.*);
