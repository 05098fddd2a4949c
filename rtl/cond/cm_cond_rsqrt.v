// Noise code to whitening factor: floor clamp, table seed and one Newton step.
module cm_cond_rsqrt #(
    parameter integer TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    input  wire [     15:0] in_code,
    input  wire [     15:0] floor_code,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [     15:0] out_factor,  // r, 23,176 to 46,325
    output wire [      6:0] out_shift,   // c = t - E - 20, signed
    output wire             out_floor    // floor or zero-noise substitution
);

  localparam integer STAGES = 8;

  // VALID AND TAG PIPELINE
  reg [STAGES-1:0] valid_q;
  reg [TAG_W-1:0] tag_q[0:STAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else if (clear) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  integer s;
  always @(posedge clk) begin
    tag_q[0] <= in_tag;
    for (s = 1; s < STAGES; s = s + 1) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // STAGE 1: NORMALIZE BOTH CODES
  function automatic [2:0] norm_shift(input [10:1] mant);
    begin
      if (mant[10:9] != 2'b00) norm_shift = 3'd0;
      else if (mant[8:7] != 2'b00) norm_shift = 3'd1;
      else if (mant[6:5] != 2'b00) norm_shift = 3'd2;
      else if (mant[4:3] != 2'b00) norm_shift = 3'd3;
      else if (mant[2:1] != 2'b00) norm_shift = 3'd4;
      else norm_shift = 3'd5;
    end
  endfunction

  wire [2:0] code_t = norm_shift(in_code[10:1]);
  wire [2:0] floor_t = norm_shift(floor_code[10:1]);

  reg [10:0] code_mn_q;
  reg [10:0] floor_mn_q;
  reg [2:0] code_t_q;
  reg [2:0] floor_t_q;
  reg [4:0] code_e_q;
  reg [4:0] floor_e_q;
  reg code_zero_q;
  reg floor_zero_q;

  always @(posedge clk) begin
    code_mn_q    <= in_code[10:0] << {code_t, 1'b0};
    floor_mn_q   <= floor_code[10:0] << {floor_t, 1'b0};
    code_t_q     <= code_t;
    floor_t_q    <= floor_t;
    code_e_q     <= in_code[15:11];
    floor_e_q    <= floor_code[15:11];
    code_zero_q  <= in_code[10:0] == 11'd0;
    floor_zero_q <= floor_code[10:0] == 11'd0;
  end

  // STAGE 2: CLAMP TO THE FLOOR
  wire signed [6:0] code_ee = $signed({2'b00, code_e_q}) - $signed({4'b0000, code_t_q});
  wire signed [6:0] floor_ee = $signed({2'b00, floor_e_q}) - $signed({4'b0000, floor_t_q});
  wire below = code_zero_q ? !floor_zero_q :
      (!floor_zero_q && ((code_ee < floor_ee) || ((code_ee == floor_ee) && (code_mn_q < floor_mn_q))));
  wire use_zero = below ? floor_zero_q : code_zero_q;

  reg [10:0] mn_q;
  reg [2:0] t_q;
  reg [4:0] e_q;
  reg flag_q[2:STAGES];

  always @(posedge clk) begin
    if (use_zero) begin
      mn_q <= 11'd1024;
      t_q  <= 3'd5;
      e_q  <= 5'd0;
    end else if (below) begin
      mn_q <= floor_mn_q;
      t_q  <= floor_t_q;
      e_q  <= floor_e_q;
    end else begin
      mn_q <= code_mn_q;
      t_q  <= code_t_q;
      e_q  <= code_e_q;
    end
    flag_q[2] <= below || use_zero;
    for (s = 3; s <= STAGES; s = s + 1) begin
      flag_q[s] <= flag_q[s-1];
    end
  end

  // STAGE 3: SEED
  wire [15:0] seed;

  cm_cond_seed u_seed (
      .index(mn_q[10:5]),
      .value(seed)
  );

  reg [15:0] y0_q[3:6];
  reg [10:0] mn3_q;
  reg [6:0] shift_q[3:STAGES];

  always @(posedge clk) begin
    y0_q[3]    <= seed;
    mn3_q      <= mn_q;
    shift_q[3] <= $signed({4'b0000, t_q}) - $signed({2'b00, e_q}) - 7'sd20;
    for (s = 4; s <= 6; s = s + 1) begin
      y0_q[s] <= y0_q[s-1];
    end
    for (s = 4; s <= STAGES; s = s + 1) begin
      shift_q[s] <= shift_q[s-1];
    end
  end

  // STAGE 4: SQUARE
  reg [31:0] sq_q;
  reg [10:0] mn4_q;

  always @(posedge clk) begin
    sq_q  <= y0_q[3] * y0_q[3];
    mn4_q <= mn3_q;
  end

  // STAGE 5: PRODUCT
  reg [42:0] mn_sq_q;

  always @(posedge clk) begin
    mn_sq_q <= mn4_q * sq_q;
  end

  // STAGE 6: RESIDUAL
  // R = 3 2^40 - Mn y0^2 stays positive and below 2^42 for every table entry, so only
  // bits 41 to 16 are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [42:0] resid = 43'h300_0000_0000 - mn_sq_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [25:0] resid_q;

  always @(posedge clk) begin
    resid_q <= resid[41:16];
  end

  // STAGE 7: NEWTON PRODUCT
  reg [41:0] newton_q;

  always @(posedge clk) begin
    newton_q <= y0_q[6] * resid_q;
  end

  // STAGE 8: ROUND
  // The rounded product is below 2^41; bits 40 to 25 are the factor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [41:0] newton_rnd = newton_q + 42'h100_0000;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [15:0] factor_q;

  always @(posedge clk) begin
    factor_q <= newton_rnd[40:25];
  end

  assign out_valid  = valid_q[STAGES-1];
  assign out_tag    = tag_q[STAGES-1];
  assign out_factor = factor_q;
  assign out_shift  = shift_q[STAGES];
  assign out_floor  = flag_q[STAGES];

endmodule
