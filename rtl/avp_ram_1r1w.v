// One read and one write port RAM, registered read data
module avp_ram_1r1w (
  clk,
  we,
  waddr,
  wdata,
  re,
  raddr,
  rdata
);

  parameter integer DEPTH  = 128;
  parameter integer WIDTH  = 64;
  parameter integer ADDR_W = 7;

  input  wire              clk;
  input  wire              we;
  input  wire [ADDR_W-1:0] waddr;
  input  wire [WIDTH-1:0]  wdata;
  input  wire              re;
  input  wire [ADDR_W-1:0] raddr;
  output reg  [WIDTH-1:0]  rdata;

  // BEHAVIORAL ARRAY, MAPPED TO A REGISTER FILE MACRO IN LAYOUT
  reg [WIDTH-1:0] mem [0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // Read and write on one address return the old word
  always @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
