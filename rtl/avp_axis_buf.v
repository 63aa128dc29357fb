// Two-word stream buffer with registered ready, valid and data on both sides
module avp_axis_buf (
  clk,
  rst_n,
  test_en,
  in_data,
  in_last,
  in_valid,
  in_ready,
  out_data,
  out_last,
  out_valid,
  out_ready
);

  `include "avp_params.vh"

  parameter integer WIDTH = AVP_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire [WIDTH-1:0] in_data;
  input wire in_last;
  input wire in_valid;
  output reg in_ready;
  output wire [WIDTH-1:0] out_data;
  output reg out_last;
  output reg out_valid;
  input wire out_ready;

  // STATE
  // Kept, so that a field carried twice stays in two registers
  (* keep *)
  reg  [WIDTH-1:0] head_q;  // data presented downstream
  reg  [  WIDTH:0] skid_q;  // {last, data} of a second word while the head is held
  reg              skid_v;
  reg              skid_arm;  // in_ready and out_valid, from one register
  wire             push;
  wire             head_free;
  wire             head_en;
  wire             skid_en;
  wire             head_gclk;
  wire             skid_gclk;

  assign push      = in_valid & in_ready;
  assign head_free = !out_valid | out_ready;
  assign out_data  = head_q;

  // VALID, LAST AND READY
  // in_ready is high exactly when the skid word is empty, so a push never
  // meets a full skid register. The last bit stays on the free-running clock
  // and is low without a word, so it is never unknown.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
      skid_v    <= 1'b0;
      in_ready  <= 1'b0;
      skid_arm  <= 1'b0;
    end else begin
      if (head_free) begin
        out_valid <= skid_v | push;
        out_last  <= skid_v ? skid_q[WIDTH] : (push & in_last);
        skid_v    <= 1'b0;
        in_ready  <= 1'b1;
        skid_arm  <= skid_v | push;
      end else begin
        skid_v   <= skid_v | push;
        in_ready <= !(skid_v | push);
        skid_arm <= !(skid_v | push);
      end
    end
  end

  // DATA
  // The gates open on a superset of the loads that needs no downstream ready,
  // and the head keeps its word through the select when it is not free. On
  // an input lane in_valid is a port, so each enable has one gate after it.
  assign head_en = skid_v | push;
  assign skid_en = in_valid & skid_arm;

  avp_clock_gate u_gate_head (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (head_en),
    .test_en(test_en),
    .gclk   (head_gclk)
  );

  avp_clock_gate u_gate_skid (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (skid_en),
    .test_en(test_en),
    .gclk   (skid_gclk)
  );

  always @(posedge head_gclk) begin
    if (head_en && head_free) begin
      head_q <= skid_v ? skid_q[WIDTH-1:0] : in_data;
    end
  end

  always @(posedge skid_gclk) begin
    if (skid_en) begin
      skid_q <= {in_last, in_data};
    end
  end

endmodule
