// Triangular Gram array with noise loading, one antenna row of H~ per cycle.
module cm_gram #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_in_n,
    ctl_clear,
    sol_adv,
    cond_hset_valid,
    cond_hset_ready,
    cond_hset_info,
    cond_hset_dexp,
    gram_hrd_en,
    gram_hrd_set,
    gram_hrd_ant,
    cond_hrd_data,
    gram_a_valid,
    gram_a_ready,
    gram_a_kind,
    gram_a_info,
    gram_a_dexp,
    gram_a_load,
    gram_a_data
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_gram.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer ROW_W = $clog2(LAYERS + 1);
  localparam integer IDX_W = $clog2(LAYERS);
  localparam integer CELLS = NL * (NL + 1) / 2;
  localparam integer SET_W = CM_INFO_IRC_W + NL * CM_DEXP_W + NL * CM_A_W;
  localparam integer ACC_W = CM_GRAM_ACC_W;
  localparam integer POS_W = $clog2(NL + 16);  // layer count plus virtual count
  localparam integer VDEXP_MAX = 10;  // loading clamp of virtual positions, at least 2^-20

  input wire clk;
  input wire rst_in_n;
  input wire ctl_clear;
  input wire sol_adv;

  // H~ SETS FROM CONDITIONING
  input wire cond_hset_valid;
  output wire cond_hset_ready;
  input wire [CM_INFO_IRC_W-1:0] cond_hset_info;
  input wire [NL*CM_DEXP_W-1:0] cond_hset_dexp;

  // H~ BUFFER READ PORT
  output wire gram_hrd_en;
  output wire [2:0] gram_hrd_set;
  output wire [ANT_W-1:0] gram_hrd_ant;
  input wire [NL*32-1:0] cond_hrd_data;

  // LOADED GRAM MATRIX
  output wire gram_a_valid;
  input wire gram_a_ready;
  output wire [1:0] gram_a_kind;
  output wire [CM_INFO_IRC_W-1:0] gram_a_info;
  output wire [NL*CM_DEXP_W-1:0] gram_a_dexp;
  output wire [NL*CM_A_W-1:0] gram_a_load;
  output wire [NL*2*CM_A_W-1:0] gram_a_data;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  genvar k;
  integer i;
  genvar j;

  // ADVANCE
  // The array holds while the W path is frozen, and also while a finished sum waits for
  // the output bank.
  reg fin_q;
  reg out_valid_q;
  wire arr_adv = sol_adv && !(fin_q && out_valid_q);
  wire set_fifo_valid;
  wire out_load = sol_adv && fin_q && !out_valid_q && set_fifo_valid;

  // ROW READER
  reg feed_busy_q;
  reg [ANT_W-1:0] feed_ant_q;
  reg [2:0] feed_set_q;
  reg feed_erase_q;
  reg [NL-1:0] feed_mask_q;
  reg [NL*CM_A_W-1:0] feed_load_q;

  wire set_fifo_ready;
  wire feed_last = feed_ant_q == NA[ANT_W-1:0] - 1'b1;
  wire feed_free = !feed_busy_q || (feed_last && arr_adv);
  wire set_take = cond_hset_valid && cond_hset_ready;

  // No set is taken while the unit is in reset
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign cond_hset_ready = run_q && sol_adv && feed_free && set_fifo_ready;

  // POSITION MASK
  // With virtual columns the layers sit in the low positions, followed by the virtual ones.
  wire [NL*CM_A_W-1:0] set_load;
  wire set_erase = cond_hset_info[CM_INFO_TAG_LO+CM_TAG_ERASE];
  wire [NL-1:0] set_lmask = cond_hset_info[CM_INFO_LMASK_LO+:NL];
  wire [CM_KP_W-1:0] set_kv = cond_hset_info[CM_INFO_KV_LO+:CM_KP_W];
  reg [POS_W-1:0] set_layers;
  reg [POS_W-1:0] set_used;
  reg [NL-1:0] set_pmask;
  reg [NL-1:0] set_virtual;

  always @(*) begin
    set_layers = {POS_W{1'b0}};
    for (i = 0; i < NL; i = i + 1) set_layers = set_layers + {{(POS_W - 1) {1'b0}}, set_lmask[i]};
    set_used = set_layers + {{(POS_W - CM_KP_W) {1'b0}}, set_kv};
    for (i = 0; i < NL; i = i + 1) begin
      set_virtual[i] = (set_kv != 0) && (i >= set_layers) && (i < set_used);
      set_pmask[i]   = (set_kv != 0) ? (i < set_used) : set_lmask[i];
    end
  end

  // Loading of each position from its column exponent
  generate
    for (k = 0; k < NL; k = k + 1) begin : g_load
      wire signed [CM_DEXP_W-1:0] dexp = cond_hset_dexp[k*CM_DEXP_W+:CM_DEXP_W];
      wire signed [CM_DEXP_W-1:0] dexp_min = CM_GRAM_DEXP_MIN[CM_DEXP_W-1:0];
      wire signed [CM_DEXP_W-1:0] dexp_max = set_virtual[k] ? VDEXP_MAX[CM_DEXP_W-1:0] :
          CM_GRAM_DEXP_MAX[CM_DEXP_W-1:0];
      wire signed [CM_DEXP_W-1:0] dexp_lo = (dexp < dexp_min) ? dexp_min : dexp;
      // The clamped exponent fits in four bits, and the shift 2 to 30 in five.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [CM_DEXP_W-1:0] dexp_cl = (dexp_lo > dexp_max) ? dexp_max : dexp_lo;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [4:0] load_exp = CM_GRAM_ONE_EXP[4:0] - {dexp_cl[3:0], 1'b0};
      wire used = set_pmask[k] && !set_erase;
      assign set_load[k*CM_A_W+:CM_A_W] = used ? (32'd1 << load_exp) : (32'd1 << CM_GRAM_ONE_EXP);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_busy_q <= 1'b0;
      feed_ant_q  <= {ANT_W{1'b0}};
    end else if (ctl_clear) begin
      feed_busy_q <= 1'b0;
      feed_ant_q  <= {ANT_W{1'b0}};
    end else begin
      if (set_take) begin
        feed_busy_q <= 1'b1;
        feed_ant_q  <= {ANT_W{1'b0}};
      end else if (feed_busy_q && arr_adv) begin
        feed_busy_q <= !feed_last;
        feed_ant_q  <= feed_ant_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (set_take) begin
      feed_set_q   <= cond_hset_info[CM_INFO_IDX_LO+:3];
      feed_erase_q <= set_erase;
      feed_mask_q  <= set_erase ? {NL{1'b0}} : set_pmask;
      feed_load_q  <= set_load;
    end
  end

  wire feed_issue = feed_busy_q && arr_adv;

  // Erased sets pass through the array with zero rows and read nothing.
  assign gram_hrd_en  = feed_issue && !feed_erase_q;
  assign gram_hrd_set = feed_set_q;
  assign gram_hrd_ant = feed_ant_q;

  // SET RECORDS IN FLIGHT
  wire [SET_W-1:0] set_fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] set_fifo_count;  // for the checker
  /* verilator lint_on UNUSEDSIGNAL */

  cm_fifo #(
      .WIDTH(SET_W),
      .DEPTH(2)
  ) u_set_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (set_take),
      .in_ready (set_fifo_ready),
      .in_data  ({set_load, cond_hset_dexp, cond_hset_info}),
      .out_valid(set_fifo_valid),
      .out_ready(out_load),
      .out_data (set_fifo_data),
      .count    (set_fifo_count)
  );

  // ROW PIPELINE CONTROL
  // Stage 0 is the read, 1 the row register, 2 the products and 3 the pair sums, which
  // the accumulators take at the end of stage 3.
  reg [3:1] stage_valid_q;
  reg [2:1] stage_first_q;
  reg [3:1] stage_last_q;
  reg [NL-1:0] rd_mask_q;
  reg rd_valid_q;
  reg rd_first_q;
  reg rd_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q    <= 1'b0;
      stage_valid_q <= 3'd0;
      fin_q         <= 1'b0;
    end else if (ctl_clear) begin
      rd_valid_q    <= 1'b0;
      stage_valid_q <= 3'd0;
      fin_q         <= 1'b0;
    end else begin
      if (arr_adv) begin
        rd_valid_q    <= feed_issue;
        stage_valid_q <= {stage_valid_q[2:1], rd_valid_q};
      end
      if (arr_adv && stage_valid_q[3] && stage_last_q[3]) begin
        fin_q <= 1'b1;
      end else if (out_load) begin
        fin_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (arr_adv) begin
      rd_mask_q     <= feed_mask_q;
      rd_first_q    <= feed_ant_q == {ANT_W{1'b0}};
      rd_last_q     <= feed_last;
      stage_first_q <= {stage_first_q[1], rd_first_q};
      stage_last_q  <= {stage_last_q[2:1], rd_last_q};
    end
  end

  // Start of a set at the accumulators, with a copy for each cell. A single select would
  // need a buffer tree over the whole array ahead of every accumulator adder.
  (* dont_touch = "true" *)
  reg [CELLS-1:0] acc_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_first_q <= {CELLS{1'b0}};
    end else if (ctl_clear) begin
      acc_first_q <= {CELLS{1'b0}};
    end else if (arr_adv) begin
      acc_first_q <= {CELLS{stage_valid_q[2] && stage_first_q[2]}};
    end
  end

  // ROW REGISTER
  reg [NL*32-1:0] row_q;

  generate
    for (k = 0; k < NL; k = k + 1) begin : g_row
      always @(posedge clk) begin
        if (arr_adv) begin
          row_q[k*32+:32] <= (rd_valid_q && rd_mask_q[k]) ? cond_hrd_data[k*32+:32] : 32'd0;
        end
      end
    end
  endgenerate

  // CELLS
  // Cell (k, j) with j <= k sits at index k (k + 1) / 2 + j of the flat vectors.
  // The low bits of each sum are the rounding fraction and are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CELLS*ACC_W-1:0] acc_i;
  wire [CELLS*ACC_W-1:0] acc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ACC_W-1:0] round_init = {
    {(ACC_W - CM_GRAM_SHIFT) {1'b0}}, 1'b1, {(CM_GRAM_SHIFT - 1) {1'b0}}
  };

  generate
    for (k = 0; k < NL; k = k + 1) begin : g_cell_row
      for (j = 0; j <= k; j = j + 1) begin : g_cell
        localparam integer CELL = k * (k + 1) / 2 + j;
        wire [ACC_W-1:0] init;

        if (j == k) begin : g_diag_init
          assign init = round_init + {{(ACC_W - CM_A_W - CM_GRAM_SHIFT) {1'b0}},
                                      feed_load_q[k*CM_A_W+:CM_A_W], {CM_GRAM_SHIFT{1'b0}}};
        end else begin : g_off_init
          assign init = round_init;
        end

        cm_gram_cell #(
            .DIAG (j == k ? 1 : 0),
            .ACC_W(ACC_W)
        ) u_cell (
            .clk  (clk),
            .adv  (arr_adv),
            .a_i  (row_q[k*32+:16]),
            .a_q  (row_q[k*32+16+:16]),
            .b_i  (row_q[j*32+:16]),
            .b_q  (row_q[j*32+16+:16]),
            .first(acc_first_q[CELL]),
            .init (init),
            .acc_i(acc_i[CELL*ACC_W+:ACC_W]),
            .acc_q(acc_q[CELL*ACC_W+:ACC_W])
        );
      end
    end
  endgenerate

  // OUTPUT BANK
  reg [ROW_W-1:0] out_row_q;
  reg [SET_W-1:0] out_set_q;
  reg [CELLS*CM_A_W-1:0] out_i_q;
  reg [CELLS*CM_A_W-1:0] out_q_q;

  wire out_take = out_valid_q && gram_a_ready && sol_adv;
  wire out_last = out_row_q == NL[ROW_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_row_q   <= {ROW_W{1'b0}};
    end else if (ctl_clear) begin
      out_valid_q <= 1'b0;
      out_row_q   <= {ROW_W{1'b0}};
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_row_q   <= {ROW_W{1'b0}};
      end else if (out_take) begin
        out_valid_q <= !out_last;
        out_row_q   <= out_row_q + 1'b1;
      end
    end
  end

  generate
    for (k = 0; k < CELLS; k = k + 1) begin : g_out
      always @(posedge clk) begin
        if (out_load) begin
          out_i_q[k*CM_A_W+:CM_A_W] <= acc_i[k*ACC_W+CM_GRAM_SHIFT+:CM_A_W];
          out_q_q[k*CM_A_W+:CM_A_W] <= acc_q[k*ACC_W+CM_GRAM_SHIFT+:CM_A_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (out_load) begin
      out_set_q <= set_fifo_data;
    end
  end

  // Rows padded with zeros above the diagonal
  wire [NL*2*CM_A_W-1:0] out_rows[0:NL-1];

  generate
    for (k = 0; k < NL; k = k + 1) begin : g_out_row
      for (j = 0; j < NL; j = j + 1) begin : g_out_entry
        if (j <= k) begin : g_used
          localparam integer CELL = k * (k + 1) / 2 + j;
          assign out_rows[k][j*2*CM_A_W+:2*CM_A_W] = {
            out_q_q[CELL*CM_A_W+:CM_A_W], out_i_q[CELL*CM_A_W+:CM_A_W]
          };
        end else begin : g_zero
          assign out_rows[k][j*2*CM_A_W+:2*CM_A_W] = {(2 * CM_A_W) {1'b0}};
        end
      end
    end
  endgenerate

  // The row leaves the unit from a register of its own, with the wide row select ahead of
  // it. It follows out_row_q: zeros for the head, then row r - 1 while out_row_q is r.
  reg [NL*2*CM_A_W-1:0] out_data_q;

  always @(posedge clk) begin
    if (out_load) begin
      out_data_q <= {(NL * 2 * CM_A_W) {1'b0}};
    end else if (out_take && !out_last) begin
      out_data_q <= out_rows[out_row_q[IDX_W-1:0]];
    end
  end

  assign gram_a_valid = out_valid_q;
  assign gram_a_kind  = (out_row_q == {ROW_W{1'b0}}) ? CM_KIND_HEAD : CM_KIND_DATA;
  assign gram_a_info  = out_set_q[0+:CM_INFO_IRC_W];
  assign gram_a_dexp  = out_set_q[CM_INFO_IRC_W+:NL*CM_DEXP_W];
  assign gram_a_load  = out_set_q[CM_INFO_IRC_W+NL*CM_DEXP_W+:NL*CM_A_W];
  assign gram_a_data  = out_data_q;

endmodule
