// Scales every column of the factor by the reciprocal square root of its pivot.
module cm_chol_collect #(
    parameter integer LAYERS = 16,
    parameter integer PAIR_W = 160
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              en,
    input  wire [PAIR_W-1:0] in_pair,
    output wire [PAIR_W-1:0] out_pair,    // l_ij, or {1/l_kk, l_kk} on the diagonal
    output wire [      31:0] out_pivot0,  // unclamped pivot of a diagonal slot
    output wire [      31:0] out_pivot1
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_chol.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DELAY = 9;  // input register of the cell plus its latency
  localparam signed [31:0] PIVOT_MIN = CH_PIVOT_MIN;
  localparam signed [31:0] MAX32 = 32'sh7fffffff;
  localparam signed [31:0] MIN32 = 32'sh80000000;

  function automatic [31:0] round_sat;
    input signed [49:0] value;
    input [5:0] shift;
    reg signed [49:0] half;
    reg signed [49:0] rounded;
    begin
      half = value >>> (shift - 6'd1);
      rounded = (half + 50'sd1) >>> 1;
      if (rounded > $signed({{18{1'b0}}, MAX32})) round_sat = MAX32;
      else if (rounded < $signed({{18{1'b1}}, MIN32})) round_sat = MIN32;
      else round_sat = rounded[31:0];
    end
  endfunction

  // DIAGONAL
  wire [CH_IDX_W-1:0] in_i0 = in_pair[CH_P_I0_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] in_j0 = in_pair[CH_P_J0_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] in_i1 = in_pair[CH_P_I1_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] in_j1 = in_pair[CH_P_J1_LO+:CH_IDX_W];
  wire diag0 = in_pair[CH_P_VALID] && in_pair[CH_P_EV0] && (in_i0 == in_j0);
  wire diag1 = in_pair[CH_P_VALID] && in_pair[CH_P_EV1] && (in_i1 == in_j1);
  wire signed [31:0] diag_value = diag0 ? in_pair[CH_P_DATA_LO+:32] : in_pair[CH_P_DATA_LO+64+:32];

  reg [31:0] rsqrt_x_q;
  wire [17:0] rsqrt_y;
  // The exponent parity only picks the seed half inside the cell.
  // verilator lint_off UNUSEDSIGNAL
  wire [5:0] rsqrt_e;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en && (diag0 || diag1)) begin
      rsqrt_x_q <= (diag_value < PIVOT_MIN) ? PIVOT_MIN : diag_value;
    end
  end

  cm_rsqrt #(
      .IN_W(32)
  ) u_rsqrt (
      .clk  (clk),
      .en   (en),
      .in_x (rsqrt_x_q),
      .out_y(rsqrt_y),
      .out_e(rsqrt_e)
  );

  // DELAY TO THE CELL OUTPUT
  reg [PAIR_W-1:0] delay_q[0:DELAY-1];
  integer d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < DELAY; d = d + 1) delay_q[d] <= {PAIR_W{1'b0}};
    end else if (clear) begin
      for (d = 0; d < DELAY; d = d + 1) delay_q[d] <= {PAIR_W{1'b0}};
    end else if (en) begin
      delay_q[0] <= in_pair;
      for (d = 1; d < DELAY; d = d + 1) delay_q[d] <= delay_q[d-1];
    end
  end

  wire [PAIR_W-1:0] c8_pair = delay_q[DELAY-1];
  wire c8_diag0 = c8_pair[CH_P_VALID] && c8_pair[CH_P_EV0] &&
      (c8_pair[CH_P_I0_LO+:CH_IDX_W] == c8_pair[CH_P_J0_LO+:CH_IDX_W]);
  wire c8_diag1 = c8_pair[CH_P_VALID] && c8_pair[CH_P_EV1] &&
      (c8_pair[CH_P_I1_LO+:CH_IDX_W] == c8_pair[CH_P_J1_LO+:CH_IDX_W]);

  // Elements of a column use the scale latched at its diagonal.
  reg [17:0] scale_q;
  reg [4:0] half_e_q;
  wire [4:0] half_e_new = rsqrt_e[5:1];
  wire [17:0] scale0 = c8_diag0 ? rsqrt_y : scale_q;
  wire [4:0] half0 = c8_diag0 ? half_e_new : half_e_q;
  wire [17:0] scale1 = (c8_diag0 || c8_diag1) ? rsqrt_y : scale_q;
  wire [4:0] half1 = (c8_diag0 || c8_diag1) ? half_e_new : half_e_q;

  always @(posedge clk) begin
    if (en && (c8_diag0 || c8_diag1)) begin
      scale_q  <= rsqrt_y;
      half_e_q <= half_e_new;
    end
  end

  // PRODUCTS
  wire [63:0] c8_d0 = c8_pair[CH_P_DATA_LO+:64];
  wire [63:0] c8_d1 = c8_pair[CH_P_DATA_LO+64+:64];
  wire signed [31:0] c8_x0 = ($signed(c8_d0[31:0]) < PIVOT_MIN) ? PIVOT_MIN : c8_d0[31:0];
  wire signed [31:0] c8_x1 = ($signed(c8_d1[31:0]) < PIVOT_MIN) ? PIVOT_MIN : c8_d1[31:0];
  wire signed [31:0] c8_lo0 = c8_diag0 ? c8_x0 : c8_d0[31:0];
  wire signed [31:0] c8_lo1 = c8_diag1 ? c8_x1 : c8_d1[31:0];

  // PRODUCTS, TWO CYCLES
  wire [49:0] c10_lo[0:1];
  wire [49:0] c10_hi[0:1];
  wire [31:0] c8_hi0 = c8_d0[63:32];
  wire [31:0] c8_hi1 = c8_d1[63:32];

  cm_chol_mul #(
      .A_W     (32),
      .B_W     (18),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .P_W     (50)
  ) u_lo0 (
      .clk(clk),
      .en (en),
      .a  (c8_lo0),
      .b  (scale0),
      .p  (c10_lo[0])
  );

  cm_chol_mul #(
      .A_W     (32),
      .B_W     (18),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .P_W     (50)
  ) u_hi0 (
      .clk(clk),
      .en (en),
      .a  (c8_hi0),
      .b  (scale0),
      .p  (c10_hi[0])
  );

  cm_chol_mul #(
      .A_W     (32),
      .B_W     (18),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .P_W     (50)
  ) u_lo1 (
      .clk(clk),
      .en (en),
      .a  (c8_lo1),
      .b  (scale1),
      .p  (c10_lo[1])
  );

  cm_chol_mul #(
      .A_W     (32),
      .B_W     (18),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .P_W     (50)
  ) u_hi1 (
      .clk(clk),
      .en (en),
      .a  (c8_hi1),
      .b  (scale1),
      .p  (c10_hi[1])
  );

  reg [17:0] c9_scale[0:1];
  reg [4:0] c9_half[0:1];
  reg [1:0] c9_diag;
  reg [CH_P_DATA_LO-1:0] c9_meta;
  reg [31:0] c9_pivot[0:1];
  reg [17:0] c10_scale[0:1];
  reg [4:0] c10_half[0:1];
  reg [1:0] c10_diag;

  always @(posedge clk) begin
    if (en) begin
      c9_scale[0]  <= scale0;
      c9_scale[1]  <= scale1;
      c9_half[0]   <= half0;
      c9_half[1]   <= half1;
      c9_pivot[0]  <= c8_d0[31:0];
      c9_pivot[1]  <= c8_d1[31:0];
      c10_scale[0] <= c9_scale[0];
      c10_scale[1] <= c9_scale[1];
      c10_half[0]  <= c9_half[0];
      c10_half[1]  <= c9_half[1];
    end
  end

  // ROUNDING
  function automatic [31:0] inverse_diag;
    input [17:0] scale;
    input [4:0] half;
    reg [31:0] wide;
    begin
      wide = {14'd0, scale};
      if (half <= 5'd14) inverse_diag = wide << (5'd14 - half);
      else inverse_diag = (wide + 32'd1) >> 1;
    end
  endfunction

  reg [CH_P_DATA_LO-1:0] c10_meta;
  reg [31:0] c10_pivot[0:1];
  reg [PAIR_W-1:0] c11_pair;
  reg [31:0] c11_pivot[0:1];
  reg [63:0] c10_d[0:1];
  integer s;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      if (c10_diag[s]) begin
        c10_d[s] = {
          inverse_diag(c10_scale[s], c10_half[s]), round_sat(c10_lo[s], c10_half[s] + 5'd6)
        };
      end else begin
        c10_d[s] = {
          round_sat(c10_hi[s], c10_half[s] + 5'd6), round_sat(c10_lo[s], c10_half[s] + 5'd6)
        };
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      for (s = 0; s < 2; s = s + 1) begin
        c10_pivot[s] <= c9_pivot[s];
        c11_pivot[s] <= c10_pivot[s];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c9_diag  <= 2'b00;
      c10_diag <= 2'b00;
      c9_meta  <= {CH_P_DATA_LO{1'b0}};
      c10_meta <= {CH_P_DATA_LO{1'b0}};
      c11_pair <= {PAIR_W{1'b0}};
    end else if (clear) begin
      c9_diag  <= 2'b00;
      c10_diag <= 2'b00;
      c9_meta  <= {CH_P_DATA_LO{1'b0}};
      c10_meta <= {CH_P_DATA_LO{1'b0}};
      c11_pair <= {PAIR_W{1'b0}};
    end else if (en) begin
      c9_diag  <= {c8_diag1, c8_diag0};
      c10_diag <= c9_diag;
      c9_meta  <= c8_pair[CH_P_DATA_LO-1:0];
      c10_meta <= c9_meta;
      c11_pair <= {c10_d[1], c10_d[0], c10_meta};
    end
  end

  assign out_pair   = c11_pair;
  assign out_pivot0 = c11_pivot[0];
  assign out_pivot1 = c11_pivot[1];

endmodule
