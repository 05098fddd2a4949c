// LLR multiplier and shift of one layer from its SINR and modulation.
module cm_solve_scalar_llr (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] in_sinr,   // UQ20.12 at Q26
    input  wire [ 2:0] in_mod,    // at Q26
    output wire [15:0] out_llrm,  // at Q30
    output wire [ 4:0] out_llrs,
    output wire        out_drop   // no demapper input gives a nonzero LLR
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Q27 TO Q30 LLR MULTIPLIER AND SHIFT
  function automatic [5:0] msb32;
    input [31:0] value;
    integer b;
    begin
      msb32 = 6'd0;
      for (b = 0; b < 32; b = b + 1) if (value[b]) msb32 = b[5:0];
    end
  endfunction

  wire [ 5:0] sinr_e = msb32(in_sinr);
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] sinr_up = in_sinr << (6'd15 - sinr_e);
  wire [31:0] sinr_down = in_sinr >> (sinr_e - 6'd15);
  // verilator lint_on UNUSEDSIGNAL
  reg  [15:0] q27_sh;
  reg  [ 5:0] q27_e;
  reg         q27_zero;
  reg  [15:0] q27_cn;
  reg  [ 2:0] q27_sn;
  reg         q27_drop;

  // The drop test llr_mult Dmax < 2^(llr_shift - 1) is applied as a bound on the SINR code,
  // which keeps a product off the multiplier's output path. Both forms agree on every code.
  reg  [ 3:0] drop_limit;

  always @(*) begin
    case (in_mod)
      CM_MOD_PI2BPSK: drop_limit = 4'd6;
      CM_MOD_QAM16:   drop_limit = 4'd13;
      CM_MOD_QAM64:   drop_limit = 4'd14;
      CM_MOD_QAM256:  drop_limit = 4'd14;
      default:        drop_limit = 4'd12;
    endcase
  end

  always @(posedge clk) begin
    if (en) begin
      q27_sh   <= (sinr_e >= 6'd15) ? sinr_down[15:0] : sinr_up[15:0];
      q27_e    <= sinr_e;
      q27_zero <= (in_sinr == 32'd0);
      q27_drop <= (in_sinr[31:4] == 28'd0) && (in_sinr[3:0] < drop_limit);
      case (in_mod)
        CM_MOD_QAM16: begin
          q27_cn <= 16'd52429;
          q27_sn <= 3'd3;
        end
        CM_MOD_QAM64: begin
          q27_cn <= 16'd49932;
          q27_sn <= 3'd5;
        end
        CM_MOD_QAM256: begin
          q27_cn <= 16'd49345;
          q27_sn <= 3'd7;
        end
        default: begin
          q27_cn <= 16'd32768;
          q27_sn <= 3'd0;
        end
      endcase
    end
  end

  reg [31:0] q28_prod;
  reg [ 5:0] q28_e;
  reg        q28_zero;
  reg [ 2:0] q28_sn;
  reg        q28_drop;

  always @(posedge clk) begin
    if (en) begin
      q28_prod <= q27_sh * q27_cn;
      q28_e    <= q27_e;
      q28_zero <= q27_zero;
      q28_sn   <= q27_sn;
      q28_drop <= q27_drop;
    end
  end

  reg  [16:0] q29_m;
  reg  [ 6:0] q29_z;
  reg         q29_zero;
  reg         q29_drop;
  // verilator lint_off UNUSEDSIGNAL
  wire [32:0] m_hi = ({1'b0, q28_prod} + 33'd32768) >> 16;
  wire [32:0] m_lo = ({1'b0, q28_prod} + 33'd16384) >> 15;
  // verilator lint_on UNUSEDSIGNAL
  wire [16:0] m_pick = q28_prod[31] ? m_hi[16:0] : m_lo[16:0];
  wire [ 6:0] z_pick = (q28_prod[31] ? 7'd36 : 7'd37) + {4'd0, q28_sn} - {1'b0, q28_e};

  always @(posedge clk) begin
    if (en) begin
      if (m_pick == 17'd65536) begin
        q29_m <= 17'd32768;
        q29_z <= z_pick - 7'd1;
      end else begin
        q29_m <= m_pick;
        q29_z <= z_pick;
      end
      q29_zero <= q28_zero;
      q29_drop <= q28_drop;
    end
  end

  reg  [15:0] q30_llrm;
  reg  [ 4:0] q30_llrs;
  reg         q30_drop;
  wire [ 6:0] excess = q29_z - 7'd31;
  wire [17:0] m_half = {1'b0, q29_m} >> (excess - 7'd1);
  // verilator lint_off UNUSEDSIGNAL
  wire [17:0] m_shifted = (m_half + 18'd1) >> 1;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      q30_drop <= q29_drop;
      if (q29_zero) begin
        q30_llrm <= 16'd0;
        q30_llrs <= 5'd31;
      end else if (q29_z > 7'd31) begin
        q30_llrm <= m_shifted[15:0];
        q30_llrs <= 5'd31;
      end else begin
        q30_llrm <= q29_m[15:0];
        q30_llrs <= q29_z[4:0];
      end
    end
  end

  assign out_llrm = q30_llrm;
  assign out_llrs = q30_llrs;
  assign out_drop = q30_drop;

endmodule
