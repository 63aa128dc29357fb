// Elastic output FIFO of one lane with a registered AXI4-Stream read side
module avp_out_fifo (
  clk,
  rst_n,
  test_en,
  of_wr_en,
  of_wr_data,
  of_wr_last,
  of_count_next,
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
  input wire test_en;
  input wire of_wr_en;
  input wire [WIDTH-1:0] of_wr_data;
  input wire of_wr_last;
  output reg [CNT_W-1:0] of_count_next;
  output wire [WIDTH-1:0] of_tdata;
  output wire of_tvalid;
  input wire of_tready;
  output wire of_tlast;

  wire [DEPTH*(WIDTH+1)-1:0] of_mem;
  reg  [          PTR_W-1:0] of_wr_ptr;
  reg  [          PTR_W-1:0] of_rd_ptr;
  reg  [          CNT_W-1:0] of_mem_count;
  reg  [          CNT_W-1:0] of_count;  // entries held, transfers seen one cycle late
  reg                        of_sent_q;
  wire                       of_pull;
  wire                       of_buf_ready;
  wire [            WIDTH:0] of_head;

  assign of_head = of_mem[of_rd_ptr*(WIDTH+1)+:WIDTH+1];
  assign of_pull = (of_mem_count != {CNT_W{1'b0}}) & of_buf_ready;

  // STORAGE
  // Each entry is clocked only when it is written.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire           entry_gclk;
      reg  [WIDTH:0] entry_q;

      avp_clock_gate u_gate (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (of_wr_en && (of_wr_ptr == entry[PTR_W-1:0])),
        .test_en(test_en),
        .gclk   (entry_gclk)
      );

      always @(posedge entry_gclk) begin
        if (of_wr_en && (of_wr_ptr == entry[PTR_W-1:0])) begin
          entry_q <= {of_wr_last, of_wr_data};
        end
      end

      assign of_mem[entry*(WIDTH+1)+:WIDTH+1] = entry_q;
    end
  endgenerate

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_wr_ptr    <= {PTR_W{1'b0}};
      of_rd_ptr    <= {PTR_W{1'b0}};
      of_mem_count <= {CNT_W{1'b0}};
    end else begin
      if (of_wr_en) begin
        of_wr_ptr <= of_wr_ptr + 1'b1;
      end
      if (of_pull) begin
        of_rd_ptr <= of_rd_ptr + 1'b1;
      end
      case ({
        of_wr_en, of_pull
      })
        2'b10:   of_mem_count <= of_mem_count + 1'b1;
        2'b01:   of_mem_count <= of_mem_count - 1'b1;
        default: of_mem_count <= of_mem_count;
      endcase
    end
  end

  // ROOM
  // tready reaches the count through of_sent_q only, so a word frees its
  // entry in the cycle after the one that follows its transfer.
  always @(*) begin
    case ({
      of_wr_en, of_sent_q
    })
      2'b10:   of_count_next = of_count + 1'b1;
      2'b01:   of_count_next = of_count - 1'b1;
      default: of_count_next = of_count;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_sent_q <= 1'b0;
      of_count  <= {CNT_W{1'b0}};
    end else begin
      of_sent_q <= of_tvalid & of_tready;
      of_count  <= of_count_next;
    end
  end

  // OUTPUT REGISTERS
  avp_axis_buf #(
    .WIDTH(WIDTH)
  ) u_out_buf (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_en  (test_en),
    .in_data  (of_head[WIDTH-1:0]),
    .in_last  (of_head[WIDTH]),
    .in_valid (of_mem_count != {CNT_W{1'b0}}),
    .in_ready (of_buf_ready),
    .out_data (of_tdata),
    .out_last (of_tlast),
    .out_valid(of_tvalid),
    .out_ready(of_tready)
  );

endmodule
