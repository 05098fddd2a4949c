// Slot contexts: table copies, issue progress, report accumulators, abort capture and completion.
module cm_wr_ctx #(
    parameter integer LAYERS = 16,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_n,
    ctl_clear,
    tab_recs,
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
    sol_rpt_valid,
    sol_rpt_ready,
    sol_rpt_info,
    sol_rpt_sinr,
    sol_rpt_mu,
    sol_rpt_drop,
    sol_rpt_vdrop,
    cond_rpt_valid,
    cond_rpt_ready,
    cond_rpt_hdr,
    cond_rpt_clip,
    cond_rpt_dead,
    cond_rpt_nfloor,
    cond_rpt_pa,
    sum_req,
    sum_grant,
    sum_data,
    ctx_ar,
    ctx_sr,
    ctx_aborted,
    ctx_ndone,
    ctx_jdone,
    ctx_tpmask,
    ctx_zf_pend,
    ctx_rpt_ready,
    ctx_older,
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

  // Each bank's slot record and its first ALLOCS allocation records, the only part of the
  // table bus read here. The rest stays off the ports so that a layout of this block is
  // not sized by unused pins.
  localparam integer TAB_W = CM_SR_W + ALLOCS * CM_AR_W;

  input wire [2*TAB_W-1:0] tab_recs;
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

  // W SET AND ANTENNA REPORTS
  input wire sol_rpt_valid;
  output wire sol_rpt_ready;
  input wire [CM_INFO_IRC_W-1:0] sol_rpt_info;
  input wire [LAYERS*CM_SINR_W-1:0] sol_rpt_sinr;
  input wire [LAYERS*CM_MU_W-1:0] sol_rpt_mu;
  input wire [LAYERS-1:0] sol_rpt_drop;
  input wire [CM_VDROP_W-1:0] sol_rpt_vdrop;
  input wire cond_rpt_valid;
  output wire cond_rpt_ready;
  input wire [CM_HDR_W-1:0] cond_rpt_hdr;
  input wire [63:0] cond_rpt_clip;
  input wire [63:0] cond_rpt_dead;
  input wire [63:0] cond_rpt_nfloor;
  input wire [63:0] cond_rpt_pa;

  // REPORT SUMS OF THE REPORT BEING BUILT
  input wire sum_req;
  output wire sum_grant;
  output wire [WR_SUM_W-1:0] sum_data;

  // CONTEXT STATE
  output wire [WR_CTX*ALLOCS*CM_AR_W-1:0] ctx_ar;
  output wire [WR_CTX*CM_SR_W-1:0] ctx_sr;
  output wire [WR_CTX-1:0] ctx_aborted;
  output wire [WR_CTX*ALLOCS*9-1:0] ctx_ndone;
  output wire [WR_CTX*ALLOCS*4-1:0] ctx_jdone;
  output wire [WR_CTX*ALLOCS*13-1:0] ctx_tpmask;
  output wire [WR_CTX*ALLOCS-1:0] ctx_zf_pend;
  output wire [WR_CTX*ALLOCS-1:0] ctx_rpt_ready;
  output wire [WR_CTX*WR_CTX-1:0] ctx_older;  // [i * WR_CTX + j]: context i started before j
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
  integer c;
  always @* begin
    free_pick = {WR_CTX_W{1'b0}};
    free_any  = 1'b0;
    for (c = WR_CTX - 1; c >= 0; c = c - 1) begin
      if (!live[c]) begin
        free_pick = c[WR_CTX_W-1:0];
        free_any  = 1'b1;
      end
    end
  end

  // COMPLETION ROUND-ROBIN
  // An offer that meets a low wr_done_ready is held, so a context that completes later
  // cannot replace it. The hold also needs the held context to stay complete, so that a
  // context is never handed over while it is not.
  localparam integer DONE_W = 48;
  localparam [WR_CTX_W-1:0] CTX_ONE = 1;
  localparam [WR_CTX_W-1:0] CTX_LAST = WR_CTX[WR_CTX_W-1:0] - CTX_ONE;
  reg [WR_CTX_W-1:0] done_turn_q;  // context searched first
  reg done_hold_q;
  reg [WR_CTX_W-1:0] done_held_q;
  reg [WR_CTX_W-1:0] done_pick;
  reg done_any;
  reg [WR_CTX_W:0] done_cand;
  wire [WR_CTX_ALL-1:0] done_ok_all = {{(WR_CTX_ALL - WR_CTX) {1'b0}}, done_ok};
  integer dstep;
  always @* begin
    done_pick = done_held_q;
    done_any  = done_hold_q && done_ok_all[done_held_q];
    done_cand = {1'b0, done_turn_q};
    if (!done_any) begin
      for (dstep = WR_CTX - 1; dstep >= 0; dstep = dstep - 1) begin
        done_cand = {1'b0, done_turn_q} + dstep[WR_CTX_W:0];
        if (done_cand >= WR_CTX[WR_CTX_W:0]) begin
          done_cand = done_cand - WR_CTX[WR_CTX_W:0];
        end
        if (done_ok_all[done_cand[WR_CTX_W-1:0]]) begin
          done_pick = done_cand[WR_CTX_W-1:0];
          done_any  = 1'b1;
        end
      end
    end
  end

  assign ctl_slot_ready = run_q && free_any;
  wire slot_hs = ctl_slot_valid && ctl_slot_ready;
  wire done_hs = wr_done_valid && wr_done_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_turn_q <= {WR_CTX_W{1'b0}};
      done_hold_q <= 1'b0;
      done_held_q <= {WR_CTX_W{1'b0}};
    end else if (ctl_clear) begin
      done_turn_q <= {WR_CTX_W{1'b0}};
      done_hold_q <= 1'b0;
      done_held_q <= {WR_CTX_W{1'b0}};
    end else begin
      done_hold_q <= done_any && !wr_done_ready;
      done_held_q <= done_pick;
      if (done_hs) begin
        done_turn_q <= (done_pick == CTX_LAST) ? {WR_CTX_W{1'b0}} : done_pick + CTX_ONE;
      end
    end
  end
  wire [TAB_W-1:0] start_tab = ctl_slot_bank ? tab_recs[TAB_W+:TAB_W] : tab_recs[0+:TAB_W];

  // SLOT AGE
  reg [WR_CTX*WR_CTX-1:0] older_q;
  wire [31:0] start_index = {{(32 - WR_CTX_W) {1'b0}}, free_pick};
  integer oi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= {(WR_CTX * WR_CTX) {1'b0}};
    end else if (ctl_clear) begin
      older_q <= {(WR_CTX * WR_CTX) {1'b0}};
    end else if (slot_hs) begin
      for (oi = 0; oi < WR_CTX; oi = oi + 1) begin
        older_q[oi*WR_CTX+start_index] <= live[oi] && (oi != start_index);
        older_q[start_index*WR_CTX+oi] <= 1'b0;
      end
    end
  end

  assign ctx_older = older_q;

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
  // The set index and MMSE-IRC fields of a W set record, the chunk-end bit of a response
  // tag, the byte count of a zero-fill range and the power flag of a DFT-s-OFDM chunk are
  // not needed here. K_p and the fallback come with the PRB's flag report instead.
  wire unused = ^{
    sol_rpt_info[CM_INFO_IDX_LO+:3],
    sol_rpt_info[CM_INFO_IRC_W-1:CM_INFO_W],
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

  // CHUNK COUNTS
  // The counts of a chunk reach its allocation's counters a cycle after the issue, so the
  // scheduler's staged side item select does not run into the counter adders. A report
  // reads the counters only after the chunk's write response.
  reg cnt_chunk_q;
  reg cnt_tp_q;
  reg [WR_CTX_W-1:0] cnt_ctx_q;
  reg [4:0] cnt_alloc_q;
  reg [3:0] cnt_j_q;
  reg cnt_erase_q;
  reg [7:0] cnt_flags_q;
  reg [31:0] cnt_sat_q;
  reg [31:0] cnt_zero_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_chunk_q <= 1'b0;
      cnt_tp_q <= 1'b0;
    end else if (ctl_clear) begin
      cnt_chunk_q <= 1'b0;
      cnt_tp_q <= 1'b0;
    end else begin
      cnt_chunk_q <= ev_chunk_valid;
      cnt_tp_q <= ev_tp_prb_valid;
    end
  end

  always @(posedge clk) begin
    cnt_ctx_q <= ev_chunk_ctx;
    cnt_alloc_q <= ev_chunk_alloc;
    cnt_j_q <= ev_chunk_j;
    cnt_erase_q <= ev_chunk_erase;
    cnt_flags_q <= ev_chunk_flags;
    cnt_sat_q <= ev_chunk_sat;
    cnt_zero_q <= ev_chunk_zero;
  end

  // PER-CONTEXT STATE
  wire [WR_CTX*ALLOCS-1:0] sol_hits;  // allocations that use the offered W set
  wire [WR_CTX*ALLOCS-1:0] cond_hits;  // allocations on the offered PRB
  wire [2*WR_CTX*ALLOCS-1:0] upd_use;
  wire [WR_CTX-1:0] sum_drop;
  wire [WR_CTX-1:0] sum_fallback;
  wire [WR_CTX-1:0] sum_busy;
  wire [WR_CTX*WR_LAND_W-1:0] sum_landed;
  wire [WR_CTX-1:0] sol_ctx_hit;  // context of the offered set, erased sets included
  wire [WR_CTX-1:0] cond_ctx_hit;
  wire [WR_CTX*8-1:0] slotnum_flat;
  wire [WR_CTX_ALL*DONE_W-1:0] done_info;  // {flags, erased, write errors, slot}, spare entries zero
  wire [WR_CTX-1:0] busy_flat;

  assign done_info[WR_CTX_ALL*DONE_W-1:WR_CTX*DONE_W] = {((WR_CTX_ALL - WR_CTX) * DONE_W) {1'b0}};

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
      wire sol_mine = live_q && !aborted_q && (sol_bank == bank_q) && (sol_slot == slotnum);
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

      assign sol_ctx_hit[gc] = sol_mine;
      assign cond_ctx_hit[gc] = cond_hit;
      assign live[gc] = live_q;
      assign aborted[gc] = aborted_q;
      assign bank[gc] = bank_q;
      assign ctx_aborted[gc] = aborted_q;
      assign ctx_sr[gc*CM_SR_W+:CM_SR_W] = sr_q;
      assign slotnum_flat[gc*8+:8] = slotnum;
      wire [7:0] flags = {
        1'b0,
        sum_fallback[gc],
        |is_bad,
        |is_zfill,
        sum_drop[gc],
        wrerr_q != 16'd0,
        erased_q != 16'd0,
        aborted_q
      };
      assign done_info[gc*DONE_W+:DONE_W] = {flags, erased_q, wrerr_q, slotnum_flat[gc*8+:8]};
      assign busy_flat[gc] = live_q;

      // PER-ALLOCATION STATE
      wire llr_quiet = (pend_q == 6'd0) && (outst_llr_q == 7'd0);

      for (ga = 0; ga < ALLOCS; ga = ga + 1) begin : g_alloc
        localparam integer IDX = gc * ALLOCS + ga;

        cm_wr_alloc #(
            .CTX  (gc),
            .INDEX(ga)
        ) u_alloc (
            .clk            (clk),
            .rst_n          (rst_n),
            .ctl_clear      (ctl_clear),
            .start          (start_c),
            .start_rec      (start_tab[CM_SR_W+ga*CM_AR_W+:CM_AR_W]),
            .start_nalloc   (start_tab[CM_SR_NALLOC_LO+:5]),
            .nalloc         (nalloc),
            .nupd           (nupd),
            .usym_sum       (usym_sum),
            .live           (live_q),
            .aborted        (aborted_q),
            .capture        (capture[gc]),
            .llr_quiet      (llr_quiet),
            .landed         (sum_landed[gc*WR_LAND_W+:WR_LAND_W]),
            .ev_chunk_valid (ev_chunk_valid),
            .ev_chunk_ctx   (ev_chunk_ctx),
            .ev_chunk_alloc (ev_chunk_alloc),
            .ev_chunk_j     (ev_chunk_j),
            .cnt_chunk_valid(cnt_chunk_q),
            .cnt_tp_valid   (cnt_tp_q),
            .cnt_ctx        (cnt_ctx_q),
            .cnt_alloc      (cnt_alloc_q),
            .cnt_j          (cnt_j_q),
            .cnt_erase      (cnt_erase_q),
            .cnt_flags      (cnt_flags_q),
            .cnt_sat        (cnt_sat_q),
            .cnt_zero       (cnt_zero_q),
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
            .ev_tps_dist    (ev_tps_flags[CM_FL_DIST_BURST]),
            .resp_err       (outst_down && resp_err),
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
            .cond_hit       (cond_hit && cond_amap[ga]),
            .ar             (ctx_ar[IDX*CM_AR_W+:CM_AR_W]),
            .ndone          (ctx_ndone[IDX*9+:9]),
            .jdone          (ctx_jdone[IDX*4+:4]),
            .tpmask         (ctx_tpmask[IDX*13+:13]),
            .zf_pend        (zf_pend[ga]),
            .rpt_done       (rpt_done[ga]),
            .rpt_ready      (ctx_rpt_ready[IDX]),
            .acc            (ctx_acc[IDX*WR_ACC_W+:WR_ACC_W]),
            .is_zfill       (is_zfill[ga]),
            .is_bad         (is_bad[ga]),
            .sol_use        (sol_hits[IDX]),
            .cond_use       (cond_hits[IDX]),
            .upd_use        (upd_use[IDX*2+:2])
        );

        assign ctx_zf_pend[IDX] = zf_pend[ga];
      end
    end
  endgenerate

  // REPORT SUMS
  cm_wr_sum #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .start_valid    (slot_hs),
      .start_ctx      (free_pick),
      .ctx_ar         (ctx_ar),
      .sol_rpt_valid  (sol_rpt_valid),
      .sol_rpt_ready  (sol_rpt_ready),
      .sol_rpt_sinr   (sol_rpt_sinr),
      .sol_rpt_mu     (sol_rpt_mu),
      .sol_rpt_drop   (sol_rpt_drop),
      .sol_rpt_vdrop  (sol_rpt_vdrop),
      .sol_hits       (sol_hits),
      .cond_rpt_valid (cond_rpt_valid),
      .cond_rpt_ready (cond_rpt_ready),
      .cond_rpt_clip  (cond_rpt_clip),
      .cond_rpt_dead  (cond_rpt_dead),
      .cond_rpt_nfloor(cond_rpt_nfloor),
      .cond_kp        (cond_rpt_hdr[CM_HDR_KP_LO+:CM_KP_W]),
      .cond_fallback  (cond_rpt_hdr[CM_HDR_FALLBACK]),
      .cond_erase     (cond_rpt_hdr[CM_HDR_ERASE]),
      .cond_rpt_pa    (cond_rpt_pa),
      .cond_hits      (cond_hits),
      .sol_ctx_hit    (sol_ctx_hit),
      .sol_prb        (sol_tag[CM_TAG_PRB_LO+:9]),
      .sol_upd        (sol_upd),
      .cond_ctx_hit   (cond_ctx_hit),
      .cond_prb       (cond_rpt_hdr[CM_HDR_PRB_LO+:9]),
      .ctx_use        (upd_use),
      .rd_req         (sum_req),
      .rd_ctx         (ev_rpd_ctx),
      .rd_alloc       (ev_rpd_alloc),
      .rd_grant       (sum_grant),
      .rd_data        (sum_data),
      .ctx_drop       (sum_drop),
      .ctx_fallback   (sum_fallback),
      .ctx_busy       (sum_busy),
      .ctx_landed     (sum_landed)
  );

  // COMPLETION
  assign wr_done_valid = done_any;
  assign {wr_done_flags, wr_done_erased, wr_done_wrerr, wr_done_slot} = done_info[done_pick*DONE_W+:DONE_W];
  assign ctx_busy = |busy_flat;

endmodule
