// Leg addresses of the deprecoder butterflies: banks, rows, twiddles and the write token line.
module cm_tpd_legs #(
    parameter integer PRBS = 273
) (
    clk,
    rst_n,
    ctl_clear,
    issue,
    digits,
    t2,
    t3,
    t5,
    weights,
    weights3,
    offsets,
    first_pass,
    radix,
    pair,
    flip,
    wrap,
    last_u,
    row_lo,
    row_hi,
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

  localparam integer RW = CM_TPD_ROW_W;
  localparam integer UW = CM_TPD_U_IDX_W;
  localparam integer TW = CM_TPD_TW_W;
  localparam integer NB = CM_TPD_BANKS;
  localparam integer BW = CM_TPD_BANK_W;
  localparam integer NL = CM_TPD_LEGS;
  localparam integer NT = CM_TPD_TWIDDLES;
  localparam integer NP = CM_TPD_PASSES;
  localparam integer TD = CM_TPD_WR_LAT - 1;  // token stages before the write registers

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire issue;
  input wire [NP*3-1:0] digits;
  input wire [NT*10-1:0] t2;
  input wire [NT*10-1:0] t3;
  input wire [NT*7-1:0] t5;
  input wire [(NP-1)*UW-1:0] weights;
  input wire [(NP-1)*UW-1:0] weights3;
  input wire [NL*UW-1:0] offsets;
  input wire first_pass;
  input wire [1:0] radix;
  input wire pair;
  input wire flip;
  input wire wrap;
  input wire [UW-1:0] last_u;
  input wire [RW-1:0] row_lo;
  input wire [RW-1:0] row_hi;
  output reg iss_valid;
  output reg [NB-1:0] iss_en;
  output reg [NB*RW-1:0] iss_row;
  output wire [NL*BW-1:0] leg_bank;
  output wire [NT*2*TW-1:0] tw;
  output reg [NB-1:0] wr_en;
  output reg [NB-1:0] wr_en_next;  // write enables of the next cycle, unless cleared
  output reg [NB*RW-1:0] wr_row;
  output reg [NB*3-1:0] wr_leg;
  output wire idle;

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

  // ADDRESS STAGE 1: DIGIT SNAPSHOT
  reg x1_valid;
  reg [2:0] x1_dig[0:NP-1];
  reg [9:0] x1_t2[1:NT];
  reg [9:0] x1_t3[1:NT];
  reg [6:0] x1_t5[1:NT];

  // ADDRESS STAGE 2: PARTIAL SUMS OF u, L AND B
  reg x2_valid;
  reg [UW-1:0] x2_part[0:2];
  reg [1:0] x2_low;
  reg x2_high;
  reg [9:0] x2_t2[1:NT];
  reg [9:0] x2_t3[1:NT];
  reg [6:0] x2_t5[1:NT];

  // ADDRESS STAGE 3: BANK AND ROW OF EVERY LEG
  reg x3_valid;
  reg [UW-1:0] x3_u;
  reg [1:0] x3_low;
  reg x3_high;
  reg [9:0] x3_t2[1:NT];
  reg [9:0] x3_t3[1:NT];
  reg [6:0] x3_t5[1:NT];

  reg x4_valid;
  reg [BW-1:0] x4_bank[0:NL-1];
  reg [RW-1:0] x4_row[0:NL-1];
  reg [9:0] x4_t2[1:NT];
  reg [9:0] x4_t3[1:NT];
  reg [6:0] x4_t5[1:NT];

  // ISSUE: PER-BANK READS
  reg [NL*BW-1:0] iss_bank;
  reg [NL*RW-1:0] iss_leg_row;
  reg [9:0] iss_t2[1:NT];
  reg [9:0] iss_t3[1:NT];
  reg [6:0] iss_t5[1:NT];

  // A paired pass runs the butterfly of q1 + 2 beside that of q1 on legs r to 2 r - 1.
  wire [2:0] legs_one = {1'b0, radix} + 3'd2;
  wire [2:0] legs = pair ? {legs_one[1:0], 1'b0} : legs_one;
  reg [2:0] leg_digit[0:NL-1];
  reg leg_twin[0:NL-1];
  reg [2:0] leg_slot[0:NL-1];
  integer li;

  // pass digit, twin flag and output slot of every leg
  always @* begin
    for (li = 0; li < NL; li = li + 1) begin
      leg_twin[li]  = pair && (li >= {29'd0, legs_one});
      leg_digit[li] = leg_twin[li] ? li[2:0] - legs_one : li[2:0];
      if (!leg_twin[li]) begin
        leg_slot[li] = li[2:0];
      end else if (leg_digit[li] == 3'd0) begin
        leg_slot[li] = 3'd5;
      end else begin
        leg_slot[li] = li[2:0] - 3'd1;
      end
    end
  end
  integer bi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid  <= 1'b0;
      x2_valid  <= 1'b0;
      x3_valid  <= 1'b0;
      x4_valid  <= 1'b0;
      iss_valid <= 1'b0;
    end else if (ctl_clear) begin
      x1_valid  <= 1'b0;
      x2_valid  <= 1'b0;
      x3_valid  <= 1'b0;
      x4_valid  <= 1'b0;
      iss_valid <= 1'b0;
    end else begin
      x1_valid  <= issue;
      x2_valid  <= x1_valid;
      x3_valid  <= x2_valid;
      x4_valid  <= x3_valid;
      iss_valid <= x4_valid;
    end
  end

  reg [UW-1:0] term[1:NP-1];
  reg [1:0] low_sum;
  reg high_sum;
  reg [UW-1:0] u_leg[0:NL-1];
  reg [1:0] low_leg[0:NL-1];
  reg high_leg[0:NL-1];

  // u of the other digits, and their shares of L and B
  always @* begin
    low_sum  = x1_dig[0][1:0];
    high_sum = flip;
    for (li = 1; li < NP; li = li + 1) begin
      term[li] = digit_times(x1_dig[li], weights[(li-1)*UW+:UW], weights3[(li-1)*UW+:UW]);
      low_sum  = low_sum + x1_dig[li][2:1];
      high_sum = high_sum ^ x1_dig[li][0];
    end
  end

  // leg m sets the pass digit to m
  always @* begin
    for (li = 0; li < NL; li = li + 1) begin
      u_leg[li] = x3_u + offsets[li*UW+:UW];
      if (first_pass) begin
        low_leg[li]  = x3_low + li[1:0];
        high_leg[li] = x3_high;
      end else begin
        low_leg[li]  = x3_low + leg_digit[li][2:1] + {leg_twin[li], 1'b0};
        high_leg[li] = x3_high ^ leg_digit[li][0];
      end
    end
  end

  always @(posedge clk) begin
    for (li = 0; li < NP; li = li + 1) begin
      x1_dig[li] <= digits[li*3+:3];
    end
    for (li = 1; li <= NT; li = li + 1) begin
      x1_t2[li]  <= t2[(li-1)*10+:10];
      x1_t3[li]  <= t3[(li-1)*10+:10];
      x1_t5[li]  <= t5[(li-1)*7+:7];
      x2_t2[li]  <= x1_t2[li];
      x2_t3[li]  <= x1_t3[li];
      x2_t5[li]  <= x1_t5[li];
      x3_t2[li]  <= x2_t2[li];
      x3_t3[li]  <= x2_t3[li];
      x3_t5[li]  <= x2_t5[li];
      x4_t2[li]  <= x3_t2[li];
      x4_t3[li]  <= x3_t3[li];
      x4_t5[li]  <= x3_t5[li];
      iss_t2[li] <= x4_t2[li];
      iss_t3[li] <= x4_t3[li];
      iss_t5[li] <= x4_t5[li];
    end

    x2_part[0] <= term[1] + term[2];
    x2_part[1] <= term[3] + term[4];
    x2_part[2] <= term[5] + term[6];
    x2_low     <= low_sum;
    x2_high    <= high_sum;

    x3_u       <= x2_part[0] + x2_part[1] + x2_part[2];
    x3_low     <= x2_low;
    x3_high    <= x2_high;

    for (li = 0; li < NL; li = li + 1) begin
      x4_bank[li] <= {high_leg[li], low_leg[li]};
      x4_row[li]  <= (wrap && (u_leg[li] == last_u)) ? row_lo : row_hi + u_leg[li][UW-1:1];
    end

    for (bi = 0; bi < NB; bi = bi + 1) begin
      iss_en[bi] <= 1'b0;
      iss_row[bi*RW+:RW] <= {RW{1'b0}};
      for (li = 0; li < NL; li = li + 1) begin
        if ((li < {29'd0, legs}) && (x4_bank[li] == bi[BW-1:0])) begin
          iss_en[bi] <= 1'b1;
          iss_row[bi*RW+:RW] <= x4_row[li];
        end
      end
    end
    for (li = 0; li < NL; li = li + 1) begin
      iss_bank[li*BW+:BW] <= x4_bank[li];
      iss_leg_row[li*RW+:RW] <= x4_row[li];
    end
  end

  // TOKEN LINE
  reg [TD:1] tok_valid;
  reg [NL*BW-1:0] tok_bank[1:TD];
  reg [NL*RW-1:0] tok_row[1:TD];
  integer ti;

  always @* begin
    for (bi = 0; bi < NB; bi = bi + 1) begin
      wr_en_next[bi] = 1'b0;
      for (li = 0; li < NL; li = li + 1) begin
        if (tok_valid[TD] && (li < {29'd0, legs}) && (tok_bank[TD][li*BW+:BW] == bi[BW-1:0])) begin
          wr_en_next[bi] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid <= {TD{1'b0}};
      wr_en     <= {NB{1'b0}};
    end else if (ctl_clear) begin
      tok_valid <= {TD{1'b0}};
      wr_en     <= {NB{1'b0}};
    end else begin
      tok_valid <= {tok_valid[TD-1:1], iss_valid};
      wr_en     <= wr_en_next;
    end
  end

  always @(posedge clk) begin
    tok_bank[1] <= iss_bank;
    tok_row[1]  <= iss_leg_row;
    for (ti = 2; ti <= TD; ti = ti + 1) begin
      tok_bank[ti] <= tok_bank[ti-1];
      tok_row[ti]  <= tok_row[ti-1];
    end
    for (bi = 0; bi < NB; bi = bi + 1) begin
      wr_row[bi*RW+:RW] <= {RW{1'b0}};
      wr_leg[bi*3+:3]   <= 3'd0;
      for (li = 0; li < NL; li = li + 1) begin
        if ((li < {29'd0, legs}) && (tok_bank[TD][li*BW+:BW] == bi[BW-1:0])) begin
          wr_row[bi*RW+:RW] <= tok_row[TD][li*RW+:RW];
          wr_leg[bi*3+:3]   <= leg_slot[li];
        end
      end
    end
  end

  assign leg_bank = tok_bank[1];

  assign idle = !x1_valid && !x2_valid && !x3_valid && !x4_valid && !iss_valid &&
      !(|tok_valid) && !(|wr_en);

  // TWIDDLES OF OUTPUTS 1 TO 4
  genvar q;
  generate
    for (q = 1; q <= NT; q = q + 1) begin : g_twiddle
      cm_tpd_twiddle #(
          .PRBS(PRBS)
      ) u_twiddle (
          .clk(clk),
          .t2 (iss_t2[q]),
          .t3 (iss_t3[q]),
          .t5 (iss_t5[q]),
          .w  (tw[(q-1)*2*TW+:2*TW])
      );
    end
  endgenerate

endmodule
