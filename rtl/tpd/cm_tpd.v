// DFT-s-OFDM deprecoder: symbol store, thirteen lockstep radix lanes and chunk readout.
module cm_tpd #(
    parameter integer LAYERS = 16,
    parameter integer PRBS   = 273,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    tpd_bank_busy,
    comb_t_valid,
    comb_t_ready,
    comb_t_kind,
    comb_t_hdr,
    comb_t_sym,
    comb_t_lvalid,
    comb_t_data,
    comb_t_mu,
    comb_t_var,
    comb_t_flags,
    tpd_x_valid,
    tpd_x_ready,
    tpd_x_kind,
    tpd_x_chk,
    tpd_x_data
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  output wire [1:0] tpd_bank_busy;
  input wire comb_t_valid;
  output wire comb_t_ready;
  input wire [1:0] comb_t_kind;
  input wire [CM_HDR_W-1:0] comb_t_hdr;
  input wire [CM_SYM_W-1:0] comb_t_sym;
  input wire [LAYERS-1:0] comb_t_lvalid;
  input wire [LAYERS*32-1:0] comb_t_data;
  input wire [LAYERS*CM_MU_W-1:0] comb_t_mu;
  input wire [LAYERS*CM_VAR_W-1:0] comb_t_var;
  input wire [7:0] comb_t_flags;
  output wire tpd_x_valid;
  input wire tpd_x_ready;
  output wire [1:0] tpd_x_kind;
  output wire [CM_CHK_W-1:0] tpd_x_chk;
  output wire [CM_TP_LANES*32-1:0] tpd_x_data;

  localparam integer NJ = CM_TPD_LANES;
  localparam integer ZW = CM_TPD_Z_W;
  localparam integer TW = CM_TPD_TW_W;
  localparam integer NB = CM_TPD_BANKS;
  localparam integer BW = CM_TPD_BANK_W;
  localparam integer NALLOC = ALLOCS;

  // STORE SIZE
  // Validation admits transform-precoded allocations up to its store capacity in PRBs. Each
  // is one layer wide and no two share a layer on a PRB, so a build with fewer layers,
  // PRBs or allocations never stores more than their products.
  localparam integer LAYER_PRBS = LAYERS * PRBS;
  localparam integer ALLOC_PRBS = ALLOCS * PRBS;
  localparam integer SMALLER_PRBS = (LAYER_PRBS < ALLOC_PRBS) ? LAYER_PRBS : ALLOC_PRBS;
  localparam integer STORE_PRBS = (SMALLER_PRBS < CM_CTL_TP_STORE_PRBS) ? SMALLER_PRBS :
      CM_CTL_TP_STORE_PRBS;
  // Banks are whole 128-row register files: fewer rows would put a small build's store in
  // flops, which costs far more cells than the macros.
  localparam integer FILE_ROWS = 128;
  localparam integer USED_ROWS = (12 * STORE_PRBS + NB - 1) / NB;
  localparam integer ROWS = FILE_ROWS * ((USED_ROWS + FILE_ROWS - 1) / FILE_ROWS);

  // INPUT
  wire engine_held;
  wire [1:0] store_busy;
  wire re_valid;
  wire re_ready;
  wire re_tab;
  wire [CM_TPD_J_W-1:0] re_lane;
  wire [CM_TPD_ADDR_W-1:0] re_addr;
  wire [CM_PRB_W-1:0] re_nprb;
  wire [CM_TPD_ADDR_W-1:0] re_off;
  wire [2*ZW-1:0] re_data;
  wire done_valid;
  wire [CM_ALLOC_IDX_W-1:0] done_alloc;
  wire owner_bank;
  wire [1:0] engine_busy;
  wire [NALLOC*2*CM_TPD_SM_W-1:0] sum_mu;
  wire [NALLOC*2*CM_TPD_SQ_W-1:0] sum_sq;
  wire [NALLOC*NJ-1:0] sym_burst;
  wire [NALLOC*NJ-1:0] sym_erased;

  cm_tpd_in #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_in (
      .clk          (clk),
      .rst_in_n     (rst_n),
      .ctl_clear    (ctl_clear),
      .ctl_tab      (ctl_tab),
      .ctl_abort    (ctl_abort),
      .comb_t_valid (comb_t_valid),
      .comb_t_ready (comb_t_ready),
      .comb_t_kind  (comb_t_kind),
      .comb_t_hdr   (comb_t_hdr),
      .comb_t_sym   (comb_t_sym),
      .comb_t_lvalid(comb_t_lvalid),
      .comb_t_data  (comb_t_data),
      .comb_t_mu    (comb_t_mu),
      .comb_t_var   (comb_t_var),
      .comb_t_flags (comb_t_flags),
      .engine_held  (engine_held),
      .store_busy   (store_busy),
      .re_valid     (re_valid),
      .re_ready     (re_ready),
      .re_tab       (re_tab),
      .re_lane      (re_lane),
      .re_addr      (re_addr),
      .re_nprb      (re_nprb),
      .re_off       (re_off),
      .re_data      (re_data),
      .done_valid   (done_valid),
      .done_alloc   (done_alloc),
      .owner_bank   (owner_bank),
      .engine_busy  (engine_busy),
      .tpd_bank_busy(tpd_bank_busy),
      .sum_mu       (sum_mu),
      .sum_sq       (sum_sq),
      .sym_burst    (sym_burst),
      .sym_erased   (sym_erased)
  );

  // STORE WRITES
  wire in_req;
  wire [NJ-1:0] in_we;
  wire [BW-1:0] in_bank;
  wire [CM_TPD_ROW_W-1:0] in_row;
  wire [2*ZW-1:0] in_data;
  wire [NB-1:0] wr_en_next;
  wire store_fence;
  wire store_fenced;

  cm_tpd_addr #(
      .PRBS(PRBS)
  ) u_addr (
      .clk       (clk),
      .rst_in_n  (rst_n),
      .ctl_clear (ctl_clear),
      .re_valid  (re_valid),
      .re_ready  (re_ready),
      .re_tab    (re_tab),
      .re_lane   (re_lane),
      .re_addr   (re_addr),
      .re_nprb   (re_nprb),
      .re_off    (re_off),
      .re_data   (re_data),
      .fence     (store_fence),
      .fenced    (store_fenced),
      .in_req    (in_req),
      .in_we     (in_we),
      .in_bank   (in_bank),
      .in_row    (in_row),
      .in_data   (in_data),
      .wr_en_next(wr_en_next),
      .busy      (store_busy)
  );

  // SEQUENCER
  wire [1:0] radix;
  wire [1:0] shift;
  wire [NB-1:0] rd_en;
  wire [NB*CM_TPD_ROW_W-1:0] rd_row;
  wire [CM_TPD_LEGS*BW-1:0] leg_bank;
  wire [CM_TPD_TWIDDLES*2*TW-1:0] tw;
  wire [NB-1:0] wr_en;
  wire [NB*CM_TPD_ROW_W-1:0] wr_row;
  wire [NB*3-1:0] wr_leg;
  wire ro_valid;
  wire ro_head;
  wire ro_half;
  wire [CM_TPD_J_W-1:0] ro_lane;
  wire ro_swap;
  wire [3:0] ro_rot;
  wire [16:0] ro_f;
  wire [3:0] ro_e;
  wire [CM_CHK_W-1:0] ro_chk;
  wire out_room;
  wire out_idle;

  cm_tpd_seq #(
      .PRBS  (PRBS),
      .ALLOCS(ALLOCS)
  ) u_seq (
      .clk         (clk),
      .rst_in_n    (rst_n),
      .ctl_clear   (ctl_clear),
      .ctl_tab     (ctl_tab),
      .ctl_abort   (ctl_abort),
      .done_valid  (done_valid),
      .done_alloc  (done_alloc),
      .owner_bank  (owner_bank),
      .sum_mu      (sum_mu),
      .sum_sq      (sum_sq),
      .sym_burst   (sym_burst),
      .sym_erased  (sym_erased),
      .engine_held (engine_held),
      .engine_busy (engine_busy),
      .store_fence (store_fence),
      .store_fenced(store_fenced),
      .in_req      (in_req),
      .in_bank     (in_bank),
      .radix       (radix),
      .shift       (shift),
      .rd_en       (rd_en),
      .rd_row      (rd_row),
      .leg_bank    (leg_bank),
      .tw          (tw),
      .wr_en       (wr_en),
      .wr_en_next  (wr_en_next),
      .wr_row      (wr_row),
      .wr_leg      (wr_leg),
      .ro_valid    (ro_valid),
      .ro_head     (ro_head),
      .ro_half     (ro_half),
      .ro_lane     (ro_lane),
      .ro_swap     (ro_swap),
      .ro_rot      (ro_rot),
      .ro_f        (ro_f),
      .ro_e        (ro_e),
      .ro_chk      (ro_chk),
      .out_room    (out_room),
      .out_idle    (out_idle)
  );

  // LANES
  wire [NJ*NB*2*ZW-1:0] lane_data;

  genvar j;
  generate
    for (j = 0; j < NJ; j = j + 1) begin : g_lane
      cm_tpd_lane #(
          .ROWS(ROWS)
      ) u_lane (
          .clk     (clk),
          .rst_in_n(rst_n),
          .radix   (radix),
          .shift   (shift),
          .rd_en   (rd_en),
          .rd_row  (rd_row),
          .rd_data (lane_data[j*NB*2*ZW+:NB*2*ZW]),
          .leg_bank(leg_bank),
          .tw      (tw),
          .wr_en   (wr_en),
          .wr_row  (wr_row),
          .wr_leg  (wr_leg),
          .in_we   (in_we[j]),
          .in_bank (in_bank),
          .in_row  (in_row),
          .in_data (in_data)
      );
    end
  endgenerate

  // OUTPUT
  cm_tpd_out u_out (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .ctl_clear  (ctl_clear),
      .ro_valid   (ro_valid),
      .ro_head    (ro_head),
      .ro_half    (ro_half),
      .ro_lane    (ro_lane),
      .ro_swap    (ro_swap),
      .ro_rot     (ro_rot),
      .ro_f       (ro_f),
      .ro_e       (ro_e),
      .ro_chk     (ro_chk),
      .lane_data  (lane_data),
      .out_room   (out_room),
      .out_idle   (out_idle),
      .tpd_x_valid(tpd_x_valid),
      .tpd_x_ready(tpd_x_ready),
      .tpd_x_kind (tpd_x_kind),
      .tpd_x_chk  (tpd_x_chk),
      .tpd_x_data (tpd_x_data)
  );

endmodule
