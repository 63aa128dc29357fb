// Simulation model of the PDK register file macro fakeregfile_128x64
module fakeregfile_128x64 (
  rclk,
  ren_in,
  raddr_in,
  rdata_out,
  wclk,
  wen_in,
  waddr_in,
  wdata_in,
  wmask_in
);

  input wire rclk;
  input wire ren_in;
  input wire [6:0] raddr_in;
  output reg [63:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [6:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  reg [63:0] mem[0:127];

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // READ PORT
  // A read on the write address of the same edge returns the old word. The
  // output is unknown after a cycle without a read.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
