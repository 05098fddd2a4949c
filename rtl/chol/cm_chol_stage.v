// One pivot of the Cholesky pipeline: pivot reciprocal and the update of the trailing matrix.
module cm_chol_stage #(
    parameter integer LAYERS = 16,
    parameter integer K = 0,
    parameter integer PAIR_W = 160
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              en,
    input  wire [PAIR_W-1:0] in_pair,
    output wire [PAIR_W-1:0] out_pair
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_chol.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer START = ch_col_start(LAYERS, K);
  localparam integer START_NEXT = ch_col_start(LAYERS, K + 1);
  localparam integer LEAD = START_NEXT / 2 - START / 2;
  localparam integer DEPTH = 8;  // head of the stream to the output register
  localparam integer Y_AT = 4;  // head to the product with the reciprocal
  localparam integer RECIP_CYCLES = 7;  // pivot at the input to its reciprocal
  localparam integer MANT_W = 24;
  localparam integer Y_W = 24;  // reciprocal, UQ1.23
  localparam [17:0] ONE_Y1 = 18'd131072;
  localparam [Y_W-1:0] ONE_Y = 24'd8388608;
  localparam integer T_W = 65 + Y_W;  // P y
  localparam integer NEED = RECIP_CYCLES - Y_AT;
  localparam integer PRE = (LEAD >= NEED) ? 0 : NEED - LEAD;
  localparam [31:0] K32 = K;
  localparam [CH_IDX_W-1:0] KI = K32[CH_IDX_W-1:0];
  localparam signed [31:0] PIVOT_MIN = CH_PIVOT_MIN;
  localparam signed [31:0] MAX32 = 32'sh7fffffff;
  localparam signed [31:0] MIN32 = 32'sh80000000;

  `include "cm_seed_tab.vh"

  function automatic [5:0] msb_index;
    input [31:0] value;
    integer b;
    begin
      msb_index = 6'd0;
      for (b = 0; b < 32; b = b + 1) begin
        if (value[b]) msb_index = b[5:0];
      end
    end
  endfunction

  function automatic [31:0] sat32;
    input signed [T_W-1:0] value;
    begin
      if (value > $signed({{(T_W - 32) {1'b0}}, MAX32})) sat32 = MAX32;
      else if (value < $signed({{(T_W - 32) {1'b1}}, MIN32})) sat32 = MIN32;
      else sat32 = value[31:0];
    end
  endfunction

  function automatic [31:0] sat33;
    input signed [32:0] value;
    begin
      if (value[32] != value[31]) sat33 = value[32] ? MIN32 : MAX32;
      else sat33 = value[31:0];
    end
  endfunction

  // PIVOT RECIPROCAL
  wire [CH_IDX_W-1:0] in_i0 = in_pair[CH_P_I0_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] in_j0 = in_pair[CH_P_J0_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] in_i1 = in_pair[CH_P_I1_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] in_j1 = in_pair[CH_P_J1_LO+:CH_IDX_W];
  wire pivot0 = in_pair[CH_P_VALID] && in_pair[CH_P_EV0] && (in_i0 == KI) && (in_j0 == KI);
  wire pivot1 = in_pair[CH_P_VALID] && in_pair[CH_P_EV1] && (in_i1 == KI) && (in_j1 == KI);
  wire signed [31:0] pivot_value = pivot0 ? in_pair[CH_P_DATA_LO+:32] :
                                            in_pair[CH_P_DATA_LO+64+:32];

  reg [RECIP_CYCLES-1:0] recip_valid_q;
  reg [Y_W-1:0] recip_y_q;
  reg [5:0] recip_e_q;
  wire [Y_W-1:0] recip_y;
  wire [5:0] recip_e;

  // The stages below compute the seed and both Newton steps of the numerics with the
  // subtractions folded into the sums that follow the products, which gives the same
  // integers in fewer cycles. A set without virtual columns takes the first step's result,
  // so it keeps the release update bit for bit at the same latency.
  reg [MANT_W-1:0] r2_f;
  reg [17:0] r2_y0;
  reg [5:0] r2_e;
  reg r2_wide;
  reg [36:0] r3_t;  // f y0, UQ2.35
  reg [17:0] r3_y0;
  reg [MANT_W-1:0] r3_f;
  reg [5:0] r3_e;
  reg r3_wide;
  reg [37:0] r4_q;  // y0 times the top 20 bits of t
  reg r4_borrow;  // low 17 bits of t above one half
  reg [17:0] r4_y0;
  reg [MANT_W-1:0] r4_f;
  reg [5:0] r4_e;
  reg r4_wide;
  reg [17:0] r5_y1;
  reg [MANT_W-1:0] r5_f;
  reg [5:0] r5_e;
  reg r5_wide;
  reg [29:0] r6_t2_hi;  // fn y1 in two row bands
  reg [29:0] r6_t2_lo;
  reg [17:0] r6_y1;
  reg [5:0] r6_e;
  reg r6_wide;
  reg [34:0] r7_hi0;  // y1 times each band, split at bit 17
  reg [30:0] r7_hi1;
  reg [34:0] r7_lo0;
  reg [30:0] r7_lo1;
  reg [17:0] r7_y1;
  reg [5:0] r7_e;
  reg r7_wide;
  reg [Y_W-1:0] r8_y;
  reg [5:0] r8_e;

  // NORMALIZE
  // Bits below the top 24 of the pivot are dropped by design.
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] clamped = (pivot_value < PIVOT_MIN) ? PIVOT_MIN : pivot_value;
  wire [5:0] norm_e = msb_index(clamped);
  wire [31:0] norm_x = clamped << (6'd31 - norm_e);
  // verilator lint_on UNUSEDSIGNAL
  wire [MANT_W-1:0] norm_f = norm_x[31:32-MANT_W];

  // y1 = rhu(y0 (2^19 - th - borrow), 18) and y = rhu(y1 (2^41 - t2), 34)
  // Rounding drops the low bits of these sums.
  // verilator lint_off UNUSEDSIGNAL
  wire [38:0] y1_round = {2'd0, r4_y0, 19'd0} - {1'b0, r4_q} - (r4_borrow ? {21'd0, r4_y0} : 39'd0) +
      39'd131072;
  wire [59:0] y2_round = {1'b0, r7_y1, 41'd0} + {27'd1, 33'd0} - {13'd0, r7_hi0, 12'd0} -
      {r7_hi1, 29'd0} - {25'd0, r7_lo0} - {12'd0, r7_lo1, 17'd0};
  // verilator lint_on UNUSEDSIGNAL
  wire [20:0] y1 = y1_round[38:18];
  wire [25:0] y2 = y2_round[59:34];

  always @(posedge clk) begin
    if (en) begin
      r2_f <= norm_f;
      r2_y0 <= cm_recip_seed(norm_f[22:15]);
      r2_e <= norm_e;
      r2_wide <= in_pair[CH_P_WIDE];

      // FIRST NEWTON STEP
      r3_t <= r2_f[23:5] * r2_y0;
      r3_y0 <= r2_y0;
      r3_f <= r2_f;
      r3_e <= r2_e;
      r3_wide <= r2_wide;

      r4_q <= r3_y0 * r3_t[36:17];
      r4_borrow <= r3_t[16] && (r3_t[15:0] != 16'd0);
      r4_y0 <= r3_y0;
      r4_f <= r3_f;
      r4_e <= r3_e;
      r4_wide <= r3_wide;

      r5_y1 <= (y1 > {3'd0, ONE_Y1}) ? ONE_Y1 : y1[17:0];
      r5_f <= r4_f;
      r5_e <= r4_e;
      r5_wide <= r4_wide;

      // SECOND NEWTON STEP
      r6_t2_hi <= r5_f[23:12] * r5_y1;
      r6_t2_lo <= r5_f[11:0] * r5_y1;
      r6_y1 <= r5_y1;
      r6_e <= r5_e;
      r6_wide <= r5_wide;

      r7_hi0 <= r6_y1 * r6_t2_hi[16:0];
      r7_hi1 <= r6_y1 * r6_t2_hi[29:17];
      r7_lo0 <= r6_y1 * r6_t2_lo[16:0];
      r7_lo1 <= r6_y1 * r6_t2_lo[29:17];
      r7_y1 <= r6_y1;
      r7_e <= r6_e;
      r7_wide <= r6_wide;

      if (!r7_wide) r8_y <= {r7_y1, 6'd0};
      else if (y2 > {2'd0, ONE_Y}) r8_y <= ONE_Y;
      else r8_y <= y2[Y_W-1:0];
      r8_e <= r7_e;
    end
  end

  assign recip_y = r8_y;
  assign recip_e = r8_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_valid_q <= {RECIP_CYCLES{1'b0}};
    end else if (clear) begin
      recip_valid_q <= {RECIP_CYCLES{1'b0}};
    end else if (en) begin
      recip_valid_q <= {recip_valid_q[RECIP_CYCLES-2:0], pivot0 || pivot1};
    end
  end

  always @(posedge clk) begin
    if (en && recip_valid_q[RECIP_CYCLES-1]) begin
      recip_y_q <= recip_y;
      recip_e_q <= recip_e;
    end
  end

  wire [Y_W-1:0] y_use = recip_valid_q[RECIP_CYCLES-1] ? recip_y : recip_y_q;
  wire [5:0] e_use = recip_valid_q[RECIP_CYCLES-1] ? recip_e : recip_e_q;

  // ALIGN TRAILING ELEMENTS WITH THE RECIPROCAL
  wire [PAIR_W-1:0] head_pair;

  generate
    if (PRE > 0) begin : g_pre
      reg [PAIR_W-1:0] pre_q[0:PRE-1];
      integer p;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (p = 0; p < PRE; p = p + 1) pre_q[p] <= {PAIR_W{1'b0}};
        end else if (clear) begin
          for (p = 0; p < PRE; p = p + 1) pre_q[p] <= {PAIR_W{1'b0}};
        end else if (en) begin
          pre_q[0] <= in_pair;
          for (p = 1; p < PRE; p = p + 1) pre_q[p] <= pre_q[p-1];
        end
      end
      assign head_pair = pre_q[PRE-1];
    end else begin : g_no_pre
      assign head_pair = in_pair;
    end
  endgenerate

  // COLUMN K
  wire [CH_IDX_W-1:0] hd_i0 = head_pair[CH_P_I0_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] hd_j0 = head_pair[CH_P_J0_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] hd_i1 = head_pair[CH_P_I1_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] hd_j1 = head_pair[CH_P_J1_LO+:CH_IDX_W];
  wire [63:0] hd_d0 = head_pair[CH_P_DATA_LO+:64];
  wire [63:0] hd_d1 = head_pair[CH_P_DATA_LO+64+:64];
  wire hd_valid = head_pair[CH_P_VALID];
  wire col0 = hd_valid && head_pair[CH_P_EV0] && (hd_j0 == KI) && (hd_i0 > KI);
  wire col1 = hd_valid && head_pair[CH_P_EV1] && (hd_j1 == KI) && (hd_i1 > KI);
  wire trail0 = hd_valid && head_pair[CH_P_EV0] && (hd_j0 > KI);
  wire trail1 = hd_valid && head_pair[CH_P_EV1] && (hd_j1 > KI);

  reg [63:0] column_q[0:LAYERS-1];
  integer r;

  always @(posedge clk) begin
    if (en) begin
      for (r = 0; r < LAYERS; r = r + 1) begin
        if (col0 && (hd_i0 == r[CH_IDX_W-1:0])) column_q[r] <= hd_d0;
        if (col1 && (hd_i1 == r[CH_IDX_W-1:0])) column_q[r] <= hd_d1;
      end
    end
  end

  // Slot 1 can need the column-K element that slot 0 writes in the same cycle.
  function automatic [63:0] column_value;
    input [CH_IDX_W-1:0] index;
    begin
      if (col0 && (hd_i0 == index)) column_value = hd_d0;
      else column_value = column_q[index];
    end
  endfunction

  // OPERANDS
  reg [63:0] c1_a[0:1];
  reg [63:0] c1_b[0:1];

  always @(posedge clk) begin
    if (en) begin
      c1_a[0] <= column_value(hd_i0);
      c1_b[0] <= column_value(hd_j0);
      c1_a[1] <= column_value(hd_i1);
      c1_b[1] <= column_value(hd_j1);
    end
  end

  // P = a conj(b), three cycles
  wire [T_W-1:0] c6_t[0:1][0:1];
  wire [64:0] c4_p[0:1][0:1];

  genvar gs;
  generate
    for (gs = 0; gs < 2; gs = gs + 1) begin : g_slot
      cm_chol_dot #(
          .W    (32),
          .SUB  (0),
          .P_W  (65),
          .SPLIT(1)
      ) u_p_i (
          .clk(clk),
          .en (en),
          .a0 (c1_a[gs][31:0]),
          .b0 (c1_b[gs][31:0]),
          .a1 (c1_a[gs][63:32]),
          .b1 (c1_b[gs][63:32]),
          .acc({65{1'b0}}),
          .p  (c4_p[gs][0])
      );

      cm_chol_dot #(
          .W    (32),
          .SUB  (1),
          .P_W  (65),
          .SPLIT(1)
      ) u_p_q (
          .clk(clk),
          .en (en),
          .a0 (c1_a[gs][63:32]),
          .b0 (c1_b[gs][31:0]),
          .a1 (c1_a[gs][31:0]),
          .b1 (c1_b[gs][63:32]),
          .acc({65{1'b0}}),
          .p  (c4_p[gs][1])
      );

      // T = P y 2^-(23 + e), product in two cycles
      cm_chol_mul #(
          .A_W     (65),
          .B_W     (Y_W),
          .A_SIGNED(1),
          .B_SIGNED(0),
          .P_W     (T_W)
      ) u_t_i (
          .clk(clk),
          .en (en),
          .a  (c4_p[gs][0]),
          .b  (y_use),
          .p  (c6_t[gs][0])
      );

      cm_chol_mul #(
          .A_W     (65),
          .B_W     (Y_W),
          .A_SIGNED(1),
          .B_SIGNED(0),
          .P_W     (T_W)
      ) u_t_q (
          .clk(clk),
          .en (en),
          .a  (c4_p[gs][1]),
          .b  (y_use),
          .p  (c6_t[gs][1])
      );
    end
  endgenerate

  reg [PAIR_W-1:0] pair_q[1:DEPTH];
  reg [1:0] trail_q[1:DEPTH-1];
  reg [5:0] c5_shift;
  reg [5:0] c6_shift;
  reg [31:0] c7_t[0:1][0:1];
  integer s;
  integer c;
  integer d;

  // rhu(v, n) = ((v >>> (n - 1)) + 1) >>> 1 for n >= 1
  function automatic [31:0] round_sat;
    input signed [T_W-1:0] value;
    input [5:0] shift;
    reg signed [T_W-1:0] half;
    begin
      half = value >>> (shift - 6'd1);
      round_sat = sat32((half + 1) >>> 1);
    end
  endfunction

  always @(posedge clk) begin
    if (en) begin
      for (s = 0; s < 2; s = s + 1) begin
        for (c = 0; c < 2; c = c + 1) c7_t[s][c] <= round_sat(c6_t[s][c], c6_shift);
      end
      c5_shift <= e_use + 6'd23;
      c6_shift <= c5_shift;
    end
  end

  // UPDATE
  wire [PAIR_W-1:0] c7_pair = pair_q[DEPTH-1];
  wire [1:0] c7_trail = trail_q[DEPTH-1];
  wire [63:0] c7_d0 = c7_pair[CH_P_DATA_LO+:64];
  wire [63:0] c7_d1 = c7_pair[CH_P_DATA_LO+64+:64];
  wire signed [32:0] diff0_i = {c7_d0[31], c7_d0[31:0]} - {c7_t[0][0][31], c7_t[0][0]};
  wire signed [32:0] diff0_q = {c7_d0[63], c7_d0[63:32]} - {c7_t[0][1][31], c7_t[0][1]};
  wire signed [32:0] diff1_i = {c7_d1[31], c7_d1[31:0]} - {c7_t[1][0][31], c7_t[1][0]};
  wire signed [32:0] diff1_q = {c7_d1[63], c7_d1[63:32]} - {c7_t[1][1][31], c7_t[1][1]};
  wire [63:0] new0 = c7_trail[0] ? {sat33(diff0_q), sat33(diff0_i)} : c7_d0;
  wire [63:0] new1 = c7_trail[1] ? {sat33(diff1_q), sat33(diff1_i)} : c7_d1;

  // PIPELINE OF PAIRS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 1; d <= DEPTH; d = d + 1) pair_q[d] <= {PAIR_W{1'b0}};
      for (d = 1; d < DEPTH; d = d + 1) trail_q[d] <= 2'b00;
    end else if (clear) begin
      for (d = 1; d <= DEPTH; d = d + 1) pair_q[d] <= {PAIR_W{1'b0}};
      for (d = 1; d < DEPTH; d = d + 1) trail_q[d] <= 2'b00;
    end else if (en) begin
      pair_q[1]  <= head_pair;
      trail_q[1] <= {trail1, trail0};
      for (d = 2; d < DEPTH; d = d + 1) begin
        pair_q[d]  <= pair_q[d-1];
        trail_q[d] <= trail_q[d-1];
      end
      pair_q[DEPTH] <= {new1, new0, c7_pair[CH_P_DATA_LO-1:0]};
    end
  end

  assign out_pair = pair_q[DEPTH];

endmodule
