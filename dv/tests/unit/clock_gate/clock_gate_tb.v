// Registers on both sides of one clock gate
module clock_gate_tb (
  clk,
  rst_n,
  en,
  test_en,
  din,
  launch_q,
  gated_q,
  count_q,
  capture_q
);

  input  wire       clk;
  input  wire       rst_n;
  input  wire       en;
  input  wire       test_en;
  input  wire [7:0] din;
  output reg  [7:0] launch_q;
  output reg  [7:0] gated_q;
  output reg  [7:0] count_q;
  output reg  [7:0] capture_q;

  reg  en_q;
  wire gclk;

  avp_clock_gate u_gate (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (en_q),
    .test_en(test_en),
    .gclk   (gclk)
  );

  // UNGATED SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q      <= 1'b0;
      launch_q  <= 8'd0;
      capture_q <= 8'd0;
    end else begin
      en_q      <= en;
      launch_q  <= din;
      capture_q <= gated_q;
    end
  end

  // GATED SIDE
  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      gated_q <= 8'd0;
      count_q <= 8'd0;
    end else begin
      gated_q <= launch_q;
      count_q <= count_q + 8'd1;
    end
  end

endmodule
