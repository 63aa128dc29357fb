// Ungated stand-in for the clock gate in formal jobs
module avp_clock_gate (
  clk,
  rst_n,
  en,
  test_en,
  gclk
);

  input  wire clk;
  input  wire rst_n;
  input  wire en;
  input  wire test_en;
  output wire gclk;

  // Every register behind a gate that a proof reads also tests the gate
  // enable in its own always block, so the ungated clock gives the same
  // values to the proofs.
  assign gclk = clk;

  wire unused = &{1'b0, rst_n, en, test_en};

endmodule
