// Beat and slot information sequencers of the broadcast scheduler
module avp_bcast_beat (
  clk,
  rst_n,
  test_en,
  bt_load,
  bt_tag,
  bt_nbuf,
  bt_sbuf,
  bt_bypass,
  bt_nbr_n,
  bt_slot_n,
  bt_nne,
  bt_cone2,
  bt_floor2,
  bt_grp_buf,
  bt_grp,
  bt_grp_entry,
  bt_nbr_buf,
  bt_nbr_row,
  bt_nbr_entry,
  bt_pair_buf,
  bt_pair,
  bt_pair_entry,
  bc_beat_v,
  bc_tag,
  bc_group,
  bc_beat,
  bc_first,
  bc_last,
  bc_row_v,
  bc_row_eta,
  bc_row_phi,
  bc_row_ebin,
  bc_row_pbin,
  bc_row_idx,
  bc_col_v,
  bc_col_eta,
  bc_col_phi,
  bc_col_ebin,
  bc_col_pbin,
  bc_col_idx,
  bc_col_pt2,
  bc_cone2,
  bc_floor2,
  bc_slot_v,
  bc_slot_tag,
  bc_slot_kind,
  bc_slot_word,
  bc_slot_idx
);

  `include "avp_params.vh"
  `include "avp_word.vh"
  `include "avp_num.vh"
  `include "avp_sched.vh"
  `include "avp_rec.vh"

  parameter integer COLS = AVP_COLS;
  parameter integer ROWS = AVP_ROWS;
  parameter integer GROUPS = AVP_GROUPS;
  parameter integer BEATS = AVP_BEATS;
  parameter integer NBR_MAX = AVP_NBR_MAX;
  parameter integer SLOTS = AVP_SLOTS;
  parameter integer TAG_W = AVP_TAG_W;
  parameter integer DATA_W = AVP_DATA_W;
  parameter integer IDX_W = AVP_IDX_W;

  localparam integer ETA_W = AVP_ETA_W;
  localparam integer PHI_W = AVP_PHI_W;
  localparam integer EBIN_W = AVP_ETA_BIN_W;
  localparam integer PBIN_W = AVP_PHI_BIN_W;
  localparam integer PT2_W = AVP_PT2_W;
  localparam integer CONE2_W = AVP_CONE2_W;
  localparam integer NNE_W = AVP_RST_NNE_W;
  localparam integer GROUP_W = AVP_GROUP_W;
  localparam integer BEAT_W = AVP_BEAT_W;
  localparam integer NBR_N_W = AVP_NBR_N_W;
  localparam integer SLOT_N_W = AVP_SLOT_N_W;
  localparam integer KIND_W = AVP_KIND_W;
  localparam integer BUF_W = AVP_SLOT_BUF_W;
  localparam integer COL_W = $clog2(COLS);
  localparam integer ROW_SEL_W = $clog2(ROWS);
  localparam integer NBR_ROW_W = $clog2(NBR_MAX / COLS);
  localparam integer PAIR_W = $clog2(SLOTS / 2);
  localparam integer SLOT_ENTRY_W = IDX_W + DATA_W;
  localparam integer OPER_W = IDX_W + PHI_W + ETA_W;
  localparam integer NBR_ENTRY_W = IDX_W + PT2_W + PBIN_W + EBIN_W + PHI_W + ETA_W;
  localparam integer PAIRS_PER_GROUP = ROWS / 2;

  // Neighbor entry fields
  localparam integer NB_ETA = 0;
  localparam integer NB_PHI = NB_ETA + ETA_W;
  localparam integer NB_EBIN = NB_PHI + PHI_W;
  localparam integer NB_PBIN = NB_EBIN + EBIN_W;
  localparam integer NB_PT2 = NB_PBIN + PBIN_W;
  localparam integer NB_IDX = NB_PT2 + PT2_W;

  // The slot information starts this many beats after beat 0 of group 0
  localparam integer SLOT_LOAD = AVP_SCH_ALPHA - AVP_SCH_BC_START;
  localparam integer LAST_GROUP_I = GROUPS - 1;
  localparam integer LAST_BEAT_I = BEATS - 1;
  localparam integer SLOT_LOAD_GROUP_I = SLOT_LOAD / BEATS;
  localparam integer SLOT_LOAD_BEAT_I = SLOT_LOAD - SLOT_LOAD_GROUP_I * BEATS;
  localparam integer LAST_PAIR_I = PAIRS_PER_GROUP - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_I[GROUP_W-1:0];
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[BEAT_W-1:0];
  localparam [GROUP_W-1:0] SLOT_LOAD_GROUP = SLOT_LOAD_GROUP_I[GROUP_W-1:0];
  localparam [BEAT_W-1:0] SLOT_LOAD_BEAT = SLOT_LOAD_BEAT_I[BEAT_W-1:0];
  localparam [BEAT_W-1:0] LAST_PAIR = LAST_PAIR_I[BEAT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire bt_load;  // region context below is valid, beat 0 reads next cycle
  input wire [TAG_W-1:0] bt_tag;
  input wire bt_nbuf;
  input wire [BUF_W-1:0] bt_sbuf;
  input wire bt_bypass;
  input wire [NBR_N_W-1:0] bt_nbr_n;
  input wire [SLOT_N_W-1:0] bt_slot_n;
  input wire [NNE_W-1:0] bt_nne;
  input wire [CONE2_W-1:0] bt_cone2;
  input wire [CONE2_W-1:0] bt_floor2;
  output wire [BUF_W-1:0] bt_grp_buf;
  output wire [GROUP_W-1:0] bt_grp;
  input wire [ROWS*OPER_W-1:0] bt_grp_entry;
  output wire bt_nbr_buf;
  output wire [NBR_ROW_W-1:0] bt_nbr_row;
  input wire [COLS*NBR_ENTRY_W-1:0] bt_nbr_entry;
  output wire [BUF_W-1:0] bt_pair_buf;
  output wire [PAIR_W-1:0] bt_pair;
  input wire [2*SLOT_ENTRY_W-1:0] bt_pair_entry;
  output reg bc_beat_v;
  output reg [TAG_W-1:0] bc_tag;
  output reg [GROUP_W-1:0] bc_group;
  output reg [BEAT_W-1:0] bc_beat;
  output reg bc_first;
  output reg bc_last;
  output reg [ROWS-1:0] bc_row_v;
  output reg [ROWS*ETA_W-1:0] bc_row_eta;
  output reg [ROWS*PHI_W-1:0] bc_row_phi;
  output reg [ROWS*EBIN_W-1:0] bc_row_ebin;
  output reg [ROWS*PBIN_W-1:0] bc_row_pbin;
  output reg [ROWS*IDX_W-1:0] bc_row_idx;
  output reg [COLS-1:0] bc_col_v;
  output reg [COLS*ETA_W-1:0] bc_col_eta;
  output reg [COLS*PHI_W-1:0] bc_col_phi;
  output reg [COLS*EBIN_W-1:0] bc_col_ebin;
  output reg [COLS*PBIN_W-1:0] bc_col_pbin;
  output reg [COLS*IDX_W-1:0] bc_col_idx;
  output reg [COLS*PT2_W-1:0] bc_col_pt2;
  output reg [CONE2_W-1:0] bc_cone2;
  output reg [CONE2_W-1:0] bc_floor2;
  output reg bc_slot_v;
  output reg [TAG_W-1:0] bc_slot_tag;
  output reg [2*KIND_W-1:0] bc_slot_kind;
  output wire [2*DATA_W-1:0] bc_slot_word;
  output wire [2*IDX_W-1:0] bc_slot_idx;

  // BEAT SEQUENCER
  // Runs two cycles ahead of the array: row slots are read here, bins and the list row one
  // cycle later, and the outputs show beat b of group g at H + 44 + 12g + b.
  reg  [ GROUP_W-1:0] beat_group;
  reg                 beat_nbuf;
  reg  [   BUF_W-1:0] beat_sbuf;
  reg                 beat_busy;
  reg  [  BEAT_W-1:0] beat_beat;
  reg  [   TAG_W-1:0] beat_tag;
  reg                 beat_bypass;
  reg  [ NBR_N_W-1:0] beat_nbr_n;
  reg  [SLOT_N_W-1:0] beat_slot_n;
  reg  [   NNE_W-1:0] beat_nne;
  reg  [ CONE2_W-1:0] beat_cone2;
  reg  [ CONE2_W-1:0] beat_floor2;
  wire                beat_end = (beat_group == LAST_GROUP) && (beat_beat == LAST_BEAT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_busy   <= 1'b0;
      beat_group  <= {GROUP_W{1'b0}};
      beat_beat   <= {BEAT_W{1'b0}};
      beat_tag    <= {TAG_W{1'b0}};
      beat_nbuf   <= 1'b0;
      beat_sbuf   <= {BUF_W{1'b0}};
      beat_bypass <= 1'b0;
      beat_nbr_n  <= {NBR_N_W{1'b0}};
      beat_slot_n <= {SLOT_N_W{1'b0}};
      beat_nne    <= {NNE_W{1'b0}};
      beat_cone2  <= {CONE2_W{1'b0}};
      beat_floor2 <= {CONE2_W{1'b0}};
    end else if (bt_load) begin
      beat_busy   <= 1'b1;
      beat_group  <= {GROUP_W{1'b0}};
      beat_beat   <= {BEAT_W{1'b0}};
      beat_tag    <= bt_tag;
      beat_nbuf   <= bt_nbuf;
      beat_sbuf   <= bt_sbuf;
      beat_bypass <= bt_bypass;
      beat_nbr_n  <= bt_nbr_n;
      beat_slot_n <= bt_slot_n;
      beat_nne    <= bt_nne;
      beat_cone2  <= bt_cone2;
      beat_floor2 <= bt_floor2;
    end else if (beat_busy) begin
      beat_busy <= !beat_end;
      if (beat_beat == LAST_BEAT) begin
        beat_beat  <= {BEAT_W{1'b0}};
        beat_group <= beat_group + 1'b1;
      end else begin
        beat_beat <= beat_beat + 1'b1;
      end
    end
  end

  // Slot 16g + r is valid below the slot count, and never in bypass
  reg     [ROWS-1:0] beat_row_v;
  integer            row_lane;

  always @(*) begin
    for (row_lane = 0; row_lane < ROWS; row_lane = row_lane + 1) begin
      beat_row_v[row_lane] = !beat_bypass && ({beat_group, row_lane[ROW_SEL_W-1:0]} < beat_slot_n);
    end
  end

  // STAGE P1
  reg                    p1_v;
  reg                    p1_nbuf;
  reg  [     BEAT_W-1:0] p1_beat;
  reg  [    GROUP_W-1:0] p1_group;
  reg  [      TAG_W-1:0] p1_tag;
  reg                    p1_bypass;
  reg  [    NBR_N_W-1:0] p1_nbr_n;
  reg  [    CONE2_W-1:0] p1_cone2;
  reg  [    CONE2_W-1:0] p1_floor2;
  reg  [       ROWS-1:0] p1_row_v;
  reg  [ROWS*OPER_W-1:0] p1_row_entry;
  wire                   group_start = beat_busy && (beat_beat == {BEAT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_v      <= 1'b0;
      p1_nbuf   <= 1'b0;
      p1_group  <= {GROUP_W{1'b0}};
      p1_beat   <= {BEAT_W{1'b0}};
      p1_tag    <= {TAG_W{1'b0}};
      p1_bypass <= 1'b0;
      p1_nbr_n  <= {NBR_N_W{1'b0}};
      p1_cone2  <= {CONE2_W{1'b0}};
      p1_floor2 <= {CONE2_W{1'b0}};
      p1_row_v  <= {ROWS{1'b0}};
    end else begin
      p1_v <= beat_busy;
      if (beat_busy) begin
        p1_nbuf   <= beat_nbuf;
        p1_group  <= beat_group;
        p1_beat   <= beat_beat;
        p1_tag    <= beat_tag;
        p1_bypass <= beat_bypass;
        p1_nbr_n  <= beat_nbr_n;
        p1_cone2  <= beat_cone2;
        p1_floor2 <= beat_floor2;
        p1_row_v  <= beat_row_v;
      end
    end
  end

  // Row operands change once per group, so their registers clock only then, and only for a
  // group with a valid slot. Valid rows are packed from row 0, so row 0 tells. The gates of the
  // unit have no reset of their own, because their enables are low in reset and a reset on the
  // latch would put the reset net on every enable path. A register behind a gate does not test
  // the enable again, which would load the enable with every flip-flop of the bank.
  wire rows_load = group_start && beat_row_v[0];
  wire p1_rows_load = p1_v && (p1_beat == {BEAT_W{1'b0}}) && p1_row_v[0];
  wire clk_rows_p1;
  wire clk_rows_out;

  avp_clock_gate u_gate_rows_p1 (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (rows_load),
    .test_en(test_en),
    .gclk   (clk_rows_p1)
  );

  avp_clock_gate u_gate_rows_out (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (p1_rows_load),
    .test_en(test_en),
    .gclk   (clk_rows_out)
  );

  always @(posedge clk_rows_p1) begin
    p1_row_entry <= bt_grp_entry;
  end

  // BEAT OUTPUTS
  genvar lane;
  wire [       COLS-1:0] col_v_next;
  wire [ROWS*EBIN_W-1:0] row_ebin_next;
  wire [ROWS*PBIN_W-1:0] row_pbin_next;

  generate
    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_col_v
      localparam [COL_W-1:0] LANE = lane;
      assign col_v_next[lane] = !p1_bypass && ({p1_beat, LANE} < p1_nbr_n);
    end

    for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_row_bins
      avp_bcast_bins #(
        .ETA_W (ETA_W),
        .PHI_W (PHI_W),
        .EBIN_W(EBIN_W),
        .PBIN_W(PBIN_W)
      ) u_bins (
        .bn_eta (p1_row_entry[lane*OPER_W+:ETA_W]),
        .bn_phi (p1_row_entry[lane*OPER_W+ETA_W+:PHI_W]),
        .bn_ebin(row_ebin_next[lane*EBIN_W+:EBIN_W]),
        .bn_pbin(row_pbin_next[lane*PBIN_W+:PBIN_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_beat_v <= 1'b0;
      bc_tag    <= {TAG_W{1'b0}};
      bc_group  <= {GROUP_W{1'b0}};
      bc_beat   <= {BEAT_W{1'b0}};
      bc_first  <= 1'b0;
      bc_last   <= 1'b0;
      bc_row_v  <= {ROWS{1'b0}};
      bc_col_v  <= {COLS{1'b0}};
      bc_cone2  <= {CONE2_W{1'b0}};
      bc_floor2 <= {CONE2_W{1'b0}};
    end else begin
      bc_beat_v <= p1_v;
      bc_first  <= p1_v && (p1_beat == {BEAT_W{1'b0}});
      bc_last   <= p1_v && (p1_beat == LAST_BEAT);
      bc_row_v  <= p1_v ? p1_row_v : {ROWS{1'b0}};
      bc_col_v  <= p1_v ? col_v_next : {COLS{1'b0}};
      if (p1_v) begin
        bc_tag    <= p1_tag;
        bc_group  <= p1_group;
        bc_beat   <= p1_beat;
        bc_cone2  <= p1_cone2;
        bc_floor2 <= p1_floor2;
      end
    end
  end

  // Column operands load only for a beat with a valid neighbor. Valid columns are packed from
  // column 0, so column 0 tells.
  wire col_load = p1_v && col_v_next[0];
  wire clk_cols;

  avp_clock_gate u_gate_cols (
    .clk    (clk),
    .rst_n  (1'b1),
    .en     (col_load),
    .test_en(test_en),
    .gclk   (clk_cols)
  );

  generate
    for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_row_out
      always @(posedge clk_rows_out) begin
        bc_row_eta[lane*ETA_W+:ETA_W]    <= p1_row_entry[lane*OPER_W+:ETA_W];
        bc_row_phi[lane*PHI_W+:PHI_W]    <= p1_row_entry[lane*OPER_W+ETA_W+:PHI_W];
        bc_row_idx[lane*IDX_W+:IDX_W]    <= p1_row_entry[lane*OPER_W+ETA_W+PHI_W+:IDX_W];
        bc_row_ebin[lane*EBIN_W+:EBIN_W] <= row_ebin_next[lane*EBIN_W+:EBIN_W];
        bc_row_pbin[lane*PBIN_W+:PBIN_W] <= row_pbin_next[lane*PBIN_W+:PBIN_W];
      end
    end

    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_col_out
      wire [NBR_ENTRY_W-1:0] entry = bt_nbr_entry[lane*NBR_ENTRY_W+:NBR_ENTRY_W];

      always @(posedge clk_cols) begin
        bc_col_eta[lane*ETA_W+:ETA_W]    <= entry[NB_ETA+:ETA_W];
        bc_col_phi[lane*PHI_W+:PHI_W]    <= entry[NB_PHI+:PHI_W];
        bc_col_ebin[lane*EBIN_W+:EBIN_W] <= entry[NB_EBIN+:EBIN_W];
        bc_col_pbin[lane*PBIN_W+:PBIN_W] <= entry[NB_PBIN+:PBIN_W];
        bc_col_pt2[lane*PT2_W+:PT2_W]    <= entry[NB_PT2+:PT2_W];
        bc_col_idx[lane*IDX_W+:IDX_W]    <= entry[NB_IDX+:IDX_W];
      end
    end
  endgenerate

  // SLOT INFORMATION SEQUENCER
  // Reads slot pair k of group g one cycle before H + 75 + 12g + k
  reg                 slot_busy;
  reg  [ GROUP_W-1:0] slot_group;
  reg  [  BEAT_W-1:0] slot_pair;
  reg  [   BUF_W-1:0] slot_sbuf;
  reg  [   TAG_W-1:0] slot_tag;
  reg  [SLOT_N_W-1:0] slot_slot_n;
  reg  [   NNE_W-1:0] slot_nne;
  wire                slot_load = beat_busy && (beat_group == SLOT_LOAD_GROUP) && (beat_beat == SLOT_LOAD_BEAT);
  wire                slot_end = (slot_group == LAST_GROUP) && (slot_pair == LAST_PAIR);
  wire                slot_read = slot_busy && (slot_pair <= LAST_PAIR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy   <= 1'b0;
      slot_group  <= {GROUP_W{1'b0}};
      slot_pair   <= {BEAT_W{1'b0}};
      slot_tag    <= {TAG_W{1'b0}};
      slot_sbuf   <= {BUF_W{1'b0}};
      slot_slot_n <= {SLOT_N_W{1'b0}};
      slot_nne    <= {NNE_W{1'b0}};
    end else if (slot_load) begin
      slot_busy   <= 1'b1;
      slot_group  <= {GROUP_W{1'b0}};
      slot_pair   <= {BEAT_W{1'b0}};
      slot_tag    <= beat_tag;
      slot_sbuf   <= beat_sbuf;
      slot_slot_n <= beat_slot_n;
      slot_nne    <= beat_nne;
    end else if (slot_busy) begin
      slot_busy <= !slot_end;
      if (slot_pair == LAST_BEAT) begin
        slot_pair  <= {BEAT_W{1'b0}};
        slot_group <= slot_group + 1'b1;
      end else begin
        slot_pair <= slot_pair + 1'b1;
      end
    end
  end

  // Kind of slots 16g + 2k and 16g + 2k + 1
  reg     [2*KIND_W-1:0] slot_kind_next;
  reg     [SLOT_N_W-1:0] slot_index;
  integer                half;

  always @(*) begin
    for (half = 0; half < 2; half = half + 1) begin
      slot_index = {slot_group, slot_pair[PAIR_W-GROUP_W-1:0], half[0]};
      if (slot_index < {{(SLOT_N_W - NNE_W) {1'b0}}, slot_nne}) begin
        slot_kind_next[half*KIND_W+:KIND_W] = AVP_KIND_NEUTRAL;
      end else if (slot_index < slot_slot_n) begin
        slot_kind_next[half*KIND_W+:KIND_W] = AVP_KIND_PU;
      end else begin
        slot_kind_next[half*KIND_W+:KIND_W] = AVP_KIND_EMPTY;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_slot_v    <= 1'b0;
      bc_slot_tag  <= {TAG_W{1'b0}};
      bc_slot_kind <= {(2 * KIND_W) {1'b0}};
    end else begin
      bc_slot_v <= slot_read;
      if (slot_read) begin
        bc_slot_tag  <= slot_tag;
        bc_slot_kind <= slot_kind_next;
      end
    end
  end

  // The word and index of a slot load only when the slot holds a candidate
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_slot_out
      wire word_load = slot_read && (slot_kind_next[lane*KIND_W+:KIND_W] != AVP_KIND_EMPTY);
      wire clk_slot;

      avp_clock_gate u_gate_slot (
        .clk    (clk),
        .rst_n  (1'b1),
        .en     (word_load),
        .test_en(test_en),
        .gclk   (clk_slot)
      );

      reg [DATA_W-1:0] word_q;
      reg [ IDX_W-1:0] idx_q;

      always @(posedge clk_slot) begin
        word_q <= bt_pair_entry[lane*SLOT_ENTRY_W+:DATA_W];
        idx_q  <= bt_pair_entry[lane*SLOT_ENTRY_W+DATA_W+:IDX_W];
      end

      assign bc_slot_word[lane*DATA_W+:DATA_W] = word_q;
      assign bc_slot_idx[lane*IDX_W+:IDX_W]    = idx_q;
    end
  endgenerate

  // BUFFER READS
  assign bt_grp_buf  = beat_sbuf;
  assign bt_grp      = beat_group;
  assign bt_nbr_buf  = p1_nbuf;
  assign bt_nbr_row  = p1_beat[NBR_ROW_W-1:0];
  assign bt_pair_buf = slot_sbuf;
  assign bt_pair     = {slot_group, slot_pair[PAIR_W-GROUP_W-1:0]};

endmodule
