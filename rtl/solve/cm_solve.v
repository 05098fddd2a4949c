// Forward and back substitution from the Cholesky factor to W, the inverse and the per-layer scalars.
module cm_solve #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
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
    sol_rpt_drop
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
  input wire rst_n;
  input wire ctl_clear;
  input wire [TAB_W-1:0] ctl_tab;
  input wire chol_l_valid;
  output wire chol_l_ready;
  input wire [1:0] chol_l_kind;
  input wire [CM_INFO_W-1:0] chol_l_info;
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
  output wire [CM_INFO_W-1:0] sol_rpt_info;
  output wire [NL*CM_SINR_W-1:0] sol_rpt_sinr;
  output wire [NL*CM_MU_W-1:0] sol_rpt_mu;
  output wire [NL-1:0] sol_rpt_drop;

  localparam integer S = SV_SLOTS;
  localparam integer PTR_W = SV_SLOT_W + 1;
  localparam integer ROW_W = $clog2(NL + 1);
  localparam integer RPT_W = CM_INFO_W + NL * (CM_SINR_W + CM_MU_W + 1);
  localparam [31:0] NL32 = NL;
  localparam [31:0] GAP32 = SV_GAP;
  localparam [31:0] NA32 = NA;
  localparam [SV_COL_W-1:0] FIRST_ANT = NL32[SV_COL_W-1:0] + GAP32[SV_COL_W-1:0];
  localparam [SV_COL_W-1:0] LAST_COL = FIRST_ANT + NA32[SV_COL_W-1:0] - 1'b1;
  localparam [SV_COL_W-1:0] LAST_UNIT = NL32[SV_COL_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] LAST_ROW = NL32[ROW_W-1:0] - 1'b1;
  localparam [31:0] S32 = S;
  localparam [PTR_W-1:0] SLOT_COUNT = S32[PTR_W-1:0];

  // ENABLE
  wire adv;
  wire clear = ctl_clear;

  // SLOT STORE
  reg [63:0] lmat[0:S*NL*NL-1];
  reg [31:0] rinv[0:S*NL-1];
  reg [CM_INFO_W-1:0] slot_info[0:S-1];
  reg [NL*CM_DEXP_W-1:0] slot_dexp[0:S-1];
  reg [NL-1:0] slot_drop[0:S-1];
  reg [S-1:0] slot_erase;
  reg [NL*4-1:0] slot_shift[0:S-1];
  reg [NL*27-1:0] slot_kappa[0:S-1];
  reg [NL*32-1:0] slot_lambda[0:S-1];
  reg [NL*32-1:0] slot_omega[0:S-1];
  reg [NL*3-1:0] slot_mod[0:S-1];

  reg [PTR_W-1:0] fill_ptr;
  reg [PTR_W-1:0] start_ptr;
  reg [PTR_W-1:0] retire_ptr;
  reg rx_busy;
  reg [ROW_W-1:0] rx_row;

  wire [PTR_W-1:0] used = fill_ptr - retire_ptr;
  wire slot_free = used < SLOT_COUNT;
  wire [SV_SLOT_W-1:0] rx_slot = fill_ptr[SV_SLOT_W-1:0];

  // No transfer is taken while the unit is in reset or in its first cycle after it.
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign chol_l_ready = live_q && adv && (rx_busy || slot_free);

  wire rx_fire = chol_l_valid && chol_l_ready;
  wire rx_head = rx_fire && !rx_busy && (chol_l_kind == CM_KIND_HEAD);
  wire rx_row_fire = rx_fire && rx_busy;
  wire [31:0] rx_row_n = {{(32 - ROW_W) {1'b0}}, rx_row};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr <= {PTR_W{1'b0}};
      rx_busy  <= 1'b0;
      rx_row   <= {ROW_W{1'b0}};
    end else if (clear) begin
      fill_ptr <= {PTR_W{1'b0}};
      rx_busy  <= 1'b0;
      rx_row   <= {ROW_W{1'b0}};
    end else if (rx_head) begin
      rx_busy <= 1'b1;
      rx_row  <= {ROW_W{1'b0}};
    end else if (rx_row_fire) begin
      rx_row <= rx_row + 1'b1;
      if (rx_row == LAST_ROW) begin
        rx_busy  <= 1'b0;
        fill_ptr <= fill_ptr + 1'b1;
      end
    end
  end

  // Per-layer constants of the scalars, formed from the head
  function automatic [5:0] msb_load;
    input [31:0] value;
    integer b;
    begin
      msb_load = 6'd0;
      for (b = 0; b < 32; b = b + 1) if (value[b]) msb_load = b[5:0];
    end
  endfunction

  // Values past the clamps below are never kept.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [3:0] unit_shift;
    input [31:0] load;
    reg [5:0] top;
    reg [5:0] half;
    begin
      half = (6'd22 - msb_load(load)) >> 1;
      top  = msb_load(load);
      if (load == 32'd0) unit_shift = 4'd10;
      else if (top >= 6'd22) unit_shift = 4'd0;
      else if (top <= 6'd2) unit_shift = 4'd10;
      else unit_shift = half[3:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The shifted load fits 27 bits for every c that unit_shift gives.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [26:0] kappa_of;
    input [31:0] load;
    input [3:0] shift;
    reg [ 5:0] twice;
    reg [63:0] wide;
    begin
      twice = {1'b0, shift, 1'b0};
      if (twice >= 6'd6) wide = {32'd0, load} << (twice - 6'd6);
      else wide = (({32'd0, load} >> (6'd5 - twice)) + 64'd1) >> 1;
      kappa_of = wide[26:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic [31:0] lambda_of;
    input [31:0] load;
    input [7:0] dexp;
    reg signed [10:0] amount;
    reg [63:0] wide;
    begin
      amount = {{2{dexp[7]}}, dexp, 1'b0} - 11'sd6;
      if (load == 32'd0) begin
        lambda_of = 32'd0;
      end else if (amount >= 11'sd32) begin
        lambda_of = 32'hffffffff;
      end else if (amount >= 11'sd0) begin
        wide = {32'd0, load} << amount[4:0];
        lambda_of = (wide[63:32] != 32'd0) ? 32'hffffffff : wide[31:0];
      end else if (amount < -11'sd32) begin
        lambda_of = 32'd0;
      end else begin
        wide = (({32'd0, load} >> (-amount - 11'sd1)) + 64'd1) >> 1;
        lambda_of = wide[31:0];
      end
    end
  endfunction

  wire [CM_TAG_W-1:0] rx_tag = chol_l_info[CM_INFO_TAG_LO+:CM_TAG_W];
  wire rx_bank = rx_tag[CM_TAG_BANK];
  reg [NL*4-1:0] rx_shift;
  reg [NL*27-1:0] rx_kappa;
  reg [NL*32-1:0] rx_lambda;
  reg [NL*32-1:0] rx_omega;
  reg [NL*3-1:0] rx_mod;
  reg [4:0] rx_owner;
  integer k;
  integer j;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      rx_shift[4*k+:4] = unit_shift(chol_l_load[32*k+:32]);
      rx_kappa[27*k+:27] = kappa_of(chol_l_load[32*k+:32], rx_shift[4*k+:4]);
      rx_lambda[32*k+:32] = lambda_of(chol_l_load[32*k+:32], chol_l_dexp[8*k+:8]);
      rx_omega[32*k+:32] = (rx_lambda[32*k+:32] > 32'd65536) ? rx_lambda[32*k+:32] - 32'd65536 :
          32'd0;
      rx_owner = chol_l_info[CM_INFO_OWNER_LO+5*k+:5];
      if (rx_owner > 5'd23) rx_owner = 5'd0;
      rx_mod[3*k+:3] = ctl_tab[rx_bank*CM_BANK_W+CM_SR_W+rx_owner*CM_AR_W+CM_AR_MOD_LO+:3];
    end
  end

  always @(posedge clk) begin
    if (rx_head) begin
      slot_info[rx_slot]   <= chol_l_info;
      slot_dexp[rx_slot]   <= chol_l_dexp;
      slot_drop[rx_slot]   <= chol_l_drop;
      slot_erase[rx_slot]  <= rx_tag[CM_TAG_ERASE];
      slot_shift[rx_slot]  <= rx_shift;
      slot_kappa[rx_slot]  <= rx_kappa;
      slot_lambda[rx_slot] <= rx_lambda;
      slot_omega[rx_slot]  <= rx_omega;
      slot_mod[rx_slot]    <= rx_mod;
    end
    if (rx_row_fire) begin
      for (j = 0; j < NL; j = j + 1) begin
        if (j < rx_row_n) lmat[(rx_slot*NL+rx_row_n)*NL+j] <= chol_l_data[64*j+:64];
      end
      rinv[rx_slot*NL+rx_row_n] <= chol_l_data[64*rx_row_n+32+:32];
    end
  end

  // COLUMN SOURCE
  reg src_busy;
  reg [SV_SLOT_W-1:0] src_slot;
  reg [SV_COL_W-1:0] src_col;
  reg [SV_T_W-1:0] d1_tag;
  reg [SV_T_W-1:0] d2_tag;
  reg [NL*64-1:0] d2_vec;

  wire src_erase = slot_erase[src_slot];
  wire src_start = !src_busy && (start_ptr != fill_ptr);
  wire src_is_ant = (src_col >= FIRST_ANT) && !src_erase;
  wire src_is_gap = (src_col > LAST_UNIT) && (src_col < FIRST_ANT) && !src_erase;
  wire src_last = src_erase || (src_col == LAST_COL);
  wire [SV_COL_W-1:0] src_ant = src_col - FIRST_ANT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_busy  <= 1'b0;
      src_slot  <= {SV_SLOT_W{1'b0}};
      src_col   <= {SV_COL_W{1'b0}};
      start_ptr <= {PTR_W{1'b0}};
      d1_tag    <= {SV_T_W{1'b0}};
    end else if (clear) begin
      src_busy  <= 1'b0;
      src_slot  <= {SV_SLOT_W{1'b0}};
      src_col   <= {SV_COL_W{1'b0}};
      start_ptr <= {PTR_W{1'b0}};
      d1_tag    <= {SV_T_W{1'b0}};
    end else if (adv) begin
      d1_tag <= {SV_T_W{1'b0}};
      if (src_start) begin
        src_busy  <= 1'b1;
        src_slot  <= start_ptr[SV_SLOT_W-1:0];
        src_col   <= {SV_COL_W{1'b0}};
        start_ptr <= start_ptr + 1'b1;
      end else if (src_busy) begin
        d1_tag[SV_T_VALID] <= !src_is_gap;
        d1_tag[SV_T_LAST] <= src_last;
        d1_tag[SV_T_ERASE] <= src_erase;
        d1_tag[SV_T_UNIT] <= (src_col <= LAST_UNIT) && !src_erase;
        d1_tag[SV_T_SLOT_LO+:SV_SLOT_W] <= src_slot;
        d1_tag[SV_T_COL_LO+:SV_COL_W] <= src_is_ant ? src_ant : src_col;
        src_col <= src_col + 1'b1;
        if (src_last) src_busy <= 1'b0;
      end
    end
  end

  // H~ rows: the address of a cycle belongs to the column that d1 holds in the next cycle.
  wire d1_valid = d1_tag[SV_T_VALID];
  wire [SV_SLOT_W-1:0] d1_slot = d1_tag[SV_T_SLOT_LO+:SV_SLOT_W];
  wire d1_is_ant = d1_valid && !d1_tag[SV_T_UNIT] && !d1_tag[SV_T_ERASE];
  wire [SV_COL_W-1:0] d1_col = d1_tag[SV_T_COL_LO+:SV_COL_W];
  wire [2:0] src_hidx = slot_info[src_slot][CM_INFO_IDX_LO+:3];
  wire [2:0] d1_hidx = slot_info[d1_slot][CM_INFO_IDX_LO+:3];

  assign sol_hrd_en = adv ? (src_busy && src_is_ant) : d1_is_ant;
  assign sol_hrd_set = adv ? src_hidx : d1_hidx;
  assign sol_hrd_ant = adv ? src_ant[ANT_W-1:0] : d1_col[ANT_W-1:0];
  assign sol_hset_free = adv && d1_valid && d1_tag[SV_T_LAST];
  assign sol_hset_free_idx = d1_hidx;

  // Unit column j holds 2^-c_j in F20; antenna column a holds conj(m_a) in F20
  wire [ NL*4-1:0] d1_shift = slot_shift[d1_slot];
  reg  [NL*64-1:0] d1_vec;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      if (d1_tag[SV_T_ERASE]) begin
        d1_vec[64*k+:64] = 64'd0;
      end else if (d1_tag[SV_T_UNIT]) begin
        d1_vec[64*k+:64] = (d1_col == k[SV_COL_W-1:0]) ? {32'd0, 32'd1 << (5'd20 - {1'b0, d1_shift[4*k+:4]})} :
            64'd0;
      end else begin
        d1_vec[64*k+:64] = {
          -({{11{cond_hrd2_data[32*k+31]}}, cond_hrd2_data[32*k+16+:16], 5'd0}),
          {{11{cond_hrd2_data[32*k+15]}}, cond_hrd2_data[32*k+:16], 5'd0}
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_tag <= {SV_T_W{1'b0}};
    end else if (clear) begin
      d2_tag <= {SV_T_W{1'b0}};
    end else if (adv) begin
      d2_tag <= d1_tag;
    end
  end

  always @(posedge clk) begin
    if (adv) d2_vec <= d1_vec;
  end

  // L OPERANDS OF EVERY STAGE
  wire [S*32-1:0] stage_r[0:NL-1];
  wire [S*NL*64-1:0] fwd_l[0:NL-1];
  wire [S*NL*64-1:0] bwd_l[0:NL-1];

  genvar gk;
  genvar gs;
  genvar gi;
  generate
    for (gk = 0; gk < NL; gk = gk + 1) begin : g_operand
      for (gs = 0; gs < S; gs = gs + 1) begin : g_slot
        assign stage_r[gk][32*gs+:32] = rinv[gs*NL+gk];
        for (gi = 0; gi < NL; gi = gi + 1) begin : g_entry
          assign fwd_l[gk][(gs*NL+gi)*64+:64] = lmat[(gs*NL+gi)*NL+gk];
          assign bwd_l[gk][(gs*NL+gi)*64+:64] = lmat[(gs*NL+gk)*NL+gi];
        end
      end
    end
  endgenerate

  // FORWARD SUBSTITUTION
  wire [SV_T_W-1:0] fwd_tag[0:NL];
  wire [NL*64-1:0] fwd_vec[0:NL];
  wire [SV_SLOT_W-1:0] fwd_next[0:NL];

  assign fwd_next[0] = d1_tag[SV_T_SLOT_LO+:SV_SLOT_W];

  assign fwd_tag[0]  = d2_tag;
  assign fwd_vec[0]  = d2_vec;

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
          .in_r         (stage_r[gk]),
          .in_l         (fwd_l[gk]),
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
          .in_r         (stage_r[NL-1-gk]),
          .in_l         (bwd_l[NL-1-gk]),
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
  wire [31:0] o0_col_n = {{(32 - SV_COL_W) {1'b0}}, o0_col};

  reg [SV_SLOT_W-1:0] out_slot;
  reg [63:0] inverse_q[0:NL*NL-1];
  reg signed [5:0] row_shift_q[0:NL-1];
  reg [7:0] wexp_q[0:NL-1];

  wire [NL*4-1:0] out_c = slot_shift[o0_slot];
  wire [NL*8-1:0] out_dexp = slot_dexp[o0_slot];
  wire [31:0] o0_diag = o0_vec[64*o0_col_n+:32];
  wire [31:0] o0_diag_pos = ($signed(o0_diag) < 32'sd1) ? 32'd1 : o0_diag;
  wire [3:0] o0_c = out_c[4*o0_col_n+:4];
  // The halving drops bit 0, and the shift range needs six signed bits.
  // verilator lint_off UNUSEDSIGNAL
  wire [6:0] o0_sum = {1'b0, msb_load(o0_diag_pos)} + 7'd2 + {3'd0, o0_c};
  wire signed [6:0] o0_row_shift7 = $signed({1'b0, o0_sum[6:1]}) - 7'sd7;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [5:0] o0_row_shift = o0_row_shift7[5:0];
  wire signed [9:0] o0_wexp = {{4{o0_row_shift[5]}}, o0_row_shift} - 10'sd1 -
      {{2{out_dexp[8*o0_col_n+7]}}, out_dexp[8*o0_col_n+:8]};

  always @(posedge clk) begin
    if (adv && o0_unit) begin
      for (k = 0; k < NL; k = k + 1) inverse_q[k*NL+o0_col_n] <= o0_vec[64*k+:64];
      row_shift_q[o0_col_n] <= o0_row_shift;
      if (o0_wexp > 10'sd127) wexp_q[o0_col_n] <= 8'd127;
      else if (o0_wexp < -10'sd128) wexp_q[o0_col_n] <= 8'h80;
      else wexp_q[o0_col_n] <= o0_wexp[7:0];
    end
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
  reg [CM_INFO_W-1:0] o1_info;
  reg [NL-1:0] o1_drop;

  // A slot keeps its record until its set commits, so the copies below stay current.
  wire o0_erase = slot_erase[o0_slot];
  wire [NL-1:0] o0_drop = o0_erase ? {NL{1'b0}} : slot_drop[o0_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o1_valid <= 1'b0;
      o1_w     <= 1'b0;
      o1_last  <= 1'b0;
    end else if (clear) begin
      o1_valid <= 1'b0;
      o1_w     <= 1'b0;
      o1_last  <= 1'b0;
    end else if (adv) begin
      o1_valid <= o0_ant || (o0_valid && o0_tag[SV_T_LAST]);
      o1_w     <= o0_ant;
      o1_last  <= o0_valid && o0_tag[SV_T_LAST];
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      o1_ant   <= o0_col[ANT_W-1:0];
      o1_info  <= slot_info[o0_slot];
      o1_drop  <= o0_drop;
      for (k = 0; k < NL; k = k + 1) begin
        o1_data[32*k+:32] <= {
          mantissa(o0_vec[64*k+32+:32], row_shift_q[k]), mantissa(o0_vec[64*k+:32], row_shift_q[k])
        };
      end
    end
  end

  // PER-LAYER SCALARS
  reg scal_run;
  reg [SV_IDX_W-1:0] scal_layer;
  reg [NL*64*NL-1:0] inverse_flat;
  wire scal_start = adv && o0_unit && (o0_col == LAST_UNIT);

  always @(*) begin
    for (k = 0; k < NL * NL; k = k + 1) inverse_flat[64*k+:64] = inverse_q[k];
  end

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
        if (scal_layer == LAST_ROW[SV_IDX_W-1:0]) scal_run <= 1'b0;
      end
    end
  end

  wire scal_valid;
  wire [SV_IDX_W-1:0] scal_out_layer;
  wire [15:0] scal_mu;
  wire [CM_VAR_W-1:0] scal_var;
  wire [31:0] scal_sinr;
  wire [15:0] scal_unb;
  wire [5:0] scal_uexp;
  wire [15:0] scal_llrm;
  wire [4:0] scal_llrs;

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
      .in_inverse(inverse_flat),
      .in_shift  (slot_shift[out_slot]),
      .in_kappa  (slot_kappa[out_slot]),
      .in_lambda (slot_lambda[out_slot]),
      .in_omega  (slot_omega[out_slot]),
      .in_mod    (slot_mod[out_slot]),
      .out_valid (scal_valid),
      .out_layer (scal_out_layer),
      .out_mu    (scal_mu),
      .out_var   (scal_var),
      .out_sinr  (scal_sinr),
      .out_unb   (scal_unb),
      .out_uexp  (scal_uexp),
      .out_llrm  (scal_llrm),
      .out_llrs  (scal_llrs)
  );

  reg [CM_SC_W-1:0] scal_q[0:NL-1];
  wire [CM_SC_W-1:0] scal_word = {
    1'b0, scal_llrs, scal_llrm, scal_uexp, scal_unb, scal_sinr, scal_var, scal_mu, wexp_q[scal_out_layer]
  };

  always @(posedge clk) begin
    if (adv && scal_valid) begin
      scal_q[scal_out_layer] <= scal_word;
    end
  end

  // Scalars as the next commit writes them: zero for an erased set, with the drop flags.
  // They are formed one cycle ahead so that the commit writes them straight from flops.
  reg [NL*CM_SC_W-1:0] sc_next;
  reg [NL*CM_SC_W-1:0] sc_data_q;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      if (o0_erase) begin
        sc_next[CM_SC_W*k+:CM_SC_W] = {CM_SC_W{1'b0}};
      end else if (scal_valid && (scal_out_layer == k[SV_IDX_W-1:0])) begin
        sc_next[CM_SC_W*k+:CM_SC_W] = {o0_drop[k], scal_word[CM_SC_W-2:0]};
      end else begin
        sc_next[CM_SC_W*k+:CM_SC_W] = {o0_drop[k], scal_q[k][CM_SC_W-2:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (adv) sc_data_q <= sc_next;
  end

  // W WRITES AND COMMIT
  reg [CM_SEQ_W-1:0] commit_q;
  wire [CM_SEQ_W-1:0] in_use = commit_q - comb_release_count;
  wire set_free = in_use < 2;
  wire rpt_in_ready;

  assign adv = !(o1_valid && !set_free) && !(o1_last && !rpt_in_ready);

  wire commit = adv && o1_last;
  reg [NL*CM_SINR_W-1:0] rpt_sinr;
  reg [NL*CM_MU_W-1:0] rpt_mu;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      rpt_sinr[32*k+:32] = sc_data_q[CM_SC_W*k+CM_SC_SINR+:32];
      rpt_mu[16*k+:16]   = sc_data_q[CM_SC_W*k+CM_SC_MU+:16];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q   <= {CM_SEQ_W{1'b0}};
      retire_ptr <= {PTR_W{1'b0}};
    end else if (clear) begin
      commit_q   <= {CM_SEQ_W{1'b0}};
      retire_ptr <= {PTR_W{1'b0}};
    end else if (commit) begin
      commit_q   <= commit_q + 1'b1;
      retire_ptr <= retire_ptr + 1'b1;
    end
  end

  assign sol_adv = adv;
  assign sol_w_we = adv && o1_w;
  assign sol_w_set = commit_q[0];
  assign sol_w_ant = o1_ant;
  assign sol_w_data = o1_data;
  assign sol_w_sc_we = commit;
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
  reg [RPT_W-1:0] rpt_spare_q;
  wire [RPT_W-1:0] rpt_in = {o1_drop, rpt_mu, rpt_sinr, o1_info};
  wire rpt_out_free = !rpt_valid_q || sol_rpt_ready;

  assign rpt_in_ready = !rpt_spare_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_valid_q       <= 1'b0;
      rpt_spare_valid_q <= 1'b0;
    end else if (clear) begin
      rpt_valid_q       <= 1'b0;
      rpt_spare_valid_q <= 1'b0;
    end else if (rpt_out_free) begin
      rpt_valid_q       <= rpt_spare_valid_q || commit;
      rpt_spare_valid_q <= 1'b0;
    end else if (commit) begin
      rpt_spare_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rpt_out_free) begin
      rpt_out <= rpt_spare_valid_q ? rpt_spare_q : rpt_in;
    end
    if (commit && !rpt_out_free) begin
      rpt_spare_q <= rpt_in;
    end
  end

  assign sol_rpt_valid = rpt_valid_q;
  assign sol_rpt_info = rpt_out[CM_INFO_W-1:0];
  assign sol_rpt_sinr = rpt_out[CM_INFO_W+:NL*CM_SINR_W];
  assign sol_rpt_mu   = rpt_out[CM_INFO_W+NL*CM_SINR_W+:NL*CM_MU_W];
  assign sol_rpt_drop = rpt_out[RPT_W-1-:NL];

endmodule
