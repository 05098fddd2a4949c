// Virtual-column scale sqrt(gamma/12) ~ gm 2^gexp of a slot's gamma code.
module cm_ctl_gamma (
    input  wire        clk,
    input  wire [15:0] gamma,  // UQ4.12, held while the result is used
    output wire [15:0] gm,
    output wire [ 5:0] gexp    // signed
);

  // TRIPLED CODE
  reg [17:0] triple_q;

  always @(posedge clk) begin
    triple_q <= {2'd0, gamma} + {1'd0, gamma, 1'd0};
  end

  // RECIPROCAL SQUARE ROOT OF 3G
  // Only floor(f/2) of the cell's exponent is used.
  wire [17:0] scale;
  // verilator lint_off UNUSEDSIGNAL
  wire [ 5:0] scale_exp;
  // verilator lint_on UNUSEDSIGNAL

  cm_rsqrt #(
      .IN_W(18)
  ) u_rsqrt (
      .clk  (clk),
      .en   (1'b1),
      .in_x (triple_q),
      .out_y(scale),
      .out_e(scale_exp)
  );

  // PRODUCT t = G s, BELOW 2^33
  // The top product bit is always zero.
  // verilator lint_off UNUSEDSIGNAL
  reg [33:0] product_q;
  // verilator lint_on UNUSEDSIGNAL
  reg [ 4:0] half_q;

  always @(posedge clk) begin
    product_q <= gamma * scale;
    half_q    <= scale_exp[5:1];
  end

  // LEADING ONE
  reg [5:0] lead;
  integer bit_index;

  always @(*) begin
    lead = 6'd16;
    for (bit_index = 16; bit_index < 33; bit_index = bit_index + 1) begin
      if (product_q[bit_index]) lead = bit_index[5:0];
    end
  end

  reg [32:0] t_q;
  reg [ 5:0] lead_q;
  reg [ 4:0] half2_q;

  always @(posedge clk) begin
    t_q     <= product_q[32:0];
    lead_q  <= lead;
    half2_q <= half_q;
  end

  // ROUNDING TO 16 BITS
  // rhu(t, n) is formed as ((t >> (n - 1)) + 1) >> 1 with n = lead - 15.
  // verilator lint_off UNUSEDSIGNAL
  wire [32:0] kept = t_q >> (lead_q - 6'd16);
  wire [17:0] rounded = {1'b0, kept[16:0]} + 18'd1;
  // verilator lint_on UNUSEDSIGNAL

  reg  [15:0] gm_q;
  reg  [ 5:0] gexp_q;

  always @(posedge clk) begin
    gm_q   <= rounded[17] ? 16'hFFFF : rounded[16:1];
    gexp_q <= lead_q - 6'd39 - {1'b0, half2_q};
  end

  assign gm   = gm_q;
  assign gexp = gexp_q;

endmodule
