// Unit column results of cm_solve: the columns of M, the W row shifts and the W exponents.
module cm_solve_inverse #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    unit_we,
    unit_col,
    unit_vec,
    unit_shift,
    unit_dexp,
    inverse,
    row_shift,
    wexp
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  `include "cm_solve.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NL = LAYERS;

  input wire clk;
  input wire unit_we;
  input wire [SV_IDX_W-1:0] unit_col;
  input wire [NL*SV_L_W-1:0] unit_vec;
  input wire [NL*SV_SHIFT_W-1:0] unit_shift;
  input wire [NL*CM_DEXP_W-1:0] unit_dexp;
  output wire [NL*NL*SV_L_W-1:0] inverse;  // row k, entry j at [64(k NL + j)]
  output wire [NL*SV_ROW_SHIFT_W-1:0] row_shift;
  output wire [NL*CM_DEXP_W-1:0] wexp;

  function automatic [5:0] msb_load;
    input [31:0] value;
    integer b;
    begin
      msb_load = 6'd0;
      for (b = 0; b < 32; b = b + 1) if (value[b]) msb_load = b[5:0];
    end
  endfunction

  // ROW BANKS
  // M is written a column per cycle and read a row per cycle by the scalar pipeline, which
  // registers the row it selects. Each row is a bank of NL x 64 flops with a write enable
  // per entry, so no array wider than one row is built.
  genvar gk;
  genvar gj;
  generate
    for (gk = 0; gk < NL; gk = gk + 1) begin : g_row
      reg [NL*SV_L_W-1:0] row_q;
      reg signed [SV_ROW_SHIFT_W-1:0] shift_q;
      reg [CM_DEXP_W-1:0] wexp_q;
      wire layer_we = unit_we && (unit_col == gk);

      // Row shift and W exponent, from the diagonal entry of the layer's own column
      wire [31:0] diag = unit_vec[SV_L_W*gk+:32];
      wire [31:0] diag_pos = ($signed(diag) < 32'sd1) ? 32'd1 : diag;
      wire [SV_SHIFT_W-1:0] shift_c = unit_shift[SV_SHIFT_W*gk+:SV_SHIFT_W];
      wire [CM_DEXP_W-1:0] dexp = unit_dexp[CM_DEXP_W*gk+:CM_DEXP_W];
      // The halving drops bit 0, and the shift range needs six signed bits.
      // verilator lint_off UNUSEDSIGNAL
      wire [6:0] sum = {1'b0, msb_load(diag_pos)} + 7'd2 + {3'd0, shift_c};
      wire signed [6:0] shift7 = $signed({1'b0, sum[6:1]}) - 7'sd7;
      // verilator lint_on UNUSEDSIGNAL
      wire signed [SV_ROW_SHIFT_W-1:0] shift_new = shift7[SV_ROW_SHIFT_W-1:0];
      wire signed [9:0] wexp_new = {{4{shift_new[5]}}, shift_new} - 10'sd1 - {{2{dexp[7]}}, dexp};

      for (gj = 0; gj < NL; gj = gj + 1) begin : g_entry
        always @(posedge clk) begin
          if (unit_we && (unit_col == gj)) row_q[SV_L_W*gj+:SV_L_W] <= unit_vec[SV_L_W*gk+:SV_L_W];
        end
      end

      always @(posedge clk) begin
        if (layer_we) begin
          shift_q <= shift_new;
          if (wexp_new > 10'sd127) wexp_q <= 8'd127;
          else if (wexp_new < -10'sd128) wexp_q <= 8'h80;
          else wexp_q <= wexp_new[7:0];
        end
      end

      assign inverse[NL*SV_L_W*gk+:NL*SV_L_W] = row_q;
      assign row_shift[SV_ROW_SHIFT_W*gk+:SV_ROW_SHIFT_W] = shift_q;
      assign wexp[CM_DEXP_W*gk+:CM_DEXP_W] = wexp_q;
    end
  endgenerate

endmodule
