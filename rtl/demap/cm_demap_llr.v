// Max-log LLR bytes of one grid-scaled symbol, requantized by multiplier and shift.
module cm_demap_llr (
    input  wire        clk,
    input  wire        enable,
    input  wire [19:0] in_u_i,
    input  wire [19:0] in_u_q,
    input  wire [ 3:0] in_level_i,
    input  wire [ 3:0] in_level_q,
    input  wire [ 2:0] in_mod,
    input  wire [15:0] in_mult,
    input  wire [ 4:0] in_shift,
    input  wire        in_deweight,
    input  wire        in_zero,        // erased or dropped: force every LLR to zero
    input  wire        in_live,        // lane carries an RE of its layer
    output wire [63:0] out_llr,        // byte b = bit b of the symbol
    output wire [ 3:0] out_sat_count,
    output wire [ 3:0] out_zero_count
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_demap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BITS = 8;
  localparam integer AU_W = CM_DM_D_W;  // |A u| < 2^25
  localparam integer SHIFT_W = 6;
  localparam integer Q_W = 10;  // clipped double-precision LLR
  localparam signed [CM_DM_P_W-1:0] HALF_HI = 254;
  localparam signed [CM_DM_P_W-1:0] HALF_LO = -255;

  // BITS PER DIMENSION AND PER SYMBOL
  reg [1:0] mbits_m1;
  reg [3:0] qm;

  always @(*) begin
    case (in_mod)
      CM_MOD_QPSK: begin
        mbits_m1 = 2'd0;
        qm       = 4'd2;
      end
      CM_MOD_QAM16: begin
        mbits_m1 = 2'd1;
        qm       = 4'd4;
      end
      CM_MOD_QAM64: begin
        mbits_m1 = 2'd2;
        qm       = 4'd6;
      end
      CM_MOD_QAM256: begin
        mbits_m1 = 2'd3;
        qm       = 4'd8;
      end
      default: begin
        mbits_m1 = 2'd0;
        qm       = 4'd1;
      end
    endcase
  end

  // SCALARS ALONG THE PIPELINE
  reg signed [CM_DM_U_W:0] bpsk_sum_s1;
  reg [2:0] mod_s1;
  reg [3:0] qm_s1;
  reg [3:0] qm_s2;
  reg [3:0] qm_s3;
  reg [3:0] qm_s4;
  reg [3:0] qm_s5;
  reg [15:0] mult_s1;
  // Each instance keeps its own copy, because synthesis would otherwise merge the equal
  // copies of all lanes with the caller's pipeline into one register that drives every
  // requantization product.
  (* keep *) reg [15:0] mult_s2;
  reg [SHIFT_W-1:0] shift_s1;
  reg [SHIFT_W-1:0] shift_s2;
  reg [SHIFT_W-1:0] shift_s3;
  reg [SHIFT_W-1:0] shift_s4;
  reg [5:1] zero_s;
  reg [5:1] live_s;

  wire signed [CM_DM_U_W-1:0] u_i = in_u_i;
  wire signed [CM_DM_U_W-1:0] u_q = in_u_q;
  wire [SHIFT_W-1:0] shift_total = {1'b0, in_shift} + (in_deweight ? CM_DM_DE_SHIFT[SHIFT_W-1:0] : {SHIFT_W{1'b0}});

  always @(posedge clk) begin
    if (enable) begin
      bpsk_sum_s1 <= u_i + u_q;
      mod_s1      <= in_mod;
      qm_s1       <= qm;
      qm_s2       <= qm_s1;
      qm_s3       <= qm_s2;
      qm_s4       <= qm_s3;
      qm_s5       <= qm_s4;
      mult_s1     <= in_mult;
      mult_s2     <= mult_s1;
      shift_s1    <= shift_total;
      shift_s2    <= shift_s1;
      shift_s3    <= shift_s2;
      shift_s4    <= shift_s3;
      zero_s      <= {zero_s[4:1], in_zero};
      live_s      <= {live_s[4:1], in_live};
    end
  end

  wire is_bpsk = (mod_s1 == CM_MOD_PI2BPSK);
  wire signed [8:0] mult_low = {1'b0, mult_s2[7:0]};
  wire signed [8:0] mult_high = {1'b0, mult_s2[15:8]};
  wire [BITS-1:0] sat_bits;
  wire [BITS-1:0] bit_used;
  wire [7:0] llr_byte[0:BITS-1];

  // ONE LANE PER BIT, EVEN BITS FROM I AND ODD BITS FROM Q
  genvar g;
  generate
    for (g = 0; g < BITS; g = g + 1) begin : g_bit
      localparam integer BIT_INDEX = g / 2;

      wire [6:0] coef_a;
      wire [8:0] coef_b;

      cm_demap_coef u_coef (
          .mbits_m1 (mbits_m1),
          .bit_index(BIT_INDEX[1:0]),
          .level    ((g % 2 == 0) ? in_level_i : in_level_q),
          .coef_a   (coef_a),
          .coef_b   (coef_b)
      );

      // stage 1: slope product
      reg signed [AU_W-1:0] slope_s1;
      reg signed [8:0] offset_s1;
      wire signed [CM_DM_U_W-1:0] coord = (g % 2 == 0) ? u_i : u_q;

      always @(posedge clk) begin
        if (enable) begin
          slope_s1  <= $signed(coef_a) * coord;
          offset_s1 <= $signed(coef_b);
        end
      end

      // stage 2: distance difference
      reg signed [CM_DM_D_W-1:0] diff_s2;
      wire signed [CM_DM_D_W-1:0] offset_scaled = {
        {(CM_DM_D_W - 20) {offset_s1[8]}}, offset_s1, 11'd0
      };
      wire signed [CM_DM_D_W-1:0] bpsk_diff = {
        {(CM_DM_D_W - CM_DM_U_W - 3) {bpsk_sum_s1[CM_DM_U_W]}}, bpsk_sum_s1, 2'b00
      };

      always @(posedge clk) begin
        if (enable) begin
          diff_s2 <= (g == 0 && is_bpsk) ? bpsk_diff : slope_s1 + offset_scaled;
        end
      end

      // stages 3 and 4: requantization product in two halves, doubled for the rounding
      reg signed  [CM_DM_D_W+8:0] low_s3;
      reg signed  [CM_DM_D_W+7:0] high_s3;  // |D| < 2^25 and the high byte < 2^8
      reg signed  [CM_DM_P_W-1:0] prod_s4;
      wire signed [CM_DM_D_W+8:0] low = diff_s2 * mult_low;
      wire signed [CM_DM_D_W+7:0] high = diff_s2 * mult_high;

      always @(posedge clk) begin
        if (enable) begin
          low_s3 <= low;
          high_s3 <= high;
          prod_s4 <= {high_s3[CM_DM_P_W-10:0], 9'd0}
              + {{(CM_DM_P_W - CM_DM_D_W - 10) {low_s3[CM_DM_D_W+8]}}, low_s3, 1'b0};
        end
      end

      // stage 5: floor shift and clip, so (q + 1) >> 1 rounds half up
      reg signed [Q_W-1:0] half_s5;
      reg sat_s5;
      wire signed [CM_DM_P_W-1:0] shifted = prod_s4 >>> shift_s4;
      wire over = (shifted > HALF_HI);
      wire under = (shifted < HALF_LO);

      always @(posedge clk) begin
        if (enable) begin
          half_s5 <= over ? HALF_HI[Q_W-1:0] : under ? HALF_LO[Q_W-1:0] : shifted[Q_W-1:0];
          sat_s5  <= over || under;
        end
      end

      // stage 6 input: round half up, the result lies in [-127, 127]
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [Q_W-1:0] rounded = (half_s5 + 10'sd1) >>> 1;
      /* verilator lint_on UNUSEDSIGNAL */

      assign bit_used[g] = live_s[5] && !zero_s[5] && (g < qm_s5);
      assign sat_bits[g] = bit_used[g] && sat_s5;
      assign llr_byte[g] = bit_used[g] ? rounded[7:0] : 8'd0;
    end
  endgenerate

  // STAGE 6: BYTES AND COUNTS
  reg [63:0] llr_s6;
  reg [3:0] sat_count_s6;
  reg [3:0] zero_count_s6;

  wire [3:0] sat_sum = {3'd0, sat_bits[0]} + {3'd0, sat_bits[1]} + {3'd0, sat_bits[2]}
      + {3'd0, sat_bits[3]} + {3'd0, sat_bits[4]} + {3'd0, sat_bits[5]} + {3'd0, sat_bits[6]}
      + {3'd0, sat_bits[7]};

  always @(posedge clk) begin
    if (enable) begin
      llr_s6 <= {
        llr_byte[7],
        llr_byte[6],
        llr_byte[5],
        llr_byte[4],
        llr_byte[3],
        llr_byte[2],
        llr_byte[1],
        llr_byte[0]
      };
      sat_count_s6 <= sat_sum;
      zero_count_s6 <= (live_s[5] && zero_s[5]) ? qm_s5 : 4'd0;
    end
  end

  assign out_llr        = llr_s6;
  assign out_sat_count  = sat_count_s6;
  assign out_zero_count = zero_count_s6;

endmodule
