// One read and one write port RAM, registered read data
module avp_ram_1r1w (
  clk,
  rst_n,
  test_en,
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
  input wire rst_n;
  input wire test_en;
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
      wire             read_gclk;
      wire             write_gclk;
      wire             held_gclk;

      // PORT CLOCK GATES
      // The macro library charges every clock edge, enabled or not, so each
      // port is clocked only in cycles that use it. The gate resets are tied
      // off so that an access in reset still reaches the macro, as it
      // reaches the behavioral array.
      avp_clock_gate u_gate_read (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (re),
        .test_en(test_en),
        .gclk   (read_gclk)
      );

      avp_clock_gate u_gate_write (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (we),
        .test_en(test_en),
        .gclk   (write_gclk)
      );

      fakeregfile_128x64 u_macro (
        .rclk     (read_gclk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(macro_rdata),
        .wclk     (write_gclk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ({WIDTH{1'b1}})
      );

      // HOLD THE LAST READ
      // The macro output is not defined after a cycle without a read, so the
      // word is kept here to give the same data as the behavioral array.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_done <= 1'b0;
        end else begin
          read_done <= re;
        end
      end

      // Held word clock gate
      avp_clock_gate u_gate_held (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (read_done),
        .test_en(test_en),
        .gclk   (held_gclk)
      );

      always @(posedge held_gclk) begin
        held <= rdata;
      end

      assign rdata = read_done ? macro_rdata : held;

    end else begin : g_array

      // BEHAVIORAL ARRAY
      reg  [WIDTH-1:0] mem            [0:DEPTH-1];
      reg  [WIDTH-1:0] rdata_q;
      wire             unused_rst_n;
      wire             unused_test_en;

      assign unused_rst_n   = &{1'b0, rst_n};
      assign unused_test_en = test_en;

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
