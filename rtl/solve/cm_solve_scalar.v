// Per-layer gain, SINR, error variance, unbias factor and LLR scaling, one layer per cycle.
module cm_solve_scalar #(
    parameter integer LAYERS = 16,
    parameter integer IDX_W  = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    input  wire                        en,
    input  wire                        in_valid,
    input  wire [           IDX_W-1:0] in_layer,
    input  wire [LAYERS*LAYERS*64-1:0] in_inverse,  // M: row k, entry j at [64(k L + j)]
    input  wire [        LAYERS*4-1:0] in_shift,    // c_j
    input  wire [       LAYERS*27-1:0] in_kappa,    // kap_j, F16
    input  wire [       LAYERS*32-1:0] in_lambda,   // lam_j, F16
    input  wire [       LAYERS*32-1:0] in_omega,    // omg_j, F16
    input  wire [        LAYERS*3-1:0] in_mod,
    output wire                        out_valid,
    output wire [           IDX_W-1:0] out_layer,
    output wire [                15:0] out_mu,
    output wire [                23:0] out_var,
    output wire [                31:0] out_sinr,
    output wire [                15:0] out_unb,
    output wire [                 5:0] out_uexp,
    output wire [                15:0] out_llrm,
    output wire [                 4:0] out_llrs,
    output wire                        out_drop
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DEPTH = 30;

  // PIPELINE CONTROL AND CARRIED VALUES
  reg [DEPTH:1] valid_q;
  reg [IDX_W-1:0] layer_q[1:DEPTH];
  reg [26:0] kappa_q[1:12];
  reg [31:0] lambda_q[1:17];
  reg [2:0] mod_q[1:27];
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DEPTH{1'b0}};
    end else if (clear) begin
      valid_q <= {DEPTH{1'b0}};
    end else if (en) begin
      valid_q <= {valid_q[DEPTH-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    if (en) begin
      layer_q[1]  <= in_layer;
      kappa_q[1]  <= in_kappa[27*in_layer+:27];
      lambda_q[1] <= in_lambda[32*in_layer+:32];
      mod_q[1]    <= in_mod[3*in_layer+:3];
      for (p = 2; p <= DEPTH; p = p + 1) layer_q[p] <= layer_q[p-1];
      for (p = 2; p <= 12; p = p + 1) kappa_q[p] <= kappa_q[p-1];
      for (p = 2; p <= 17; p = p + 1) lambda_q[p] <= lambda_q[p-1];
      for (p = 2; p <= 27; p = p + 1) mod_q[p] <= mod_q[p-1];
    end
  end

  // GAIN STAGES, Q1 TO Q8
  wire [LAYERS*32-1:0] gain_t;
  wire [15:0] gain_mu;
  wire [49:0] gain_mprod;
  wire [49:0] gain_msq;

  cm_solve_scalar_gain #(
      .LAYERS(LAYERS),
      .IDX_W (IDX_W)
  ) u_gain (
      .clk       (clk),
      .en        (en),
      .in_layer  (in_layer),
      .in_inverse(in_inverse),
      .in_shift  (in_shift),
      .in_kappa  (in_kappa),
      .kappa2    (kappa_q[2]),
      .layer2    (layer_q[2]),
      .out_t     (gain_t),
      .out_mu    (gain_mu),
      .out_mprod (gain_mprod),
      .out_msq   (gain_msq)
  );

  // SINR AND VARIANCE STAGES, Q8 TO Q30
  wire [31:0] ratio_sinr26;

  cm_solve_scalar_ratio #(
      .LAYERS(LAYERS),
      .IDX_W (IDX_W)
  ) u_ratio (
      .clk       (clk),
      .en        (en),
      .in_omega  (in_omega),
      .in_t      (gain_t),
      .in_mu     (gain_mu),
      .in_mprod  (gain_mprod),
      .in_msq    (gain_msq),
      .layer9    (layer_q[9]),
      .kappa12   (kappa_q[12]),
      .lambda9   (lambda_q[9]),
      .lambda16  (lambda_q[16]),
      .out_sinr26(ratio_sinr26),
      .out_sinr  (out_sinr),
      .out_var   (out_var),
      .out_mu    (out_mu),
      .out_unb   (out_unb),
      .out_uexp  (out_uexp)
  );

  // LLR STAGES, Q27 TO Q30
  cm_solve_scalar_llr u_llr (
      .clk     (clk),
      .en      (en),
      .in_sinr (ratio_sinr26),
      .in_mod  (mod_q[26]),
      .out_llrm(out_llrm),
      .out_llrs(out_llrs),
      .out_drop(out_drop)
  );

  assign out_valid = valid_q[DEPTH];
  assign out_layer = layer_q[DEPTH];

endmodule
