// Estimate path: record slots, both passes over them and the residual path.
module cm_cond_est #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    ctl_tab,
    ctl_abort,
    floor_code,
    dead_thresh,
    est_valid,
    est_ready,
    est_kind,
    est_hdr,
    est_clip,
    est_data,
    hset_busy,
    hset_alloc,
    hset_alloc_idx,
    hset_alloc_erased,
    hwr_en,
    hwr_set,
    hwr_layer,
    hwr_qtr,
    hwr_data,
    set_push,
    set_space,
    set_push_data,
    par_push,
    par_space,
    par_push_data,
    rpt_push,
    rpt_space,
    rpt_push_data
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer J_W = $clog2(4 * NL);
  localparam integer RAW_A_W = 2 + J_W;
  localparam integer EXP_A_W = 2 + ((NL / 2 > 1) ? $clog2(NL / 2) : 1);
  localparam integer SLOTS = CM_COND_SLOTS;
  localparam integer SM_W = CM_COND_SM_W;
  localparam integer C_W = CM_COND_C_W;
  localparam integer NQ_W = CM_COND_NQ_W;
  localparam integer SET_W = NL * CM_DEXP_W + CM_INFO_W;
  localparam integer PE_W = CM_COND_PE_W;
  localparam integer RP_W = CM_COND_RP_W;
  localparam integer IRC_W = NA * 4 + 2 * CM_KP_W + 1 + CM_GM_W + CM_GEXP_W;
  localparam integer RES_A_W = 2 + $clog2(CM_RES_RE_BEATS);
  localparam integer GROUPS = CM_KP_MAX;
  localparam integer SET_IRC_W = SET_W + CM_INFO_IRC_W - CM_INFO_W;
  localparam integer PRES_W = CM_COND_PRES_W;
  localparam integer PE_IRC_W = PE_W + 2 * PRES_W;
  localparam integer RP_IRC_W = RP_W + 64;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [TAB_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [15:0] floor_code;
  input wire [31:0] dead_thresh;

  // ESTIMATE RECORDS
  input wire est_valid;
  output wire est_ready;
  input wire [1:0] est_kind;
  input wire [CM_HDR_W-1:0] est_hdr;
  input wire [63:0] est_clip;
  input wire [DW-1:0] est_data;

  // H~ BUFFER
  input wire [7:0] hset_busy;
  output wire hset_alloc;
  output wire [2:0] hset_alloc_idx;
  output wire hset_alloc_erased;
  output wire hwr_en;
  output wire [2:0] hwr_set;
  output wire [$clog2(LAYERS)-1:0] hwr_layer;
  output wire [1:0] hwr_qtr;
  output wire [DW-1:0] hwr_data;

  // SET, PARAMETER AND FLAG RECORDS
  output wire set_push;
  input wire set_space;
  output wire [SET_IRC_W-1:0] set_push_data;
  output wire par_push;
  input wire par_space;
  output wire [PE_IRC_W-1:0] par_push_data;
  output wire rpt_push;
  input wire rpt_space;
  output wire [RP_IRC_W-1:0] rpt_push_data;

  genvar g;

  // SLOT STATE
  localparam [1:0] SL_FREE = 2'd0;
  localparam [1:0] SL_RX = 2'd1;
  localparam [1:0] SL_FILLED = 2'd2;
  localparam [1:0] SL_P1DONE = 2'd3;

  wire rx_alloc;
  wire [1:0] rx_alloc_slot;
  wire fill_now;
  wire [1:0] fill_now_slot;
  wire fill_late;
  wire [1:0] fill_late_slot;
  wire p1_done;
  wire [1:0] p1_done_slot;
  wire p1_rdone;
  wire [1:0] p1_rdone_slot;
  wire p2_done;
  wire [1:0] p2_done_slot;

  reg [1:0] slot_state_q[0:SLOTS-1];
  wire [SLOTS-1:0] slot_free;
  wire [SLOTS-1:0] slot_filled;
  wire [SLOTS-1:0] slot_p1done;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_state_q[g] <= SL_FREE;
        end else if (clear) begin
          slot_state_q[g] <= SL_FREE;
        end else if ((fill_now && (fill_now_slot == g)) || (fill_late && (fill_late_slot == g))) begin
          // An empty PRB's slot is allocated and filled in the same cycle
          slot_state_q[g] <= SL_FILLED;
        end else if (rx_alloc && (rx_alloc_slot == g)) begin
          slot_state_q[g] <= SL_RX;
        end else if ((p1_done && (p1_done_slot == g)) || (p1_rdone && (p1_rdone_slot == g))) begin
          slot_state_q[g] <= SL_P1DONE;
        end else if (p2_done && (p2_done_slot == g)) begin
          slot_state_q[g] <= SL_FREE;
        end
      end
      assign slot_free[g]   = slot_state_q[g] == SL_FREE;
      assign slot_filled[g] = slot_state_q[g] == SL_FILLED;
      assign slot_p1done[g] = slot_state_q[g] == SL_P1DONE;
    end
  endgenerate

  // RECEIVER
  wire raw_we;
  wire [RAW_A_W-1:0] raw_waddr;
  wire [DW-1:0] raw_wdata;
  wire exp_we;
  wire [EXP_A_W-1:0] exp_waddr;
  wire [DW-1:0] exp_wdata;
  wire [SLOTS*SM_W-1:0] meta_flat;
  wire [SLOTS*NA*16-1:0] factor_flat;
  wire [SLOTS*NA*C_W-1:0] shift_flat;
  wire [SLOTS*NA-1:0] nfloor_flat;
  wire res_we;
  wire [RES_A_W-1:0] res_waddr;
  wire [DW-1:0] res_wdata;
  wire [SLOTS*IRC_W-1:0] irc_flat;
  wire [SLOTS-1:0] res_in;

  cm_cond_rx #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .ctl_tab       (ctl_tab),
      .ctl_abort     (ctl_abort),
      .floor_code    (floor_code),
      .fet_est_valid (est_valid),
      .fet_est_ready (est_ready),
      .fet_est_kind  (est_kind),
      .fet_est_hdr   (est_hdr),
      .fet_est_clip  (est_clip),
      .fet_est_data  (est_data),
      .slot_free     (slot_free),
      .alloc         (rx_alloc),
      .alloc_slot    (rx_alloc_slot),
      .fill_now      (fill_now),
      .fill_now_slot (fill_now_slot),
      .fill_late     (fill_late),
      .fill_late_slot(fill_late_slot),
      .raw_we        (raw_we),
      .raw_addr      (raw_waddr),
      .raw_wdata     (raw_wdata),
      .exp_we        (exp_we),
      .exp_addr      (exp_waddr),
      .exp_wdata     (exp_wdata),
      .res_we        (res_we),
      .res_addr      (res_waddr),
      .res_wdata     (res_wdata),
      .meta_flat     (meta_flat),
      .irc_flat      (irc_flat),
      .res_in        (res_in),
      .factor_flat   (factor_flat),
      .shift_flat    (shift_flat),
      .nfloor_flat   (nfloor_flat)
  );

  // RECORD STORE
  // Both passes read the store at once on different slots, so it is kept twice.
  wire p1_raw_re;
  wire [RAW_A_W-1:0] p1_raw_addr;
  wire [DW-1:0] p1_raw_rdata;
  wire p1_exp_re;
  wire [EXP_A_W-1:0] p1_exp_addr;
  wire [DW-1:0] p1_exp_rdata;
  wire p2_raw_re;
  wire [RAW_A_W-1:0] p2_raw_addr;
  wire [DW-1:0] p2_raw_rdata;
  wire p2_exp_re;
  wire [EXP_A_W-1:0] p2_exp_addr;
  wire [DW-1:0] p2_exp_rdata;

  cm_ram_2p #(
      .WIDTH (DW),
      .DEPTH (SLOTS << J_W),
      .ADDR_W(RAW_A_W)
  ) u_raw_p1 (
      .clk  (clk),
      .we   (raw_we),
      .waddr(raw_waddr),
      .wdata(raw_wdata),
      .re   (p1_raw_re),
      .raddr(p1_raw_addr),
      .rdata(p1_raw_rdata)
  );

  cm_ram_2p #(
      .WIDTH (DW),
      .DEPTH (SLOTS << J_W),
      .ADDR_W(RAW_A_W)
  ) u_raw_p2 (
      .clk  (clk),
      .we   (raw_we),
      .waddr(raw_waddr),
      .wdata(raw_wdata),
      .re   (p2_raw_re),
      .raddr(p2_raw_addr),
      .rdata(p2_raw_rdata)
  );

  cm_ram_2p #(
      .WIDTH (DW),
      .DEPTH (SLOTS << (EXP_A_W - 2)),
      .ADDR_W(EXP_A_W)
  ) u_exp_p1 (
      .clk  (clk),
      .we   (exp_we),
      .waddr(exp_waddr),
      .wdata(exp_wdata),
      .re   (p1_exp_re),
      .raddr(p1_exp_addr),
      .rdata(p1_exp_rdata)
  );

  cm_ram_2p #(
      .WIDTH (DW),
      .DEPTH (SLOTS << (EXP_A_W - 2)),
      .ADDR_W(EXP_A_W)
  ) u_exp_p2 (
      .clk  (clk),
      .we   (exp_we),
      .waddr(exp_waddr),
      .wdata(exp_wdata),
      .re   (p2_exp_re),
      .raddr(p2_exp_addr),
      .rdata(p2_exp_rdata)
  );

  // RESIDUAL STORE
  // Only the first pass reads the residual beats, so a single copy is kept
  wire rraw_re;
  wire [RES_A_W-1:0] rraw_addr;
  wire [DW-1:0] rraw_rdata;

  cm_ram_2p #(
      .WIDTH (DW),
      .DEPTH (SLOTS * CM_RES_RE_BEATS),
      .ADDR_W(RES_A_W)
  ) u_res_raw (
      .clk  (clk),
      .we   (res_we),
      .waddr(res_waddr),
      .wdata(res_wdata),
      .re   (rraw_re),
      .raddr(rraw_addr),
      .rdata(rraw_rdata)
  );

  // RESIDUAL PATH
  wire [NA*16-1:0] p1_factor;
  wire [NA*C_W-1:0] p1_shift;
  wire acc_start;
  wire acc_buf;
  wire [CM_KP_W-1:0] acc_kv;
  wire [CM_GM_W-1:0] acc_gm;
  wire [CM_GEXP_W-1:0] acc_gexp;
  wire [NA*4-1:0] acc_exp;
  wire [NA-1:0] acc_live;
  wire acc_valid;
  wire [DW-1:0] acc_data;
  wire [GROUPS*8-1:0] acc_vexp_flat;
  wire acc_vlive;
  wire pow_valid;
  wire [PRES_W-1:0] pow_pres;
  wire [31:0] pow_pa;
  wire vc_buf;
  wire [CM_GM_W-1:0] vc_gm;
  wire [CM_GEXP_W-1:0] vc_gexp;
  wire [NA*16-1:0] vc_factor;
  wire [NA*C_W-1:0] vc_shift;
  wire [NA*4-1:0] vc_exp;
  wire [NA-1:0] vc_live;
  wire vc_valid;
  wire [3:0] vc_group;
  wire [1:0] vc_qtr;
  wire [7:0] vc_dexp;
  wire [DW-1:0] vc_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire acc_done;  // the first pass waits for the residual power instead
  wire vc_out_valid;  // the second pass counts its own latency
  wire [3:0] vc_out_group;
  wire [1:0] vc_out_qtr;
  /* verilator lint_on UNUSEDSIGNAL */

  cm_cond_res #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .acc_start    (acc_start),
      .acc_buf      (acc_buf),
      .acc_kv       (acc_kv),
      .acc_gm       (acc_gm),
      .acc_gexp     (acc_gexp),
      .acc_factor   (p1_factor),
      .acc_shift    (p1_shift),
      .acc_exp      (acc_exp),
      .acc_live     (acc_live),
      .acc_valid    (acc_valid),
      .acc_data     (acc_data),
      .acc_done     (acc_done),
      .acc_vexp_flat(acc_vexp_flat),
      .acc_vlive    (acc_vlive),
      .pow_valid    (pow_valid),
      .pow_pres     (pow_pres),
      .pow_pa       (pow_pa),
      .vc_buf       (vc_buf),
      .vc_gm        (vc_gm),
      .vc_gexp      (vc_gexp),
      .vc_factor    (vc_factor),
      .vc_shift     (vc_shift),
      .vc_exp       (vc_exp),
      .vc_live      (vc_live),
      .vc_valid     (vc_valid),
      .vc_group     (vc_group),
      .vc_qtr       (vc_qtr),
      .vc_dexp      (vc_dexp),
      .vc_out_valid (vc_out_valid),
      .vc_out_group (vc_out_group),
      .vc_out_qtr   (vc_out_qtr),
      .vc_out_data  (vc_out_data)
  );

  // FIRST PASS
  wire [SLOTS*NL*8-1:0] res_dexp_flat;
  wire [SLOTS*NA-1:0] res_live_flat;
  wire [SLOTS*NA-1:0] res_dead_flat;
  wire [SLOTS*NL*NQ_W-1:0] res_nq_flat;
  wire [SLOTS*GROUPS*8-1:0] res_vexp_flat;
  wire [SLOTS-1:0] res_vlive;
  wire [SLOTS*PRES_W-1:0] res_pres_flat;
  wire [SLOTS*32-1:0] res_pa_flat;
  wire [SLOTS-1:0] res_copy;

  cm_cond_p1 #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_p1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .slot_filled  (slot_filled),
      .done         (p1_done),
      .done_slot    (p1_done_slot),
      .rdone        (p1_rdone),
      .rdone_slot   (p1_rdone_slot),
      .meta_flat    (meta_flat),
      .factor_flat  (factor_flat),
      .shift_flat   (shift_flat),
      .dead_thresh  (dead_thresh),
      .raw_re       (p1_raw_re),
      .raw_addr     (p1_raw_addr),
      .raw_rdata    (p1_raw_rdata),
      .exp_re       (p1_exp_re),
      .exp_addr     (p1_exp_addr),
      .exp_rdata    (p1_exp_rdata),
      .res_dexp_flat(res_dexp_flat),
      .res_live_flat(res_live_flat),
      .res_dead_flat(res_dead_flat),
      .res_nq_flat  (res_nq_flat),
      .irc_flat     (irc_flat),
      .res_in       (res_in),
      .p2_done      (p2_done),
      .p2_done_slot (p2_done_slot),
      .rraw_re      (rraw_re),
      .rraw_addr    (rraw_addr),
      .rraw_rdata   (rraw_rdata),
      .acc_start    (acc_start),
      .acc_buf      (acc_buf),
      .acc_kv       (acc_kv),
      .acc_gm       (acc_gm),
      .acc_gexp     (acc_gexp),
      .acc_factor   (p1_factor),
      .acc_shift    (p1_shift),
      .acc_exp      (acc_exp),
      .acc_live     (acc_live),
      .acc_valid    (acc_valid),
      .acc_data     (acc_data),
      .acc_vexp_flat(acc_vexp_flat),
      .acc_vlive    (acc_vlive),
      .pow_valid    (pow_valid),
      .pow_pres     (pow_pres),
      .pow_pa       (pow_pa),
      .res_vexp_flat(res_vexp_flat),
      .res_vlive    (res_vlive),
      .res_pres_flat(res_pres_flat),
      .res_pa_flat  (res_pa_flat),
      .res_copy     (res_copy)
  );

  // SECOND PASS
  cm_cond_p2 #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_p2 (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .slot_ready       (slot_p1done),
      .done             (p2_done),
      .done_slot        (p2_done_slot),
      .meta_flat        (meta_flat),
      .factor_flat      (factor_flat),
      .shift_flat       (shift_flat),
      .nfloor_flat      (nfloor_flat),
      .res_dexp_flat    (res_dexp_flat),
      .res_live_flat    (res_live_flat),
      .res_dead_flat    (res_dead_flat),
      .res_nq_flat      (res_nq_flat),
      .raw_re           (p2_raw_re),
      .raw_addr         (p2_raw_addr),
      .raw_rdata        (p2_raw_rdata),
      .exp_re           (p2_exp_re),
      .exp_addr         (p2_exp_addr),
      .exp_rdata        (p2_exp_rdata),
      .hset_busy        (hset_busy),
      .hset_alloc       (hset_alloc),
      .hset_alloc_idx   (hset_alloc_idx),
      .hset_alloc_erased(hset_alloc_erased),
      .hwr_en           (hwr_en),
      .hwr_set          (hwr_set),
      .hwr_layer        (hwr_layer),
      .hwr_qtr          (hwr_qtr),
      .hwr_data         (hwr_data),
      .set_valid        (set_push),
      .set_ready        (set_space),
      .set_data         (set_push_data),
      .par_valid        (par_push),
      .par_ready        (par_space),
      .par_data         (par_push_data),
      .rpt_valid        (rpt_push),
      .rpt_ready        (rpt_space),
      .rpt_data         (rpt_push_data),
      .irc_flat         (irc_flat),
      .res_vexp_flat    (res_vexp_flat),
      .res_vlive        (res_vlive),
      .res_pres_flat    (res_pres_flat),
      .res_pa_flat      (res_pa_flat),
      .res_copy         (res_copy),
      .vc_buf           (vc_buf),
      .vc_gm            (vc_gm),
      .vc_gexp          (vc_gexp),
      .vc_factor        (vc_factor),
      .vc_shift         (vc_shift),
      .vc_exp           (vc_exp),
      .vc_live          (vc_live),
      .vc_valid         (vc_valid),
      .vc_group         (vc_group),
      .vc_qtr           (vc_qtr),
      .vc_dexp          (vc_dexp),
      .vc_out_data      (vc_out_data)
  );

endmodule
