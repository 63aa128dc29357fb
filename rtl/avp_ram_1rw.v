// Single-port RAM, registered read data
module avp_ram_1rw (
  clk,
  rst_n,
  test_en,
  en,
  we,
  addr,
  wdata,
  rdata
);

  parameter integer DEPTH = 1024;
  parameter integer WIDTH = 9;
  parameter integer ADDR_W = 10;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

`ifdef AVP_RAM_MACROS
  localparam USE_MACRO = (DEPTH == 1024) && (WIDTH == 9) && (ADDR_W == 10);
`else
  localparam USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      // FOUR 256x32 MACROS, ONE PER ADDRESS QUARTER
      localparam integer BANKS = 4;
      localparam integer BANK_W = $clog2(BANKS);
      localparam integer MACRO_W = 32;  // macro word
      localparam integer MACRO_ADDR_W = 8;  // 256 words

      wire [BANKS*MACRO_W-1:0] bank_rdata;
      reg  [       BANK_W-1:0] read_bank;  // bank of the last read
      reg                      read_done;  // read in the previous cycle
      reg  [        WIDTH-1:0] held;
      wire                     held_gclk;

      genvar k;
      for (k = 0; k < BANKS; k = k + 1) begin : g_bank
        wire bank_en;
        wire bank_gclk;

        assign bank_en = en && (addr[MACRO_ADDR_W+:BANK_W] == k);

        // The macro library charges every clock edge, enabled or not, so
        // each macro is clocked only in cycles that access it. The gate
        // reset is tied off so that an access in reset still reaches the
        // macro, as it reaches the behavioral array.
        avp_clock_gate u_gate (
          .clk    (clk),
          .rst_n  (1'b1),
          .en     (bank_en),
          .test_en(test_en),
          .gclk   (bank_gclk)
        );

        fakeram7_256x32 u_macro (
          .clk    (bank_gclk),
          .ce_in  (bank_en),
          .we_in  (we),
          .addr_in(addr[MACRO_ADDR_W-1:0]),
          .wd_in  ({{(MACRO_W - WIDTH) {1'b0}}, wdata}),
          .rd_out (bank_rdata[k*MACRO_W+:MACRO_W])
        );
      end

      // HOLD THE LAST READ
      // The macro output is not defined after a write or an idle cycle, so
      // the word is kept here to give the same data as the behavioral array.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_done <= 1'b0;
          read_bank <= {BANK_W{1'b0}};
        end else begin
          read_done <= en && !we;
          if (en && !we) begin
            read_bank <= addr[MACRO_ADDR_W+:BANK_W];
          end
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

      assign rdata = read_done ? bank_rdata[read_bank*MACRO_W+:WIDTH] : held;

    end else begin : g_array

      // BEHAVIORAL ARRAY
      reg  [WIDTH-1:0] mem            [0:DEPTH-1];
      reg  [WIDTH-1:0] rdata_q;
      wire             unused_rst_n;
      wire             unused_test_en;

      assign unused_rst_n   = &{1'b0, rst_n};
      assign unused_test_en = test_en;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
