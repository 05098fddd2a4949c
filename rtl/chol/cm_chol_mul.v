// Two-cycle multiplier of the W path: 17 x 17 partial products, then their sum.
module cm_chol_mul #(
    parameter integer A_W = 32,
    parameter integer B_W = 32,
    parameter integer A_SIGNED = 1,
    parameter integer B_SIGNED = 1,
    parameter integer P_W = 64,
    parameter integer RND = -1,  // adds 2^RND when non-negative
    parameter integer SHIFT = 0,  // arithmetic right shift of the sum
    parameter integer SAT = 0  // saturate the shifted sum to P_W signed bits
) (
    input  wire           clk,
    input  wire           en,
    input  wire [A_W-1:0] a,
    input  wire [B_W-1:0] b,
    output wire [P_W-1:0] p
);

  localparam integer AX = A_W + ((A_SIGNED != 0) ? 0 : 1);
  localparam integer BX = B_W + ((B_SIGNED != 0) ? 0 : 1);
  localparam integer NA = (AX + 15) / 16;
  localparam integer NB = (BX + 15) / 16;
  localparam integer SUM_W = 16 * (NA + NB) + 2;

  // The sign bits are unused when an operand fills its chunks exactly.
  // verilator lint_off UNUSEDSIGNAL
  wire a_top = (A_SIGNED != 0) ? a[A_W-1] : 1'b0;
  wire b_top = (B_SIGNED != 0) ? b[B_W-1] : 1'b0;
  // verilator lint_on UNUSEDSIGNAL
  wire [16*NA-1:0] a_ext = {{(16 * NA - A_W) {a_top}}, a};
  wire [16*NB-1:0] b_ext = {{(16 * NB - B_W) {b_top}}, b};

  // PARTIAL PRODUCTS
  // Lower chunks are unsigned and the top chunk carries the sign.
  reg signed [33:0] part_q[0:NA*NB-1];

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < NA; gi = gi + 1) begin : g_a
      for (gj = 0; gj < NB; gj = gj + 1) begin : g_b
        wire signed [16:0] a_chunk = (gi == NA - 1) ? {a_ext[16*gi+15], a_ext[16*gi+:16]} :
            {1'b0, a_ext[16*gi+:16]};
        wire signed [16:0] b_chunk = (gj == NB - 1) ? {b_ext[16*gj+15], b_ext[16*gj+:16]} :
            {1'b0, b_ext[16*gj+:16]};
        always @(posedge clk) begin
          if (en) part_q[gi*NB+gj] <= a_chunk * b_chunk;
        end
      end
    end
  endgenerate

  // SUM
  reg signed [SUM_W-1:0] sum;
  reg [P_W-1:0] p_q;
  integer i;
  integer j;

  always @(*) begin
    sum = (RND >= 0) ? ({{(SUM_W - 1) {1'b0}}, 1'b1} <<< RND) : {SUM_W{1'b0}};
    for (i = 0; i < NA; i = i + 1) begin
      for (j = 0; j < NB; j = j + 1) begin
        sum = sum + ({{(SUM_W - 34) {part_q[i*NB+j][33]}}, part_q[i*NB+j]} <<< (16 * (i + j)));
      end
    end
  end

  wire signed [SUM_W-1:0] shifted = sum >>> SHIFT;
  wire signed [SUM_W-1:0] max_value = {{(SUM_W - P_W + 1) {1'b0}}, {(P_W - 1) {1'b1}}};
  wire signed [SUM_W-1:0] min_value = {{(SUM_W - P_W + 1) {1'b1}}, {(P_W - 1) {1'b0}}};
  wire [P_W-1:0] result = (SAT == 0) ? shifted[P_W-1:0] :
      (shifted > max_value) ? max_value[P_W-1:0] :
      (shifted < min_value) ? min_value[P_W-1:0] : shifted[P_W-1:0];

  always @(posedge clk) begin
    if (en) p_q <= result;
  end

  assign p = p_q;

endmodule
