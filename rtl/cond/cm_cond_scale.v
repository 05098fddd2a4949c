// Complex product m r requantized to int16 with round-half-up and symmetric saturation.
module cm_cond_scale #(
    parameter integer LEFT_MAX = 19  // largest left shift that can occur
) (
    input  wire        clk,
    input  wire        adv,
    input  wire [31:0] in_m,     // I in the low half
    input  wire [15:0] in_r,     // unsigned factor
    input  wire [ 7:0] in_n,     // signed right shift, negative shifts left
    input  wire        in_keep,  // clear forces a zero result
    output wire [31:0] out_s,    // three cycles later
    output wire [ 5:0] out_blen  // bit length of max(|pI|, |pQ|)
);

  localparam integer WIDE_W = 34 + LEFT_MAX;
  localparam signed [WIDE_W-1:0] SAT_HI = 32767;
  localparam signed [WIDE_W-1:0] SAT_LO = -32767;

  // STAGE 1: PRODUCTS
  reg signed [32:0] prod_i_q;
  reg signed [32:0] prod_q_q;
  reg signed [7:0] n1_q;
  reg keep1_q;

  always @(posedge clk) begin
    if (adv) begin
      prod_i_q <= $signed(in_m[15:0]) * $signed({1'b0, in_r});
      prod_q_q <= $signed(in_m[31:16]) * $signed({1'b0, in_r});
      n1_q     <= in_n;
      keep1_q  <= in_keep;
    end
  end

  // STAGE 2: ROUNDING BIAS AND MAGNITUDE
  // A right shift of 33 or more leaves zero for every |p| < 2^31.
  wire n_right = (n1_q > 8'sd0);
  wire n_far = (n1_q > 8'sd32);
  wire [5:0] n_pos = n1_q[5:0];
  wire [5:0] n_left = 6'd0 - n1_q[5:0];
  wire [33:0] bias = (n_right && !n_far) ? (34'd1 << (n_pos - 6'd1)) : 34'd0;
  wire [31:0] mag_i = prod_i_q[32] ? (32'd0 - prod_i_q[31:0]) : prod_i_q[31:0];
  wire [31:0] mag_q = prod_q_q[32] ? (32'd0 - prod_q_q[31:0]) : prod_q_q[31:0];

  reg signed [33:0] biased_i_q;
  reg signed [33:0] biased_q_q;
  reg [5:0] shift2_q;
  reg right2_q;
  reg zero2_q;
  reg [31:0] mag_q_q;

  always @(posedge clk) begin
    if (adv) begin
      biased_i_q <= {prod_i_q[32], prod_i_q} + $signed(bias);
      biased_q_q <= {prod_q_q[32], prod_q_q} + $signed(bias);
      shift2_q   <= n_right ? n_pos : n_left;
      right2_q   <= n_right;
      zero2_q    <= n_far || !keep1_q;
      mag_q_q    <= (mag_i > mag_q) ? mag_i : mag_q;
    end
  end

  // STAGE 3: SHIFT AND SATURATE
  function automatic [15:0] saturate(input signed [WIDE_W-1:0] value);
    begin
      if (value > SAT_HI) saturate = 16'sd32767;
      else if (value < SAT_LO) saturate = -16'sd32767;
      else saturate = value[15:0];
    end
  endfunction

  function automatic [5:0] bit_length(input [31:0] value);
    integer b;
    begin
      bit_length = 6'd0;
      for (b = 0; b < 32; b = b + 1) begin
        if (value[b]) bit_length = b[5:0] + 6'd1;
      end
    end
  endfunction

  wire signed [WIDE_W-1:0] wide_i = {{(WIDE_W - 34) {biased_i_q[33]}}, biased_i_q};
  wire signed [WIDE_W-1:0] wide_q = {{(WIDE_W - 34) {biased_q_q[33]}}, biased_q_q};
  wire signed [WIDE_W-1:0] shifted_i = right2_q ? (wide_i >>> shift2_q) : (wide_i <<< shift2_q);
  wire signed [WIDE_W-1:0] shifted_q = right2_q ? (wide_q >>> shift2_q) : (wide_q <<< shift2_q);

  reg [31:0] s_q;
  reg [5:0] blen_q;

  always @(posedge clk) begin
    if (adv) begin
      s_q    <= zero2_q ? 32'd0 : {saturate(shifted_q), saturate(shifted_i)};
      blen_q <= bit_length(mag_q_q);
    end
  end

  assign out_s    = s_q;
  assign out_blen = blen_q;

endmodule
