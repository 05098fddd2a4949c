// Complex MAC array of all layers over one sample beat, adder trees and RE accumulation.
module cm_comb_mac #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    ctl_clear,
    enable,
    in_data,
    in_first,
    in_side,
    in_smp,
    in_coef,
    acc,
    power
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_comb.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PER_BEAT = ANTENNAS / CM_BEATS_PER_RE;
  localparam integer LEVELS = $clog2(PER_BEAT);
  localparam integer BEAT_W = CM_CB_TERM_W + LEVELS;
  localparam integer ACC_W = CM_CB_TERM_W + $clog2(ANTENNAS);
  localparam integer PBEAT_W = CM_CB_SQ_W + LEVELS;
  localparam integer POW_W = CM_CB_SQ_W + 3 + $clog2(ANTENNAS);  // 12 NA 2^31 < 2^(34 + log2 NA)
  localparam integer COL_W = LAYERS * 32;
  localparam integer DELAY = LEVELS + 2;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire enable;
  input wire in_data;  // sample beat
  input wire in_first;  // first beat of an RE
  input wire in_side;  // closes the PRB-symbol's power sum
  input wire [PER_BEAT*32-1:0] in_smp;
  input wire [PER_BEAT*COL_W-1:0] in_coef;
  output wire [LAYERS*2*ACC_W-1:0] acc;  // layer k: I at [2 ACC_W k +: ACC_W], then Q
  output wire [POW_W-1:0] power;

  genvar k;
  genvar i;
  genvar j;

  // STAGE 1: REAL PRODUCTS AND SQUARES
  // STAGE 2: COMPLEX PRODUCTS AND ANTENNA POWER
  generate
    for (i = 0; i < PER_BEAT; i = i + 1) begin : g_ant
      wire signed [15:0] s_i = in_smp[32*i+:16];
      wire signed [15:0] s_q = in_smp[32*i+16+:16];
      reg [CM_CB_SQ_W-1:0] sq_i_s1;
      reg [CM_CB_SQ_W-1:0] sq_q_s1;
      reg [CM_CB_SQ_W-1:0] sq_s2;

      always @(posedge clk) begin
        if (enable) begin
          sq_i_s1 <= s_i * s_i;
          sq_q_s1 <= s_q * s_q;
          sq_s2   <= sq_i_s1 + sq_q_s1;
        end
      end

      for (k = 0; k < LAYERS; k = k + 1) begin : g_layer
        wire signed [15:0] w_i = in_coef[COL_W*i+32*k+:16];
        wire signed [15:0] w_q = in_coef[COL_W*i+32*k+16+:16];
        reg signed [CM_CB_TERM_W-1:0] rr_s1;
        reg signed [CM_CB_TERM_W-1:0] qq_s1;
        reg signed [CM_CB_TERM_W-1:0] rq_s1;
        reg signed [CM_CB_TERM_W-1:0] qr_s1;
        reg signed [CM_CB_TERM_W-1:0] p_i_s2;
        reg signed [CM_CB_TERM_W-1:0] p_q_s2;

        // The bounds keep both sums inside 32 bits, so the wrap-free width suffices.
        always @(posedge clk) begin
          if (enable) begin
            rr_s1  <= w_i * s_i;
            qq_s1  <= w_q * s_q;
            rq_s1  <= w_i * s_q;
            qr_s1  <= w_q * s_i;
            p_i_s2 <= rr_s1 - qq_s1;
            p_q_s2 <= rq_s1 + qr_s1;
          end
        end
      end
    end
  endgenerate

  // ADDER TREES, ONE LEVEL PER STAGE
  generate
    for (j = 0; j <= LEVELS; j = j + 1) begin : g_level
      localparam integer TERMS = PER_BEAT >> j;
      localparam integer W = CM_CB_TERM_W + j;
      localparam integer PW = CM_CB_SQ_W + j;
      wire signed [W-1:0] sum_i[0:LAYERS*TERMS-1];
      wire signed [W-1:0] sum_q[0:LAYERS*TERMS-1];
      wire [PW-1:0] psum[0:TERMS-1];

      if (j == 0) begin : g_leaf
        for (i = 0; i < TERMS; i = i + 1) begin : g_term
          for (k = 0; k < LAYERS; k = k + 1) begin : g_layer
            assign sum_i[k*TERMS+i] = g_ant[i].g_layer[k].p_i_s2;
            assign sum_q[k*TERMS+i] = g_ant[i].g_layer[k].p_q_s2;
          end
          assign psum[i] = g_ant[i].sq_s2;
        end
      end else begin : g_node
        for (i = 0; i < TERMS; i = i + 1) begin : g_term
          for (k = 0; k < LAYERS; k = k + 1) begin : g_layer
            reg signed [W-1:0] node_i;
            reg signed [W-1:0] node_q;

            always @(posedge clk) begin
              if (enable) begin
                node_i <= g_level[j-1].sum_i[k*2*TERMS+2*i] + g_level[j-1].sum_i[k*2*TERMS+2*i+1];
                node_q <= g_level[j-1].sum_q[k*2*TERMS+2*i] + g_level[j-1].sum_q[k*2*TERMS+2*i+1];
              end
            end

            assign sum_i[k*TERMS+i] = node_i;
            assign sum_q[k*TERMS+i] = node_q;
          end

          reg [PW-1:0] pnode;

          always @(posedge clk) begin
            if (enable) begin
              pnode <= {1'b0, g_level[j-1].psum[2*i]} + {1'b0, g_level[j-1].psum[2*i+1]};
            end
          end

          assign psum[i] = pnode;
        end
      end
    end
  endgenerate

  // CONTROL DELAYED TO THE ACCUMULATORS
  // The first-beat flag stops one stage short, because its last stage is the
  // accumulators' own copies below.
  reg  [DELAY-1:0] data_d;
  reg  [DELAY-2:0] first_d;
  reg  [DELAY-1:0] side_d;
  wire [DELAY-1:0] first_next = {first_d, in_first};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_d  <= {DELAY{1'b0}};
      first_d <= {(DELAY - 1) {1'b0}};
      side_d  <= {DELAY{1'b0}};
    end else if (ctl_clear) begin
      data_d  <= {DELAY{1'b0}};
      first_d <= {(DELAY - 1) {1'b0}};
      side_d  <= {DELAY{1'b0}};
    end else if (enable) begin
      data_d  <= {data_d[DELAY-2:0], in_data};
      first_d <= first_next[DELAY-2:0];
      side_d  <= {side_d[DELAY-2:0], in_side};
    end
  end

  wire acc_data = data_d[DELAY-1];
  wire acc_side = side_d[DELAY-1];

  // RE ACCUMULATORS
  generate
    for (k = 0; k < LAYERS; k = k + 1) begin : g_acc
      reg signed [ACC_W-1:0] acc_i_q;
      reg signed [ACC_W-1:0] acc_q_q;
      wire signed [ACC_W-1:0] beat_i = {
        {(ACC_W - BEAT_W) {g_level[LEVELS].sum_i[k][BEAT_W-1]}}, g_level[LEVELS].sum_i[k]
      };
      wire signed [ACC_W-1:0] beat_q = {
        {(ACC_W - BEAT_W) {g_level[LEVELS].sum_q[k][BEAT_W-1]}}, g_level[LEVELS].sum_q[k]
      };

      // Accumulate controls, one copy per accumulator. A single select fanned out to
      // every accumulator missed the clock, so each copy drives one word. The keep
      // attribute stops synthesis from joining the equal copies again.
      (* keep *) reg data_i_q;
      (* keep *) reg data_q_q;
      (* keep *) reg first_i_q;
      (* keep *) reg first_q_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          data_i_q  <= 1'b0;
          data_q_q  <= 1'b0;
          first_i_q <= 1'b0;
          first_q_q <= 1'b0;
        end else if (ctl_clear) begin
          data_i_q  <= 1'b0;
          data_q_q  <= 1'b0;
          first_i_q <= 1'b0;
          first_q_q <= 1'b0;
        end else if (enable) begin
          data_i_q  <= data_d[DELAY-2];
          data_q_q  <= data_d[DELAY-2];
          first_i_q <= first_next[DELAY-1];
          first_q_q <= first_next[DELAY-1];
        end
      end

      always @(posedge clk) begin
        if (enable && data_i_q) begin
          acc_i_q <= first_i_q ? beat_i : acc_i_q + beat_i;
        end
        if (enable && data_q_q) begin
          acc_q_q <= first_q_q ? beat_q : acc_q_q + beat_q;
        end
      end

      assign acc[2*ACC_W*k+:ACC_W]       = acc_i_q;
      assign acc[2*ACC_W*k+ACC_W+:ACC_W] = acc_q_q;
    end
  endgenerate

  // POWER ACCUMULATOR
  reg [POW_W-1:0] power_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q <= {POW_W{1'b0}};
    end else if (ctl_clear) begin
      power_q <= {POW_W{1'b0}};
    end else if (enable) begin
      if (acc_side) begin
        power_q <= {POW_W{1'b0}};
      end else if (acc_data) begin
        power_q <= power_q + {{(POW_W - PBEAT_W) {1'b0}}, g_level[LEVELS].psum[0]};
      end
    end
  end

  assign power = power_q;

endmodule
