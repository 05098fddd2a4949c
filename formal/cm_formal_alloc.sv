module cm_formal_alloc (
    clk,
    rst_n,
    ctl_clear,
    start,
    start_rec,
    start_nalloc,
    nupd,
    usym_sum,
    live,
    capture,
    llr_quiet,
    landed,
    ev_chunk_valid,
    ev_chunk_ctx,
    ev_chunk_alloc,
    ev_chunk_j,
    cnt_chunk_valid,
    cnt_tp_valid,
    cnt_ctx,
    cnt_alloc,
    cnt_j,
    cnt_erase,
    cnt_flags,
    cnt_sat,
    cnt_zero,
    ev_tph_valid,
    ev_tph_ctx,
    ev_tph_alloc,
    ev_tph_j,
    ev_tps_valid,
    ev_tps_ctx,
    ev_tps_alloc,
    ev_tps_j,
    ev_tps_sat,
    ev_tps_zero,
    ev_tps_dist,
    resp_err,
    resp_alloc,
    ev_zfa_valid,
    ev_zfa_ctx,
    ev_zfa_alloc,
    ev_zfa_layer,
    ev_zfd_valid,
    ev_zfd_ctx,
    ev_zfd_alloc,
    ev_rpd_valid,
    ev_rpd_ctx,
    ev_rpd_alloc,
    sol_hit,
    sol_upd,
    sol_lmask,
    sol_owner,
    cond_hit
);

  localparam integer LAYERS = 4;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire start;
  input wire [CM_AR_W-1:0] start_rec;
  input wire [4:0] start_nalloc;
  input wire [1:0] nupd;
  input wire [4:0] usym_sum;
  input wire live;
  input wire capture;
  input wire llr_quiet;
  input wire [WR_LAND_W-1:0] landed;
  input wire ev_chunk_valid;
  input wire [WR_CTX_W-1:0] ev_chunk_ctx;
  input wire [4:0] ev_chunk_alloc;
  input wire [3:0] ev_chunk_j;
  input wire cnt_chunk_valid;
  input wire cnt_tp_valid;
  input wire [WR_CTX_W-1:0] cnt_ctx;
  input wire [4:0] cnt_alloc;
  input wire [3:0] cnt_j;
  input wire cnt_erase;
  input wire [7:0] cnt_flags;
  input wire [31:0] cnt_sat;
  input wire [31:0] cnt_zero;
  input wire ev_tph_valid;
  input wire [WR_CTX_W-1:0] ev_tph_ctx;
  input wire [4:0] ev_tph_alloc;
  input wire [3:0] ev_tph_j;
  input wire ev_tps_valid;
  input wire [WR_CTX_W-1:0] ev_tps_ctx;
  input wire [4:0] ev_tps_alloc;
  input wire [3:0] ev_tps_j;
  input wire [15:0] ev_tps_sat;
  input wire [15:0] ev_tps_zero;
  input wire ev_tps_dist;
  input wire resp_err;
  input wire [4:0] resp_alloc;
  input wire ev_zfa_valid;
  input wire [WR_CTX_W-1:0] ev_zfa_ctx;
  input wire [4:0] ev_zfa_alloc;
  input wire [WR_CNT_W-1:0] ev_zfa_layer;
  input wire ev_zfd_valid;
  input wire [WR_CTX_W-1:0] ev_zfd_ctx;
  input wire [4:0] ev_zfd_alloc;
  input wire ev_rpd_valid;
  input wire [WR_CTX_W-1:0] ev_rpd_ctx;
  input wire [4:0] ev_rpd_alloc;
  input wire sol_hit;
  input wire sol_upd;
  input wire [15:0] sol_lmask;
  input wire [79:0] sol_owner;
  input wire cond_hit;

  reg aborted;  // the context's abort capture
  reg [4:0] nalloc;  // the slot's allocation count, from its start

  // UNIT UNDER PROOF
  wire [CM_AR_W-1:0] ar;
  wire [8:0] ndone;
  wire [3:0] jdone;
  wire [12:0] tpmask;
  wire zf_pend;
  wire rpt_done;
  wire rpt_ready;
  wire [WR_ACC_W-1:0] acc;
  wire is_zfill;
  wire is_bad;
  wire sol_use;
  wire cond_use;

  cm_wr_alloc #(
      .CTX  (1),
      .INDEX(5)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .start          (start),
      .start_rec      (start_rec),
      .start_nalloc   (start_nalloc),
      .nalloc         (nalloc),
      .nupd           (nupd),
      .usym_sum       (usym_sum),
      .live           (live),
      .aborted        (aborted),
      .capture        (capture),
      .llr_quiet      (llr_quiet),
      .landed         (landed),
      .ev_chunk_valid (ev_chunk_valid),
      .ev_chunk_ctx   (ev_chunk_ctx),
      .ev_chunk_alloc (ev_chunk_alloc),
      .ev_chunk_j     (ev_chunk_j),
      .cnt_chunk_valid(cnt_chunk_valid),
      .cnt_tp_valid   (cnt_tp_valid),
      .cnt_ctx        (cnt_ctx),
      .cnt_alloc      (cnt_alloc),
      .cnt_j          (cnt_j),
      .cnt_erase      (cnt_erase),
      .cnt_flags      (cnt_flags),
      .cnt_sat        (cnt_sat),
      .cnt_zero       (cnt_zero),
      .ev_tph_valid   (ev_tph_valid),
      .ev_tph_ctx     (ev_tph_ctx),
      .ev_tph_alloc   (ev_tph_alloc),
      .ev_tph_j       (ev_tph_j),
      .ev_tps_valid   (ev_tps_valid),
      .ev_tps_ctx     (ev_tps_ctx),
      .ev_tps_alloc   (ev_tps_alloc),
      .ev_tps_j       (ev_tps_j),
      .ev_tps_sat     (ev_tps_sat),
      .ev_tps_zero    (ev_tps_zero),
      .ev_tps_dist    (ev_tps_dist),
      .resp_err       (resp_err),
      .resp_alloc     (resp_alloc),
      .ev_zfa_valid   (ev_zfa_valid),
      .ev_zfa_ctx     (ev_zfa_ctx),
      .ev_zfa_alloc   (ev_zfa_alloc),
      .ev_zfa_layer   (ev_zfa_layer),
      .ev_zfd_valid   (ev_zfd_valid),
      .ev_zfd_ctx     (ev_zfd_ctx),
      .ev_zfd_alloc   (ev_zfd_alloc),
      .ev_rpd_valid   (ev_rpd_valid),
      .ev_rpd_ctx     (ev_rpd_ctx),
      .ev_rpd_alloc   (ev_rpd_alloc),
      .sol_hit        (sol_hit),
      .sol_upd        (sol_upd),
      .sol_lmask      (sol_lmask),
      .sol_owner      (sol_owner),
      .cond_hit       (cond_hit),
      .ar             (ar),
      .ndone          (ndone),
      .jdone          (jdone),
      .tpmask         (tpmask),
      .zf_pend        (zf_pend),
      .rpt_done       (rpt_done),
      .rpt_ready      (rpt_ready),
      .acc            (acc),
      .is_zfill       (is_zfill),
      .is_bad         (is_bad),
      .sol_use        (sol_use),
      .cond_use       (cond_use)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // CONTEXT
  // The context captures an abort only while it is live and not yet aborted, and stays
  // aborted until its next start. Its allocation count is the one given at the start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborted <= 1'b0;
    else if (ctl_clear || start) aborted <= 1'b0;
    else if (capture) aborted <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nalloc <= 5'd0;
    else if (ctl_clear) nalloc <= 5'd0;
    else if (start) nalloc <= start_nalloc;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (capture) assume (live && !aborted);
  end

  // PROPERTIES
  // A capture marks an admitted allocation of the slot that has no report yet for zero-fill
  // in the next cycle, the mark stays until the zero-fill unit's done event for it, and
  // the report waits while the mark is up.
  wire active = u_alloc.ar_q[CM_AR_ACTIVE];
  wire in_slot = 5 < nalloc;
  wire zf_done = ev_zfd_valid && ev_zfd_ctx == 2'd1 && ev_zfd_alloc == 5'd5;
  reg mark_due_q;
  reg keep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_due_q <= 1'b0;
      keep_q <= 1'b0;
    end else begin
      mark_due_q <= !ctl_clear && !start && capture && active && in_slot && !rpt_done;
      keep_q <= !ctl_clear && !start && zf_pend && !zf_done;
    end
  end

  // Helper: a mark is up only for an allocation of the slot that is zero-filled whole or
  // admitted and aborted.
  wire zfill = u_alloc.ar_q[CM_AR_ZFILL];

  always @(*) begin
    if (!init_q && rst_n) begin
      if (zf_pend) assert (in_slot && (zfill || (active && aborted)));
      if (mark_due_q) assert (zf_pend);
      if (keep_q) assert (zf_pend);
      if (rpt_ready) assert (!zf_pend);
    end
  end

endmodule
