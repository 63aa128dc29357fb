// File-driven testbench of the synthesized top, for runs that are too long under cocotb
`timescale 1ns/1ps
module avp_gate_tb;

  localparam integer LANES        = 6;
  localparam integer OUT_LANES    = 2;
  localparam integer MAX_BEATS    = 8192;
  localparam integer MAX_ACCESSES = 4096;
  localparam integer MAX_CYCLES   = 65536;
  localparam integer BEAT_W       = 100;
  localparam integer ACCESS_W     = 84;
  localparam [31:0]  NEVER        = 32'hFFFFFFFF;
  localparam [3:0]   APB_WRITE    = 4'd1;
  localparam [3:0]   APB_READ     = 4'd2;
  localparam [1:0]   APB_IDLE     = 2'd0;
  localparam [1:0]   APB_SETUP    = 2'd1;
  localparam [1:0]   APB_ACCESS   = 2'd2;

  // Inputs change this long after the rising edge, so that no input races
  // the zero-delay cells, and every handshake is read at the falling edge.
  localparam real HALF_PERIOD = 1.111;
  localparam real DRIVE_DELAY = 0.2;

  // STIMULUS TABLES
  reg [BEAT_W-1:0]   beats [0:LANES*MAX_BEATS-1];     // release cycle, last, data
  reg [ACCESS_W-1:0] accesses [0:MAX_ACCESSES-1];     // earliest cycle, kind, address, data
  reg [3:0]          sink_ready [0:MAX_CYCLES-1];

  // PORTS
  reg               clk;
  reg               rst_n;
  reg  [63:0]       s_tdata [0:LANES-1];
  reg  [LANES-1:0]  s_tvalid;
  reg  [LANES-1:0]  s_tlast;
  wire [LANES-1:0]  s_tready;
  wire [63:0]       m_tdata [0:OUT_LANES-1];
  wire [OUT_LANES-1:0] m_tvalid;
  reg  [OUT_LANES-1:0] m_tready;
  wire [OUT_LANES-1:0] m_tlast;
  reg               apb_psel;
  reg               apb_penable;
  reg               apb_pwrite;
  reg  [12:0]       apb_paddr;
  reg  [31:0]       apb_pwdata;
  wire [31:0]       apb_prdata;
  wire              apb_pready;
  wire              apb_pslverr;

  avp_top dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s0_axis_tdata (s_tdata[0]),
    .s0_axis_tvalid(s_tvalid[0]),
    .s0_axis_tready(s_tready[0]),
    .s0_axis_tlast (s_tlast[0]),
    .s1_axis_tdata (s_tdata[1]),
    .s1_axis_tvalid(s_tvalid[1]),
    .s1_axis_tready(s_tready[1]),
    .s1_axis_tlast (s_tlast[1]),
    .s2_axis_tdata (s_tdata[2]),
    .s2_axis_tvalid(s_tvalid[2]),
    .s2_axis_tready(s_tready[2]),
    .s2_axis_tlast (s_tlast[2]),
    .s3_axis_tdata (s_tdata[3]),
    .s3_axis_tvalid(s_tvalid[3]),
    .s3_axis_tready(s_tready[3]),
    .s3_axis_tlast (s_tlast[3]),
    .s4_axis_tdata (s_tdata[4]),
    .s4_axis_tvalid(s_tvalid[4]),
    .s4_axis_tready(s_tready[4]),
    .s4_axis_tlast (s_tlast[4]),
    .s5_axis_tdata (s_tdata[5]),
    .s5_axis_tvalid(s_tvalid[5]),
    .s5_axis_tready(s_tready[5]),
    .s5_axis_tlast (s_tlast[5]),
    .m0_axis_tdata (m_tdata[0]),
    .m0_axis_tvalid(m_tvalid[0]),
    .m0_axis_tready(m_tready[0]),
    .m0_axis_tlast (m_tlast[0]),
    .m1_axis_tdata (m_tdata[1]),
    .m1_axis_tvalid(m_tvalid[1]),
    .m1_axis_tready(m_tready[1]),
    .m1_axis_tlast (m_tlast[1]),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (4'hF),
    .apb_pprot     (3'd0),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr)
  );

  integer cycle;
  integer reset_release;
  integer stop_cycle;
  integer trace;
  integer lane;
  integer beat_index [0:LANES-1];
  integer access_index;
  reg [LANES-1:0] s_fire;
  reg             apb_done;
  reg [1:0]       apb_state;
  reg [BEAT_W-1:0]   beat;
  reg [ACCESS_W-1:0] access;
  reg [1023:0]    folder;

  // SET-UP
  initial begin
    if (!$value$plusargs("stimulus=%s", folder)) begin
      $display("avp_gate_tb: +stimulus=FOLDER is missing");
      $finish;
    end
    if (!$value$plusargs("reset_release=%d", reset_release) || !$value$plusargs("stop_cycle=%d", stop_cycle)) begin
      $display("avp_gate_tb: +reset_release=N and +stop_cycle=N are required");
      $finish;
    end
    $readmemh({folder, "/beats.hex"}, beats);
    $readmemh({folder, "/accesses.hex"}, accesses);
    $readmemh({folder, "/ready.hex"}, sink_ready);
    trace = $fopen({folder, "/trace.txt"}, "w");

    cycle = 0;
    access_index = 0;
    apb_state = APB_IDLE;
    s_fire = {LANES{1'b0}};
    apb_done = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      beat_index[lane] = 0;
      s_tdata[lane] = 64'd0;
    end
    s_tvalid = {LANES{1'b0}};
    s_tlast = {LANES{1'b0}};
    m_tready = {OUT_LANES{1'b1}};
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 13'd0;
    apb_pwdata = 32'd0;
    rst_n = 1'b0;
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD) clk = 1'b1;
      #(HALF_PERIOD) clk = 1'b0;
    end
  end

  // FALLING EDGE: HANDSHAKES, RESET AND TRACE
  // The clock leaves X for 0 at time 0, which is no cycle, so cycle N falls at N clock periods.
  always @(negedge clk) if ($time > 0) begin
    cycle = cycle + 1;
    s_fire = s_tvalid & s_tready;
    apb_done = apb_psel & apb_penable & (apb_pready === 1'b1);
    $fwrite(trace, "%0d %b", cycle, rst_n);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      $fwrite(trace, " %b %b %b %h", s_tvalid[lane], s_tready[lane], s_tlast[lane], s_tdata[lane]);
    end
    for (lane = 0; lane < OUT_LANES; lane = lane + 1) begin
      $fwrite(trace, " %b %b %b %h", m_tvalid[lane], m_tready[lane], m_tlast[lane], m_tdata[lane]);
    end
    $fwrite(trace, " %b %b %b %h %h %h %b %b\n", apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata,
            apb_prdata, apb_pready, apb_pslverr);
    if (cycle == reset_release) begin
      rst_n = 1'b1;
    end
    if (cycle >= stop_cycle) begin
      $fclose(trace);
      $finish;
    end
  end

  // RISING EDGE: NEXT BEAT, ACCESS AND SINK READY
  always @(posedge clk) begin
    #(DRIVE_DELAY);

    // input lanes
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (s_fire[lane]) begin
        beat_index[lane] = beat_index[lane] + 1;
      end
      beat = beats[lane * MAX_BEATS + beat_index[lane]];
      if (beat[99:68] !== NEVER && beat[99:68] <= cycle) begin
        s_tvalid[lane] = 1'b1;
        s_tlast[lane] = beat[64];
        s_tdata[lane] = beat[63:0];
      end else begin
        s_tvalid[lane] = 1'b0;
        s_tlast[lane] = 1'b0;
      end
    end

    // APB master, with an idle cycle after every transfer
    access = accesses[access_index];
    case (apb_state)
      APB_IDLE: begin
        if ((access[51:48] == APB_WRITE || access[51:48] == APB_READ) && access[83:52] <= cycle) begin
          apb_psel = 1'b1;
          apb_penable = 1'b0;
          apb_pwrite = (access[51:48] == APB_WRITE);
          apb_paddr = access[44:32];
          apb_pwdata = access[31:0];
          apb_state = APB_SETUP;
        end
      end
      APB_SETUP: begin
        apb_penable = 1'b1;
        apb_state = APB_ACCESS;
      end
      default: begin
        if (apb_done) begin
          apb_psel = 1'b0;
          apb_penable = 1'b0;
          access_index = access_index + 1;
          apb_state = APB_IDLE;
        end
      end
    endcase

    // sink
    for (lane = 0; lane < OUT_LANES; lane = lane + 1) begin
      m_tready[lane] = (cycle < MAX_CYCLES) ? sink_ready[cycle][lane] : 1'b1;
    end
  end

endmodule
