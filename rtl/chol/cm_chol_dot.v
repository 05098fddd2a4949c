// Sum or difference of two signed products, p = a0 b0 +- a1 b1 plus an optional 2^RND, in two or three cycles.
module cm_chol_dot #(
    parameter integer W     = 32,
    parameter integer SUB   = 0,
    parameter integer P_W   = 65,
    parameter integer RND   = -1,
    parameter integer SPLIT = 0,   // adds the low and high halves of the sum in a third cycle
    parameter integer A_CW  = 16,  // chunk width of a0 and a1
    parameter integer ACC   = 0    // p = acc - (a0 b0 +- a1 b1) instead
) (
    input  wire           clk,
    input  wire           en,
    input  wire [  W-1:0] a0,
    input  wire [  W-1:0] b0,
    input  wire [  W-1:0] a1,
    input  wire [  W-1:0] b1,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [P_W-1:0] acc,
    // verilator lint_on UNUSEDSIGNAL
    output wire [P_W-1:0] p
);

  localparam integer NA = (W + A_CW - 1) / A_CW;
  localparam integer NB = (W + 15) / 16;
  localparam integer PART_W = A_CW + 18;
  localparam integer SUM_W = A_CW * NA + 16 * NB + 3;
  localparam integer LO_W = 16 * ((P_W / 2 + 15) / 16);  // split at a chunk boundary
  localparam integer HI_W = P_W - LO_W;
  localparam integer LO_EXTRA = $clog2(2 * NA * NB + 2) + 1;  // carries of the low parts, sign
  localparam integer LO_SUM_W = LO_W + LO_EXTRA;

  wire [A_CW*NA-1:0] a0_ext = {{(A_CW * NA - W) {a0[W-1]}}, a0};
  wire [16*NB-1:0] b0_ext = {{(16 * NB - W) {b0[W-1]}}, b0};
  wire [A_CW*NA-1:0] a1_ext = {{(A_CW * NA - W) {a1[W-1]}}, a1};
  wire [16*NB-1:0] b1_ext = {{(16 * NB - W) {b1[W-1]}}, b1};

  // PARTIAL PRODUCTS OF BOTH TERMS
  reg signed [PART_W-1:0] part0_q[0:NA*NB-1];
  reg signed [PART_W-1:0] part1_q[0:NA*NB-1];
  wire [P_W-1:0] acc_used;

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < NA; gi = gi + 1) begin : g_a
      for (gj = 0; gj < NB; gj = gj + 1) begin : g_b
        wire signed [A_CW:0] a0_chunk = (gi == NA - 1) ?
            {a0_ext[A_CW*gi+A_CW-1], a0_ext[A_CW*gi+:A_CW]} : {1'b0, a0_ext[A_CW*gi+:A_CW]};
        wire signed [16:0] b0_chunk = (gj == NB - 1) ? {b0_ext[16*gj+15], b0_ext[16*gj+:16]} :
            {1'b0, b0_ext[16*gj+:16]};
        wire signed [A_CW:0] a1_chunk = (gi == NA - 1) ?
            {a1_ext[A_CW*gi+A_CW-1], a1_ext[A_CW*gi+:A_CW]} : {1'b0, a1_ext[A_CW*gi+:A_CW]};
        wire signed [16:0] b1_chunk = (gj == NB - 1) ? {b1_ext[16*gj+15], b1_ext[16*gj+:16]} :
            {1'b0, b1_ext[16*gj+:16]};
        always @(posedge clk) begin
          if (en) begin
            part0_q[gi*NB+gj] <= a0_chunk * b0_chunk;
            part1_q[gi*NB+gj] <= a1_chunk * b1_chunk;
          end
        end
      end
    end

    if (ACC != 0) begin : g_acc
      reg [P_W-1:0] acc_q;
      always @(posedge clk) begin
        if (en) acc_q <= acc;
      end
      assign acc_used = acc_q;
    end else begin : g_no_acc
      assign acc_used = {P_W{1'b0}};
    end
  endgenerate

  // SUM
  reg [P_W-1:0] p_q;
  integer i;
  integer j;

  generate
    if (SPLIT == 0) begin : g_sum
      reg signed [SUM_W-1:0] sum;
      reg signed [SUM_W-1:0] term;

      always @(*) begin
        sum = (RND >= 0) ? ({{(SUM_W - 1) {1'b0}}, 1'b1} <<< RND) : {SUM_W{1'b0}};
        if (ACC != 0) sum = sum + {{(SUM_W - P_W) {acc_used[P_W-1]}}, acc_used};
        for (i = 0; i < NA; i = i + 1) begin
          for (j = 0; j < NB; j = j + 1) begin
            term = {{(SUM_W - PART_W) {part0_q[i*NB+j][PART_W-1]}}, part0_q[i*NB+j]} <<<
                (A_CW * i + 16 * j);
            if (ACC != 0) sum = sum - term;
            else sum = sum + term;
            term = {{(SUM_W - PART_W) {part1_q[i*NB+j][PART_W-1]}}, part1_q[i*NB+j]} <<<
                (A_CW * i + 16 * j);
            if ((SUB != 0) == (ACC != 0)) sum = sum + term;
            else sum = sum - term;
          end
        end
      end

      always @(posedge clk) begin
        if (en) p_q <= sum[P_W-1:0];
      end
    end else begin : g_split_sum
      // Every term splits exactly into a low and a high part, so the two halves are summed
      // apart and joined with one short carry in the next cycle.
      reg [P_W-1:0] term;
      reg [LO_SUM_W-1:0] lo_sum;
      reg [HI_W-1:0] hi_sum;
      reg [LO_SUM_W-1:0] lo_q;
      reg [HI_W-1:0] hi_q;

      always @(*) begin
        term   = (RND >= 0) ? ({{(P_W - 1) {1'b0}}, 1'b1} << RND) : {P_W{1'b0}};
        lo_sum = {{LO_EXTRA{1'b0}}, term[LO_W-1:0]} + {{LO_EXTRA{1'b0}}, acc_used[LO_W-1:0]};
        hi_sum = term[P_W-1:LO_W] + acc_used[P_W-1:LO_W];
        for (i = 0; i < NA; i = i + 1) begin
          for (j = 0; j < NB; j = j + 1) begin
            term = {{(P_W - PART_W) {part0_q[i*NB+j][PART_W-1]}}, part0_q[i*NB+j]} <<
                (A_CW * i + 16 * j);
            if (ACC != 0) begin
              lo_sum = lo_sum - {{LO_EXTRA{1'b0}}, term[LO_W-1:0]};
              hi_sum = hi_sum - term[P_W-1:LO_W];
            end else begin
              lo_sum = lo_sum + {{LO_EXTRA{1'b0}}, term[LO_W-1:0]};
              hi_sum = hi_sum + term[P_W-1:LO_W];
            end
            term = {{(P_W - PART_W) {part1_q[i*NB+j][PART_W-1]}}, part1_q[i*NB+j]} <<
                (A_CW * i + 16 * j);
            if ((SUB != 0) == (ACC != 0)) begin
              lo_sum = lo_sum + {{LO_EXTRA{1'b0}}, term[LO_W-1:0]};
              hi_sum = hi_sum + term[P_W-1:LO_W];
            end else begin
              lo_sum = lo_sum - {{LO_EXTRA{1'b0}}, term[LO_W-1:0]};
              hi_sum = hi_sum - term[P_W-1:LO_W];
            end
          end
        end
      end

      always @(posedge clk) begin
        if (en) begin
          lo_q <= lo_sum;
          hi_q <= hi_sum;
        end
      end

      // The carry of the low half is a small signed number. It is added to the bottom bits of
      // the high half, and the bits above take one of three kept values, so the join is not
      // built as one adder across the whole high half.
      localparam integer J_W = LO_EXTRA + 1;
      wire [LO_EXTRA-1:0] join_carry = lo_q[LO_SUM_W-1:LO_W];
      wire [J_W+1:0] join_low = {2'b00, hi_q[J_W-1:0]} + {{3{join_carry[LO_EXTRA-1]}}, join_carry};
      wire [HI_W-J_W-1:0] join_up = hi_q[HI_W-1:J_W];
      (* keep = "true" *)
      wire [HI_W-J_W-1:0] join_up_inc = join_up + 1'b1;
      (* keep = "true" *)
      wire [HI_W-J_W-1:0] join_up_dec = join_up - 1'b1;
      wire [HI_W-J_W-1:0] joined_up = join_low[J_W+1] ? join_up_dec :
          join_low[J_W] ? join_up_inc : join_up;
      wire [P_W-1:0] joined = {joined_up, join_low[J_W-1:0], lo_q[LO_W-1:0]};

      always @(posedge clk) begin
        if (en) p_q <= joined;
      end
    end
  endgenerate

  assign p = p_q;

endmodule
