// Elastic output FIFO of one lane, AXI4-Stream read side
module avp_out_fifo (
  clk,
  rst_n,
  of_wr_en,
  of_wr_data,
  of_wr_last,
  of_count,
  of_tdata,
  of_tvalid,
  of_tready,
  of_tlast
);

  `include "avp_params.vh"

  parameter integer DEPTH = AVP_OFIFO_DEPTH;  // a power of two
  parameter integer WIDTH = AVP_WORD_W;

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire of_wr_en;
  input wire [WIDTH-1:0] of_wr_data;
  input wire of_wr_last;
  output reg [CNT_W-1:0] of_count;
  output wire [WIDTH-1:0] of_tdata;
  output wire of_tvalid;
  input wire of_tready;
  output wire of_tlast;

  reg  [  WIDTH:0] of_mem    [0:DEPTH-1];
  reg  [PTR_W-1:0] of_wr_ptr;
  reg  [PTR_W-1:0] of_rd_ptr;
  wire             of_rd_en;

  assign of_tvalid = (of_count != {CNT_W{1'b0}});
  assign of_rd_en  = of_tvalid & of_tready;
  assign of_tdata  = of_mem[of_rd_ptr][WIDTH-1:0];
  assign of_tlast  = of_tvalid & of_mem[of_rd_ptr][WIDTH];

  // STORAGE
  always @(posedge clk) begin
    if (of_wr_en) begin
      of_mem[of_wr_ptr] <= {of_wr_last, of_wr_data};
    end
  end

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_wr_ptr <= {PTR_W{1'b0}};
      of_rd_ptr <= {PTR_W{1'b0}};
      of_count  <= {CNT_W{1'b0}};
    end else begin
      if (of_wr_en) begin
        of_wr_ptr <= of_wr_ptr + 1'b1;
      end
      if (of_rd_en) begin
        of_rd_ptr <= of_rd_ptr + 1'b1;
      end
      case ({
        of_wr_en, of_rd_en
      })
        2'b10:   of_count <= of_count + 1'b1;
        2'b01:   of_count <= of_count - 1'b1;
        default: of_count <= of_count;
      endcase
    end
  end

endmodule
