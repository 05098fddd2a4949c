// Factor store of cm_solve: each factor's record and L rows, held from reception to commit.
module cm_solve_store #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    adv,
    ctl_tab,
    chol_l_valid,
    chol_l_ready,
    chol_l_kind,
    chol_l_info,
    chol_l_dexp,
    chol_l_load,
    chol_l_drop,
    chol_l_data,
    retire,
    fill_ptr,
    slot_info,
    slot_dexp,
    slot_drop,
    slot_erase,
    slot_shift,
    slot_kappa,
    slot_lambda,
    slot_omega,
    slot_mod,
    slot_place,
    slot_outside,
    slot_virtual,
    stage_r,
    fwd_l,
    bwd_l
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_solve.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NL = LAYERS;
  localparam integer S = SV_SLOTS;
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer ROW_W = $clog2(NL + 1);
  localparam integer POS_W = $clog2(NL + 16);  // layer count plus virtual count
  localparam [31:0] NL32 = NL;
  localparam [ROW_W-1:0] LAST_ROW = NL32[ROW_W-1:0] - 1'b1;
  localparam [31:0] S32 = S;
  localparam [SV_PTR_W-1:0] SLOT_COUNT = S32[SV_PTR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire adv;
  // Only the modulation fields of the two table banks are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TAB_W-1:0] ctl_tab;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire chol_l_valid;
  output wire chol_l_ready;
  input wire [1:0] chol_l_kind;
  input wire [CM_INFO_IRC_W-1:0] chol_l_info;
  input wire [NL*CM_DEXP_W-1:0] chol_l_dexp;
  input wire [NL*CM_A_W-1:0] chol_l_load;
  input wire [NL-1:0] chol_l_drop;
  // Only 1/l_kk is kept of each diagonal entry, so l_kk of the last row is never read.
  // verilator lint_off UNUSEDSIGNAL
  input wire [NL*2*CM_A_W-1:0] chol_l_data;
  // verilator lint_on UNUSEDSIGNAL
  input wire retire;  // the oldest factor's set has committed
  output wire [SV_PTR_W-1:0] fill_ptr;
  output wire [S*CM_INFO_IRC_W-1:0] slot_info;
  output wire [S*NL*CM_DEXP_W-1:0] slot_dexp;
  output wire [S*NL-1:0] slot_drop;
  output wire [S-1:0] slot_erase;
  output wire [S*NL*SV_SHIFT_W-1:0] slot_shift;
  output wire [S*NL*SV_KAPPA_W-1:0] slot_kappa;
  output wire [S*NL*SV_LAMBDA_W-1:0] slot_lambda;
  output wire [S*NL*SV_LAMBDA_W-1:0] slot_omega;
  output wire [S*NL*SV_MOD_W-1:0] slot_mod;
  output wire [S*NL*SV_IDX_W-1:0] slot_place;  // position of each layer
  output wire [S*NL-1:0] slot_outside;  // layers outside the mask of a set with virtual columns
  output wire [S*NL-1:0] slot_virtual;  // virtual positions
  output wire [NL*S*SV_RINV_W-1:0] stage_r;  // 1/l_kk of stage k, every slot
  output wire [NL*S*NL*SV_L_W-1:0] fwd_l;  // column k of L for forward stage k, every slot
  output wire [NL*S*NL*SV_L_W-1:0] bwd_l;  // row k of L for back stage k, every slot

  // SLOT POINTERS
  reg [SV_PTR_W-1:0] fill_q;
  reg [SV_PTR_W-1:0] retire_q;
  reg rx_busy;
  reg [ROW_W-1:0] rx_row;

  wire [SV_PTR_W-1:0] used = fill_q - retire_q;
  wire slot_free = used < SLOT_COUNT;
  wire [SV_SLOT_W-1:0] rx_slot = fill_q[SV_SLOT_W-1:0];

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q  <= {SV_PTR_W{1'b0}};
      rx_busy <= 1'b0;
      rx_row  <= {ROW_W{1'b0}};
    end else if (clear) begin
      fill_q  <= {SV_PTR_W{1'b0}};
      rx_busy <= 1'b0;
      rx_row  <= {ROW_W{1'b0}};
    end else if (rx_head) begin
      rx_busy <= 1'b1;
      rx_row  <= {ROW_W{1'b0}};
    end else if (rx_row_fire) begin
      rx_row <= rx_row + 1'b1;
      if (rx_row == LAST_ROW) begin
        rx_busy <= 1'b0;
        fill_q  <= fill_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= {SV_PTR_W{1'b0}};
    end else if (clear) begin
      retire_q <= {SV_PTR_W{1'b0}};
    end else if (retire) begin
      retire_q <= retire_q + 1'b1;
    end
  end

  assign fill_ptr = fill_q;

  // PER-LAYER CONSTANTS OF THE HEAD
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
  reg [NL*SV_SHIFT_W-1:0] rx_shift;
  reg [NL*SV_KAPPA_W-1:0] rx_kappa;
  reg [NL*SV_LAMBDA_W-1:0] rx_lambda;
  reg [NL*SV_LAMBDA_W-1:0] rx_omega;
  reg [NL*SV_MOD_W-1:0] rx_mod;
  reg [4:0] rx_owner;
  integer k;

  // POSITION MAP
  // With virtual columns, position k < L_p holds layer cmap[k], and the layers of the mask
  // sit in ascending order, so the position of layer l is the count of mask bits below l.
  wire [NL-1:0] rx_lmask = chol_l_info[CM_INFO_LMASK_LO+:NL];
  wire [CM_KP_W-1:0] rx_kv = chol_l_info[CM_INFO_KV_LO+:CM_KP_W];
  wire rx_irc = rx_kv != {CM_KP_W{1'b0}};
  reg [POS_W-1:0] rx_below;
  reg [POS_W-1:0] rx_used;
  reg [NL*SV_IDX_W-1:0] rx_place;
  reg [NL-1:0] rx_outside;
  reg [NL-1:0] rx_virtual;
  reg [SV_IDX_W-1:0] rx_layer;

  always @(*) begin
    rx_below = {POS_W{1'b0}};
    for (k = 0; k < NL; k = k + 1) begin
      rx_place[SV_IDX_W*k+:SV_IDX_W] = rx_irc ? rx_below[SV_IDX_W-1:0] : k[SV_IDX_W-1:0];
      rx_outside[k] = rx_irc && !rx_lmask[k];
      rx_below = rx_below + {{(POS_W - 1) {1'b0}}, rx_lmask[k]};
    end
    rx_used = rx_below + {{(POS_W - CM_KP_W) {1'b0}}, rx_kv};
    for (k = 0; k < NL; k = k + 1) begin
      rx_virtual[k] = rx_irc && (k >= rx_below) && (k < rx_used);
    end
  end

  // Modulation of each allocation in the bank of the arriving set. The owner slots past
  // the last allocation hold the modulation of allocation 0, which an owner field out of
  // range takes.
  localparam integer OWNER_SLOTS = 32;
  wire [OWNER_SLOTS*SV_MOD_W-1:0] rx_mods;
  genvar ga;

  generate
    for (ga = 0; ga < OWNER_SLOTS; ga = ga + 1) begin : g_owner_mod
      localparam integer MOD_AT = CM_SR_W + ((ga < CM_MAX_ALLOCS) ? ga : 0) * CM_AR_W + CM_AR_MOD_LO;
      assign rx_mods[ga*SV_MOD_W+:SV_MOD_W] = rx_bank ? ctl_tab[CM_BANK_W+MOD_AT+:SV_MOD_W] :
          ctl_tab[MOD_AT+:SV_MOD_W];
    end
  endgenerate

  // The loadings and exponents of a head are registered, and the values formed from them
  // are written one cycle after the head. The stages read a slot's head values only once
  // its rows have arrived, so the shifts and compares of the loading stay off the port.
  reg head_we_q;
  reg [SV_SLOT_W-1:0] head_slot_q;
  reg [NL*CM_A_W-1:0] head_load_q;
  reg [NL*CM_DEXP_W-1:0] head_dexp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_we_q <= 1'b0;
    end else begin
      head_we_q <= rx_head && !clear;
    end
  end

  always @(posedge clk) begin
    if (rx_head) begin
      head_slot_q <= rx_slot;
      head_load_q <= chol_l_load;
      head_dexp_q <= chol_l_dexp;
    end
  end

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      rx_shift[SV_SHIFT_W*k+:SV_SHIFT_W] = unit_shift(head_load_q[CM_A_W*k+:CM_A_W]);
      rx_kappa[SV_KAPPA_W*k+:SV_KAPPA_W] =
          kappa_of(head_load_q[CM_A_W*k+:CM_A_W], rx_shift[SV_SHIFT_W*k+:SV_SHIFT_W]);
      rx_lambda[SV_LAMBDA_W*k+:SV_LAMBDA_W] =
          lambda_of(head_load_q[CM_A_W*k+:CM_A_W], head_dexp_q[CM_DEXP_W*k+:CM_DEXP_W]);
      rx_omega[SV_LAMBDA_W*k+:SV_LAMBDA_W] = (rx_lambda[SV_LAMBDA_W*k+:SV_LAMBDA_W] > 32'd65536) ?
          rx_lambda[SV_LAMBDA_W*k+:SV_LAMBDA_W] - 32'd65536 : 32'd0;
      rx_layer = rx_irc ? chol_l_info[CM_INFO_CMAP_LO+4*k+:SV_IDX_W] : k[SV_IDX_W-1:0];
      rx_owner = chol_l_info[CM_INFO_OWNER_LO+5*rx_layer+:5];
      rx_mod[SV_MOD_W*k+:SV_MOD_W] = rx_mods[rx_owner*SV_MOD_W+:SV_MOD_W];
    end
  end

  // SLOT BANKS
  // Each slot holds its head record and one bank per row of L: the entries left of the
  // diagonal and 1/l_kk, at most NL x 64 bits. A row is written whole as it arrives, and
  // every stage registers its own slot select, so no bank read shares a cycle with logic.
  genvar gs;
  genvar gr;
  genvar gk;
  generate
    for (gs = 0; gs < S; gs = gs + 1) begin : g_slot
      wire head_we = rx_head && (rx_slot == gs);
      wire load_we = head_we_q && (head_slot_q == gs);
      reg [CM_INFO_IRC_W-1:0] info_q;
      reg [NL*CM_DEXP_W-1:0] dexp_q;
      reg [NL-1:0] drop_q;
      reg erase_q;
      reg [NL*SV_SHIFT_W-1:0] shift_q;
      reg [NL*SV_KAPPA_W-1:0] kappa_q;
      reg [NL*SV_LAMBDA_W-1:0] lambda_q;
      reg [NL*SV_LAMBDA_W-1:0] omega_q;
      reg [NL*SV_MOD_W-1:0] mod_q;
      reg [NL*SV_IDX_W-1:0] place_q;
      reg [NL-1:0] outside_q;
      reg [NL-1:0] virtual_q;

      always @(posedge clk) begin
        if (load_we) begin
          shift_q  <= rx_shift;
          kappa_q  <= rx_kappa;
          lambda_q <= rx_lambda;
          omega_q  <= rx_omega;
        end
        if (head_we) begin
          info_q   <= chol_l_info;
          dexp_q   <= chol_l_dexp;
          drop_q   <= chol_l_drop;
          erase_q  <= rx_tag[CM_TAG_ERASE];
          mod_q    <= rx_mod;
          place_q  <= rx_place;
          outside_q <= rx_outside;
          virtual_q <= rx_virtual;
        end
      end

      assign slot_info[gs*CM_INFO_IRC_W+:CM_INFO_IRC_W] = info_q;
      assign slot_dexp[gs*NL*CM_DEXP_W+:NL*CM_DEXP_W] = dexp_q;
      assign slot_drop[gs*NL+:NL] = drop_q;
      assign slot_erase[gs] = erase_q;
      assign slot_shift[gs*NL*SV_SHIFT_W+:NL*SV_SHIFT_W] = shift_q;
      assign slot_kappa[gs*NL*SV_KAPPA_W+:NL*SV_KAPPA_W] = kappa_q;
      assign slot_lambda[gs*NL*SV_LAMBDA_W+:NL*SV_LAMBDA_W] = lambda_q;
      assign slot_omega[gs*NL*SV_LAMBDA_W+:NL*SV_LAMBDA_W] = omega_q;
      assign slot_mod[gs*NL*SV_MOD_W+:NL*SV_MOD_W] = mod_q;
      assign slot_place[gs*NL*SV_IDX_W+:NL*SV_IDX_W] = place_q;
      assign slot_outside[gs*NL+:NL] = outside_q;
      assign slot_virtual[gs*NL+:NL] = virtual_q;

      for (gr = 0; gr < NL; gr = gr + 1) begin : g_row
        wire row_we = rx_row_fire && (rx_slot == gs) && (rx_row == gr);
        reg [SV_RINV_W-1:0] rinv_q;

        always @(posedge clk) begin
          if (row_we) rinv_q <= chol_l_data[SV_L_W*gr+SV_L_W/2+:SV_RINV_W];
        end

        assign stage_r[(gr*S+gs)*SV_RINV_W+:SV_RINV_W] = rinv_q;

        if (gr > 0) begin : g_entries
          reg [gr*SV_L_W-1:0] entry_q;

          always @(posedge clk) begin
            if (row_we) entry_q <= chol_l_data[gr*SV_L_W-1:0];
          end

          // Entry (gr, gk) is in column gk, read going forward, and in row gr, read going back.
          for (gk = 0; gk < gr; gk = gk + 1) begin : g_entry
            assign fwd_l[((gk*S+gs)*NL+gr)*SV_L_W+:SV_L_W] = entry_q[gk*SV_L_W+:SV_L_W];
            assign bwd_l[((gr*S+gs)*NL+gk)*SV_L_W+:SV_L_W] = entry_q[gk*SV_L_W+:SV_L_W];
          end
        end

        // Operands that a stage never uses: forward stage gr reads rows below gr, back stage
        // gr the columns left of it.
        for (gk = 0; gk <= gr; gk = gk + 1) begin : g_fwd_unused
          assign fwd_l[((gr*S+gs)*NL+gk)*SV_L_W+:SV_L_W] = {SV_L_W{1'b0}};
        end

        for (gk = gr; gk < NL; gk = gk + 1) begin : g_bwd_unused
          assign bwd_l[((gr*S+gs)*NL+gk)*SV_L_W+:SV_L_W] = {SV_L_W{1'b0}};
        end
      end
    end
  endgenerate

endmodule
