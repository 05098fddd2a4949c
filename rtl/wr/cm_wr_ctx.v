// Slot contexts: table copies, issue progress, report accumulators, abort capture and completion.
module cm_wr_ctx #(
    parameter integer ALLOCS = 24
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    ctl_slot_valid,
    ctl_slot_ready,
    ctl_slot_bank,
    ctl_slot_empty,
    wr_abort_ack,
    bank_ctx_valid,
    bank_ctx,
    ev_chunk_valid,
    ev_chunk_ctx,
    ev_chunk_alloc,
    ev_chunk_j,
    ev_chunk_erase,
    ev_chunk_flags,
    ev_chunk_sat,
    ev_chunk_zero,
    ev_tp_prb_valid,
    ev_prb_valid,
    ev_prb_ctx,
    ev_last_valid,
    ev_last_ctx,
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
    ev_tps_flags,
    grant_valid,
    grant_tag,
    resp_valid,
    resp_tag,
    resp_err,
    ev_zfa_valid,
    ev_zfa_ctx,
    ev_zfa_alloc,
    ev_zfa_bytes,
    ev_zfa_layer,
    ev_zfd_valid,
    ev_zfd_ctx,
    ev_zfd_alloc,
    ev_rpd_valid,
    ev_rpd_ctx,
    ev_rpd_alloc,
    sol_rpt_info,
    sol_hits,
    cond_rpt_hdr,
    cond_hits,
    start_valid,
    start_ctx,
    sum_drop,
    sum_busy,
    ctx_ar,
    ctx_sr,
    ctx_aborted,
    ctx_ndone,
    ctx_jdone,
    ctx_tpmask,
    ctx_zf_pend,
    ctx_rpt_ready,
    ctx_acc,
    ctx_busy,
    wr_done_valid,
    wr_done_ready,
    wr_done_slot,
    wr_done_wrerr,
    wr_done_erased,
    wr_done_flags
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;

  input wire ctl_slot_valid;
  output wire ctl_slot_ready;
  input wire ctl_slot_bank;
  input wire ctl_slot_empty;

  output wire [1:0] wr_abort_ack;
  output wire [1:0] bank_ctx_valid;
  output wire [2*WR_CTX_W-1:0] bank_ctx;

  // CP-OFDM CHUNKS AND PRBS
  input wire ev_chunk_valid;
  input wire [WR_CTX_W-1:0] ev_chunk_ctx;
  input wire [4:0] ev_chunk_alloc;
  input wire [3:0] ev_chunk_j;
  input wire ev_chunk_erase;
  input wire [7:0] ev_chunk_flags;
  input wire [31:0] ev_chunk_sat;
  input wire [31:0] ev_chunk_zero;
  input wire ev_tp_prb_valid;  // DFT-s-OFDM PRB-symbol, with the chunk fields
  input wire ev_prb_valid;
  input wire [WR_CTX_W-1:0] ev_prb_ctx;
  input wire ev_last_valid;
  input wire [WR_CTX_W-1:0] ev_last_ctx;

  // DFT-S-OFDM CHUNKS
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
  input wire [7:0] ev_tps_flags;

  // WRITE PORT
  input wire grant_valid;
  input wire [WR_TAG_W-1:0] grant_tag;
  input wire resp_valid;
  input wire [WR_TAG_W-1:0] resp_tag;
  input wire resp_err;

  // ZERO-FILL AND REPORTS
  input wire ev_zfa_valid;
  input wire [WR_CTX_W-1:0] ev_zfa_ctx;
  input wire [4:0] ev_zfa_alloc;
  input wire [WR_BYTES_W-1:0] ev_zfa_bytes;
  input wire [WR_CNT_W-1:0] ev_zfa_layer;
  input wire ev_zfd_valid;
  input wire [WR_CTX_W-1:0] ev_zfd_ctx;
  input wire [4:0] ev_zfd_alloc;
  input wire ev_rpd_valid;
  input wire [WR_CTX_W-1:0] ev_rpd_ctx;
  input wire [4:0] ev_rpd_alloc;

  // REPORT SUMS
  input wire [CM_INFO_W-1:0] sol_rpt_info;
  output wire [WR_CTX*ALLOCS-1:0] sol_hits;  // allocations that use the offered W set
  input wire [CM_HDR_W-1:0] cond_rpt_hdr;
  output wire [WR_CTX*ALLOCS-1:0] cond_hits;  // allocations on the offered PRB
  output wire start_valid;
  output wire [WR_CTX_W-1:0] start_ctx;
  input wire [WR_CTX-1:0] sum_drop;
  input wire [WR_CTX-1:0] sum_busy;

  // CONTEXT STATE
  output wire [WR_CTX*ALLOCS*CM_AR_W-1:0] ctx_ar;
  output wire [WR_CTX*CM_SR_W-1:0] ctx_sr;
  output wire [WR_CTX-1:0] ctx_aborted;
  output wire [WR_CTX*ALLOCS*9-1:0] ctx_ndone;
  output wire [WR_CTX*ALLOCS*4-1:0] ctx_jdone;
  output wire [WR_CTX*ALLOCS*13-1:0] ctx_tpmask;
  output wire [WR_CTX*ALLOCS-1:0] ctx_zf_pend;
  output wire [WR_CTX*ALLOCS-1:0] ctx_rpt_ready;
  output wire [WR_CTX*ALLOCS*WR_ACC_W-1:0] ctx_acc;
  output wire ctx_busy;

  // COMPLETION
  output wire wr_done_valid;
  input wire wr_done_ready;
  output wire [7:0] wr_done_slot;
  output wire [15:0] wr_done_wrerr;
  output wire [15:0] wr_done_erased;
  output wire [7:0] wr_done_flags;

  reg run_q;
  reg [1:0] ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // SLOT START
  wire [WR_CTX-1:0] live;
  wire [WR_CTX-1:0] aborted;
  wire [WR_CTX-1:0] bank;
  wire [WR_CTX-1:0] done_ok;
  wire [WR_CTX-1:0] capture;

  reg [WR_CTX_W-1:0] free_pick;
  reg free_any;
  reg [WR_CTX_W-1:0] done_pick;
  reg done_any;
  integer c;
  always @* begin
    free_pick = {WR_CTX_W{1'b0}};
    free_any  = 1'b0;
    done_pick = {WR_CTX_W{1'b0}};
    done_any  = 1'b0;
    for (c = WR_CTX - 1; c >= 0; c = c - 1) begin
      if (!live[c]) begin
        free_pick = c[WR_CTX_W-1:0];
        free_any  = 1'b1;
      end
      if (done_ok[c]) begin
        done_pick = c[WR_CTX_W-1:0];
        done_any  = 1'b1;
      end
    end
  end

  assign ctl_slot_ready = run_q && free_any;
  wire slot_hs = ctl_slot_valid && ctl_slot_ready;
  wire done_hs = wr_done_valid && wr_done_ready;
  assign start_valid = slot_hs;
  assign start_ctx   = free_pick;
  wire [CM_BANK_W-1:0] start_tab = ctl_slot_bank ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];

  // BANK MAP
  reg [1:0] map_valid;
  reg [2*WR_CTX_W-1:0] map_ctx;
  integer mb;
  always @* begin
    map_valid = 2'b00;
    map_ctx   = {(2 * WR_CTX_W) {1'b0}};
    for (mb = 0; mb < WR_CTX; mb = mb + 1) begin
      if (live[mb] && !aborted[mb]) begin
        map_valid[bank[mb]] = 1'b1;
        map_ctx[bank[mb]*WR_CTX_W+:WR_CTX_W] = mb[WR_CTX_W-1:0];
      end
    end
  end

  assign bank_ctx_valid = map_valid;
  assign bank_ctx = map_ctx;

  // ABORT ACKNOWLEDGE
  reg [1:0] ack_next;
  integer ab;
  always @* begin
    ack_next = 2'b00;
    for (ab = 0; ab < WR_CTX; ab = ab + 1) begin
      if (capture[ab]) begin
        ack_next[bank[ab]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 2'b00;
    end else if (ctl_clear) begin
      ack_q <= 2'b00;
    end else begin
      ack_q <= ack_next;
    end
  end

  assign wr_abort_ack = ack_q;

  // REPORT STREAM FIELDS
  // The set index of a W set record, the chunk-end bit of a response tag, the byte count of
  // a zero-fill range and the power flag of a DFT-s-OFDM chunk are not needed here.
  wire unused = ^{
    sol_rpt_info[CM_INFO_IDX_LO+:3],
    resp_tag[WR_TAG_END],
    ev_zfa_bytes,
    ev_tps_flags[CM_FL_POWER_BURST]
  };
  wire [CM_TAG_W-1:0] sol_tag = sol_rpt_info[CM_INFO_TAG_LO+:CM_TAG_W];
  wire sol_bank = sol_tag[CM_TAG_BANK];
  wire sol_erase = sol_tag[CM_TAG_ERASE];
  wire sol_upd = sol_tag[CM_TAG_UPD];
  wire [7:0] sol_slot = sol_tag[CM_TAG_SLOT_LO+:8];
  wire [15:0] sol_lmask = sol_rpt_info[CM_INFO_LMASK_LO+:16];
  wire [79:0] sol_owner = sol_rpt_info[CM_INFO_OWNER_LO+:80];
  wire cond_bank = cond_rpt_hdr[CM_HDR_BANK];
  wire [7:0] cond_slot = cond_rpt_hdr[CM_HDR_SLOT_LO+:8];
  wire [23:0] cond_amap = cond_rpt_hdr[CM_HDR_AMAP_LO+:24];

  wire grant_ctx_ev = grant_valid && (grant_tag[WR_TAG_SRC_LO+:3] != WR_SRC_CQE[2:0]);
  wire grant_chunk_end = grant_valid && grant_tag[WR_TAG_END]
      && ((grant_tag[WR_TAG_SRC_LO+:3] == WR_SRC_CP[2:0])
      || (grant_tag[WR_TAG_SRC_LO+:3] == WR_SRC_TP[2:0]));
  wire resp_ctx_ev = resp_valid && (resp_tag[WR_TAG_SRC_LO+:3] != WR_SRC_CQE[2:0]);
  wire grant_llr = grant_ctx_ev && (grant_tag[WR_TAG_SRC_LO+:3] != WR_SRC_RPT[2:0]);
  wire resp_llr = resp_ctx_ev && (resp_tag[WR_TAG_SRC_LO+:3] != WR_SRC_RPT[2:0]);
  wire [WR_CTX_W-1:0] grant_ctx = grant_tag[WR_TAG_CTX_LO+:WR_CTX_W];
  wire [WR_CTX_W-1:0] resp_ctx = resp_tag[WR_TAG_CTX_LO+:WR_CTX_W];
  wire [4:0] resp_alloc = resp_tag[WR_TAG_ALLOC_LO+:5];

  // PER-CONTEXT STATE
  wire [WR_CTX*8-1:0] slotnum_flat;
  wire [WR_CTX*16-1:0] wrerr_flat;
  wire [WR_CTX*16-1:0] erased_flat;
  wire [WR_CTX*8-1:0] flags_flat;
  wire [WR_CTX-1:0] busy_flat;

  genvar gc, ga;
  generate
    for (gc = 0; gc < WR_CTX; gc = gc + 1) begin : g_ctx
      reg live_q;
      reg bank_q;
      reg aborted_q;
      reg empty_q;
      reg last_q;
      reg [15:0] erased_q;
      reg [15:0] wrerr_q;
      reg [6:0] outst_q;
      reg [6:0] outst_llr_q;  // LLR and zero-fill bursts still waiting for B
      reg [5:0] pend_q;
      reg [CM_SR_W-1:0] sr_q;

      wire start_c = slot_hs && (free_pick == gc);
      wire [4:0] nalloc = sr_q[CM_SR_NALLOC_LO+:5];
      wire [1:0] nupd = sr_q[CM_SR_NUPD_LO+:2];
      wire [4:0] usym_sum = {1'b0, sr_q[CM_SR_USYM0_LO+:4]} + {1'b0, sr_q[CM_SR_USYM1_LO+:4]};
      wire [7:0] slotnum = sr_q[CM_SR_SLOTNUM_LO+:8];
      wire sol_hit = !sol_erase && live_q && !aborted_q && (sol_bank == bank_q) && (sol_slot == slotnum);
      wire cond_hit = live_q && !aborted_q && (cond_bank == bank_q) && (cond_slot == slotnum);

      wire [ALLOCS-1:0] rpt_done;
      wire [ALLOCS-1:0] zf_pend;
      wire [ALLOCS-1:0] is_zfill;
      wire [ALLOCS-1:0] is_bad;

      // A CP-OFDM chunk and a DFT-s-OFDM head can both be taken in one cycle.
      wire [1:0] pend_up = {1'b0, ev_chunk_valid && ev_chunk_ctx == gc}
          + {1'b0, ev_tph_valid && ev_tph_ctx == gc};
      wire pend_down = grant_chunk_end && (grant_ctx == gc);
      wire outst_up = grant_ctx_ev && (grant_ctx == gc);
      wire outst_down = resp_ctx_ev && (resp_ctx == gc);
      wire llr_up = grant_llr && (grant_ctx == gc);
      wire llr_down = resp_llr && (resp_ctx == gc);

      assign capture[gc] = live_q && !aborted_q && ctl_abort[bank_q];
      assign done_ok[gc] = live_q && (empty_q || last_q || aborted_q) && (&rpt_done)
          && !(|zf_pend) && (pend_q == 6'd0) && (outst_q == 7'd0) && !sum_busy[gc];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q <= 1'b0;
          bank_q <= 1'b0;
          aborted_q <= 1'b0;
          empty_q <= 1'b0;
          last_q <= 1'b0;
          erased_q <= 16'd0;
          wrerr_q <= 16'd0;
          outst_q <= 7'd0;
          outst_llr_q <= 7'd0;
          pend_q <= 6'd0;
          sr_q <= {CM_SR_W{1'b0}};
        end else if (ctl_clear) begin
          live_q <= 1'b0;
          bank_q <= 1'b0;
          aborted_q <= 1'b0;
          empty_q <= 1'b0;
          last_q <= 1'b0;
          erased_q <= 16'd0;
          wrerr_q <= 16'd0;
          outst_q <= 7'd0;
          outst_llr_q <= 7'd0;
          pend_q <= 6'd0;
          sr_q <= {CM_SR_W{1'b0}};
        end else if (start_c) begin
          live_q <= 1'b1;
          bank_q <= ctl_slot_bank;
          aborted_q <= 1'b0;
          empty_q <= ctl_slot_empty;
          last_q <= 1'b0;
          erased_q <= 16'd0;
          wrerr_q <= 16'd0;
          outst_q <= 7'd0;
          outst_llr_q <= 7'd0;
          pend_q <= 6'd0;
          sr_q <= start_tab[0+:CM_SR_W];
        end else begin
          if (done_hs && done_pick == gc) begin
            live_q <= 1'b0;
          end
          if (capture[gc]) begin
            aborted_q <= 1'b1;
          end
          if (ev_last_valid && ev_last_ctx == gc) begin
            last_q <= 1'b1;
          end
          if (ev_prb_valid && ev_prb_ctx == gc) begin
            erased_q <= erased_q + 16'd1;
          end
          if (outst_down && resp_err) begin
            wrerr_q <= wrerr_q + 16'd1;
          end
          outst_q <= outst_q + {6'd0, outst_up} - {6'd0, outst_down};
          outst_llr_q <= outst_llr_q + {6'd0, llr_up} - {6'd0, llr_down};
          pend_q <= pend_q + {4'd0, pend_up} - {5'd0, pend_down};
        end
      end

      assign live[gc] = live_q;
      assign aborted[gc] = aborted_q;
      assign bank[gc] = bank_q;
      assign ctx_aborted[gc] = aborted_q;
      assign ctx_sr[gc*CM_SR_W+:CM_SR_W] = sr_q;
      assign slotnum_flat[gc*8+:8] = slotnum;
      assign wrerr_flat[gc*16+:16] = wrerr_q;
      assign erased_flat[gc*16+:16] = erased_q;
      assign flags_flat[gc*8+:8] = {
        2'b00, |is_bad, |is_zfill, sum_drop[gc], wrerr_q != 16'd0, erased_q != 16'd0, aborted_q
      };
      assign busy_flat[gc] = live_q;

      // PER-ALLOCATION STATE
      for (ga = 0; ga < ALLOCS; ga = ga + 1) begin : g_alloc
        localparam integer IDX = gc * ALLOCS + ga;
        localparam [4:0] AIDX = ga;

        reg [CM_AR_W-1:0] ar_q;
        reg [8:0] ndone_q;
        reg [3:0] jdone_q;
        reg [12:0] tpmask_q;
        reg zf_pend_q;
        reg rpt_done_q;
        reg [WR_ACC_W-1:0] acc_q;
        reg [13*9-1:0] tpdist_q;  // DFT-s-OFDM PRB-symbols counted per data symbol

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
        wire uses_set = sol_lmask[lead] && (sol_owner[lead*5+:5] == AIDX)
            && (sol_upd ? use1 : use0);

        wire tp_full = ((tpmask_q | ~((13'd1 << n_sym) - 13'd1)) == 13'h1fff);
        wire complete = tp ? tp_full : (ndone_q == n_prb);
        // Reports wait for the B responses of the context's LLR writes, so the error count is final.
        wire llr_quiet = (pend_q == 6'd0) && (outst_llr_q == 7'd0);
        wire ready_now = !active && !zfill ? 1'b1
            : zfill ? (!zf_pend_q && llr_quiet)
            : aborted_q ? (!zf_pend_q && llr_quiet)
            : (complete && llr_quiet);

        wire hit_chunk = ev_chunk_valid && ev_chunk_ctx == gc && ev_chunk_alloc == AIDX;
        wire hit_tph = ev_tph_valid && ev_tph_ctx == gc && ev_tph_alloc == AIDX;
        wire hit_tps = ev_tps_valid && ev_tps_ctx == gc && ev_tps_alloc == AIDX;
        wire hit_tp_prb = ev_tp_prb_valid && ev_chunk_ctx == gc && ev_chunk_alloc == AIDX;
        wire hit_resp = outst_down && resp_err && (resp_alloc == AIDX);
        wire hit_zfa = ev_zfa_valid && ev_zfa_ctx == gc && ev_zfa_alloc == AIDX;
        wire hit_zfd = ev_zfd_valid && ev_zfd_ctx == gc && ev_zfd_alloc == AIDX;
        wire hit_rpd = ev_rpd_valid && ev_rpd_ctx == gc && ev_rpd_alloc == AIDX;

        // DFT-S-OFDM DISTANCE COUNT
        // A chunk whose own check fired counts all its PRB-symbols, so the PRB-symbols of
        // that data symbol counted before are topped up to the PRB count and later ones are
        // ignored. The two arrive in either order.
        wire [8:0] prb_seen = tpdist_q[ev_chunk_j*9+:9];
        wire [8:0] chunk_seen = tpdist_q[ev_tps_j*9+:9];
        wire tps_dist = hit_tps && ev_tps_flags[CM_FL_DIST_BURST];
        wire prb_dist = hit_tp_prb && ev_chunk_flags[CM_FL_DIST_BURST] && (prb_seen != n_prb)
            && !(tps_dist && (ev_tps_j == ev_chunk_j));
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
              if (hit_chunk) begin
                sat_inc = sat_inc + {12'd0, ev_chunk_sat[i*8+:8]};
                lz_inc = lz_inc + (ev_chunk_erase ? {13'd0, re_bytes} : {12'd0, ev_chunk_zero[i*8+:8]});
              end
              if (hit_tps && i == 0) begin
                sat_inc = sat_inc + {4'd0, ev_tps_sat};
                lz_inc  = lz_inc + {4'd0, ev_tps_zero};
              end
              if (hit_zfa) begin
                lz_inc = lz_inc + ev_zfa_layer;
              end
            end
            acc_next[WR_ACC_SAT_LO+i*WR_CNT_W+:WR_CNT_W] =
                acc_q[WR_ACC_SAT_LO+i*WR_CNT_W+:WR_CNT_W] + sat_inc;
            acc_next[WR_ACC_LZ_LO+i*WR_CNT_W+:WR_CNT_W] =
                acc_q[WR_ACC_LZ_LO+i*WR_CNT_W+:WR_CNT_W] + lz_inc;
          end
          // Both kinds count PRB-symbols flagged by the power check, so a DFT-s-OFDM
          // allocation counts its walks and not its chunks.
          acc_next[WR_ACC_PB_LO+:12] = acc_q[WR_ACC_PB_LO+:12]
              + {11'd0, (hit_chunk || hit_tp_prb) && ev_chunk_flags[CM_FL_POWER_BURST]};
          acc_next[WR_ACC_DB_LO+:12] = acc_q[WR_ACC_DB_LO+:12]
              + {11'd0, hit_chunk && ev_chunk_flags[CM_FL_DIST_BURST]} + tp_db_inc;
          acc_next[WR_ACC_ER_LO+:9] = acc_q[WR_ACC_ER_LO+:9]
              + {8'd0, (hit_chunk || hit_tp_prb) && ev_chunk_erase && (ev_chunk_j == 4'd0)};
          acc_next[WR_ACC_WE_LO+:12] = acc_q[WR_ACC_WE_LO+:12] + {11'd0, hit_resp};
        end

        wire [CM_AR_W-1:0] start_rec = start_tab[CM_SR_W+ga*CM_AR_W+:CM_AR_W];
        wire [4:0] start_nalloc = start_tab[CM_SR_NALLOC_LO+:5];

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
          end else if (ctl_clear) begin
            ar_q <= {CM_AR_W{1'b0}};
            ndone_q <= 9'd0;
            jdone_q <= 4'd0;
            tpmask_q <= 13'd0;
            zf_pend_q <= 1'b0;
            rpt_done_q <= 1'b1;
            acc_q <= {WR_ACC_W{1'b0}};
            tpdist_q <= {(13 * 9) {1'b0}};
          end else if (start_c) begin
            ar_q <= start_rec;
            ndone_q <= 9'd0;
            jdone_q <= 4'd0;
            tpmask_q <= 13'd0;
            zf_pend_q <= start_rec[CM_AR_ZFILL] && (AIDX < start_nalloc);
            rpt_done_q <= !(AIDX < start_nalloc);
            acc_q <= {WR_ACC_W{1'b0}};
            tpdist_q <= {(13 * 9) {1'b0}};
          end else begin
            acc_q <= acc_next;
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
              tpdist_q[ev_chunk_j*9+:9] <= prb_seen + 9'd1;
            end
            if (capture[gc] && active && in_slot && !rpt_done_q) begin
              zf_pend_q <= 1'b1;
            end else if (hit_zfd) begin
              zf_pend_q <= 1'b0;
            end
            if (hit_rpd) begin
              rpt_done_q <= 1'b1;
            end
          end
        end

        assign rpt_done[ga] = rpt_done_q;
        assign zf_pend[ga] = zf_pend_q;
        assign is_zfill[ga] = in_slot && zfill;
        assign is_bad[ga] = in_slot && !zfill && !active;
        assign sol_hits[IDX] = sol_hit && in_slot && uses_set;
        assign cond_hits[IDX] = cond_hit && in_slot && cond_amap[ga];

        assign ctx_ar[IDX*CM_AR_W+:CM_AR_W] = ar_q;
        assign ctx_ndone[IDX*9+:9] = ndone_q;
        assign ctx_jdone[IDX*4+:4] = jdone_q;
        assign ctx_tpmask[IDX*13+:13] = tpmask_q;
        assign ctx_zf_pend[IDX] = zf_pend_q;
        assign ctx_rpt_ready[IDX] = live_q && in_slot && !rpt_done_q && ready_now;
        assign ctx_acc[IDX*WR_ACC_W+:WR_ACC_W] = acc_q;
      end
    end
  endgenerate

  // COMPLETION
  assign wr_done_valid = done_any;
  assign wr_done_slot = slotnum_flat[done_pick*8+:8];
  assign wr_done_wrerr = wrerr_flat[done_pick*16+:16];
  assign wr_done_erased = erased_flat[done_pick*16+:16];
  assign wr_done_flags = flags_flat[done_pick*8+:8];
  assign ctx_busy = |busy_flat;

endmodule
