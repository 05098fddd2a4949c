// Deprecoder pass counters: the digits, twiddle indices and leg offsets of every butterfly.
module cm_tpd_pass #(
    parameter integer PRBS = 273
) (
    clk,
    rst_n,
    ctl_clear,
    init,
    steps,
    issue,
    pass_q,
    pass_word,
    plan_m,
    codes,
    used,
    flip,
    wrap,
    last_u,
    row_lo,
    row_hi,
    radix,
    shift,
    pass_end,
    iss_valid,
    iss_en,
    iss_row,
    leg_bank,
    tw,
    wr_en,
    wr_en_next,
    wr_row,
    wr_leg,
    idle
);

  // Shared constant file: some of its names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = CM_TPD_ADDR_W;
  localparam integer RW = CM_TPD_ROW_W;
  localparam integer UW = CM_TPD_U_IDX_W;
  localparam integer TW = CM_TPD_TW_W;
  localparam integer NB = CM_TPD_BANKS;
  localparam integer BW = CM_TPD_BANK_W;
  localparam integer NL = CM_TPD_LEGS;
  localparam integer NT = CM_TPD_TWIDDLES;
  localparam integer NP = CM_TPD_PASSES;
  localparam integer PSW = CM_TPD_PASS_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire init;  // load the pass word
  input wire steps;  // twiddle steps of outputs 2 to 4
  input wire issue;  // one butterfly, or a pair, to the lanes
  input wire [2:0] pass_q;
  // The scaling shift of the plan word is taken here, its other fields are not.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PSW-1:0] pass_word;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [11:0] plan_m;
  input wire [2*NP-1:0] codes;
  input wire [NP-1:0] used;
  input wire flip;
  input wire wrap;
  input wire [UW-1:0] last_u;
  input wire [RW-1:0] row_lo;
  input wire [RW-1:0] row_hi;
  output reg [1:0] radix;
  output reg [1:0] shift;
  output wire pass_end;
  output wire iss_valid;
  output wire [NB-1:0] iss_en;
  output wire [NB*RW-1:0] iss_row;
  output wire [NL*BW-1:0] leg_bank;
  output wire [NT*2*TW-1:0] tw;
  output wire [NB-1:0] wr_en;
  output wire [NB-1:0] wr_en_next;
  output wire [NB*RW-1:0] wr_row;
  output wire [NB*3-1:0] wr_leg;
  output wire idle;

  reg pair;  // two butterflies a cycle in this pass
  reg [1:0] code[0:NP-1];
  integer ci;
  integer wi;

  always @* begin
    for (ci = 0; ci < NP; ci = ci + 1) begin
      code[ci] = codes[2*ci+:2];
    end
  end

  function automatic [UW-1:0] times_radix;
    input [UW-1:0] value;
    input [1:0] radix_code;
    begin
      case (radix_code)
        CM_TPD_R2: times_radix = value << 1;
        CM_TPD_R3: times_radix = (value << 1) + value;
        CM_TPD_R4: times_radix = value << 2;
        default:   times_radix = (value << 2) + value;
      endcase
    end
  endfunction

  function automatic [2:0] radix_of;
    input [1:0] radix_code;
    begin
      radix_of = {1'b0, radix_code} + 3'd2;
    end
  endfunction

  // Weight of digit k in u, the product of the radices of digits 1 .. k-1. The chain settles
  // within NP cycles of the plan load, which S_WEIGHTS waits for.
  reg [UW-1:0] weight_q[1:NP-1];
  reg [UW-1:0] weight3_q[1:NP-1];
  wire [(NP-1)*UW-1:0] weights;
  wire [(NP-1)*UW-1:0] weights3;

  always @(posedge clk) begin
    weight_q[1] <= {{(UW - 1) {1'b0}}, 1'b1};
    for (wi = 2; wi < NP; wi = wi + 1) begin
      weight_q[wi] <= times_radix(weight_q[wi-1], code[wi-1]);
    end
    for (wi = 1; wi < NP; wi = wi + 1) begin
      weight3_q[wi] <= (weight_q[wi] << 1) + weight_q[wi];
    end
  end

  function automatic [UW-1:0] digit_times;
    input [2:0] digit;
    input [UW-1:0] weight;
    input [UW-1:0] weight3;
    begin
      case (digit)
        3'd1: digit_times = weight;
        3'd2: digit_times = weight << 1;
        3'd3: digit_times = weight3;
        3'd4: digit_times = weight << 2;
        default: digit_times = {UW{1'b0}};
      endcase
    end
  endfunction

  // PASS COUNTERS
  reg [AW-1:0] len_q;
  reg [AW-1:0] sub_q;
  reg [9:0] d2_q[1:NT];
  reg [9:0] d3_q[1:NT];
  reg [6:0] d5_q[1:NT];
  reg [AW-1:0] i0_q;
  reg [AW-1:0] blk_q;
  reg [9:0] t2_q[1:NT];
  reg [9:0] t3_q[1:NT];
  reg [6:0] t5_q[1:NT];
  reg [2:0] dig_q[0:NP-1];
  reg [UW-1:0] leg_u_q[0:NL-1];
  reg first_pass_q;

  // Pass 0 has no weight and takes that of digit 1, whose product it discards. Pass 7
  // never occurs and takes the weight of digit 6, so that every pass reads a register.
  wire [8*UW-1:0] pass_weights = {weights[(NP-2)*UW+:UW], weights, weights[0+:UW]};
  wire [8*UW-1:0] pass_weights3 = {weights3[(NP-2)*UW+:UW], weights3, weights3[0+:UW]};
  wire [UW-1:0] pass_weight = pass_weights[pass_q*UW+:UW];
  wire [UW-1:0] pass_weight3 = pass_weights3[pass_q*UW+:UW];

  // Radix 2 and 3 after the first pass run two butterflies a cycle, q1 and q1 + 2.
  wire [1:0] pass_code = pass_word[CM_TPD_PS_RADIX+:2];
  wire pass_pair = (pass_q != 3'd0) && ((pass_code == CM_TPD_R2) || (pass_code == CM_TPD_R3));
  reg [2:0] pass_leg_digit[0:NL-1];

  always @* begin
    for (ci = 0; ci < NL; ci = ci + 1) begin
      pass_leg_digit[ci] = (pass_pair && (ci >= radix_of(pass_code))) ?
          ci[2:0] - radix_of(pass_code) : ci[2:0];
    end
  end
  wire i0_end = (i0_q == sub_q - {{(AW - 1) {1'b0}}, 1'b1});
  wire [AW:0] blk_next = {1'b0, blk_q} + {1'b0, len_q};
  // A paired pass ends after the blocks of q1 = 0 and 1, the first half of the store.
  wire [AW:0] pass_blocks = pair ? {2'b00, plan_m[AW-1:1]} : {1'b0, plan_m};
  assign pass_end = i0_end && (blk_next == pass_blocks);

  function automatic [9:0] add_mod729;
    input [9:0] x;
    input [9:0] y;
    reg [10:0] total;
    begin
      total = {1'b0, x} + {1'b0, y};
      add_mod729 = (total >= 11'd729) ? total[9:0] - 10'd729 : total[9:0];
    end
  endfunction

  function automatic [6:0] add_mod125;
    input [6:0] x;
    input [6:0] y;
    reg [7:0] total;
    begin
      total = {1'b0, x} + {1'b0, y};
      add_mod125 = (total >= 8'd125) ? total[6:0] - 7'd125 : total[6:0];
    end
  endfunction

  // The digit counter runs over every digit but the pass digit, the last digit fastest, in the
  // order of i0 within a block and of the blocks.
  reg [NP-1:0] digit_full;
  reg [NP-1:0] digit_step;
  reg carry;

  always @* begin
    carry = 1'b1;
    for (ci = NP - 1; ci >= 0; ci = ci - 1) begin
      digit_full[ci] = !used[ci] || (ci == {29'd0, pass_q}) ||
          (dig_q[ci] == ((pair && (ci == 0)) ? 3'd1 : radix_of(code[ci]) - 3'd1));
      digit_step[ci] = carry && used[ci] && (ci != {29'd0, pass_q});
      if (digit_step[ci] && !digit_full[ci]) begin
        carry = 1'b0;
      end
    end
  end

  // LEG ADDRESSES, TWIDDLES AND WRITES
  wire [ NP*3-1:0] digits;
  wire [NT*10-1:0] steps2;
  wire [NT*10-1:0] steps3;
  wire [ NT*7-1:0] steps5;
  wire [NL*UW-1:0] leg_offsets;

  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_digits
      assign digits[g*3+:3] = dig_q[g];
    end
    for (g = 1; g <= NT; g = g + 1) begin : g_steps
      assign steps2[(g-1)*10+:10] = t2_q[g];
      assign steps3[(g-1)*10+:10] = t3_q[g];
      assign steps5[(g-1)*7+:7]   = t5_q[g];
    end
    for (g = 1; g < NP; g = g + 1) begin : g_weights
      assign weights[(g-1)*UW+:UW]  = weight_q[g];
      assign weights3[(g-1)*UW+:UW] = weight3_q[g];
    end
    for (g = 0; g < NL; g = g + 1) begin : g_offsets
      assign leg_offsets[g*UW+:UW] = leg_u_q[g];
    end
  endgenerate

  cm_tpd_legs #(
      .PRBS(PRBS)
  ) u_legs (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl_clear (ctl_clear),
      .issue     (issue),
      .digits    (digits),
      .t2        (steps2),
      .t3        (steps3),
      .t5        (steps5),
      .weights   (weights),
      .weights3  (weights3),
      .offsets   (leg_offsets),
      .first_pass(first_pass_q),
      .radix     (radix),
      .pair      (pair),
      .flip      (flip),
      .wrap      (wrap),
      .last_u    (last_u),
      .row_lo    (row_lo),
      .row_hi    (row_hi),
      .iss_valid (iss_valid),
      .iss_en    (iss_en),
      .iss_row   (iss_row),
      .leg_bank  (leg_bank),
      .tw        (tw),
      .wr_en     (wr_en),
      .wr_en_next(wr_en_next),
      .wr_row    (wr_row),
      .wr_leg    (wr_leg),
      .idle      (idle)
  );

  // COUNTER REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      radix        <= 2'd0;
      pair         <= 1'b0;
      shift        <= 2'd0;
      first_pass_q <= 1'b0;
      len_q        <= {AW{1'b0}};
      sub_q        <= {AW{1'b0}};
      i0_q         <= {AW{1'b0}};
      blk_q        <= {AW{1'b0}};
      for (ci = 0; ci < NP; ci = ci + 1) begin
        dig_q[ci] <= 3'd0;
      end
      for (ci = 0; ci < NL; ci = ci + 1) begin
        leg_u_q[ci] <= {UW{1'b0}};
      end
      for (ci = 1; ci <= NT; ci = ci + 1) begin
        d2_q[ci] <= 10'd0;
        d3_q[ci] <= 10'd0;
        d5_q[ci] <= 7'd0;
        t2_q[ci] <= 10'd0;
        t3_q[ci] <= 10'd0;
        t5_q[ci] <= 7'd0;
      end
    end else if (init) begin
      radix        <= pass_word[CM_TPD_PS_RADIX+:2];
      pair         <= pass_pair;
      shift        <= pass_word[CM_TPD_PS_SHIFT+:2];
      first_pass_q <= (pass_q == 3'd0);
      len_q        <= pass_word[CM_TPD_PS_LEN+:AW];
      sub_q        <= pass_word[CM_TPD_PS_SUB+:AW];
      d2_q[1]      <= pass_word[CM_TPD_PS_D2+:10];
      d3_q[1]      <= pass_word[CM_TPD_PS_D3+:10];
      d5_q[1]      <= pass_word[CM_TPD_PS_D5+:7];
      i0_q         <= {AW{1'b0}};
      blk_q        <= {AW{1'b0}};
      for (ci = 0; ci < NP; ci = ci + 1) begin
        dig_q[ci] <= 3'd0;
      end
      for (ci = 1; ci <= NT; ci = ci + 1) begin
        t2_q[ci] <= 10'd0;
        t3_q[ci] <= 10'd0;
        t5_q[ci] <= 7'd0;
      end
      leg_u_q[0] <= {UW{1'b0}};
      for (ci = 1; ci < NL; ci = ci + 1) begin
        leg_u_q[ci] <= (pass_q == 3'd0) ? {UW{1'b0}} :
            digit_times(pass_leg_digit[ci], pass_weight, pass_weight3);
      end
    end else if (steps) begin
      // a paired radix 2 takes output 1 again on slot 2, a paired radix 3 outputs 1
      // and 2 on slots 3 and 4
      if (pair && (radix == CM_TPD_R2)) begin
        d2_q[2] <= d2_q[1];
        d3_q[2] <= d3_q[1];
        d5_q[2] <= d5_q[1];
      end else begin
        d2_q[2] <= d2_q[1] << 1;
        d3_q[2] <= add_mod729(d3_q[1], d3_q[1]);
        d5_q[2] <= add_mod125(d5_q[1], d5_q[1]);
      end
      if (pair) begin
        d2_q[3] <= d2_q[1];
        d3_q[3] <= d3_q[1];
        d5_q[3] <= d5_q[1];
        d2_q[4] <= d2_q[1] << 1;
        d3_q[4] <= add_mod729(d3_q[1], d3_q[1]);
        d5_q[4] <= add_mod125(d5_q[1], d5_q[1]);
      end else begin
        d2_q[3] <= d2_q[1] + (d2_q[1] << 1);
        d3_q[3] <= add_mod729(add_mod729(d3_q[1], d3_q[1]), d3_q[1]);
        d5_q[3] <= add_mod125(add_mod125(d5_q[1], d5_q[1]), d5_q[1]);
        d2_q[4] <= d2_q[1] << 2;
        d3_q[4] <= add_mod729(add_mod729(d3_q[1], d3_q[1]), add_mod729(d3_q[1], d3_q[1]));
        d5_q[4] <= add_mod125(add_mod125(d5_q[1], d5_q[1]), add_mod125(d5_q[1], d5_q[1]));
      end
    end else if (issue) begin
      for (ci = 0; ci < NP; ci = ci + 1) begin
        if (digit_step[ci]) begin
          dig_q[ci] <= digit_full[ci] ? 3'd0 : dig_q[ci] + 3'd1;
        end
      end
      if (!i0_end) begin
        i0_q <= i0_q + {{(AW - 1) {1'b0}}, 1'b1};
        for (ci = 1; ci <= NT; ci = ci + 1) begin
          t2_q[ci] <= t2_q[ci] + d2_q[ci];
          t3_q[ci] <= add_mod729(t3_q[ci], d3_q[ci]);
          t5_q[ci] <= add_mod125(t5_q[ci], d5_q[ci]);
        end
      end else begin
        i0_q  <= {AW{1'b0}};
        blk_q <= blk_next[AW-1:0];
        for (ci = 1; ci <= NT; ci = ci + 1) begin
          t2_q[ci] <= 10'd0;
          t3_q[ci] <= 10'd0;
          t5_q[ci] <= 7'd0;
        end
      end
    end
  end

endmodule
