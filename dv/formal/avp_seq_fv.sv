// Formal harness for the sequencer strobe offsets
module avp_seq_fv (
  input logic       clk,
  input logic       rst_n,
  input logic       rx_stat_valid,
  input logic [2:0] rx_stat_tag,
  input logic       pick
);

  `include "avp_rec.vh"

  logic [8*AVP_RST_W-1:0] sq_stat_flat;
  logic       sq_vtx_v;
  logic [2:0] sq_vtx_tag;
  logic       sq_cls_v;
  logic [2:0] sq_cls_tag;
  logic       sq_bc_v;
  logic [2:0] sq_bc_tag;
  logic       sq_acc_v;
  logic [2:0] sq_acc_tag;
  logic       sq_alpha_v;
  logic [2:0] sq_alpha_tag;
  logic       sq_sort_v;
  logic [2:0] sq_sort_tag;
  logic       sq_drain_v;
  logic [2:0] sq_drain_tag;
  logic       sq_outrd_v;
  logic [2:0] sq_outrd_tag;

  // Small schedule with the same structure as the full one
  localparam integer INTERVAL = 4;
  localparam integer O_VTX    = 1;
  localparam integer O_CLS    = 3;
  localparam integer O_BC     = 5;
  localparam integer O_ACC    = 6;
  localparam integer O_ALPHA  = 8;
  localparam integer O_SORT   = 9;
  localparam integer O_DRAIN  = 11;
  localparam integer O_OUTRD  = 14;

  avp_seq #(
    .SLOTS    (4),
    .CNT_W    (4),
    .OFS_CLS  (O_CLS),
    .OFS_BC   (O_BC),
    .OFS_ACC  (O_ACC),
    .OFS_ALPHA(O_ALPHA),
    .OFS_SORT (O_SORT),
    .OFS_DRAIN(O_DRAIN),
    .OFS_OUTRD(O_OUTRD),
    .OFS_LAST (O_OUTRD)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_stat_valid(rx_stat_valid),
    .rx_stat_tag  (rx_stat_tag),
    .rx_stat      ({AVP_RST_W{1'b0}}),
    .sq_stat_flat (sq_stat_flat),
    .sq_vtx_v     (sq_vtx_v),
    .sq_vtx_tag   (sq_vtx_tag),
    .sq_cls_v     (sq_cls_v),
    .sq_cls_tag   (sq_cls_tag),
    .sq_bc_v      (sq_bc_v),
    .sq_bc_tag    (sq_bc_tag),
    .sq_acc_v     (sq_acc_v),
    .sq_acc_tag   (sq_acc_tag),
    .sq_alpha_v   (sq_alpha_v),
    .sq_alpha_tag (sq_alpha_tag),
    .sq_sort_v    (sq_sort_v),
    .sq_sort_tag  (sq_sort_tag),
    .sq_drain_v   (sq_drain_v),
    .sq_drain_tag (sq_drain_tag),
    .sq_outrd_v   (sq_outrd_v),
    .sq_outrd_tag (sq_outrd_tag)
  );

  // ENVIRONMENT
  // Reset is held in the first cycle, then released for good.
  logic       started;
  logic [7:0] since_h;

  initial started = 1'b0;
  initial since_h = 8'hFF;

  always @(posedge clk) begin
    started <= 1'b1;
    if (rx_stat_valid) begin
      since_h <= 8'd0;
    end else if (since_h != 8'hFF) begin
      since_h <= since_h + 8'd1;
    end
  end

  always @(*) begin
    assume (rst_n == started);
    if (rx_stat_valid) begin
      assume (since_h >= INTERVAL - 1);
    end
  end

  // WATCHED REGION
  logic       watching;
  logic [7:0] age;
  logic [2:0] wtag;

  initial watching = 1'b0;
  initial age = 8'd0;
  initial wtag = 3'd0;

  always @(posedge clk) begin
    if (!watching && rst_n && rx_stat_valid && pick) begin
      watching <= 1'b1;
      age      <= 8'd1;
      wtag     <= rx_stat_tag;
    end else if (watching && age != 8'hFF) begin
      age <= age + 8'd1;
    end
  end

  // STROBES AT THEIR OFFSETS
  always @(*) begin
    if (watching && rst_n) begin
      if (age == O_VTX) begin
        assert (sq_vtx_v && sq_vtx_tag == wtag);
      end
      if (age == O_CLS) begin
        assert (sq_cls_v && sq_cls_tag == wtag);
      end
      if (age == O_BC) begin
        assert (sq_bc_v && sq_bc_tag == wtag);
      end
      if (age == O_ACC) begin
        assert (sq_acc_v && sq_acc_tag == wtag);
      end
      if (age == O_ALPHA) begin
        assert (sq_alpha_v && sq_alpha_tag == wtag);
      end
      if (age == O_SORT) begin
        assert (sq_sort_v && sq_sort_tag == wtag);
      end
      if (age == O_DRAIN) begin
        assert (sq_drain_v && sq_drain_tag == wtag);
      end
      if (age == O_OUTRD) begin
        assert (sq_outrd_v && sq_outrd_tag == wtag);
      end
    end
  end

endmodule
