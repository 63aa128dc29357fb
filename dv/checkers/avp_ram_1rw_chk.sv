// Single-port RAM checks: read data against a shadow of the words written
module avp_ram_1rw_chk #(
  parameter int DEPTH  = 1024,
  parameter int WIDTH  = 9,
  parameter int ADDR_W = 10
) (
  input logic              clk,
  input logic              rst_n,
  input logic              en,
  input logic              we,
  input logic [ADDR_W-1:0] addr,
  input logic [ WIDTH-1:0] wdata,
  input logic [ WIDTH-1:0] rdata
);

  wire read = en && !we;
  wire write = en && we;

  // ACCESS
  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en));

  a_access_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}) && int'(addr) < DEPTH)
  else $error("RAM access with an unknown or out of range address %h", $sampled(addr));

  // SHADOW ARRAY
  // Writes in reset are taken too, because they reach the RAM. The RAM is
  // never cleared, so an entry is judged only once it has been written.
  logic [WIDTH-1:0] shadow       [DEPTH];
  /* verilator lint_off PROCASSINIT */
  logic [DEPTH-1:0] written = '0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (write && int'(addr) < DEPTH) begin
      shadow[addr]  <= wdata;
      written[addr] <= 1'b1;
    end
  end

  // LAST READ
  logic [ WIDTH-1:0] read_word;
  logic [ADDR_W-1:0] read_addr;
  logic              read_new;  // read at the last edge
  logic              read_judged;  // last read was of a written entry

  always @(posedge clk) begin
    if (read) begin
      read_word <= shadow[addr];
      read_addr <= addr;
    end
  end

  // The read word is dropped in reset, because the macro branch clears its
  // read flag there and then shows the word held before the last read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_new    <= 1'b0;
      read_judged <= 1'b0;
    end else begin
      read_new <= read;
      if (read) begin
        read_judged <= int'(addr) < DEPTH && written[addr];
      end
    end
  end

  // READ DATA
  a_read_word :
  assert property (@(posedge clk) disable iff (!rst_n) read_new && read_judged |-> rdata === read_word)
  else $error("word %0d read as %h, written as %h", $sampled(read_addr), $sampled(rdata), $sampled(read_word));

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !read_new && read_judged |-> rdata === read_word)
  else $error("read data %h not held, word %0d read as %h", $sampled(rdata), $sampled(read_addr), $sampled(read_word));

  // READ IN RESET
  // Counted here, so that the first edge of a reset from power-up, before the
  // users have cleared their controls, is not judged
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  // A read in reset is refused, because the macro branch does not keep its word and no user reads then
  a_no_read_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edges >= 1 |-> !read)
  else $error("read of word %0d in reset", $sampled(addr));

endmodule

bind avp_ram_1rw avp_ram_1rw_chk #(
  .DEPTH (DEPTH),
  .WIDTH (WIDTH),
  .ADDR_W(ADDR_W)
) u_chk (.*);
