// Single-port RAM, registered read data
module avp_ram_1rw (
  clk,
  en,
  we,
  addr,
  wdata,
  rdata
);

  parameter integer DEPTH  = 1024;
  parameter integer WIDTH  = 9;
  parameter integer ADDR_W = 10;

  input  wire              clk;
  input  wire              en;
  input  wire              we;
  input  wire [ADDR_W-1:0] addr;
  input  wire [WIDTH-1:0]  wdata;
  output reg  [WIDTH-1:0]  rdata;

  // BEHAVIORAL ARRAY, MAPPED TO A MACRO IN LAYOUT
  reg [WIDTH-1:0] mem [0:DEPTH-1];

  always @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (en && !we) begin
      rdata <= mem[addr];
    end
  end

endmodule
