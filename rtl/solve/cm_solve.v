// Forward and back substitution from the Cholesky factor to W, the inverse and the per-layer scalars.
module cm_solve #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_tab,
    chol_l_valid,
    chol_l_ready,
    chol_l_kind,
    chol_l_info,
    chol_l_dexp,
    chol_l_load,
    chol_l_drop,
    chol_l_data,
    sol_hrd_en,
    sol_hrd_set,
    sol_hrd_ant,
    cond_hrd2_data,
    sol_hset_free,
    sol_hset_free_idx,
    sol_adv,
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
    sol_rpt_valid,
    sol_rpt_ready,
    sol_rpt_info,
    sol_rpt_sinr,
    sol_rpt_mu,
    sol_rpt_drop,
    sol_rpt_vdrop
);

  // Shared constants; not every one is used here.
  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_solve.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer TAB_W = 2 * CM_BANK_W;

  input wire clk;
  input wire rst_in_n;
  input wire ctl_clear;
  input wire [TAB_W-1:0] ctl_tab;
  input wire chol_l_valid;
  output wire chol_l_ready;
  input wire [1:0] chol_l_kind;
  input wire [CM_INFO_IRC_W-1:0] chol_l_info;
  input wire [NL*CM_DEXP_W-1:0] chol_l_dexp;
  input wire [NL*CM_A_W-1:0] chol_l_load;
  input wire [NL-1:0] chol_l_drop;
  input wire [NL*2*CM_A_W-1:0] chol_l_data;
  output wire sol_hrd_en;
  output wire [2:0] sol_hrd_set;
  output wire [ANT_W-1:0] sol_hrd_ant;
  input wire [NL*32-1:0] cond_hrd2_data;
  output wire sol_hset_free;
  output wire [2:0] sol_hset_free_idx;
  output wire sol_adv;
  output wire sol_w_we;
  output wire sol_w_set;
  output wire [ANT_W-1:0] sol_w_ant;
  output wire [NL*32-1:0] sol_w_data;
  output wire sol_w_sc_we;
  output wire sol_w_sc_set;
  output wire [CM_TAG_W-1:0] sol_w_sc_tag;
  output wire [NL*CM_SC_W-1:0] sol_w_sc_data;
  output wire [CM_SEQ_W-1:0] sol_commit_count;
  input wire [CM_SEQ_W-1:0] comb_release_count;
  output wire sol_rpt_valid;
  input wire sol_rpt_ready;
  output wire [CM_INFO_IRC_W-1:0] sol_rpt_info;
  output wire [NL*CM_SINR_W-1:0] sol_rpt_sinr;
  output wire [NL*CM_MU_W-1:0] sol_rpt_mu;
  output wire [NL-1:0] sol_rpt_drop;
  output wire [CM_VDROP_W-1:0] sol_rpt_vdrop;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  localparam integer S = SV_SLOTS;
  localparam integer RPT_W = CM_INFO_IRC_W + NL * (CM_SINR_W + CM_MU_W + 1) + CM_VDROP_W;
  localparam [31:0] NL32 = NL;
  localparam [SV_COL_W-1:0] LAST_UNIT = NL32[SV_COL_W-1:0] - 1'b1;
  localparam [SV_IDX_W-1:0] LAST_LAYER = NL32[SV_IDX_W-1:0] - 1'b1;

  // Scalar field widths, from the field offsets of the shared constants
  localparam integer SC_MU_W = CM_SC_VAR - CM_SC_MU;
  localparam integer SC_VAR_W = CM_SC_SINR - CM_SC_VAR;
  localparam integer SC_SINR_W = CM_SC_UNB - CM_SC_SINR;
  localparam integer SC_UNB_W = CM_SC_UEXP - CM_SC_UNB;
  localparam integer SC_UEXP_W = CM_SC_LLRM - CM_SC_UEXP;
  localparam integer SC_LLRM_W = CM_SC_LLRS - CM_SC_LLRM;
  localparam integer SC_LLRS_W = CM_SC_DROP - CM_SC_LLRS;

  // ENABLE
  wire adv;
  wire port_adv;
  wire clear = ctl_clear;
  wire commit;

  // FACTOR STORE
  wire [SV_PTR_W-1:0] fill_ptr;
  wire [S*CM_INFO_IRC_W-1:0] slot_info;
  wire [S*NL*CM_DEXP_W-1:0] slot_dexp;
  wire [S*NL-1:0] slot_drop;
  wire [S-1:0] slot_erase;
  wire [S*NL*SV_SHIFT_W-1:0] slot_shift;
  wire [S*NL*SV_KAPPA_W-1:0] slot_kappa;
  wire [S*NL*SV_LAMBDA_W-1:0] slot_lambda;
  wire [S*NL*SV_LAMBDA_W-1:0] slot_omega;
  wire [S*NL*SV_MOD_W-1:0] slot_mod;
  wire [S*NL*SV_IDX_W-1:0] slot_place;
  wire [S*NL-1:0] slot_outside;
  wire [S*NL-1:0] slot_virtual;
  wire [NL*S*SV_RINV_W-1:0] stage_r;
  wire [NL*S*NL*SV_L_W-1:0] fwd_l;
  wire [NL*S*NL*SV_L_W-1:0] bwd_l;

  cm_solve_store #(
      .LAYERS  (NL),
      .ANTENNAS(NA)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .adv         (port_adv),
      .ctl_tab     (ctl_tab),
      .chol_l_valid(chol_l_valid),
      .chol_l_ready(chol_l_ready),
      .chol_l_kind (chol_l_kind),
      .chol_l_info (chol_l_info),
      .chol_l_dexp (chol_l_dexp),
      .chol_l_load (chol_l_load),
      .chol_l_drop (chol_l_drop),
      .chol_l_data (chol_l_data),
      .retire      (commit),
      .fill_ptr    (fill_ptr),
      .slot_info   (slot_info),
      .slot_dexp   (slot_dexp),
      .slot_drop   (slot_drop),
      .slot_erase  (slot_erase),
      .slot_shift  (slot_shift),
      .slot_kappa  (slot_kappa),
      .slot_lambda (slot_lambda),
      .slot_omega  (slot_omega),
      .slot_mod    (slot_mod),
      .slot_place  (slot_place),
      .slot_outside(slot_outside),
      .slot_virtual(slot_virtual),
      .stage_r     (stage_r),
      .fwd_l       (fwd_l),
      .bwd_l       (bwd_l)
  );

  // COLUMN SOURCE
  wire [SV_T_W-1:0] src_tag;
  wire [SV_SLOT_W-1:0] src_next_slot;
  wire [NL*SV_L_W-1:0] src_vec;

  cm_solve_source #(
      .LAYERS  (NL),
      .ANTENNAS(NA)
  ) u_source (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .adv              (adv),
      .port_adv         (port_adv),
      .fill_ptr         (fill_ptr),
      .slot_info        (slot_info),
      .slot_erase       (slot_erase),
      .slot_shift       (slot_shift),
      .sol_hrd_en       (sol_hrd_en),
      .sol_hrd_set      (sol_hrd_set),
      .sol_hrd_ant      (sol_hrd_ant),
      .cond_hrd2_data   (cond_hrd2_data),
      .sol_hset_free    (sol_hset_free),
      .sol_hset_free_idx(sol_hset_free_idx),
      .col_tag          (src_tag),
      .col_next_slot    (src_next_slot),
      .col_vec          (src_vec)
  );

  // Records as arrays, so that every slot select is a plain multiplexer
  wire [CM_INFO_IRC_W-1:0] record_info[0:S-1];
  wire [NL*CM_DEXP_W-1:0] record_dexp[0:S-1];
  wire [NL-1:0] record_drop[0:S-1];
  wire [NL*SV_SHIFT_W-1:0] record_shift[0:S-1];
  wire [NL*SV_KAPPA_W-1:0] record_kappa[0:S-1];
  wire [NL*SV_LAMBDA_W-1:0] record_lambda[0:S-1];
  wire [NL*SV_LAMBDA_W-1:0] record_omega[0:S-1];
  wire [NL*SV_MOD_W-1:0] record_mod[0:S-1];
  wire [NL*SV_IDX_W-1:0] record_place[0:S-1];
  wire [NL-1:0] record_outside[0:S-1];
  wire [NL-1:0] record_virtual[0:S-1];

  genvar gs;
  generate
    for (gs = 0; gs < S; gs = gs + 1) begin : g_record
      assign record_info[gs]   = slot_info[gs*CM_INFO_IRC_W+:CM_INFO_IRC_W];
      assign record_dexp[gs]   = slot_dexp[gs*NL*CM_DEXP_W+:NL*CM_DEXP_W];
      assign record_drop[gs]   = slot_drop[gs*NL+:NL];
      assign record_shift[gs]  = slot_shift[gs*NL*SV_SHIFT_W+:NL*SV_SHIFT_W];
      assign record_kappa[gs]  = slot_kappa[gs*NL*SV_KAPPA_W+:NL*SV_KAPPA_W];
      assign record_lambda[gs] = slot_lambda[gs*NL*SV_LAMBDA_W+:NL*SV_LAMBDA_W];
      assign record_omega[gs]  = slot_omega[gs*NL*SV_LAMBDA_W+:NL*SV_LAMBDA_W];
      assign record_mod[gs]    = slot_mod[gs*NL*SV_MOD_W+:NL*SV_MOD_W];
      assign record_place[gs] = slot_place[gs*NL*SV_IDX_W+:NL*SV_IDX_W];
      assign record_outside[gs] = slot_outside[gs*NL+:NL];
      assign record_virtual[gs] = slot_virtual[gs*NL+:NL];
    end
  endgenerate

  genvar gk;
  integer k;

  // FORWARD SUBSTITUTION
  wire [SV_T_W-1:0] fwd_tag[0:NL];
  wire [NL*64-1:0] fwd_vec[0:NL];
  wire [SV_SLOT_W-1:0] fwd_next[0:NL];

  assign fwd_next[0] = src_next_slot;
  assign fwd_tag[0]  = src_tag;
  assign fwd_vec[0]  = src_vec;

  generate
    for (gk = 0; gk < NL; gk = gk + 1) begin : g_fwd
      cm_solve_stage #(
          .LAYERS  (NL),
          .ANTENNAS(NA),
          .K       (gk),
          .BACK    (0),
          .SLOTS   (S),
          .SLOT_W  (SV_SLOT_W),
          .TAG_W   (SV_T_W)
      ) u_stage (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .en           (adv),
          .in_tag       (fwd_tag[gk]),
          .in_next_slot (fwd_next[gk]),
          .in_vec       (fwd_vec[gk]),
          .in_r         (stage_r[gk*S*SV_RINV_W+:S*SV_RINV_W]),
          .in_l         (fwd_l[gk*S*NL*SV_L_W+:S*NL*SV_L_W]),
          .out_tag      (fwd_tag[gk+1]),
          .out_next_slot(fwd_next[gk+1]),
          .out_vec      (fwd_vec[gk+1])
      );
    end
  endgenerate

  // F20 TO F16
  reg [SV_T_W-1:0] mid_tag;
  reg [ NL*64-1:0] mid_vec;

  // verilator lint_off UNUSEDSIGNAL
  function automatic [31:0] to_f16;
    input [31:0] value;
    reg signed [32:0] wide;
    begin
      wide   = ($signed({value[31], value}) + 33'sd8) >>> 4;
      to_f16 = wide[31:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_tag <= {SV_T_W{1'b0}};
    end else if (clear) begin
      mid_tag <= {SV_T_W{1'b0}};
    end else if (adv) begin
      mid_tag <= fwd_tag[NL];
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      for (k = 0; k < 2 * NL; k = k + 1) mid_vec[32*k+:32] <= to_f16(fwd_vec[NL][32*k+:32]);
    end
  end

  // BACK SUBSTITUTION
  wire [SV_T_W-1:0] bwd_tag[0:NL];
  wire [NL*64-1:0] bwd_vec[0:NL];
  wire [SV_SLOT_W-1:0] bwd_next[0:NL];

  assign bwd_next[0] = fwd_tag[NL][SV_T_SLOT_LO+:SV_SLOT_W];

  assign bwd_tag[0]  = mid_tag;
  assign bwd_vec[0]  = mid_vec;

  generate
    for (gk = 0; gk < NL; gk = gk + 1) begin : g_bwd
      cm_solve_stage #(
          .LAYERS  (NL),
          .ANTENNAS(NA),
          .K       (NL - 1 - gk),
          .BACK    (1),
          .SLOTS   (S),
          .SLOT_W  (SV_SLOT_W),
          .TAG_W   (SV_T_W)
      ) u_stage (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .en           (adv),
          .in_tag       (bwd_tag[gk]),
          .in_next_slot (bwd_next[gk]),
          .in_vec       (bwd_vec[gk]),
          .in_r         (stage_r[(NL-1-gk)*S*SV_RINV_W+:S*SV_RINV_W]),
          .in_l         (bwd_l[(NL-1-gk)*S*NL*SV_L_W+:S*NL*SV_L_W]),
          .out_tag      (bwd_tag[gk+1]),
          .out_next_slot(bwd_next[gk+1]),
          .out_vec      (bwd_vec[gk+1])
      );
    end
  endgenerate

  // OUTPUT COLUMNS
  wire [SV_T_W-1:0] o0_tag = bwd_tag[NL];
  wire [NL*64-1:0] o0_vec = bwd_vec[NL];
  wire o0_valid = o0_tag[SV_T_VALID];
  wire o0_unit = o0_valid && o0_tag[SV_T_UNIT];
  wire o0_ant = o0_valid && !o0_tag[SV_T_UNIT] && !o0_tag[SV_T_ERASE];
  wire [SV_SLOT_W-1:0] o0_slot = o0_tag[SV_T_SLOT_LO+:SV_SLOT_W];
  wire [SV_COL_W-1:0] o0_col = o0_tag[SV_T_COL_LO+:SV_COL_W];

  wire [SV_IDX_W-1:0] o0_layer = o0_col[SV_IDX_W-1:0];
  wire [NL*SV_L_W*NL-1:0] inverse;
  wire [NL*SV_ROW_SHIFT_W-1:0] row_shift;
  wire [NL*CM_DEXP_W-1:0] wexp;
  wire [CM_DEXP_W-1:0] layer_wexp[0:NL-1];
  reg [SV_SLOT_W-1:0] out_slot;

  cm_solve_inverse #(
      .LAYERS  (NL),
      .ANTENNAS(NA)
  ) u_inverse (
      .clk       (clk),
      .unit_we   (adv && o0_unit),
      .unit_col  (o0_layer),
      .unit_vec  (o0_vec),
      .unit_shift(record_shift[o0_slot]),
      .unit_dexp (record_dexp[o0_slot]),
      .inverse   (inverse),
      .row_shift (row_shift),
      .wexp      (wexp)
  );

  generate
    for (gk = 0; gk < NL; gk = gk + 1) begin : g_wexp
      assign layer_wexp[gk] = wexp[CM_DEXP_W*gk+:CM_DEXP_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (adv && o0_unit && (o0_col == 0)) out_slot <= o0_slot;
  end

  // W mantissa: sat16(rhu(x, s)) or sat16(x 2^-s)
  function automatic [15:0] mantissa;
    input [31:0] value;
    input signed [5:0] shift;
    reg signed [47:0] wide;
    begin
      if (shift >= 0) begin
        wide = $signed({{16{value[31]}}, value}) >>> shift;
        if (shift != 0) begin
          wide = ($signed({{16{value[31]}}, value}) >>> (shift - 6'sd1));
          wide = (wide + 48'sd1) >>> 1;
        end
      end else begin
        wide = $signed({{16{value[31]}}, value}) <<< (-shift);
      end
      if (wide > 48'sd32767) mantissa = 16'h7fff;
      else if (wide < -48'sd32768) mantissa = 16'h8000;
      else mantissa = wide[15:0];
    end
  endfunction

  reg o1_valid;
  reg o1_w;
  reg o1_last;
  reg [ANT_W-1:0] o1_ant;
  reg [NL*32-1:0] o1_data;
  reg [CM_INFO_IRC_W-1:0] o1_info;
  reg [CM_VDROP_W-1:0] o1_vdrop;

  // A slot keeps its record until its set commits, so the copies below stay current.
  wire o0_erase = slot_erase[o0_slot];
  wire [NL-1:0] o0_drop = o0_erase ? {NL{1'b0}} : record_drop[o0_slot];
  wire [NL*SV_IDX_W-1:0] o0_place = record_place[o0_slot];
  wire [NL-1:0] o0_outside = record_outside[o0_slot];
  wire [NL-1:0] o0_vdrop_flags = o0_drop & record_virtual[o0_slot];
  reg [SV_IDX_W-1:0] o0_pos;
  reg [CM_VDROP_W-1:0] o0_vdrop;
  reg [NL*32-1:0] o0_row;

  // W row of each layer from its position
  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      o0_pos = o0_place[SV_IDX_W*k+:SV_IDX_W];
      if (o0_outside[k]) begin
        o0_row[32*k+:32] = 32'd0;
      end else begin
        o0_row[32*k+:32] = {
          mantissa(o0_vec[64*o0_pos+32+:32], row_shift[SV_ROW_SHIFT_W*o0_pos+:SV_ROW_SHIFT_W]),
          mantissa(o0_vec[64*o0_pos+:32], row_shift[SV_ROW_SHIFT_W*o0_pos+:SV_ROW_SHIFT_W])
        };
      end
    end
  end

  always @(*) begin
    o0_vdrop = {CM_VDROP_W{1'b0}};
    for (k = 0; k < NL; k = k + 1) begin
      o0_vdrop = o0_vdrop + {{(CM_VDROP_W - 1) {1'b0}}, o0_vdrop_flags[k]};
    end
  end

  // Kept copies of o1_valid and o1_last for the port copy of the advance
  (* dont_touch = "true" *)
  reg port_o1_valid_q;
  (* dont_touch = "true" *)
  reg port_o1_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o1_valid        <= 1'b0;
      o1_w            <= 1'b0;
      o1_last         <= 1'b0;
      port_o1_valid_q <= 1'b0;
      port_o1_last_q  <= 1'b0;
    end else if (clear) begin
      o1_valid        <= 1'b0;
      o1_w            <= 1'b0;
      o1_last         <= 1'b0;
      port_o1_valid_q <= 1'b0;
      port_o1_last_q  <= 1'b0;
    end else if (adv) begin
      o1_valid        <= o0_ant || (o0_valid && o0_tag[SV_T_LAST]);
      o1_w            <= o0_ant;
      o1_last         <= o0_valid && o0_tag[SV_T_LAST];
      port_o1_valid_q <= o0_ant || (o0_valid && o0_tag[SV_T_LAST]);
      port_o1_last_q  <= o0_valid && o0_tag[SV_T_LAST];
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      o1_ant   <= o0_col[ANT_W-1:0];
      o1_info  <= record_info[o0_slot];
      o1_vdrop <= o0_vdrop;
      o1_data  <= o0_row;
    end
  end

  // PER-LAYER SCALARS
  reg scal_run;
  reg [SV_IDX_W-1:0] scal_layer;
  wire scal_start = adv && o0_unit && (o0_col == LAST_UNIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scal_run   <= 1'b0;
      scal_layer <= {SV_IDX_W{1'b0}};
    end else if (clear) begin
      scal_run   <= 1'b0;
      scal_layer <= {SV_IDX_W{1'b0}};
    end else if (adv) begin
      if (scal_start) begin
        scal_run   <= 1'b1;
        scal_layer <= {SV_IDX_W{1'b0}};
      end else if (scal_run) begin
        scal_layer <= scal_layer + 1'b1;
        if (scal_layer == LAST_LAYER) scal_run <= 1'b0;
      end
    end
  end

  wire scal_valid;
  wire [SV_IDX_W-1:0] scal_out_layer;
  wire [SC_MU_W-1:0] scal_mu;
  wire [SC_VAR_W-1:0] scal_var;
  wire [SC_SINR_W-1:0] scal_sinr;
  wire [SC_UNB_W-1:0] scal_unb;
  wire [SC_UEXP_W-1:0] scal_uexp;
  wire [SC_LLRM_W-1:0] scal_llrm;
  wire [SC_LLRS_W-1:0] scal_llrs;
  wire scal_drop;

  cm_solve_scalar #(
      .LAYERS(NL),
      .IDX_W (SV_IDX_W)
  ) u_scalar (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .en        (adv),
      .in_valid  (scal_run),
      .in_layer  (scal_layer),
      .in_inverse(inverse),
      .in_shift  (record_shift[out_slot]),
      .in_kappa  (record_kappa[out_slot]),
      .in_lambda (record_lambda[out_slot]),
      .in_omega  (record_omega[out_slot]),
      .in_mod    (record_mod[out_slot]),
      .out_valid (scal_valid),
      .out_layer (scal_out_layer),
      .out_mu    (scal_mu),
      .out_var   (scal_var),
      .out_sinr  (scal_sinr),
      .out_unb   (scal_unb),
      .out_uexp  (scal_uexp),
      .out_llrm  (scal_llrm),
      .out_llrs  (scal_llrs),
      .out_drop  (scal_drop)
  );

  reg [CM_SC_W-1:0] scal_q[0:NL-1];
  reg [CM_SC_W-1:0] scal_word;

  always @(*) begin
    scal_word = {CM_SC_W{1'b0}};
    scal_word[CM_SC_WEXP+:CM_DEXP_W] = layer_wexp[scal_out_layer];
    scal_word[CM_SC_MU+:SC_MU_W] = scal_mu;
    scal_word[CM_SC_VAR+:SC_VAR_W] = scal_var;
    scal_word[CM_SC_SINR+:SC_SINR_W] = scal_sinr;
    scal_word[CM_SC_UNB+:SC_UNB_W] = scal_unb;
    scal_word[CM_SC_UEXP+:SC_UEXP_W] = scal_uexp;
    scal_word[CM_SC_LLRM+:SC_LLRM_W] = scal_llrm;
    scal_word[CM_SC_LLRS+:SC_LLRS_W] = scal_llrs;
    scal_word[CM_SC_DROP] = scal_drop;
  end

  // The scalars of a position go to the layer that it holds, and virtual positions are
  // computed but never kept.
  wire [NL*SV_IDX_W-1:0] scal_place = record_place[out_slot];
  wire [NL-1:0] scal_outside = record_outside[out_slot];
  reg [NL-1:0] scal_hit;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      scal_hit[k] = scal_valid && !scal_outside[k] &&
          (scal_out_layer == scal_place[SV_IDX_W*k+:SV_IDX_W]);
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      for (k = 0; k < NL; k = k + 1) begin
        if (scal_hit[k]) scal_q[k] <= scal_word;
      end
    end
  end

  // Scalars as the next commit writes them: zero for an erased set, and the drop flag of a
  // layer set by the pivot guard or by its LLR scale. A layer outside the mask of a set with
  // virtual columns gets zero scalars with its drop flag set, because a zero LLR multiplier
  // drops it by the LLR-scale rule. They are formed one cycle ahead so that the commit
  // writes them straight from flops.
  reg [NL*CM_SC_W-1:0] sc_next;
  reg [  SV_IDX_W-1:0] sc_pos;
  reg [NL*CM_SC_W-1:0] sc_data_q;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      sc_pos = o0_place[SV_IDX_W*k+:SV_IDX_W];
      if (o0_erase) begin
        sc_next[CM_SC_W*k+:CM_SC_W] = {CM_SC_W{1'b0}};
      end else if (o0_outside[k]) begin
        sc_next[CM_SC_W*k+:CM_SC_W]   = {CM_SC_W{1'b0}};
        sc_next[CM_SC_W*k+CM_SC_DROP] = 1'b1;
      end else if (scal_hit[k]) begin
        sc_next[CM_SC_W*k+:CM_SC_W] = scal_word;
      end else begin
        sc_next[CM_SC_W*k+:CM_SC_W] = scal_q[k];
      end
      sc_next[CM_SC_W*k+CM_SC_DROP] = sc_next[CM_SC_W*k+CM_SC_DROP] | o0_drop[sc_pos];
    end
  end

  always @(posedge clk) begin
    if (adv) sc_data_q <= sc_next;
  end

  // W WRITES AND COMMIT
  // The free-set test is registered, so the advance of the W path comes from flops and the
  // release count from the combiner ends in a register. A release is seen one cycle late,
  // which only holds a commit back.
  reg [CM_SEQ_W-1:0] commit_q;
  reg set_free_q;
  (* dont_touch = "true" *)
  reg port_set_free_q;
  wire [CM_SEQ_W-1:0] commit_next = clear ? {CM_SEQ_W{1'b0}} : commit_q + commit;
  wire [CM_SEQ_W-1:0] in_use_next = commit_next - comb_release_count;
  wire rpt_in_ready;

  assign adv = !(o1_valid && !set_free_q) && !(o1_last && !rpt_in_ready);

  assign commit = adv && o1_last;
  reg [NL*CM_SINR_W-1:0] rpt_sinr;
  reg [  NL*CM_MU_W-1:0] rpt_mu;
  reg [          NL-1:0] rpt_drop;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      rpt_sinr[CM_SINR_W*k+:CM_SINR_W] = sc_data_q[CM_SC_W*k+CM_SC_SINR+:CM_SINR_W];
      rpt_mu[CM_MU_W*k+:CM_MU_W] = sc_data_q[CM_SC_W*k+CM_SC_MU+:CM_MU_W];
      rpt_drop[k] = sc_data_q[CM_SC_W*k+CM_SC_DROP];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q        <= {CM_SEQ_W{1'b0}};
      set_free_q      <= 1'b1;
      port_set_free_q <= 1'b1;
    end else begin
      commit_q        <= commit_next;
      set_free_q      <= in_use_next < 2;
      port_set_free_q <= in_use_next < 2;
    end
  end

  assign sol_adv = port_adv;
  assign sol_w_we = port_adv && o1_w;
  assign sol_w_set = commit_q[0];
  assign sol_w_ant = o1_ant;
  assign sol_w_data = o1_data;
  assign sol_w_sc_we = port_adv && port_o1_last_q;
  assign sol_w_sc_set = commit_q[0];
  assign sol_w_sc_tag = o1_info[CM_INFO_TAG_LO+:CM_TAG_W];
  assign sol_w_sc_data = sc_data_q;
  assign sol_commit_count = commit_q;

  // REPORTS
  // Two entries, the older one in the output register, so a report leaves the unit from flops
  // and the writer's report sums get the whole cycle.
  reg rpt_valid_q;
  reg [RPT_W-1:0] rpt_out;
  reg rpt_spare_valid_q;
  (* dont_touch = "true" *)
  reg port_rpt_spare_q;
  (* dont_touch = "true" *)
  reg port_rpt_valid_q;  // drives sol_rpt_valid alone, apart from the output enables
  reg [RPT_W-1:0] rpt_spare_q;
  wire [RPT_W-1:0] rpt_in = {o1_vdrop, rpt_drop, rpt_mu, rpt_sinr, o1_info};
  wire rpt_out_free = !rpt_valid_q || sol_rpt_ready;

  assign rpt_in_ready = !rpt_spare_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_valid_q       <= 1'b0;
      port_rpt_valid_q  <= 1'b0;
      rpt_spare_valid_q <= 1'b0;
      port_rpt_spare_q  <= 1'b0;
    end else if (clear) begin
      rpt_valid_q       <= 1'b0;
      port_rpt_valid_q  <= 1'b0;
      rpt_spare_valid_q <= 1'b0;
      port_rpt_spare_q  <= 1'b0;
    end else if (rpt_out_free) begin
      rpt_valid_q       <= rpt_spare_valid_q || commit;
      port_rpt_valid_q  <= rpt_spare_valid_q || commit;
      rpt_spare_valid_q <= 1'b0;
      port_rpt_spare_q  <= 1'b0;
    end else if (commit) begin
      rpt_spare_valid_q <= 1'b1;
      port_rpt_spare_q  <= 1'b1;
    end
  end

  // PORT COPY OF THE ADVANCE
  // The advance enables the whole unit. The ports take the same value from kept copies of
  // its registers, so that they do not wait behind that buffer tree.
  assign port_adv = !(port_o1_valid_q && !port_set_free_q) && !(port_o1_last_q && port_rpt_spare_q);

  always @(posedge clk) begin
    if (rpt_out_free) begin
      rpt_out <= rpt_spare_valid_q ? rpt_spare_q : rpt_in;
    end
    if (commit && !rpt_out_free) begin
      rpt_spare_q <= rpt_in;
    end
  end

  assign sol_rpt_valid = port_rpt_valid_q;
  assign sol_rpt_info = rpt_out[CM_INFO_IRC_W-1:0];
  assign sol_rpt_sinr = rpt_out[CM_INFO_IRC_W+:NL*CM_SINR_W];
  assign sol_rpt_mu = rpt_out[CM_INFO_IRC_W+NL*CM_SINR_W+:NL*CM_MU_W];
  assign sol_rpt_drop = rpt_out[CM_INFO_IRC_W+NL*(CM_SINR_W+CM_MU_W)+:NL];
  assign sol_rpt_vdrop = rpt_out[RPT_W-1-:CM_VDROP_W];

endmodule
