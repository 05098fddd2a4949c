// Conditioning: masks, noise whitening, exponent alignment and column equilibration.
module cm_cond #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    ctl_cfg_dead_thresh,
    ctl_cfg_noise_floor,
    fet_smp_valid,
    fet_smp_ready,
    fet_smp_kind,
    fet_smp_hdr,
    fet_smp_data,
    fet_est_valid,
    fet_est_ready,
    fet_est_kind,
    fet_est_hdr,
    fet_est_clip,
    fet_est_data,
    cond_smp_valid,
    cond_smp_ready,
    cond_smp_kind,
    cond_smp_hdr,
    cond_smp_sexp,
    cond_smp_epow,
    cond_smp_data,
    cond_hset_valid,
    cond_hset_ready,
    cond_hset_info,
    cond_hset_dexp,
    gram_hrd_en,
    gram_hrd_set,
    gram_hrd_ant,
    cond_hrd_data,
    sol_hrd_en,
    sol_hrd_set,
    sol_hrd_ant,
    cond_hrd2_data,
    sol_hset_free,
    sol_hset_free_idx,
    cond_rpt_valid,
    cond_rpt_ready,
    cond_rpt_hdr,
    cond_rpt_clip,
    cond_rpt_dead,
    cond_rpt_nfloor,
    cond_rpt_pa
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
  localparam integer ANT_W = $clog2(ANTENNAS);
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
  localparam integer PF_DEPTH = CM_COND_PFIFO_DEPTH;
  localparam integer PF_CNT_W = $clog2(PF_DEPTH + 1);
  localparam integer IRC_W = NA * 4 + 2 * CM_KP_W + 1 + CM_GM_W + CM_GEXP_W;
  localparam integer RES_A_W = 2 + $clog2(CM_RES_RE_BEATS);
  localparam integer GROUPS = CM_KP_MAX;
  localparam integer SET_IRC_W = SET_W + CM_INFO_IRC_W - CM_INFO_W;
  localparam integer PE_IRC_W = PE_W + 64;
  localparam integer RP_IRC_W = RP_W + 64;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [TAB_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [31:0] ctl_cfg_dead_thresh;
  input wire [15:0] ctl_cfg_noise_floor;

  // FROM FETCH
  input wire fet_smp_valid;
  output wire fet_smp_ready;
  input wire [1:0] fet_smp_kind;
  input wire [CM_HDR_W-1:0] fet_smp_hdr;
  input wire [DW-1:0] fet_smp_data;
  input wire fet_est_valid;
  output wire fet_est_ready;
  input wire [1:0] fet_est_kind;
  input wire [CM_HDR_W-1:0] fet_est_hdr;
  input wire [63:0] fet_est_clip;
  input wire [DW-1:0] fet_est_data;

  // SAMPLES TO THE COMBINER
  output wire cond_smp_valid;
  input wire cond_smp_ready;
  output wire [1:0] cond_smp_kind;
  output wire [CM_HDR_W-1:0] cond_smp_hdr;
  output wire [CM_SEXP_W-1:0] cond_smp_sexp;
  output wire [CM_POW_W-1:0] cond_smp_epow;
  output wire [DW-1:0] cond_smp_data;

  // H~ SETS
  output wire cond_hset_valid;
  input wire cond_hset_ready;
  output wire [CM_INFO_IRC_W-1:0] cond_hset_info;
  output wire [NL*CM_DEXP_W-1:0] cond_hset_dexp;
  input wire gram_hrd_en;
  input wire [2:0] gram_hrd_set;
  input wire [ANT_W-1:0] gram_hrd_ant;
  output wire [NL*32-1:0] cond_hrd_data;
  input wire sol_hrd_en;
  input wire [2:0] sol_hrd_set;
  input wire [ANT_W-1:0] sol_hrd_ant;
  output wire [NL*32-1:0] cond_hrd2_data;
  input wire sol_hset_free;
  input wire [2:0] sol_hset_free_idx;

  // ANTENNA FLAGS PER PRB
  output wire cond_rpt_valid;
  input wire cond_rpt_ready;
  output wire [CM_HDR_W-1:0] cond_rpt_hdr;
  output wire [63:0] cond_rpt_clip;
  output wire [63:0] cond_rpt_dead;
  output wire [63:0] cond_rpt_nfloor;
  output wire [63:0] cond_rpt_pa;  // residual power of updates 1 and 0

  genvar g;

  // No stream is taken while the unit is in reset
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  wire est_valid = fet_est_valid && run_q;
  wire est_ready;
  wire smp_valid = fet_smp_valid && run_q;
  wire smp_ready;

  assign fet_est_ready = est_ready && run_q;
  assign fet_smp_ready = smp_ready && run_q;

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
        end else if (ctl_clear) begin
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
      .clear         (ctl_clear),
      .ctl_tab       (ctl_tab),
      .ctl_abort     (ctl_abort),
      .floor_code    (ctl_cfg_noise_floor),
      .fet_est_valid (est_valid),
      .fet_est_ready (est_ready),
      .fet_est_kind  (fet_est_kind),
      .fet_est_hdr   (fet_est_hdr),
      .fet_est_clip  (fet_est_clip),
      .fet_est_data  (fet_est_data),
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
  wire [31:0] pow_pres;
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
      .clear        (ctl_clear),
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
  wire [SLOTS*32-1:0] res_pres_flat;
  wire [SLOTS*32-1:0] res_pa_flat;
  wire [SLOTS-1:0] res_copy;

  cm_cond_p1 #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_p1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_clear),
      .slot_filled  (slot_filled),
      .done         (p1_done),
      .done_slot    (p1_done_slot),
      .rdone        (p1_rdone),
      .rdone_slot   (p1_rdone_slot),
      .meta_flat    (meta_flat),
      .factor_flat  (factor_flat),
      .shift_flat   (shift_flat),
      .dead_thresh  (ctl_cfg_dead_thresh),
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
  wire [7:0] hset_busy;
  wire hset_alloc;
  wire [2:0] hset_alloc_idx;
  wire hset_alloc_erased;
  wire hwr_en;
  wire [2:0] hwr_set;
  wire [$clog2(LAYERS)-1:0] hwr_layer;
  wire [1:0] hwr_qtr;
  wire [DW-1:0] hwr_data;
  wire set_push;
  wire set_space;
  wire [SET_IRC_W-1:0] set_push_data;
  wire par_push;
  wire par_space;
  wire [PE_IRC_W-1:0] par_push_data;
  wire rpt_push;
  wire rpt_space;
  wire [RP_IRC_W-1:0] rpt_push_data;

  cm_cond_p2 #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_p2 (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (ctl_clear),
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

  // H~ BUFFER
  cm_cond_hbuf #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_hbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_clear),
      .alloc       (hset_alloc),
      .alloc_idx   (hset_alloc_idx),
      .alloc_erased(hset_alloc_erased),
      .free        (sol_hset_free),
      .free_idx    (sol_hset_free_idx),
      .busy        (hset_busy),
      .wr_en       (hwr_en),
      .wr_set      (hwr_set),
      .wr_layer    (hwr_layer),
      .wr_qtr      (hwr_qtr),
      .wr_data     (hwr_data),
      .rd1_en      (gram_hrd_en),
      .rd1_set     (gram_hrd_set),
      .rd1_ant     (gram_hrd_ant),
      .rd1_data    (cond_hrd_data),
      .rd2_en      (sol_hrd_en),
      .rd2_set     (sol_hrd_set),
      .rd2_ant     (sol_hrd_ant),
      .rd2_data    (cond_hrd2_data)
  );

  // SET RECORDS TO THE GRAM ARRAY
  wire [SET_IRC_W-1:0] set_out;
  wire [RP_IRC_W-1:0] rpt_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] set_count;  // for the checker
  wire [1:0] rpt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cm_fifo #(
      .WIDTH(SET_IRC_W),
      .DEPTH(2)
  ) u_set_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (set_push),
      .in_ready (set_space),
      .in_data  (set_push_data),
      .out_valid(cond_hset_valid),
      .out_ready(cond_hset_ready),
      .out_data (set_out),
      .count    (set_count)
  );

  assign cond_hset_info = {set_out[SET_W+:CM_INFO_IRC_W-CM_INFO_W], set_out[0+:CM_INFO_W]};
  assign cond_hset_dexp = set_out[CM_INFO_W+:NL*CM_DEXP_W];

  // PRB PARAMETER SETS
  wire par_valid;
  wire par_pop;
  wire [PF_CNT_W-1:0] par_count;
  wire [PE_IRC_W-1:0] par_data;

  cm_cond_pfifo #(
      .WIDTH(PE_IRC_W),
      .DEPTH(PF_DEPTH)
  ) u_par_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (par_push),
      .in_ready (par_space),
      .in_data  (par_push_data),
      .out_valid(par_valid),
      .out_ready(par_pop),
      .out_data (par_data),
      .count    (par_count)
  );

  // ANTENNA FLAG REPORTS

  cm_fifo #(
      .WIDTH(RP_IRC_W),
      .DEPTH(2)
  ) u_rpt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (rpt_push),
      .in_ready (rpt_space),
      .in_data  (rpt_push_data),
      .out_valid(cond_rpt_valid),
      .out_ready(cond_rpt_ready),
      .out_data (rpt_out),
      .count    (rpt_count)
  );

  assign cond_rpt_hdr    = rpt_out[0+:CM_HDR_W];
  assign cond_rpt_clip   = rpt_out[CM_COND_RP_CLIP+:64];
  assign cond_rpt_dead   = rpt_out[CM_COND_RP_DEAD+:64];
  assign cond_rpt_nfloor = rpt_out[CM_COND_RP_NFLOOR+:64];
  assign cond_rpt_pa     = rpt_out[RP_W+:64];

  // SAMPLE PATH
  cm_cond_smp #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_smp (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_clear),
      .ctl_tab       (ctl_tab),
      .fet_smp_valid (smp_valid),
      .fet_smp_ready (smp_ready),
      .fet_smp_kind  (fet_smp_kind),
      .fet_smp_hdr   (fet_smp_hdr),
      .fet_smp_data  (fet_smp_data),
      .par_valid     (par_valid),
      .par_pop       (par_pop),
      .par_count     (par_count),
      .par_data      (par_data),
      .cond_smp_valid(cond_smp_valid),
      .cond_smp_ready(cond_smp_ready),
      .cond_smp_kind (cond_smp_kind),
      .cond_smp_hdr  (cond_smp_hdr),
      .cond_smp_sexp (cond_smp_sexp),
      .cond_smp_epow (cond_smp_epow),
      .cond_smp_data (cond_smp_data)
  );

endmodule
