// Latch-based clock gate, replaced by the library cell in synthesis
module avp_clock_gate (
  clk,
  rst_n,
  en,
  test_en,
  gclk
);

  input wire clk;
  input wire rst_n;
  input wire en;
  input wire test_en;
  output wire gclk;

  reg en_latch;

  // LATCH OPEN WHILE CLOCK LOW
  always @(clk or en or test_en or rst_n) begin
    if (!rst_n) begin
      en_latch <= 1'b0;
    end else if (!clk) begin
      en_latch <= en | test_en;
    end
  end

  assign gclk = clk & en_latch;

endmodule
