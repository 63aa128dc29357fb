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

  parameter integer DEPTH = 128;
  parameter integer WIDTH = 64;
  parameter integer ADDR_W = 7;

  input wire clk;
  input wire we;
  input wire [ADDR_W-1:0] waddr;
  input wire [WIDTH-1:0] wdata;
  input wire re;
  input wire [ADDR_W-1:0] raddr;
  output wire [WIDTH-1:0] rdata;

`ifdef AVP_RAM_MACROS
  localparam USE_MACRO = (DEPTH == 128) && (WIDTH == 64) && (ADDR_W == 7);
`else
  localparam USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      // 128x64 REGISTER FILE MACRO
      wire [WIDTH-1:0] macro_rdata;
      reg              read_done;  // read in the previous cycle
      reg  [WIDTH-1:0] held;

      fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(macro_rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ({WIDTH{1'b1}})
      );

      // HOLD THE LAST READ
      // The macro output is not defined after a cycle without a read, so the
      // word is kept here to give the same data as the behavioral array.
      always @(posedge clk) begin
        read_done <= re;
        held      <= rdata;
      end

      assign rdata = read_done ? macro_rdata : held;

    end else begin : g_array

      // BEHAVIORAL ARRAY
      reg [WIDTH-1:0] mem     [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // Read and write on one address return the old word
      always @(posedge clk) begin
        if (re) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
