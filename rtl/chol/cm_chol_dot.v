// Sum or difference of two signed products, p = a0 b0 +- a1 b1 plus an optional 2^RND, in two or three cycles.
module cm_chol_dot #(
    parameter integer W     = 32,
    parameter integer SUB   = 0,
    parameter integer P_W   = 65,
    parameter integer RND   = -1,
    parameter integer SPLIT = 0    // adds the low and high halves of the sum in a third cycle
) (
    input  wire           clk,
    input  wire           en,
    input  wire [  W-1:0] a0,
    input  wire [  W-1:0] b0,
    input  wire [  W-1:0] a1,
    input  wire [  W-1:0] b1,
    output wire [P_W-1:0] p
);

  localparam integer N = (W + 15) / 16;
  localparam integer SUM_W = 32 * N + 3;
  localparam integer LO_W = 16 * ((P_W / 2 + 15) / 16);  // split at a chunk boundary
  localparam integer HI_W = P_W - LO_W;
  localparam integer LO_EXTRA = $clog2(2 * N * N + 1) + 1;  // carries of the low parts, sign
  localparam integer LO_SUM_W = LO_W + LO_EXTRA;

  wire [16*N-1:0] a0_ext = {{(16 * N - W) {a0[W-1]}}, a0};
  wire [16*N-1:0] b0_ext = {{(16 * N - W) {b0[W-1]}}, b0};
  wire [16*N-1:0] a1_ext = {{(16 * N - W) {a1[W-1]}}, a1};
  wire [16*N-1:0] b1_ext = {{(16 * N - W) {b1[W-1]}}, b1};

  // PARTIAL PRODUCTS OF BOTH TERMS
  reg signed [33:0] part0_q[0:N*N-1];
  reg signed [33:0] part1_q[0:N*N-1];

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_a
      for (gj = 0; gj < N; gj = gj + 1) begin : g_b
        wire signed [16:0] a0_chunk = (gi == N - 1) ? {a0_ext[16*gi+15], a0_ext[16*gi+:16]} :
            {1'b0, a0_ext[16*gi+:16]};
        wire signed [16:0] b0_chunk = (gj == N - 1) ? {b0_ext[16*gj+15], b0_ext[16*gj+:16]} :
            {1'b0, b0_ext[16*gj+:16]};
        wire signed [16:0] a1_chunk = (gi == N - 1) ? {a1_ext[16*gi+15], a1_ext[16*gi+:16]} :
            {1'b0, a1_ext[16*gi+:16]};
        wire signed [16:0] b1_chunk = (gj == N - 1) ? {b1_ext[16*gj+15], b1_ext[16*gj+:16]} :
            {1'b0, b1_ext[16*gj+:16]};
        always @(posedge clk) begin
          if (en) begin
            part0_q[gi*N+gj] <= a0_chunk * b0_chunk;
            part1_q[gi*N+gj] <= a1_chunk * b1_chunk;
          end
        end
      end
    end
  endgenerate

  // SUM
  reg [P_W-1:0] p_q;
  integer i;
  integer j;

  generate
    if (SPLIT == 0) begin : g_sum
      reg signed [SUM_W-1:0] sum;

      always @(*) begin
        sum = (RND >= 0) ? ({{(SUM_W - 1) {1'b0}}, 1'b1} <<< RND) : {SUM_W{1'b0}};
        for (i = 0; i < N; i = i + 1) begin
          for (j = 0; j < N; j = j + 1) begin
            sum = sum + ({{(SUM_W - 34) {part0_q[i*N+j][33]}}, part0_q[i*N+j]} <<< (16 * (i + j)));
            if (SUB != 0) begin
              sum = sum - ({{(SUM_W - 34) {part1_q[i*N+j][33]}}, part1_q[i*N+j]} <<< (16 * (i + j)));
            end else begin
              sum = sum + ({{(SUM_W - 34) {part1_q[i*N+j][33]}}, part1_q[i*N+j]} <<< (16 * (i + j)));
            end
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
        lo_sum = {{LO_EXTRA{1'b0}}, term[LO_W-1:0]};
        hi_sum = term[P_W-1:LO_W];
        for (i = 0; i < N; i = i + 1) begin
          for (j = 0; j < N; j = j + 1) begin
            term   = {{(P_W - 34) {part0_q[i*N+j][33]}}, part0_q[i*N+j]} << (16 * (i + j));
            lo_sum = lo_sum + {{LO_EXTRA{1'b0}}, term[LO_W-1:0]};
            hi_sum = hi_sum + term[P_W-1:LO_W];
            term   = {{(P_W - 34) {part1_q[i*N+j][33]}}, part1_q[i*N+j]} << (16 * (i + j));
            if (SUB != 0) begin
              lo_sum = lo_sum - {{LO_EXTRA{1'b0}}, term[LO_W-1:0]};
              hi_sum = hi_sum - term[P_W-1:LO_W];
            end else begin
              lo_sum = lo_sum + {{LO_EXTRA{1'b0}}, term[LO_W-1:0]};
              hi_sum = hi_sum + term[P_W-1:LO_W];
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

      wire [P_W-1:0] joined = {hi_q, {LO_W{1'b0}}} + {{(P_W - LO_SUM_W) {lo_q[LO_SUM_W-1]}}, lo_q};

      always @(posedge clk) begin
        if (en) p_q <= joined;
      end
    end
  endgenerate

  assign p = p_q;

endmodule
