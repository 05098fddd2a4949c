// Registered adder tree: one level of pairwise sums per cycle.
module cm_cond_sum #(
    parameter integer COUNT = 16,
    parameter integer IN_W  = 31,
    parameter integer OUT_W = 35
) (
    input  wire                  clk,
    input  wire                  adv,
    input  wire [COUNT*IN_W-1:0] in_terms,
    output wire [     OUT_W-1:0] out_sum    // $clog2(COUNT) cycles later
);

  localparam integer LEVELS = $clog2(COUNT);
  localparam integer WIDTH = 1 << LEVELS;

  genvar level;
  genvar n;

  wire [WIDTH*OUT_W-1:0] stage[0:LEVELS];

  // Unsigned terms, zero extended; missing terms of a short tree are zero
  generate
    for (n = 0; n < WIDTH; n = n + 1) begin : g_in
      if (n < COUNT) begin : g_term
        assign stage[0][n*OUT_W+:OUT_W] = {{(OUT_W - IN_W) {1'b0}}, in_terms[n*IN_W+:IN_W]};
      end else begin : g_pad
        assign stage[0][n*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      end
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer PAIRS = WIDTH >> (level + 1);
      reg [PAIRS*OUT_W-1:0] sum_q;
      for (n = 0; n < PAIRS; n = n + 1) begin : g_pair
        always @(posedge clk) begin
          if (adv) begin
            sum_q[n*OUT_W+:OUT_W] <= stage[level][2*n*OUT_W+:OUT_W] + stage[level][(2*n+1)*OUT_W+:OUT_W];
          end
        end
      end
      assign stage[level+1][0+:PAIRS*OUT_W] = sum_q;
      if (PAIRS < WIDTH) begin : g_fill
        assign stage[level+1][WIDTH*OUT_W-1:PAIRS*OUT_W] = {((WIDTH - PAIRS) * OUT_W) {1'b0}};
      end
    end
  endgenerate

  assign out_sum = stage[LEVELS][0+:OUT_W];

endmodule
