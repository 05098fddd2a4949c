// H~ buffer: eight sets, one bank per layer, one write port and two read ports.
module cm_cond_hbuf #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    input  wire                        alloc,
    input  wire [                 2:0] alloc_idx,
    input  wire                        alloc_erased,
    input  wire                        free,
    input  wire [                 2:0] free_idx,
    output wire [                 7:0] busy,
    input  wire                        wr_en,
    input  wire [                 2:0] wr_set,
    input  wire [  $clog2(LAYERS)-1:0] wr_layer,
    input  wire [                 1:0] wr_qtr,
    input  wire [      8*ANTENNAS-1:0] wr_data,
    input  wire                        rd1_en,
    input  wire [                 2:0] rd1_set,
    input  wire [$clog2(ANTENNAS)-1:0] rd1_ant,
    output wire [       LAYERS*32-1:0] rd1_data,
    input  wire                        rd2_en,
    input  wire [                 2:0] rd2_set,
    input  wire [$clog2(ANTENNAS)-1:0] rd2_ant,
    output wire [       LAYERS*32-1:0] rd2_data
);

  localparam integer NL = LAYERS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer LANE_W = ANT_W - 2;  // antennas of one bank word, NA/4

  genvar k;

  // SET STATE
  reg [7:0] busy_q;
  reg [7:0] erased_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 8'd0;
      erased_q <= 8'd0;
    end else if (clear) begin
      busy_q   <= 8'd0;
      erased_q <= 8'd0;
    end else begin
      if (free) begin
        busy_q[free_idx] <= 1'b0;
      end
      if (alloc) begin
        busy_q[alloc_idx]   <= 1'b1;
        erased_q[alloc_idx] <= alloc_erased;
      end
    end
  end

  assign busy = busy_q;

  // READ LANE SELECTION
  // The lane and the erased flag are taken with the read, so both hold with the RAM
  // output while a reader pauses.
  reg [LANE_W-1:0] lane1_q;
  reg [LANE_W-1:0] lane2_q;
  reg zero1_q;
  reg zero2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero1_q <= 1'b1;
      zero2_q <= 1'b1;
    end else if (clear) begin
      zero1_q <= 1'b1;
      zero2_q <= 1'b1;
    end else begin
      if (rd1_en) begin
        zero1_q <= erased_q[rd1_set];
      end
      if (rd2_en) begin
        zero2_q <= erased_q[rd2_set];
      end
    end
  end

  always @(posedge clk) begin
    if (rd1_en) begin
      lane1_q <= rd1_ant[LANE_W-1:0];
    end
    if (rd2_en) begin
      lane2_q <= rd2_ant[LANE_W-1:0];
    end
  end

  // LAYER BANKS
  // Bank k word {set, quarter} holds layer k of antennas quarter NA/4 to quarter NA/4 +
  // NA/4 - 1, exactly as one beat of the estimate record. Each read port has its own copy.
  generate
    for (k = 0; k < NL; k = k + 1) begin : g_bank
      wire [DW-1:0] word1;
      wire [DW-1:0] word2;
      wire we = wr_en && (wr_layer == k);

      cm_ram_2p #(
          .WIDTH(DW),
          .DEPTH(32)
      ) u_copy1 (
          .clk  (clk),
          .we   (we),
          .waddr({wr_set, wr_qtr}),
          .wdata(wr_data),
          .re   (rd1_en),
          .raddr({rd1_set, rd1_ant[ANT_W-1-:2]}),
          .rdata(word1)
      );

      cm_ram_2p #(
          .WIDTH(DW),
          .DEPTH(32)
      ) u_copy2 (
          .clk  (clk),
          .we   (we),
          .waddr({wr_set, wr_qtr}),
          .wdata(wr_data),
          .re   (rd2_en),
          .raddr({rd2_set, rd2_ant[ANT_W-1-:2]}),
          .rdata(word2)
      );

      assign rd1_data[k*32+:32] = zero1_q ? 32'd0 : word1[lane1_q*32+:32];
      assign rd2_data[k*32+:32] = zero2_q ? 32'd0 : word2[lane2_q*32+:32];
    end
  endgenerate

endmodule
