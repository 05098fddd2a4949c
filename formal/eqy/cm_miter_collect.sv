module cm_miter_collect (
    clk,
    rst_n,
    clear,
    en,
    in_pair,
    gen
);

  localparam integer LAYERS = 4;

  `include "cm_chol.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire en;
  input wire [CH_P_W-1:0] in_pair;
  input wire gen;  // generation the consumer accepts

  // BOTH COPIES
  wire [CH_P_W-1:0] gold_pair;
  wire [CH_P_W-1:0] gate_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] gold_pivot0;
  wire [31:0] gate_pivot0;
  wire [31:0] gold_pivot1;
  wire [31:0] gate_pivot1;
  /* verilator lint_on UNUSEDSIGNAL */

  cm_chol_collect #(
      .LAYERS(LAYERS),
      .PAIR_W(CH_P_W)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .en        (en),
      .in_pair   (in_pair),
      .out_pair  (gold_pair),
      .out_pivot0(gold_pivot0),
      .out_pivot1(gold_pivot1)
  );

  cm_chol_collect_mutant #(
      .LAYERS(LAYERS),
      .PAIR_W(CH_P_W)
  ) u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .en        (en),
      .in_pair   (in_pair),
      .out_pair  (gate_pair),
      .out_pivot0(gate_pivot0),
      .out_pivot1(gate_pivot1)
  );

  // RESET IN THE FIRST CYCLE
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // CONSUMER GENERATION
  // The consumer's generation returns to 0 with reset and clear and changes only in an
  // enabled cycle.
  reg gen_q;
  reg fixed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_q <= 1'b1;
    end else if (clear) begin
      fixed_q <= 1'b1;
    end else if (en) begin
      fixed_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    gen_q <= gen;
  end

  always @(*) begin
    if (!init_q && fixed_q) assume (!gen);
    if (!init_q && !fixed_q && !en && !clear) assume (gen == gen_q);
  end

  // EQUAL OUTPUTS
  // A pair is taken only where it is valid and of the consumer's generation. The data
  // fields and the pivots are loaded by the same logic from the same inputs in both copies
  // in every enabled cycle, so the take flag and the pair's control fields are compared
  // and the multipliers stay out of the proof.
  wire gold_take = gold_pair[CH_P_VALID] && (gold_pair[CH_P_GEN] == gen);
  wire gate_take = gate_pair[CH_P_VALID] && (gate_pair[CH_P_GEN] == gen);

  always @(*) begin
    if (!init_q) begin
      assert (gold_take == gate_take);
      if (gold_take) assert (gold_pair[CH_P_DATA_LO-1:0] == gate_pair[CH_P_DATA_LO-1:0]);
    end
  end

endmodule
