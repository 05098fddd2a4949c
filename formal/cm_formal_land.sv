module cm_formal_land (
    clk,
    rst_n,
    ctl_clear
);

  localparam integer LAYERS = 4;
  localparam integer ALLOCS = 24;
  localparam integer WATCH_CTX = 1;
  localparam integer WATCH_ALLOC = 5;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  localparam integer ENTRIES = WR_CTX * ALLOCS;
  localparam integer ENTRY = WATCH_CTX * ALLOCS + WATCH_ALLOC;
  localparam [WR_CTX_W-1:0] WCTX = WATCH_CTX[WR_CTX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  // FREE INPUTS
  // These are left undriven and become free inputs of the proof.
  wire other_start;
  wire [WR_CTX_W-1:0] other_ctx;
  wire watch_start;
  wire watch_finish;
  wire [ENTRIES*CM_AR_W-1:0] ctx_ar;
  wire sol_rpt_valid;
  wire [ENTRIES-1:0] sol_hits;
  wire [WR_CTX-1:0] sol_ctx_hit;
  wire [8:0] sol_prb;
  wire sol_upd;
  wire cond_rpt_valid;
  wire [ENTRIES-1:0] cond_hits;
  wire [WR_CTX-1:0] cond_ctx_hit;
  wire [8:0] cond_prb;
  wire rd_req;
  wire [WR_CTX_W-1:0] rd_ctx;
  wire [4:0] rd_alloc;
  wire [CM_AR_W-1:0] start_rec;
  wire [4:0] nalloc;
  wire [1:0] nupd;
  wire [4:0] usym_sum;
  wire llr_quiet;
  wire ev_chunk_valid;
  wire [WR_CTX_W-1:0] ev_chunk_ctx;
  wire [4:0] ev_chunk_alloc;
  wire [3:0] ev_chunk_j;
  wire ev_tph_valid;
  wire [WR_CTX_W-1:0] ev_tph_ctx;
  wire [4:0] ev_tph_alloc;
  wire [3:0] ev_tph_j;
  wire ev_rpd_valid;
  wire [WR_CTX_W-1:0] ev_rpd_ctx;
  wire [4:0] ev_rpd_alloc;

  // UNITS UNDER PROOF
  wire sol_rpt_ready;
  wire cond_rpt_ready;
  wire rd_grant;
  wire [WR_CTX-1:0] ctx_busy;
  wire [WR_CTX*WR_LAND_W-1:0] ctx_landed;
  wire rpt_ready;

  reg live_q;  // the watched context runs a slot

  wire start_valid = watch_start || other_start;
  wire [WR_CTX_W-1:0] start_ctx = watch_start ? WCTX : other_ctx;

  cm_wr_sum #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .start_valid    (start_valid),
      .start_ctx      (start_ctx),
      .ctx_ar         (ctx_ar),
      .sol_rpt_valid  (sol_rpt_valid),
      .sol_rpt_ready  (sol_rpt_ready),
      .sol_rpt_sinr   ({(LAYERS * CM_SINR_W) {1'b0}}),
      .sol_rpt_mu     ({(LAYERS * CM_MU_W) {1'b0}}),
      .sol_rpt_drop   ({LAYERS{1'b0}}),
      .sol_hits       (sol_hits),
      .cond_rpt_valid (cond_rpt_valid),
      .cond_rpt_ready (cond_rpt_ready),
      .cond_rpt_clip  (64'd0),
      .cond_rpt_dead  (64'd0),
      .cond_rpt_nfloor(64'd0),
      .cond_hits      (cond_hits),
      .sol_ctx_hit    (sol_ctx_hit),
      .sol_prb        (sol_prb),
      .sol_upd        (sol_upd),
      .cond_ctx_hit   (cond_ctx_hit),
      .cond_prb       (cond_prb),
      .rd_req         (rd_req),
      .rd_ctx         (rd_ctx),
      .rd_alloc       (rd_alloc),
      .rd_grant       (rd_grant),
      .rd_data        (),
      .ctx_drop       (),
      .ctx_busy       (ctx_busy),
      .ctx_landed     (ctx_landed)
  );

  cm_wr_alloc #(
      .CTX  (WATCH_CTX),
      .INDEX(WATCH_ALLOC)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .start          (watch_start),
      .start_rec      (start_rec),
      .start_nalloc   (nalloc),
      .nalloc         (nalloc),
      .nupd           (nupd),
      .usym_sum       (usym_sum),
      .live           (live_q),
      .aborted        (1'b0),
      .capture        (1'b0),
      .llr_quiet      (llr_quiet),
      .landed         (ctx_landed[WATCH_CTX*WR_LAND_W+:WR_LAND_W]),
      .ev_chunk_valid (ev_chunk_valid),
      .ev_chunk_ctx   (ev_chunk_ctx),
      .ev_chunk_alloc (ev_chunk_alloc),
      .ev_chunk_j     (ev_chunk_j),
      .cnt_chunk_valid(1'b0),
      .cnt_tp_valid   (1'b0),
      .cnt_ctx        ({WR_CTX_W{1'b0}}),
      .cnt_alloc      (5'd0),
      .cnt_j          (4'd0),
      .cnt_erase      (1'b0),
      .cnt_flags      (8'd0),
      .cnt_sat        (32'd0),
      .cnt_zero       (32'd0),
      .ev_tph_valid   (ev_tph_valid),
      .ev_tph_ctx     (ev_tph_ctx),
      .ev_tph_alloc   (ev_tph_alloc),
      .ev_tph_j       (ev_tph_j),
      .ev_tps_valid   (1'b0),
      .ev_tps_ctx     ({WR_CTX_W{1'b0}}),
      .ev_tps_alloc   (5'd0),
      .ev_tps_j       (4'd0),
      .ev_tps_sat     (16'd0),
      .ev_tps_zero    (16'd0),
      .ev_tps_dist    (1'b0),
      .resp_err       (1'b0),
      .resp_alloc     (5'd0),
      .ev_zfa_valid   (1'b0),
      .ev_zfa_ctx     ({WR_CTX_W{1'b0}}),
      .ev_zfa_alloc   (5'd0),
      .ev_zfa_layer   ({WR_CNT_W{1'b0}}),
      .ev_zfd_valid   (1'b0),
      .ev_zfd_ctx     ({WR_CTX_W{1'b0}}),
      .ev_zfd_alloc   (5'd0),
      .ev_rpd_valid   (ev_rpd_valid),
      .ev_rpd_ctx     (ev_rpd_ctx),
      .ev_rpd_alloc   (ev_rpd_alloc),
      .sol_hit        (1'b0),
      .sol_upd        (1'b0),
      .sol_lmask      (16'd0),
      .sol_owner      (80'd0),
      .cond_hit       (1'b0),
      .ar             (),
      .ndone          (),
      .jdone          (),
      .tpmask         (),
      .zf_pend        (),
      .rpt_done       (),
      .rpt_ready      (rpt_ready),
      .acc            (),
      .is_zfill       (),
      .is_bad         (),
      .sol_use        (),
      .cond_use       ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // WATCHED SLOT
  // The watched allocation is admitted, CP-OFDM or DFT-s-OFDM, ends by PRB 273 and is not
  // aborted. Its context runs one slot at a time, takes records only while it runs, and
  // finishes only when the sums unit holds no record of it, as its done condition
  // requires. The slot record fields stay as they were at the start.
  wire rec_active = start_rec[CM_AR_ACTIVE];
  wire rec_zfill = start_rec[CM_AR_ZFILL];
  wire [8:0] rec_prb0 = start_rec[CM_AR_PRB0_LO+:9];
  wire [8:0] rec_nprb = start_rec[CM_AR_NPRB_LO+:9];
  wire [8:0] ar_prb0 = u_alloc.ar_q[CM_AR_PRB0_LO+:9];
  wire [8:0] ar_nprb = u_alloc.ar_q[CM_AR_NPRB_LO+:9];
  wire [9:0] prb_end = {1'b0, ar_prb0} + {1'b0, ar_nprb};
  wire [8:0] last_prb = prb_end[8:0] - 9'd1;
  wire use0 = u_alloc.use0;  // updates selected by the allocation's data symbols
  wire use1 = u_alloc.use1;

  wire sol_take = sol_rpt_valid && sol_rpt_ready;
  wire cond_take = cond_rpt_valid && cond_rpt_ready;
  wire sol_mine = sol_take && sol_ctx_hit[WATCH_CTX];
  wire cond_mine = cond_take && cond_ctx_hit[WATCH_CTX];
  wire drained = u_sum.walk_q == {ALLOCS{1'b0}} && !u_sum.upd_valid_q;
  reg open_q;  // a record of the context was taken and its writes are not all done
  reg [4:0] nalloc_q;
  reg [1:0] nupd_q;
  reg [4:0] usym_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      if (watch_start) live_q <= 1'b1;
      else if (watch_finish) live_q <= 1'b0;
      if (sol_mine || cond_mine) open_q <= 1'b1;
      else if (drained) open_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    nalloc_q <= nalloc;
    nupd_q   <= nupd;
    usym_q   <= usym_sum;
  end

  integer c;

  always @(*) begin
    if (!init_q) begin
      assume (!ctl_clear);
      if (watch_start) begin
        assume (!live_q);
        assume (rec_active && !rec_zfill && WATCH_ALLOC < nalloc);
        assume (rec_nprb != 9'd0 && {1'b0, rec_prb0} + {1'b0, rec_nprb} <= 10'd273);
      end
      if (other_start) assume (other_ctx != WCTX && other_ctx < WR_CTX);
      if (!watch_start) assume (nalloc == nalloc_q && nupd == nupd_q && usym_sum == usym_q);
      if (watch_finish) assume (live_q && !open_q && !sol_mine && !cond_mine);

      // A record belongs to one context, and only to one that runs a slot.
      assume ((sol_ctx_hit & (sol_ctx_hit - 1'b1)) == {WR_CTX{1'b0}});
      assume ((cond_ctx_hit & (cond_ctx_hit - 1'b1)) == {WR_CTX{1'b0}});
      for (c = 0; c < WR_CTX; c = c + 1) begin
        if (!sol_ctx_hit[c]) assume (sol_hits[c*ALLOCS+:ALLOCS] == {ALLOCS{1'b0}});
        if (!cond_ctx_hit[c]) assume (cond_hits[c*ALLOCS+:ALLOCS] == {ALLOCS{1'b0}});
      end
      if (!live_q) assume (!sol_ctx_hit[WATCH_CTX] && !cond_ctx_hit[WATCH_CTX]);
      if (sol_ctx_hit[WATCH_CTX] || cond_ctx_hit[WATCH_CTX]) assume (!watch_start);
    end
  end

  // RECORD ORDER
  // Records of one kind (sets of update 0, sets of update 1, antenna records) reach the
  // sums in PRB order, one per PRB, and a record past the watched allocation's last PRB comes only
  // after the record of that kind on its last PRB. The sums are held back arbitrarily.
  wire [1:0] take_kind = sol_take ? {1'b0, sol_upd} : 2'd2;
  wire [8:0] take_prb = sol_take ? sol_prb : cond_prb;
  wire offer_mine_sol = sol_rpt_valid && sol_ctx_hit[WATCH_CTX];
  wire offer_mine_cond = cond_rpt_valid && cond_ctx_hit[WATCH_CTX];
  reg [8:0] top_q[0:2];  // PRB of the last record of each kind taken in the slot
  reg [2:0] any_q;  // a record of the kind was taken in the slot
  reg [2:0] seen_last_q;  // the record of the kind on the last PRB was taken
  reg write_open_q;  // a record that hits the watched allocation has not written it yet
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_q <= 3'd0;
      seen_last_q <= 3'd0;
      write_open_q <= 1'b0;
      for (k = 0; k < 3; k = k + 1) top_q[k] <= 9'd0;
    end else if (watch_start) begin
      any_q <= 3'd0;
      seen_last_q <= 3'd0;
      write_open_q <= 1'b0;
    end else begin
      if (sol_mine || cond_mine) begin
        any_q[take_kind] <= 1'b1;
        top_q[take_kind] <= take_prb;
        if (take_prb == last_prb) seen_last_q[take_kind] <= 1'b1;
      end
      if ((sol_take && sol_hits[ENTRY]) || (cond_take && cond_hits[ENTRY])) begin
        write_open_q <= 1'b1;
      end else if (u_sum.upd_valid_q && u_sum.upd_entry_q == ENTRY[6:0]) begin
        write_open_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (!init_q) begin
      // A record hits an allocation only on the allocation's own PRBs, and a set only an
      // allocation that uses its update.
      if (sol_hits[ENTRY]) assume (sol_prb >= ar_prb0 && sol_prb <= last_prb);
      if (sol_hits[ENTRY]) assume (sol_upd ? use1 : use0);
      if (cond_hits[ENTRY]) assume (cond_prb >= ar_prb0 && cond_prb <= last_prb);
      if (offer_mine_sol) begin
        if (any_q[{1'b0, sol_upd}]) assume (sol_prb > top_q[{1'b0, sol_upd}]);
        if (sol_prb > last_prb) assume (seen_last_q[{1'b0, sol_upd}]);
        assume ({1'b0, sol_prb} < 10'd273);
      end
      if (offer_mine_cond) begin
        if (any_q[2]) assume (cond_prb > top_q[2]);
        if (cond_prb > last_prb) assume (seen_last_q[2]);
        assume ({1'b0, cond_prb} < 10'd273);
      end
    end
  end

  // PROPERTY
  // The watched allocation is ready for its report only once the records of every kind it
  // uses on its last PRB have been taken and every write of its sums word is done.

`ifdef COVER
  always @(*) begin
    if (!init_q) cover (rpt_ready && use0 && use1 && ar_nprb > 9'd1);
  end
`endif

  // A report done event ends the allocation's readiness until its context starts again,
  // so no report is built twice in one slot.
  reg reported_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reported_q <= 1'b0;
    else if (watch_start) reported_q <= 1'b0;
    else if (ev_rpd_valid && ev_rpd_ctx == WCTX && ev_rpd_alloc == WATCH_ALLOC[4:0]) reported_q <= 1'b1;
  end

  always @(*) begin
    if (!init_q) begin
      if (reported_q) assert (!rpt_ready && u_alloc.rpt_done_q);
      if (rpt_ready) begin
        assert (seen_last_q[2]);
        assert (!use0 || seen_last_q[0]);
        assert (!use1 || seen_last_q[1]);
        assert (!write_open_q);
      end
    end
  end

`ifdef HELP
  // HELPERS
  // The marks of the watched context follow the records it has taken: a record waits in
  // the landing register until its walk and update are done, then its mark is one more
  // than its PRB. Records of a kind come in strictly ascending PRBs, so the mark of a kind
  // is one more than the top PRB taken once nothing of that kind waits.
  wire [WR_MARK_W-1:0] mark[0:2];
  wire landing_mine = u_sum.land_valid_q && u_sum.land_ctx_q[WATCH_CTX];
  wire [1:0] land_kind = u_sum.land_kind_q;
  wire [2:0] kind_used = {1'b1, use1, use0};

  genvar gk;
  generate
    for (gk = 0; gk < 3; gk = gk + 1) begin : g_mark
      assign mark[gk] = ctx_landed[WATCH_CTX*WR_LAND_W+gk*WR_MARK_W+:WR_MARK_W];
    end
  endgenerate

  always @(*) begin
    if (!init_q) begin
      assert (open_q == landing_mine && land_kind != 2'd3);
      if (landing_mine) begin
        assert (land_kind != 2'd3 && any_q[land_kind] && u_sum.land_prb_q == top_q[land_kind]);
      end
      for (k = 0; k < 3; k = k + 1) begin
        if (!any_q[k]) assert (mark[k] == 9'd0);
        if (any_q[k]) assert ({1'b0, top_q[k]} < 10'd273);
        if (any_q[k] && landing_mine && land_kind == k) assert (mark[k] <= top_q[k]);
        if (any_q[k] && !(landing_mine && land_kind == k)) assert ({1'b0, mark[k]} == {1'b0, top_q[k]} + 10'd1);
        assert (seen_last_q[k] == (any_q[k] && top_q[k] >= last_prb));
        if (!watch_start && u_alloc.sums_landed_q && kind_used[k]) assert ({1'b0, mark[k]} >= prb_end);
      end
      if (write_open_q) begin
        assert (landing_mine && kind_used[land_kind] && top_q[land_kind] <= last_prb);
        assert ((u_sum.walk_q[WATCH_ALLOC] && u_sum.walk_ctx_q == WCTX)
            || (u_sum.upd_valid_q && u_sum.upd_entry_q == ENTRY[6:0]));
      end
      if (!live_q) assert (!open_q && !write_open_q);
      if (!u_alloc.rpt_done_q) begin
        assert (u_alloc.ar_q[CM_AR_ACTIVE] && !u_alloc.ar_q[CM_AR_ZFILL]);
        assert (ar_nprb != 9'd0 && prb_end <= 10'd273);
      end
      assert ((u_sum.land_ctx_q & (u_sum.land_ctx_q - 1'b1)) == {WR_CTX{1'b0}});
    end
  end
`endif

endmodule
