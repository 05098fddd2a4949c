// Combiner: committed W double buffer, 256-MAC array, exponent application and power check.
module cm_comb #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    ctl_cfg_burst_thresh,
    cond_smp_valid,
    cond_smp_ready,
    cond_smp_kind,
    cond_smp_hdr,
    cond_smp_sexp,
    cond_smp_epow,
    cond_smp_data,
    sol_w_we,
    sol_w_set,
    sol_w_ant,
    sol_w_data,
    sol_w_sc_we,
    sol_w_sc_set,
    sol_w_sc_tag,
    sol_w_sc_data,
    sol_commit_count,
    comb_release_count,
    comb_x_valid,
    comb_x_ready,
    comb_x_kind,
    comb_x_hdr,
    comb_x_sym,
    comb_x_lvalid,
    comb_x_data,
    comb_x_scal,
    comb_x_flags,
    comb_t_valid,
    comb_t_ready,
    comb_t_kind,
    comb_t_hdr,
    comb_t_sym,
    comb_t_lvalid,
    comb_t_data,
    comb_t_mu,
    comb_t_var,
    comb_t_flags
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_comb.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = 8 * ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer PER_BEAT = ANTENNAS / CM_BEATS_PER_RE;
  localparam integer LEVELS = $clog2(PER_BEAT);
  localparam integer ACC_W = CM_CB_TERM_W + $clog2(ANTENNAS);
  localparam integer POW_W = CM_CB_SQ_W + 3 + $clog2(ANTENNAS);
  localparam integer COL_W = LAYERS * 32;
  localparam integer POW_IDX = LEVELS + 2;  // token index of the power compare
  localparam integer ACC_IDX = LEVELS + 3;  // token index where an RE sum is final
  localparam integer END_IDX = ACC_IDX + 3;  // token index of the output push
  localparam integer X_W = 2 + CM_HDR_W + CM_SYM_W + LAYERS + 32 * LAYERS + LAYERS * CM_SC_W + 8;
  localparam integer T_W = 2 + CM_HDR_W + CM_SYM_W + LAYERS + 32 * LAYERS + LAYERS * (CM_MU_W + CM_VAR_W) + 8;
  localparam integer BEAT_CNT_W = 6;
  localparam integer LAST_BEAT_INT = CM_BEATS_PER_PRB_SYMBOL - 1;
  localparam [BEAT_CNT_W-1:0] LAST_BEAT = LAST_BEAT_INT[BEAT_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [15:0] ctl_cfg_burst_thresh;
  input wire cond_smp_valid;
  output wire cond_smp_ready;
  input wire [1:0] cond_smp_kind;
  input wire [CM_HDR_W-1:0] cond_smp_hdr;
  input wire [CM_SEXP_W-1:0] cond_smp_sexp;
  input wire [CM_POW_W-1:0] cond_smp_epow;
  input wire [DW-1:0] cond_smp_data;
  input wire sol_w_we;
  input wire sol_w_set;
  input wire [ANT_W-1:0] sol_w_ant;
  input wire [COL_W-1:0] sol_w_data;
  input wire sol_w_sc_we;
  input wire sol_w_sc_set;
  input wire [CM_TAG_W-1:0] sol_w_sc_tag;
  input wire [LAYERS*CM_SC_W-1:0] sol_w_sc_data;
  input wire [CM_SEQ_W-1:0] sol_commit_count;
  output wire [CM_SEQ_W-1:0] comb_release_count;
  output wire comb_x_valid;
  input wire comb_x_ready;
  output wire [1:0] comb_x_kind;
  output wire [CM_HDR_W-1:0] comb_x_hdr;
  output wire [CM_SYM_W-1:0] comb_x_sym;
  output wire [LAYERS-1:0] comb_x_lvalid;
  output wire [LAYERS*32-1:0] comb_x_data;
  output wire [LAYERS*CM_SC_W-1:0] comb_x_scal;
  output wire [7:0] comb_x_flags;
  output wire comb_t_valid;
  input wire comb_t_ready;
  output wire [1:0] comb_t_kind;
  output wire [CM_HDR_W-1:0] comb_t_hdr;
  output wire [CM_SYM_W-1:0] comb_t_sym;
  output wire [LAYERS-1:0] comb_t_lvalid;
  output wire [LAYERS*32-1:0] comb_t_data;
  output wire [LAYERS*CM_MU_W-1:0] comb_t_mu;
  output wire [LAYERS*CM_VAR_W-1:0] comb_t_var;
  output wire [7:0] comb_t_flags;

  integer k;
  integer a;
  integer s;

  wire advance;

  // HEADER FIELDS AND TABLE LOOKUPS OF AN ARRIVING HEAD
  wire in_head = (cond_smp_kind == CM_KIND_HEAD);
  wire in_exp = (cond_smp_kind == CM_KIND_EXP);
  wire in_data = (cond_smp_kind == CM_KIND_DATA);
  wire [CM_BANK_W-1:0] head_bank = cond_smp_hdr[CM_HDR_BANK] ? ctl_tab[2*CM_BANK_W-1:CM_BANK_W] : ctl_tab[CM_BANK_W-1:0];
  reg [LAYERS-1:0] head_tp;
  reg [14*LAYERS-1:0] head_bitmap;
  reg [4:0] owner;

  always @(*) begin
    head_tp     = {LAYERS{1'b0}};
    head_bitmap = {(14 * LAYERS) {1'b0}};
    for (k = 0; k < LAYERS; k = k + 1) begin
      owner = cond_smp_hdr[CM_HDR_OWNER_LO+5*k+:5];
      for (a = 0; a < ALLOCS; a = a + 1) begin
        if (owner == a[4:0]) begin
          head_tp[k]            = head_bank[CM_SR_W+a*CM_AR_W+CM_AR_TP];
          head_bitmap[14*k+:14] = head_bank[CM_SR_W+a*CM_AR_W+CM_AR_BITMAP_LO+:14];
        end
      end
      if (!cond_smp_hdr[CM_HDR_LMASK_LO+k]) begin
        head_bitmap[14*k+:14] = 14'd0;
      end
    end
  end

  // SEQUENCER STATE
  reg [CM_HDR_W-1:0] hdr_q;
  reg [13:0] sym_left_q;
  reg [LAYERS-1:0] layer_tp_q;
  reg [14*LAYERS-1:0] layer_bitmap_q;
  reg [1:0] nupd_q;
  reg [4:0] usym_sum_q;
  reg prep_ok_q;
  reg in_symbol_q;
  reg side_owed_q;
  reg cur_par_q;
  reg [BEAT_CNT_W-1:0] beat_q;

  // NEXT SYMBOL, PREPARED ONE CYCLE AHEAD
  reg [3:0] first_sym;
  reg [3:0] second_sym;
  reg first_any;
  reg second_any;
  reg [13:0] rest_map;

  always @(*) begin
    first_sym  = 4'd0;
    second_sym = 4'd0;
    first_any  = 1'b0;
    second_any = 1'b0;
    for (s = 13; s >= 0; s = s - 1) begin
      if (sym_left_q[s]) begin
        first_sym = s[3:0];
        first_any = 1'b1;
      end
    end
    rest_map = sym_left_q & ~(14'd1 << first_sym);
    for (s = 13; s >= 0; s = s - 1) begin
      if (rest_map[s]) begin
        second_sym = s[3:0];
        second_any = 1'b1;
      end
    end
  end

  wire first_upd = (nupd_q >= 2'd2) && ({first_sym, 1'b0} > usym_sum_q);
  wire second_upd = (nupd_q >= 2'd2) && ({second_sym, 1'b0} > usym_sum_q);
  wire [1:0] upd_mask = hdr_q[CM_HDR_UPD_LO+:2];
  wire first_index = (upd_mask == 2'b11) && first_upd;

  reg [3:0] next_sym_q;
  reg next_upd_q;
  reg next_release_q;
  reg next_any_q;
  reg [CM_SEQ_W-1:0] next_seq_q;

  always @(posedge clk) begin
    next_sym_q     <= first_sym;
    next_upd_q     <= first_upd;
    next_release_q <= !second_any || (second_upd != first_upd);
    next_any_q     <= first_any;
    next_seq_q     <= hdr_q[CM_HDR_WSEQ_LO+:CM_SEQ_W] + {{(CM_SEQ_W - 1) {1'b0}}, first_index};
  end

  // COMMIT CHECK AND TAG
  // The commit count is registered to keep the producer's counter off the ready path.
  reg [CM_SEQ_W-1:0] commit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= {CM_SEQ_W{1'b0}};
    end else begin
      commit_q <= sol_commit_count;
    end
  end

  wire [CM_SEQ_W-1:0] commit_ahead = commit_q - next_seq_q;
  wire committed = (commit_ahead != {CM_SEQ_W{1'b0}}) && !commit_ahead[CM_SEQ_W-1];
  wire [LAYERS*CM_SC_W-1:0] next_scal;
  wire [CM_TAG_W-1:0] next_tag;
  wire [CM_TAG_W-1:0] expected_tag;

  assign expected_tag[CM_TAG_SEQ_LO+:CM_SEQ_W] = next_seq_q;
  assign expected_tag[CM_TAG_PRB_LO+:CM_PRB_W] = hdr_q[CM_HDR_PRB_LO+:CM_PRB_W];
  assign expected_tag[CM_TAG_UPD] = next_upd_q;
  assign expected_tag[CM_TAG_BANK] = hdr_q[CM_HDR_BANK];
  assign expected_tag[CM_TAG_ERASE] = next_tag[CM_TAG_ERASE];
  assign expected_tag[CM_TAG_SLOT_LO+:CM_HDR_SLOT_W] = hdr_q[CM_HDR_SLOT_LO+:CM_HDR_SLOT_W];

  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_match = (next_tag == expected_tag);
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUT HANDSHAKE
  reg  head_inflight;

  wire exp_ok = prep_ok_q && next_any_q && committed && !in_symbol_q;
  wire exp_now = cond_smp_valid && in_exp && exp_ok;
  wire inject = side_owed_q && !exp_now;
  wire head_ok = !in_symbol_q && !side_owed_q && !head_inflight;
  wire item_ok = in_head ? head_ok : in_exp ? exp_ok : in_data ? in_symbol_q : 1'b1;

  // Ready stays low in reset and in the clear cycle, so no item is taken and then lost.
  reg  alive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign cond_smp_ready = alive_q && !ctl_clear && advance && !inject && item_ok;

  wire accept = cond_smp_valid && cond_smp_ready;
  wire head_accept = accept && in_head;
  wire exp_accept = accept && in_exp;
  wire data_accept = accept && in_data;
  wire side_token = advance && (inject || (exp_accept && side_owed_q));
  wire new_par = !cur_par_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_left_q  <= 14'd0;
      prep_ok_q   <= 1'b0;
      in_symbol_q <= 1'b0;
      side_owed_q <= 1'b0;
      cur_par_q   <= 1'b0;
      beat_q      <= {BEAT_CNT_W{1'b0}};
    end else if (ctl_clear) begin
      sym_left_q  <= 14'd0;
      prep_ok_q   <= 1'b0;
      in_symbol_q <= 1'b0;
      side_owed_q <= 1'b0;
      cur_par_q   <= 1'b0;
      beat_q      <= {BEAT_CNT_W{1'b0}};
    end else begin
      prep_ok_q <= !(head_accept || exp_accept);
      if (side_token) begin
        side_owed_q <= 1'b0;
      end
      if (head_accept) begin
        sym_left_q <= cond_smp_hdr[CM_HDR_SYM_LO+:14];
      end
      if (exp_accept) begin
        sym_left_q  <= sym_left_q & ~(14'd1 << next_sym_q);
        cur_par_q   <= new_par;
        in_symbol_q <= 1'b1;
        beat_q      <= {BEAT_CNT_W{1'b0}};
      end
      if (data_accept) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == LAST_BEAT) begin
          in_symbol_q <= 1'b0;
          side_owed_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (head_accept) begin
      hdr_q          <= cond_smp_hdr;
      layer_tp_q     <= head_tp;
      layer_bitmap_q <= head_bitmap;
      nupd_q         <= head_bank[CM_SR_NUPD_LO+:2];
      usym_sum_q     <= {1'b0, head_bank[CM_SR_USYM0_LO+:4]} + {1'b0, head_bank[CM_SR_USYM1_LO+:4]};
    end
  end

  // PER-SYMBOL STATE, TWO ENTRIES BY SYMBOL PARITY
  reg [CM_SYM_W-1:0] sym_q[0:1];
  reg set_q[0:1];
  reg erased_q[0:1];
  reg aborted_q[0:1];
  reg release_q[0:1];
  reg [LAYERS-1:0] lvalid_x_q[0:1];
  reg [LAYERS-1:0] lvalid_t_q[0:1];
  reg [LAYERS*CM_CB_GAIN_W-1:0] gain_q[0:1];
  reg [LAYERS*CM_CB_RSH_W-1:0] rsh_q[0:1];
  reg [CM_CB_TQ_W-1:0] tq_q[0:1];
  reg burst_q[0:1];

  wire abort_now = ctl_abort[hdr_q[CM_HDR_BANK]];
  reg [LAYERS-1:0] sym_layers;
  reg [15:0] layer_symbols;

  always @(*) begin
    for (k = 0; k < LAYERS; k = k + 1) begin
      layer_symbols = {2'b00, layer_bitmap_q[14*k+:14]};
      sym_layers[k] = layer_symbols[next_sym_q];
    end
  end

  always @(posedge clk) begin
    if (exp_accept) begin
      sym_q[new_par]      <= next_sym_q;
      set_q[new_par]      <= next_seq_q[0];
      erased_q[new_par]   <= hdr_q[CM_HDR_ERASE] || next_tag[CM_TAG_ERASE] || abort_now;
      aborted_q[new_par]  <= hdr_q[CM_HDR_ABORT] || abort_now;
      release_q[new_par]  <= next_release_q;
      lvalid_x_q[new_par] <= sym_layers & ~layer_tp_q;
      lvalid_t_q[new_par] <= sym_layers & layer_tp_q;
    end
  end

  // EXPONENTS AND POWER THRESHOLD, A FEW CYCLES AFTER THE SYMBOL STARTS
  reg [2:0] ex_valid_q;
  reg ex_par_q[0:2];
  reg signed [CM_SEXP_W-1:0] ex_sexp_q;
  reg [CM_POW_W-1:0] ex_epow_q;
  reg [LAYERS*CM_SC_W-1:0] ex_scal_q;
  reg [LAYERS-1:0] ex_tp_q;
  reg [47:0] ex_prod_q;
  reg signed [9:0] ex_k_q[1:2];
  reg [CM_CB_RHS_W-1:0] ex_rhs_q;

  // The threshold is a register setting. Its copy here keeps the product off the port.
  reg [15:0] burst_thresh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_thresh_q <= 16'd0;
    end else begin
      burst_thresh_q <= ctl_cfg_burst_thresh;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_valid_q <= 3'd0;
    end else if (ctl_clear) begin
      ex_valid_q <= 3'd0;
    end else begin
      ex_valid_q <= {ex_valid_q[1:0], exp_accept};
    end
  end

  always @(posedge clk) begin
    ex_par_q[0] <= new_par;
    ex_par_q[1] <= ex_par_q[0];
    ex_par_q[2] <= ex_par_q[1];
    if (exp_accept) begin
      ex_sexp_q <= cond_smp_sexp;
      ex_epow_q <= cond_smp_epow;
      ex_scal_q <= next_scal;
      ex_tp_q   <= layer_tp_q;
    end
    ex_prod_q <= ex_epow_q[CM_POW_MAN_W-1:0] * burst_thresh_q;
    ex_k_q[1] <= {ex_sexp_q[CM_SEXP_W-1], ex_sexp_q, 1'b0} + CM_CB_POW_SHIFT[9:0]
        - {{(10 - CM_POW_EXP_W) {1'b0}}, ex_epow_q[CM_POW_W-1:CM_POW_MAN_W]};
    ex_rhs_q <= {1'b0, ex_prod_q, 3'b000} + {2'b00, ex_prod_q, 2'b00};
    ex_k_q[2] <= ex_k_q[1];
  end

  reg [LAYERS*CM_CB_GAIN_W-1:0] ex_gain;
  reg [LAYERS*CM_CB_RSH_W-1:0] ex_rsh;
  reg signed [10:0] ex_e;
  reg signed [10:0] ex_r;

  always @(*) begin
    for (k = 0; k < LAYERS; k = k + 1) begin
      if (ex_tp_q[k]) begin
        ex_gain[CM_CB_GAIN_W*k+:CM_CB_GAIN_W] = CM_CB_ONE_UNB[CM_CB_GAIN_W-1:0];
        ex_e = {{3{ex_scal_q[CM_SC_W*k+CM_SC_WEXP+7]}}, ex_scal_q[CM_SC_W*k+CM_SC_WEXP+:8]}
            + {{3{ex_sexp_q[7]}}, ex_sexp_q} + CM_CB_ONE_UEXP[10:0] - CM_CB_EXP_BIAS[10:0];
      end else begin
        ex_gain[CM_CB_GAIN_W*k+:CM_CB_GAIN_W] = {1'b0, ex_scal_q[CM_SC_W*k+CM_SC_UNB+:16]};
        ex_e = {{3{ex_scal_q[CM_SC_W*k+CM_SC_WEXP+7]}}, ex_scal_q[CM_SC_W*k+CM_SC_WEXP+:8]}
            + {{3{ex_sexp_q[7]}}, ex_sexp_q} + {5'd0, ex_scal_q[CM_SC_W*k+CM_SC_UEXP+:6]}
            - CM_CB_EXP_BIAS[10:0];
      end
      ex_r = 11'sd16 - ex_e;
      if (ex_r < 11'sd0) begin
        ex_rsh[CM_CB_RSH_W*k+:CM_CB_RSH_W] = {CM_CB_RSH_W{1'b0}};
      end else if (ex_r > CM_CB_RSH_MAX[10:0]) begin
        ex_rsh[CM_CB_RSH_W*k+:CM_CB_RSH_W] = CM_CB_RSH_MAX[CM_CB_RSH_W-1:0];
      end else begin
        ex_rsh[CM_CB_RSH_W*k+:CM_CB_RSH_W] = ex_r[CM_CB_RSH_W-1:0];
      end
    end
  end

  // Threshold in units of the mantissa power sum: floor(T 2^-k), saturated to 42 bits, with
  // k = 2 sexp + 20 - ee.
  reg [CM_CB_TQ_W-1:0] ex_tq;
  reg [CM_CB_RHS_W+CM_CB_TQ_W-1:0] ex_wide;
  reg [9:0] ex_left;

  always @(*) begin
    ex_left = -ex_k_q[2];
    ex_wide = {{CM_CB_TQ_W{1'b0}}, ex_rhs_q} << ex_left[5:0];
    if (!ex_k_q[2][9]) begin
      ex_wide = {{CM_CB_TQ_W{1'b0}}, ex_rhs_q} >> ex_k_q[2];
      ex_tq   = (ex_wide[CM_CB_RHS_W-1:CM_CB_TQ_W] != 0) ? {CM_CB_TQ_W{1'b1}} : ex_wide[CM_CB_TQ_W-1:0];
    end else if (ex_rhs_q == {CM_CB_RHS_W{1'b0}}) begin
      ex_tq = {CM_CB_TQ_W{1'b0}};
    end else if (ex_left >= CM_CB_TQ_W[9:0]) begin
      ex_tq = {CM_CB_TQ_W{1'b1}};
    end else begin
      ex_tq = (ex_wide[CM_CB_RHS_W+CM_CB_TQ_W-1:CM_CB_TQ_W] != 0) ? {CM_CB_TQ_W{1'b1}} : ex_wide[CM_CB_TQ_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (ex_valid_q[0]) begin
      gain_q[ex_par_q[0]] <= ex_gain;
      rsh_q[ex_par_q[0]]  <= ex_rsh;
    end
    if (ex_valid_q[2]) begin
      tq_q[ex_par_q[2]] <= ex_tq;
    end
  end

  // TOKENS
  reg [END_IDX:0] tok_valid_q;
  reg [1:0] tok_kind_q[0:END_IDX];
  reg tok_par_q[0:END_IDX];
  reg tok_last_q[0:END_IDX];
  reg tok_first_q[0:END_IDX];

  wire token_in = side_token || head_accept || data_accept;
  wire [1:0] token_kind = side_token ? CM_KIND_EXP : head_accept ? CM_KIND_HEAD : CM_KIND_DATA;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= {(END_IDX + 1) {1'b0}};
    end else if (ctl_clear) begin
      tok_valid_q <= {(END_IDX + 1) {1'b0}};
    end else if (advance) begin
      tok_valid_q <= {tok_valid_q[END_IDX-1:0], token_in};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      tok_kind_q[0]  <= token_kind;
      tok_par_q[0]   <= cur_par_q;
      tok_last_q[0]  <= (beat_q[1:0] == 2'd3);
      tok_first_q[0] <= (beat_q[1:0] == 2'd0);
      for (s = 1; s <= END_IDX; s = s + 1) begin
        tok_kind_q[s]  <= tok_kind_q[s-1];
        tok_par_q[s]   <= tok_par_q[s-1];
        tok_last_q[s]  <= tok_last_q[s-1];
        tok_first_q[s] <= tok_first_q[s-1];
      end
    end
  end

  always @(*) begin
    head_inflight = 1'b0;
    for (s = 0; s <= END_IDX; s = s + 1) begin
      if (tok_valid_q[s] && (tok_kind_q[s] == CM_KIND_HEAD)) begin
        head_inflight = 1'b1;
      end
    end
  end

  // W BUFFER
  wire [PER_BEAT*COL_W-1:0] coef;
  wire [LAYERS*CM_SC_W-1:0] out_scal;
  wire end_par = tok_par_q[END_IDX];

  cm_comb_wbuf #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_wbuf (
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
      .rd_enable    (advance && data_accept),
      .rd_set       (set_q[cur_par_q]),
      .rd_beat      (beat_q[1:0]),
      .rd_coef      (coef),
      .sc_set_a     (next_seq_q[0]),
      .sc_data_a    (next_scal),
      .tag_a        (next_tag),
      .sc_set_b     (set_q[end_par]),
      .sc_data_b    (out_scal)
  );

  // MAC ARRAY
  reg [DW-1:0] smp_q;
  wire [LAYERS*2*ACC_W-1:0] acc;
  wire [POW_W-1:0] power;

  always @(posedge clk) begin
    if (advance && data_accept) begin
      smp_q <= cond_smp_data;
    end
  end

  wire lead_data = tok_valid_q[0] && (tok_kind_q[0] == CM_KIND_DATA);
  wire lead_side = tok_valid_q[0] && (tok_kind_q[0] == CM_KIND_EXP);

  // Tokens other than beats leave the sample register unchanged, so the array sees
  // stale data that the accumulators ignore.
  cm_comb_mac #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl_clear(ctl_clear),
      .enable   (advance),
      .in_data  (lead_data),
      .in_first (lead_data && tok_first_q[0]),
      .in_side  (lead_side),
      .in_smp   (smp_q),
      .in_coef  (coef),
      .acc      (acc),
      .power    (power)
  );

  // POWER CHECK
  wire pow_side = tok_valid_q[POW_IDX] && (tok_kind_q[POW_IDX] == CM_KIND_EXP);
  wire pow_par = tok_par_q[POW_IDX];

  always @(posedge clk) begin
    if (advance && pow_side) begin
      burst_q[pow_par] <= !erased_q[pow_par] && ({{(CM_CB_TQ_W - POW_W) {1'b0}}, power} > tq_q[pow_par]);
    end
  end

  // SCALING
  wire acc_par = tok_par_q[ACC_IDX];
  wire [LAYERS*32-1:0] x;

  cm_comb_scale #(
      .LAYERS(LAYERS),
      .ACC_W (ACC_W)
  ) u_scale (
      .clk    (clk),
      .enable (advance),
      .in_acc (acc),
      .in_gain(gain_q[acc_par]),
      .in_rsh (rsh_q[acc_par]),
      .out_x  (x)
  );

  // OUTPUT ITEMS
  wire end_valid = tok_valid_q[END_IDX];
  wire [1:0] end_kind = tok_kind_q[END_IDX];
  wire end_head = end_valid && (end_kind == CM_KIND_HEAD);
  wire end_side = end_valid && (end_kind == CM_KIND_EXP);
  wire end_re = end_valid && (end_kind == CM_KIND_DATA) && tok_last_q[END_IDX];
  wire end_erased = erased_q[end_par];
  wire [LAYERS-1:0] end_lvalid_x = lvalid_x_q[end_par];
  wire [LAYERS-1:0] end_lvalid_t = lvalid_t_q[end_par];
  wire end_t_active = |end_lvalid_t;

  reg [LAYERS*32-1:0] data_x;
  reg [LAYERS*32-1:0] data_t;
  reg [LAYERS*CM_MU_W-1:0] side_mu;
  reg [LAYERS*CM_VAR_W-1:0] side_var;
  reg [7:0] side_flags;

  always @(*) begin
    for (k = 0; k < LAYERS; k = k + 1) begin
      data_x[32*k+:32] = (end_lvalid_x[k] && !end_erased) ? x[32*k+:32] : 32'd0;
      data_t[32*k+:32] = (end_lvalid_t[k] && !end_erased) ? x[32*k+:32] : 32'd0;
      side_mu[CM_MU_W*k+:CM_MU_W]  = end_erased ? {CM_MU_W{1'b0}} : out_scal[CM_SC_W*k+CM_SC_MU+:CM_MU_W];
      side_var[CM_VAR_W*k+:CM_VAR_W] = end_erased ? {CM_VAR_W{1'b0}} : out_scal[CM_SC_W*k+CM_SC_VAR+:CM_VAR_W];
    end
    side_flags = 8'd0;
    side_flags[CM_FL_POWER_BURST] = burst_q[end_par];
    side_flags[CM_FL_ERASED] = end_erased;
    side_flags[CM_FL_ABORTED] = aborted_q[end_par];
  end

  reg x_push;
  reg t_push;
  reg [X_W-1:0] x_item;
  reg [T_W-1:0] t_item;

  always @(*) begin
    x_push = end_head || end_re || end_side;
    t_push = end_head || ((end_re || end_side) && end_t_active);
    x_item = {
      end_kind,
      end_head ? hdr_q : {CM_HDR_W{1'b0}},
      end_head ? {CM_SYM_W{1'b0}} : sym_q[end_par],
      end_head ? {LAYERS{1'b0}} : end_lvalid_x,
      end_re ? data_x : {(32 * LAYERS) {1'b0}},
      end_side ? out_scal : {(LAYERS * CM_SC_W) {1'b0}},
      end_side ? side_flags : 8'd0
    };
    t_item = {
      end_kind,
      end_head ? hdr_q : {CM_HDR_W{1'b0}},
      end_head ? {CM_SYM_W{1'b0}} : sym_q[end_par],
      end_head ? {LAYERS{1'b0}} : end_lvalid_t,
      end_re ? data_t : {(32 * LAYERS) {1'b0}},
      end_side ? side_mu : {(LAYERS * CM_MU_W) {1'b0}},
      end_side ? side_var : {(LAYERS * CM_VAR_W) {1'b0}},
      end_side ? side_flags : 8'd0
    };
  end

  wire x_room;
  wire t_room;
  wire [X_W-1:0] x_out;
  wire [T_W-1:0] t_out;

  assign advance = x_room && t_room;

  cm_skid #(
      .WIDTH(X_W)
  ) u_x_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (advance && x_push),
      .in_ready (x_room),
      .in_data  (x_item),
      .out_valid(comb_x_valid),
      .out_ready(comb_x_ready),
      .out_data (x_out)
  );

  cm_skid #(
      .WIDTH(T_W)
  ) u_t_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (advance && t_push),
      .in_ready (t_room),
      .in_data  (t_item),
      .out_valid(comb_t_valid),
      .out_ready(comb_t_ready),
      .out_data (t_out)
  );

  assign {comb_x_kind, comb_x_hdr, comb_x_sym, comb_x_lvalid, comb_x_data, comb_x_scal, comb_x_flags} = x_out;
  assign {comb_t_kind, comb_t_hdr, comb_t_sym, comb_t_lvalid, comb_t_data, comb_t_mu, comb_t_var, comb_t_flags} = t_out;

  // RELEASES
  reg [CM_SEQ_W-1:0] release_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q <= {CM_SEQ_W{1'b0}};
    end else if (ctl_clear) begin
      release_count_q <= {CM_SEQ_W{1'b0}};
    end else if (advance && end_side && release_q[end_par]) begin
      release_count_q <= release_count_q + 1'b1;
    end
  end

  assign comb_release_count = release_count_q;

endmodule
