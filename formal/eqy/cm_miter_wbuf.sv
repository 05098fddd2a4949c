module cm_miter_wbuf (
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
    sc_set_a,
    sc_set_b
);

  `include "cm_defs.vh"

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer COL_W = LAYERS * 32;
  localparam integer SLICE_W = ANTENNAS / CM_BEATS_PER_RE * COL_W;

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
  input wire sc_set_a;
  input wire sc_set_b;

  // BOTH COPIES
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLICE_W-1:0] gold_coef;
  wire [SLICE_W-1:0] gate_coef;
  wire [LAYERS*CM_SC_W-1:0] gold_sc_a;
  wire [LAYERS*CM_SC_W-1:0] gate_sc_a;
  wire [LAYERS*CM_SC_W-1:0] gold_sc_b;
  wire [LAYERS*CM_SC_W-1:0] gate_sc_b;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CM_TAG_W-1:0] gold_tag;
  wire [CM_TAG_W-1:0] gate_tag;

  cm_comb_wbuf #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .sol_w_we     (sol_w_we),
      .sol_w_set    (sol_w_set),
      .sol_w_ant    (sol_w_ant),
      .sol_w_data   (sol_w_data),
      .sol_w_sc_we  (sol_w_sc_we),
      .sol_w_sc_set (sol_w_sc_set),
      .sol_w_sc_tag (sol_w_sc_tag),
      .sol_w_sc_data(sol_w_sc_data),
      .rd_enable    (rd_enable),
      .rd_set       (rd_set),
      .rd_beat      (rd_beat),
      .rd_coef      (gold_coef),
      .sc_set_a     (sc_set_a),
      .sc_data_a    (gold_sc_a),
      .tag_a        (gold_tag),
      .sc_set_b     (sc_set_b),
      .sc_data_b    (gold_sc_b)
  );

  cm_comb_wbuf_mutant #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .sol_w_we     (sol_w_we),
      .sol_w_set    (sol_w_set),
      .sol_w_ant    (sol_w_ant),
      .sol_w_data   (sol_w_data),
      .sol_w_sc_we  (sol_w_sc_we),
      .sol_w_sc_set (sol_w_sc_set),
      .sol_w_sc_tag (sol_w_sc_tag),
      .sol_w_sc_data(sol_w_sc_data),
      .rd_enable    (rd_enable),
      .rd_set       (rd_set),
      .rd_beat      (rd_beat),
      .rd_coef      (gate_coef),
      .sc_set_a     (sc_set_a),
      .sc_data_a    (gate_sc_a),
      .tag_a        (gate_tag),
      .sc_set_b     (sc_set_b),
      .sc_data_b    (gate_sc_b)
  );

  // RESET IN THE FIRST CYCLE
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // SETS COMMITTED SINCE RESET
  // The combiner reads a tag only for a committed set, and the producer writes the tag in
  // the commit cycle.
  reg [1:0] written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 2'b00;
    end else if (ctl_clear) begin
      written_q <= 2'b11;
    end else if (sol_w_sc_we) begin
      written_q[sol_w_sc_set] <= 1'b1;
    end
  end

  // EQUAL OUTPUTS
  // Coefficients and scalars have no path from the tags, so only the tag port is compared.
  always @(*) begin
    if (!init_q) begin
      if (written_q[sc_set_a]) assert (gold_tag == gate_tag);
    end
  end

endmodule
