// Gain stages of the per-layer scalars: scaled inverse row, 1 - mu, mu and the cross terms.
module cm_solve_scalar_gain #(
    parameter integer LAYERS = 16,
    parameter integer IDX_W  = 4
) (
    input  wire                        clk,
    input  wire                        en,
    input  wire [           IDX_W-1:0] in_layer,
    input  wire [LAYERS*LAYERS*64-1:0] in_inverse,  // M: row k, entry j at [64(k L + j)]
    input  wire [        LAYERS*4-1:0] in_shift,    // c_j
    input  wire [       LAYERS*27-1:0] in_kappa,    // kap_j, F16
    input  wire [                26:0] kappa2,      // kap_k at Q2
    input  wire [           IDX_W-1:0] layer2,      // k at Q2
    output wire [       LAYERS*32-1:0] out_t,       // t'_kj at Q7
    output wire [                15:0] out_mu,      // mu_k at Q7
    output wire [                49:0] out_mprod,   // m24 alpha at Q8
    output wire [                49:0] out_msq      // m24^2 at Q8
);

  localparam [24:0] ONE24 = 25'd16777216;

  // Q1 ROW SELECT
  reg [LAYERS*64-1:0] q1_row;
  reg [3:0] q1_shift;

  always @(posedge clk) begin
    if (en) begin
      q1_row   <= in_inverse[in_layer*LAYERS*64+:LAYERS*64];
      q1_shift <= in_shift[4*in_layer+:4];
    end
  end

  // Q2 N = sat27(M 2^(8 - c)), F24
  function automatic [26:0] scale_entry;
    input [31:0] value;
    input [3:0] shift;
    reg signed [40:0] wide;
    begin
      if (shift <= 4'd8) begin
        wide = $signed({{9{value[31]}}, value}) <<< (4'd8 - shift);
      end else begin
        wide = $signed({{9{value[31]}}, value}) >>> (shift - 4'd9);
        wide = (wide + 41'sd1) >>> 1;
      end
      if (wide > 41'sd67108863) scale_entry = 27'sd67108863;
      else if (wide < -41'sd67108864) scale_entry = -27'sd67108864;
      else scale_entry = wide[26:0];
    end
  endfunction

  reg [LAYERS*54-1:0] q2_n;  // {Q, I} 27 bits each
  integer j;

  always @(posedge clk) begin
    if (en) begin
      for (j = 0; j < LAYERS; j = j + 1) begin
        q2_n[54*j+:54] <= {
          scale_entry(q1_row[64*j+32+:32], q1_shift), scale_entry(q1_row[64*j+:32], q1_shift)
        };
      end
    end
  end

  // Q3, Q4 kap_k Re N_kk AND |N_kj|^2
  wire [26:0] q2_diag = q2_n[54*layer2+:27];
  wire [54:0] q4_aprod;
  wire [54:0] q4_n2[0:LAYERS-1];

  cm_chol_mul #(
      .A_W     (27),
      .B_W     (27),
      .A_SIGNED(0),
      .B_SIGNED(1),
      .P_W     (55)
  ) u_alpha (
      .clk(clk),
      .en (en),
      .a  (kappa2),
      .b  (q2_diag),
      .p  (q4_aprod)
  );

  genvar gj;
  generate
    for (gj = 0; gj < LAYERS; gj = gj + 1) begin : g_norm
      cm_chol_dot #(
          .W  (27),
          .SUB(0),
          .P_W(55)
      ) u_n2 (
          .clk(clk),
          .en (en),
          .a0 (q2_n[54*gj+:27]),
          .b0 (q2_n[54*gj+:27]),
          .a1 (q2_n[54*gj+27+:27]),
          .b1 (q2_n[54*gj+27+:27]),
          .acc({55{1'b0}}),
          .p  (q4_n2[gj])
      );
    end
  endgenerate

  // Q5 ALPHA = 1 - MU IN F24, AND t' = |N|^2 kap_j STARTS
  wire signed [54:0] alpha_round = ($signed(q4_aprod) + 55'sd32768) >>> 16;
  reg [24:0] q5_alpha;
  wire [81:0] q6_tprod[0:LAYERS-1];

  always @(posedge clk) begin
    if (en) begin
      if (alpha_round < 0) q5_alpha <= 25'd0;
      else if (alpha_round > $signed({30'd0, ONE24})) q5_alpha <= ONE24;
      else q5_alpha <= alpha_round[24:0];
    end
  end

  generate
    for (gj = 0; gj < LAYERS; gj = gj + 1) begin : g_tprod
      cm_chol_mul #(
          .A_W     (55),
          .B_W     (27),
          .A_SIGNED(0),
          .B_SIGNED(0),
          .P_W     (82),
          .RND     (39)
      ) u_t (
          .clk(clk),
          .en (en),
          .a  (q4_n2[gj]),
          .b  (in_kappa[27*gj+:27]),
          .p  (q6_tprod[gj])
      );
    end
  endgenerate

  // Q6 m24
  reg [24:0] q6_alpha;
  reg [24:0] q6_m24;

  always @(posedge clk) begin
    if (en) begin
      q6_alpha <= q5_alpha;
      q6_m24   <= ONE24 - q5_alpha;
    end
  end

  // Q7 t', mu, and the products of m24 start
  reg [31:0] q7_t[0:LAYERS-1];
  reg [15:0] q7_mu;
  // The product's low bits are dropped by the rounding shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [49:0] q8_mprod;
  // verilator lint_on UNUSEDSIGNAL
  // The product's low bits are dropped by the rounding shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [49:0] q8_msq;
  // verilator lint_on UNUSEDSIGNAL
  // Rounding drops the low bits of these sums.
  // verilator lint_off UNUSEDSIGNAL
  wire [24:0] mu_round = q6_m24 + 25'd128;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      for (j = 0; j < LAYERS; j = j + 1) begin
        q7_t[j] <= (q6_tprod[j][81:72] != 10'd0) ? 32'hffffffff : q6_tprod[j][71:40];
      end
      q7_mu <= (mu_round[24:8] > 17'd65535) ? 16'hffff : mu_round[23:8];
    end
  end

  cm_chol_mul #(
      .A_W     (25),
      .B_W     (25),
      .A_SIGNED(0),
      .B_SIGNED(0),
      .P_W     (50),
      .RND     (23)
  ) u_mprod (
      .clk(clk),
      .en (en),
      .a  (q6_m24),
      .b  (q6_alpha),
      .p  (q8_mprod)
  );

  cm_chol_mul #(
      .A_W     (25),
      .B_W     (25),
      .A_SIGNED(0),
      .B_SIGNED(0),
      .P_W     (50),
      .RND     (23)
  ) u_msq (
      .clk(clk),
      .en (en),
      .a  (q6_m24),
      .b  (q6_m24),
      .p  (q8_msq)
  );


  genvar go;
  generate
    for (go = 0; go < LAYERS; go = go + 1) begin : g_out
      assign out_t[32*go+:32] = q7_t[go];
    end
  endgenerate

  assign out_mu    = q7_mu;
  assign out_mprod = q8_mprod;
  assign out_msq   = q8_msq;

endmodule
