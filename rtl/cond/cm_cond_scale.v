// Complex product m r requantized to int16 with round-half-up and symmetric saturation.
module cm_cond_scale #(
    parameter integer LEFT_MAX = 19,  // largest left shift that can occur
    parameter integer ENERGY   = 0    // build the energy mantissas
) (
    input  wire        clk,
    input  wire        adv,
    input  wire [31:0] in_m,      // I in the low half
    input  wire [15:0] in_r,      // unsigned factor
    input  wire [ 7:0] in_n,      // signed right shift, negative shifts left
    input  wire        in_keep,   // clear forces a zero result
    output wire [31:0] out_s,     // three cycles later
    output wire [ 5:0] out_blen,  // bit length of max(|pI|, |pQ|)
    output wire [31:0] out_e,     // energy mantissas, out_s where it does not saturate
    output wire [ 4:0] out_f      // energy shift, 4^f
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

  wire [31:0] s_next = zero2_q ? 32'd0 : {saturate(shifted_q), saturate(shifted_i)};

  reg [31:0] s_q;
  reg [5:0] blen_q;

  always @(posedge clk) begin
    if (adv) begin
      s_q    <= s_next;
      blen_q <= bit_length(mag_q_q);
    end
  end

  assign out_s    = s_q;
  assign out_blen = blen_q;

  // ENERGY MANTISSAS
  // Where the larger part reaches 2^15 before saturation, both magnitudes are cut to the 15
  // bits below the leading one of the larger, and the shift f = blen - n - 15 restores them.
  generate
    if (ENERGY != 0) begin : g_energy
      reg [30:0] mag_i2_q;
      reg [30:0] mag_q2_q;
      reg signed [8:0] n2_q;

      always @(posedge clk) begin
        if (adv) begin
          mag_i2_q <= mag_i[30:0];
          mag_q2_q <= mag_q[30:0];
          n2_q     <= {n1_q[7], n1_q};
        end
      end

      wire [5:0] blen = bit_length(mag_q_q);
      wire signed [8:0] over = $signed({3'b000, blen}) - n2_q - 9'sd15;
      wire wide = !zero2_q && (over > 9'sd0);
      wire [4:0] lead = 5'd31 - blen[4:0];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [30:0] top_i = mag_i2_q << lead;
      wire [30:0] top_q = mag_q2_q << lead;
      /* verilator lint_on UNUSEDSIGNAL */

      reg [31:0] e_q;
      reg [4:0] f_q;

      always @(posedge clk) begin
        if (adv) begin
          e_q <= wide ? {1'b0, top_q[30:16], 1'b0, top_i[30:16]} : s_next;
          f_q <= wide ? over[4:0] : 5'd0;
        end
      end

      assign out_e = e_q;
      assign out_f = f_q;
    end else begin : g_plain
      assign out_e = 32'd0;
      assign out_f = 5'd0;
    end
  endgenerate

endmodule
