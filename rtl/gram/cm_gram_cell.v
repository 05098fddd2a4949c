// One cell of the Gram array: accumulates conj(a) b over the antenna rows.
module cm_gram_cell #(
    parameter integer DIAG  = 0,
    parameter integer ACC_W = 40
) (
    input  wire             clk,
    input  wire             adv,
    input  wire [     15:0] a_i,
    input  wire [     15:0] a_q,
    input  wire [     15:0] b_i,
    input  wire [     15:0] b_q,
    input  wire             first,  // row at the accumulator starts a set
    input  wire [ACC_W-1:0] init,   // rounding offset, plus the loading on the diagonal
    output wire [ACC_W-1:0] acc_i,
    output wire [ACC_W-1:0] acc_q
);

  localparam integer EXT_W = ACC_W - 33;

  // REAL PART
  // Both sums of an accumulator are formed and the start select comes last, so that it
  // does not wait ahead of the adder.
  reg signed [31:0] prod_ii_q;
  reg signed [31:0] prod_qq_q;
  reg signed [32:0] sum_i_q;
  reg [ACC_W-1:0] acc_i_q;

  wire [ACC_W-1:0] start_i = init + {{EXT_W{sum_i_q[32]}}, sum_i_q};
  wire [ACC_W-1:0] next_i = acc_i_q + {{EXT_W{sum_i_q[32]}}, sum_i_q};

  always @(posedge clk) begin
    if (adv) begin
      prod_ii_q <= $signed(a_i) * $signed(b_i);
      prod_qq_q <= $signed(a_q) * $signed(b_q);
      sum_i_q   <= {prod_ii_q[31], prod_ii_q} + {prod_qq_q[31], prod_qq_q};
      acc_i_q   <= first ? start_i : next_i;
    end
  end

  assign acc_i = acc_i_q;

  // IMAGINARY PART
  generate
    if (DIAG != 0) begin : g_diag
      assign acc_q = {ACC_W{1'b0}};
    end else begin : g_off
      reg signed [31:0] prod_iq_q;
      reg signed [31:0] prod_qi_q;
      reg signed [32:0] sum_q_q;
      reg [ACC_W-1:0] acc_q_q;

      wire [ACC_W-1:0] start_q = init + {{EXT_W{sum_q_q[32]}}, sum_q_q};
      wire [ACC_W-1:0] next_q = acc_q_q + {{EXT_W{sum_q_q[32]}}, sum_q_q};

      always @(posedge clk) begin
        if (adv) begin
          prod_iq_q <= $signed(a_i) * $signed(b_q);
          prod_qi_q <= $signed(a_q) * $signed(b_i);
          sum_q_q   <= {prod_iq_q[31], prod_iq_q} - {prod_qi_q[31], prod_qi_q};
          acc_q_q   <= first ? start_q : next_q;
        end
      end

      assign acc_q = acc_q_q;
    end
  endgenerate

endmodule
