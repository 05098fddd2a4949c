// One allocation of a slot context: table copy, issue progress, report counters and flags.
module cm_wr_alloc #(
    parameter integer CTX   = 0,
    parameter integer INDEX = 0
) (
    clk,
    rst_n,
    ctl_clear,
    start,
    start_rec,
    start_nalloc,
    nalloc,
    nupd,
    usym_sum,
    live,
    aborted,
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
    cond_hit,
    ar,
    ndone,
    jdone,
    tpmask,
    zf_pend,
    rpt_done,
    rpt_ready,
    acc,
    is_zfill,
    is_bad,
    sol_use,
    cond_use,
    upd_use
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [WR_CTX_W-1:0] CIDX = CTX[WR_CTX_W-1:0];
  localparam [4:0] AIDX = INDEX[4:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  // CONTEXT
  input wire start;
  input wire [CM_AR_W-1:0] start_rec;
  input wire [4:0] start_nalloc;
  input wire [4:0] nalloc;
  input wire [1:0] nupd;
  input wire [4:0] usym_sum;
  input wire live;
  input wire aborted;
  input wire capture;
  input wire llr_quiet;  // no LLR or zero-fill write of the context waits for its response
  input wire [WR_LAND_W-1:0] landed;  // landed marks of the context's report sums

  // EVENTS
  input wire ev_chunk_valid;
  input wire [WR_CTX_W-1:0] ev_chunk_ctx;
  input wire [4:0] ev_chunk_alloc;
  input wire [3:0] ev_chunk_j;
  input wire cnt_chunk_valid;  // counts of a chunk, a cycle after its issue
  input wire cnt_tp_valid;  // counts of a DFT-s-OFDM PRB-symbol walk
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
  input wire resp_err;  // error response on this context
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

  // OFFERED REPORT RECORDS
  input wire sol_hit;  // W set of this context
  input wire sol_upd;
  input wire [15:0] sol_lmask;
  input wire [79:0] sol_owner;
  input wire cond_hit;  // antenna flags of this context's PRB with this allocation on it

  // STATE
  output wire [CM_AR_W-1:0] ar;
  output wire [8:0] ndone;
  output wire [3:0] jdone;
  output wire [12:0] tpmask;
  output wire zf_pend;
  output wire rpt_done;
  output wire rpt_ready;
  output wire [WR_ACC_W-1:0] acc;
  output wire is_zfill;
  output wire is_bad;
  output wire sol_use;
  output wire cond_use;
  output wire [1:0] upd_use;

  reg [CM_AR_W-1:0] ar_q;
  reg [8:0] ndone_q;
  reg [3:0] jdone_q;
  reg [12:0] tpmask_q;
  reg zf_pend_q;
  reg rpt_done_q;
  reg [WR_ACC_W-1:0] acc_q;
  reg [13*9-1:0] tpdist_q;  // DFT-s-OFDM PRB-symbols counted per data symbol
  reg sums_landed_q;  // every record of the last PRB is in the sums

  wire active = ar_q[CM_AR_ACTIVE];
  wire zfill = ar_q[CM_AR_ZFILL];
  wire tp = ar_q[CM_AR_TP];
  wire [8:0] n_prb = ar_q[CM_AR_NPRB_LO+:9];
  wire [3:0] n_sym = ar_q[CM_AR_NSYM_LO+:4];
  wire [2:0] nu = ar_q[CM_AR_NLAY_LO+:3];
  wire [3:0] qm = ar_q[CM_AR_QM_LO+:4];
  wire [13:0] bitmap = ar_q[CM_AR_BITMAP_LO+:14];
  wire in_slot = (AIDX < nalloc);
  wire [6:0] re_bytes = {qm, 3'b000} + {1'b0, qm, 2'b00};

  // channel updates that this allocation's data symbols select
  reg use0, use1;
  integer l;
  always @* begin
    use0 = 1'b0;
    use1 = 1'b0;
    for (l = 0; l < 14; l = l + 1) begin
      if (bitmap[l]) begin
        if (nupd != 2'd2 || ({1'b0, l[3:0]} << 1) <= {1'b0, usym_sum}) begin
          use0 = 1'b1;
        end else begin
          use1 = 1'b1;
        end
      end
    end
  end

  wire [3:0] lead = ar_q[CM_AR_LAYERS_LO+:4];
  wire uses_set = sol_lmask[lead] && (sol_owner[lead*5+:5] == AIDX) && (sol_upd ? use1 : use0);

  // SUMS OF THE LAST PRB
  wire [9:0] prb_end = {1'b0, ar_q[CM_AR_PRB0_LO+:9]} + {1'b0, n_prb};
  wire [9:0] landed_set0 = {1'b0, landed[0+:WR_MARK_W]};
  wire [9:0] landed_set1 = {1'b0, landed[WR_MARK_W+:WR_MARK_W]};
  wire [9:0] landed_cond = {1'b0, landed[WR_LAND_COND*WR_MARK_W+:WR_MARK_W]};
  wire sums_now = (!use0 || landed_set0 >= prb_end) && (!use1 || landed_set1 >= prb_end)
      && (landed_cond >= prb_end);

  wire tp_full = ((tpmask_q | ~((13'd1 << n_sym) - 13'd1)) == 13'h1fff);
  wire complete = tp ? tp_full : (ndone_q == n_prb);
  // Reports wait for the B responses of the context's LLR writes, so the error count is final.
  wire ready_now = !active && !zfill ? 1'b1
      : zfill ? (!zf_pend_q && llr_quiet)
      : aborted ? (!zf_pend_q && llr_quiet)
      : (complete && llr_quiet && sums_landed_q);

  wire hit_chunk = ev_chunk_valid && ev_chunk_ctx == CIDX && ev_chunk_alloc == AIDX;
  wire hit_tph = ev_tph_valid && ev_tph_ctx == CIDX && ev_tph_alloc == AIDX;
  wire hit_tps = ev_tps_valid && ev_tps_ctx == CIDX && ev_tps_alloc == AIDX;
  wire cnt_hit = cnt_ctx == CIDX && cnt_alloc == AIDX;
  wire hit_cnt_chunk = cnt_chunk_valid && cnt_hit;
  wire hit_tp_prb = cnt_tp_valid && cnt_hit;
  wire hit_resp = resp_err && (resp_alloc == AIDX);
  wire hit_zfa = ev_zfa_valid && ev_zfa_ctx == CIDX && ev_zfa_alloc == AIDX;
  wire hit_zfd = ev_zfd_valid && ev_zfd_ctx == CIDX && ev_zfd_alloc == AIDX;
  wire hit_rpd = ev_rpd_valid && ev_rpd_ctx == CIDX && ev_rpd_alloc == AIDX;

  // DFT-S-OFDM DISTANCE COUNT
  // A chunk whose own check fired counts all its PRB-symbols, so the PRB-symbols of
  // that data symbol counted before are topped up to the PRB count and later ones are
  // ignored. The two arrive in either order.
  wire [16*9-1:0] tpdist_all = {27'd0, tpdist_q};  // a 4-bit symbol number names 16 entries
  wire [8:0] prb_seen = tpdist_all[cnt_j*9+:9];
  wire [8:0] chunk_seen = tpdist_all[ev_tps_j*9+:9];
  wire tps_dist = hit_tps && ev_tps_dist;
  wire prb_dist = hit_tp_prb && cnt_flags[CM_FL_DIST_BURST] && (prb_seen != n_prb)
      && !(tps_dist && (ev_tps_j == cnt_j));
  wire [11:0] tp_db_inc = (tps_dist ? {3'd0, n_prb - chunk_seen} : 12'd0) + {11'd0, prb_dist};

  // COUNTER UPDATE
  reg [WR_ACC_W-1:0] acc_next;
  reg [WR_CNT_W-1:0] sat_inc;
  reg [WR_CNT_W-1:0] lz_inc;
  integer i;
  always @* begin
    acc_next = acc_q;
    for (i = 0; i < 4; i = i + 1) begin
      sat_inc = {WR_CNT_W{1'b0}};
      lz_inc  = {WR_CNT_W{1'b0}};
      if (i < nu) begin
        if (hit_cnt_chunk) begin
          sat_inc = sat_inc + {12'd0, cnt_sat[i*8+:8]};
          lz_inc  = lz_inc + (cnt_erase ? {13'd0, re_bytes} : {12'd0, cnt_zero[i*8+:8]});
        end
        if (hit_tps && i == 0) begin
          sat_inc = sat_inc + {4'd0, ev_tps_sat};
          lz_inc  = lz_inc + {4'd0, ev_tps_zero};
        end
        if (hit_zfa) begin
          lz_inc = lz_inc + ev_zfa_layer;
        end
      end
      acc_next[WR_ACC_SAT_LO+i*WR_CNT_W+:WR_CNT_W] = acc_q[WR_ACC_SAT_LO+i*WR_CNT_W+:WR_CNT_W]
          + sat_inc;
      acc_next[WR_ACC_LZ_LO+i*WR_CNT_W+:WR_CNT_W] = acc_q[WR_ACC_LZ_LO+i*WR_CNT_W+:WR_CNT_W]
          + lz_inc;
    end
    // Both kinds count PRB-symbols flagged by the power check, so a DFT-s-OFDM
    // allocation counts its walks and not its chunks.
    acc_next[WR_ACC_PB_LO+:12] = acc_q[WR_ACC_PB_LO+:12]
        + {11'd0, (hit_cnt_chunk || hit_tp_prb) && cnt_flags[CM_FL_POWER_BURST]};
    acc_next[WR_ACC_DB_LO+:12] = acc_q[WR_ACC_DB_LO+:12]
        + {11'd0, hit_cnt_chunk && cnt_flags[CM_FL_DIST_BURST]} + tp_db_inc;
    acc_next[WR_ACC_ER_LO+:9] = acc_q[WR_ACC_ER_LO+:9]
        + {8'd0, (hit_cnt_chunk || hit_tp_prb) && cnt_erase && (cnt_j == 4'd0)};
    acc_next[WR_ACC_WE_LO+:12] = acc_q[WR_ACC_WE_LO+:12] + {11'd0, hit_resp};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q <= {CM_AR_W{1'b0}};
      ndone_q <= 9'd0;
      jdone_q <= 4'd0;
      tpmask_q <= 13'd0;
      zf_pend_q <= 1'b0;
      rpt_done_q <= 1'b1;
      acc_q <= {WR_ACC_W{1'b0}};
      tpdist_q <= {(13 * 9) {1'b0}};
      sums_landed_q <= 1'b0;
    end else if (ctl_clear) begin
      ar_q <= {CM_AR_W{1'b0}};
      ndone_q <= 9'd0;
      jdone_q <= 4'd0;
      tpmask_q <= 13'd0;
      zf_pend_q <= 1'b0;
      rpt_done_q <= 1'b1;
      acc_q <= {WR_ACC_W{1'b0}};
      tpdist_q <= {(13 * 9) {1'b0}};
      sums_landed_q <= 1'b0;
    end else if (start) begin
      ar_q <= start_rec;
      ndone_q <= 9'd0;
      jdone_q <= 4'd0;
      tpmask_q <= 13'd0;
      zf_pend_q <= start_rec[CM_AR_ZFILL] && (AIDX < start_nalloc);
      rpt_done_q <= !(AIDX < start_nalloc);
      acc_q <= {WR_ACC_W{1'b0}};
      tpdist_q <= {(13 * 9) {1'b0}};
      sums_landed_q <= 1'b0;
    end else begin
      acc_q <= acc_next;
      sums_landed_q <= sums_now;
      if (hit_chunk) begin
        if (ev_chunk_j + 4'd1 >= n_sym) begin
          ndone_q <= ndone_q + 9'd1;
          jdone_q <= 4'd0;
        end else begin
          jdone_q <= ev_chunk_j + 4'd1;
        end
      end
      if (hit_tph) begin
        tpmask_q[ev_tph_j] <= 1'b1;
      end
      if (tps_dist) begin
        tpdist_q[ev_tps_j*9+:9] <= n_prb;
      end
      if (prb_dist) begin
        tpdist_q[cnt_j*9+:9] <= prb_seen + 9'd1;
      end
      if (capture && active && in_slot && !rpt_done_q) begin
        zf_pend_q <= 1'b1;
      end else if (hit_zfd) begin
        zf_pend_q <= 1'b0;
      end
      if (hit_rpd) begin
        rpt_done_q <= 1'b1;
      end
    end
  end

  assign ar = ar_q;
  assign ndone = ndone_q;
  assign jdone = jdone_q;
  assign tpmask = tpmask_q;
  assign zf_pend = zf_pend_q;
  assign rpt_done = rpt_done_q;
  assign rpt_ready = live && in_slot && !rpt_done_q && ready_now;
  assign acc = acc_q;
  assign is_zfill = in_slot && zfill;
  assign is_bad = in_slot && !zfill && !active;
  assign sol_use = sol_hit && in_slot && uses_set;
  assign cond_use = cond_hit && in_slot;
  assign upd_use = {use1, use0};

endmodule
