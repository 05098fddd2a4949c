// W double buffer in registers: coefficients, per-layer scalars and tags of two sets.
module cm_comb_wbuf #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    ctl_clear,
    sol_w_we,
    sol_w_set,
    sol_w_ant,
    sol_w_data,
    sol_w_sc_we,
    sol_w_sc_set,
    sol_w_sc_tag,
    sol_w_sc_data,
    rd_enable,
    rd_set,
    rd_beat,
    rd_coef,
    sc_set_a,
    sc_data_a,
    tag_a,
    sc_set_b,
    sc_data_b
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer PER_BEAT = ANTENNAS / CM_BEATS_PER_RE;
  localparam integer COL_W = LAYERS * 32;
  localparam integer SLICE_W = PER_BEAT * COL_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire sol_w_we;
  input wire sol_w_set;
  input wire [ANT_W-1:0] sol_w_ant;
  input wire [COL_W-1:0] sol_w_data;
  input wire sol_w_sc_we;
  input wire sol_w_sc_set;
  input wire [CM_TAG_W-1:0] sol_w_sc_tag;
  input wire [LAYERS*CM_SC_W-1:0] sol_w_sc_data;
  input wire rd_enable;
  input wire rd_set;
  input wire [1:0] rd_beat;
  output reg [SLICE_W-1:0] rd_coef;  // antenna i of the beat at [COL_W*i +: COL_W]
  input wire sc_set_a;
  output wire [LAYERS*CM_SC_W-1:0] sc_data_a;
  output wire [CM_TAG_W-1:0] tag_a;
  input wire sc_set_b;
  output wire [LAYERS*CM_SC_W-1:0] sc_data_b;

  // COEFFICIENTS
  // One register per column, written by decode, so the set stays in flops.
  wire [COL_W-1:0] column[0:2*ANTENNAS-1];

  genvar c;
  generate
    for (c = 0; c < 2 * ANTENNAS; c = c + 1) begin : g_col
      localparam integer SET = c / ANTENNAS;
      localparam integer ANT = c % ANTENNAS;
      reg [COL_W-1:0] col_q;

      always @(posedge clk) begin
        if (sol_w_we && (sol_w_set == SET[0]) && (sol_w_ant == ANT[ANT_W-1:0])) begin
          col_q <= sol_w_data;
        end
      end

      assign column[c] = col_q;
    end
  endgenerate

  // BEAT READ
  // Each antenna slot of a beat picks one of eight columns ({set, beat}), and the choice
  // is registered, so the multipliers see no mux in front of them.
  wire [2:0] rd_pick = {rd_set, rd_beat};

  genvar i;
  genvar j;
  generate
    for (i = 0; i < PER_BEAT; i = i + 1) begin : g_slot
      wire [COL_W-1:0] choice[0:7];

      for (j = 0; j < 8; j = j + 1) begin : g_choice
        assign choice[j] = column[(j/4)*ANTENNAS+(j%4)*PER_BEAT+i];
      end

      always @(posedge clk) begin
        if (rd_enable) begin
          rd_coef[COL_W*i+:COL_W] <= choice[rd_pick];
        end
      end
    end
  endgenerate

  // SCALARS AND TAGS
  reg [LAYERS*CM_SC_W-1:0] scal_q[0:1];  // two entries, kept in flops
  reg [CM_TAG_W-1:0] tag_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q[0] <= {CM_TAG_W{1'b0}};
      tag_q[1] <= {CM_TAG_W{1'b0}};
    end else if (ctl_clear) begin
      tag_q[0] <= {CM_TAG_W{1'b0}};
      tag_q[1] <= {CM_TAG_W{1'b0}};
    end else if (sol_w_sc_we) begin
      tag_q[sol_w_sc_set] <= sol_w_sc_tag;
    end
  end

  always @(posedge clk) begin
    if (sol_w_sc_we) begin
      scal_q[sol_w_sc_set] <= sol_w_sc_data;
    end
  end

  assign sc_data_a = scal_q[sc_set_a];
  assign tag_a     = tag_q[sc_set_a];
  assign sc_data_b = scal_q[sc_set_b];

endmodule
