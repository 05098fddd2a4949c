module cm_formal_ctx (
    clk,
    rst_n,
    ctl_clear,
    ctl_abort,
    ctl_slot_valid,
    ctl_slot_bank,
    ctl_slot_empty,
    wr_done_ready,
    watch_ctx
);

  localparam integer LAYERS = 4;
  localparam integer ALLOCS = 24;
  localparam integer DONE_GAP = ALLOCS + 2;  // cycles from a finished context to its wr_done

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  localparam integer TAB_W = CM_SR_W + ALLOCS * CM_AR_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [1:0] ctl_abort;
  input wire ctl_slot_valid;
  input wire ctl_slot_bank;
  input wire ctl_slot_empty;
  input wire wr_done_ready;
  input wire [WR_CTX_W-1:0] watch_ctx;  // context the done bound follows

  // FREE EVENTS
  // These are left undriven and become free inputs of the proof.
  wire [2*TAB_W-1:0] tab_recs;
  wire ev_chunk_valid;
  wire [WR_CTX_W-1:0] ev_chunk_ctx;
  wire [4:0] ev_chunk_alloc;
  wire [3:0] ev_chunk_j;
  wire ev_chunk_erase;
  wire [7:0] ev_chunk_flags;
  wire ev_tp_prb_valid;
  wire ev_prb_valid;
  wire [WR_CTX_W-1:0] ev_prb_ctx;
  wire ev_last_valid;
  wire [WR_CTX_W-1:0] ev_last_ctx;
  wire ev_tph_valid;
  wire [WR_CTX_W-1:0] ev_tph_ctx;
  wire [4:0] ev_tph_alloc;
  wire [3:0] ev_tph_j;
  wire ev_tps_valid;
  wire [WR_CTX_W-1:0] ev_tps_ctx;
  wire [4:0] ev_tps_alloc;
  wire [3:0] ev_tps_j;
  wire [7:0] ev_tps_flags;
  wire grant_valid;
  wire [WR_TAG_W-1:0] grant_tag;
  wire resp_valid;
  wire [WR_TAG_W-1:0] resp_tag;
  wire resp_err;
  wire ev_zfa_valid;
  wire [WR_CTX_W-1:0] ev_zfa_ctx;
  wire [4:0] ev_zfa_alloc;
  wire ev_zfd_valid;
  wire [WR_CTX_W-1:0] ev_zfd_ctx;
  wire [4:0] ev_zfd_alloc;
  wire ev_rpd_valid;
  wire [WR_CTX_W-1:0] ev_rpd_ctx;
  wire [4:0] ev_rpd_alloc;
  wire sol_rpt_valid;
  wire [CM_INFO_W-1:0] sol_rpt_info;
  wire cond_rpt_valid;
  wire [CM_HDR_W-1:0] cond_rpt_hdr;
  wire sum_req;

  // UNIT UNDER PROOF
  wire ctl_slot_ready;
  wire [1:0] wr_abort_ack;
  wire [1:0] bank_ctx_valid;
  wire [2*WR_CTX_W-1:0] bank_ctx;
  wire [WR_CTX-1:0] ctx_aborted;
  wire wr_done_valid;

  cm_wr_ctx #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .tab_recs       (tab_recs),
      .ctl_abort      (ctl_abort),
      .ctl_slot_valid (ctl_slot_valid),
      .ctl_slot_ready (ctl_slot_ready),
      .ctl_slot_bank  (ctl_slot_bank),
      .ctl_slot_empty (ctl_slot_empty),
      .wr_abort_ack   (wr_abort_ack),
      .bank_ctx_valid (bank_ctx_valid),
      .bank_ctx       (bank_ctx),
      .ev_chunk_valid (ev_chunk_valid),
      .ev_chunk_ctx   (ev_chunk_ctx),
      .ev_chunk_alloc (ev_chunk_alloc),
      .ev_chunk_j     (ev_chunk_j),
      .ev_chunk_erase (ev_chunk_erase),
      .ev_chunk_flags (ev_chunk_flags),
      .ev_chunk_sat   (32'd0),
      .ev_chunk_zero  (32'd0),
      .ev_tp_prb_valid(ev_tp_prb_valid),
      .ev_prb_valid   (ev_prb_valid),
      .ev_prb_ctx     (ev_prb_ctx),
      .ev_last_valid  (ev_last_valid),
      .ev_last_ctx    (ev_last_ctx),
      .ev_tph_valid   (ev_tph_valid),
      .ev_tph_ctx     (ev_tph_ctx),
      .ev_tph_alloc   (ev_tph_alloc),
      .ev_tph_j       (ev_tph_j),
      .ev_tps_valid   (ev_tps_valid),
      .ev_tps_ctx     (ev_tps_ctx),
      .ev_tps_alloc   (ev_tps_alloc),
      .ev_tps_j       (ev_tps_j),
      .ev_tps_sat     (16'd0),
      .ev_tps_zero    (16'd0),
      .ev_tps_flags   (ev_tps_flags),
      .grant_valid    (grant_valid),
      .grant_tag      (grant_tag),
      .resp_valid     (resp_valid),
      .resp_tag       (resp_tag),
      .resp_err       (resp_err),
      .ev_zfa_valid   (ev_zfa_valid),
      .ev_zfa_ctx     (ev_zfa_ctx),
      .ev_zfa_alloc   (ev_zfa_alloc),
      .ev_zfa_bytes   ({WR_BYTES_W{1'b0}}),
      .ev_zfa_layer   ({WR_CNT_W{1'b0}}),
      .ev_zfd_valid   (ev_zfd_valid),
      .ev_zfd_ctx     (ev_zfd_ctx),
      .ev_zfd_alloc   (ev_zfd_alloc),
      .ev_rpd_valid   (ev_rpd_valid),
      .ev_rpd_ctx     (ev_rpd_ctx),
      .ev_rpd_alloc   (ev_rpd_alloc),
      .sol_rpt_valid  (sol_rpt_valid),
      .sol_rpt_ready  (),
      .sol_rpt_info   (sol_rpt_info),
      .sol_rpt_sinr   ({(LAYERS * CM_SINR_W) {1'b0}}),
      .sol_rpt_mu     ({(LAYERS * CM_MU_W) {1'b0}}),
      .sol_rpt_drop   ({LAYERS{1'b0}}),
      .cond_rpt_valid (cond_rpt_valid),
      .cond_rpt_ready (),
      .cond_rpt_hdr   (cond_rpt_hdr),
      .cond_rpt_clip  (64'd0),
      .cond_rpt_dead  (64'd0),
      .cond_rpt_nfloor(64'd0),
      .sum_req        (sum_req),
      .sum_grant      (),
      .sum_data       (),
      .ctx_ar         (),
      .ctx_sr         (),
      .ctx_aborted    (ctx_aborted),
      .ctx_ndone      (),
      .ctx_jdone      (),
      .ctx_tpmask     (),
      .ctx_zf_pend    (),
      .ctx_rpt_ready  (),
      .ctx_acc        (),
      .ctx_busy       (),
      .wr_done_valid  (wr_done_valid),
      .wr_done_ready  (wr_done_ready),
      .wr_done_slot   (),
      .wr_done_wrerr  (),
      .wr_done_erased (),
      .wr_done_flags  ()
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

  // CONTEXT STATE
  wire [WR_CTX-1:0] live;

  assign live = {u_ctx.g_ctx[2].live_q, u_ctx.g_ctx[1].live_q, u_ctx.g_ctx[0].live_q};

  wire done_hs = wr_done_valid && wr_done_ready;

`ifdef ACK
  // ABORT CAPTURE AND ACKNOWLEDGE
  // A mapped bank whose abort is up is captured by its context in that cycle and
  // acknowledged in the next. A captured context stays aborted and live until its own done
  // handshake.
  reg [1:0] abort_seen_q;
  reg [WR_CTX_W-1:0] abort_ctx_q[0:1];
  reg [WR_CTX-1:0] aborted_q;  // aborted and live
  reg [WR_CTX-1:0] left_q;  // left by its done handshake in the last cycle
  integer b, c;

  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      abort_seen_q[b] <= rst_n && !ctl_clear && ctl_abort[b] && bank_ctx_valid[b];
      abort_ctx_q[b]  <= bank_ctx[b*WR_CTX_W+:WR_CTX_W];
    end
    aborted_q <= ctx_aborted & live & {WR_CTX{!ctl_clear}};
    for (c = 0; c < WR_CTX; c = c + 1) begin
      left_q[c] <= done_hs && (u_ctx.done_pick == c);
    end
  end

  always @(*) begin
    if (!init_q && rst_n && !ctl_clear) begin
      for (b = 0; b < 2; b = b + 1) begin
        if (abort_seen_q[b]) begin
          assert (wr_abort_ack[b]);
          assert (ctx_aborted[abort_ctx_q[b]]);
        end
      end
      for (c = 0; c < WR_CTX; c = c + 1) begin
        if (aborted_q[c] && !left_q[c]) begin
          assert (ctx_aborted[c]);
          assert (live[c]);
        end
      end
    end
  end

  always @(*) begin
    if (!init_q && rst_n) begin
      cover (abort_seen_q[1] && live == 3'b111);
    end
  end
`endif

`ifdef OLDER
  // START ORDER
  // Among live contexts the older matrix is a strict order. The contexts older than a
  // live context are among those that were live at its start and have not started a
  // slot since, so at most two.
  wire [WR_CTX*WR_CTX-1:0] older = u_ctx.older_q;
  wire slot_hs = ctl_slot_valid && ctl_slot_ready;
  wire [WR_CTX_W-1:0] start_ctx = u_ctx.free_pick;
  reg [WR_CTX*WR_CTX-1:0] ahead_q;  // [x * WR_CTX + c]: x was live at the start of c and has not restarted
  integer x, y, z;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= {(WR_CTX * WR_CTX) {1'b0}};
    end else if (ctl_clear) begin
      ahead_q <= {(WR_CTX * WR_CTX) {1'b0}};
    end else if (slot_hs) begin
      for (x = 0; x < WR_CTX; x = x + 1) begin
        ahead_q[x*WR_CTX+start_ctx] <= live[x] && x != start_ctx;
        ahead_q[start_ctx*WR_CTX+x] <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (!init_q && rst_n && !ctl_clear) begin
      for (x = 0; x < WR_CTX; x = x + 1) begin
        assert (!older[x*WR_CTX+x]);
        for (y = 0; y < WR_CTX; y = y + 1) begin
          if (live[x] && live[y]) begin
            if (older[x*WR_CTX+y]) assert (ahead_q[x*WR_CTX+y]);
            if (x != y) assert (older[x*WR_CTX+y] != older[y*WR_CTX+x]);
            for (z = 0; z < WR_CTX; z = z + 1) begin
              if (live[z] && older[x*WR_CTX+y] && older[y*WR_CTX+z]) assert (older[x*WR_CTX+z]);
            end
          end
        end
      end
    end
  end
`endif
`ifdef DONE
  // COMPLETION OF A FINISHED CONTEXT
  // Once the watched context is aborted, every report is done, no zero-fill mark is up,
  // no chunk waits for its grant and no burst waits for its B response, the context offers
  // its wr_done within DONE_GAP cycles and keeps offering it until the handshake, and at
  // most two other contexts are taken first. Its sources have finished, so no event names
  // it any more.
  wire [WR_CTX-1:0] rpt_all;
  wire [WR_CTX-1:0] zf_any;
  wire [WR_CTX-1:0] quiet;
  genvar gc;

  generate
    for (gc = 0; gc < WR_CTX; gc = gc + 1) begin : g_fin
      wire [ALLOCS-1:0] rpt;
      wire [ALLOCS-1:0] zf;
      genvar ga;
      for (ga = 0; ga < ALLOCS; ga = ga + 1) begin : g_alloc
        assign rpt[ga] = u_ctx.g_ctx[gc].g_alloc[ga].u_alloc.rpt_done_q;
        assign zf[ga]  = u_ctx.g_ctx[gc].g_alloc[ga].u_alloc.zf_pend_q;
      end
      assign rpt_all[gc] = &rpt;
      assign zf_any[gc] = |zf;
      assign quiet[gc] = (u_ctx.g_ctx[gc].pend_q == 6'd0) && (u_ctx.g_ctx[gc].outst_q == 7'd0);
    end
  endgenerate

  wire finished = live[watch_ctx] && ctx_aborted[watch_ctx] && rpt_all[watch_ctx]
      && !zf_any[watch_ctx] && quiet[watch_ctx];
  wire named = (ev_chunk_valid && ev_chunk_ctx == watch_ctx)
      || (ev_tph_valid && ev_tph_ctx == watch_ctx)
      || (grant_valid && grant_tag[WR_TAG_SRC_LO+:3] != WR_SRC_CQE[2:0]
          && grant_tag[WR_TAG_CTX_LO+:WR_CTX_W] == watch_ctx)
      || (resp_valid && resp_tag[WR_TAG_SRC_LO+:3] != WR_SRC_CQE[2:0]
          && resp_tag[WR_TAG_CTX_LO+:WR_CTX_W] == watch_ctx)
      || (ev_rpd_valid && ev_rpd_ctx == watch_ctx)
      || (ev_zfd_valid && ev_zfd_ctx == watch_ctx);
  reg [WR_CTX_W-1:0] watch_q;
  reg [5:0] wait_q;
  reg offered_q;  // offered in the last cycle and not taken
  reg [1:0] passed_q;  // cycles with wr_done_ready in which another context was taken

  always @(posedge clk) begin
    watch_q <= watch_ctx;
  end

  always @(*) begin
    if (!init_q) begin
      assume (watch_ctx == watch_q);
      assume (watch_ctx < WR_CTX);
      assume (!ctl_clear);
      if (finished) assume (!named);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 6'd0;
      offered_q <= 1'b0;
      passed_q <= 2'd0;
    end else begin
      wait_q <= (finished && !u_ctx.done_ok[watch_ctx]) ? wait_q + 6'd1 : 6'd0;
      offered_q <= finished && u_ctx.done_ok[watch_ctx]
          && !(done_hs && u_ctx.done_pick == watch_ctx);
      if (!(finished && u_ctx.done_ok[watch_ctx]) || (done_hs && u_ctx.done_pick == watch_ctx)) begin
        passed_q <= 2'd0;
      end else if (wr_done_ready) begin
        passed_q <= passed_q + 2'd1;
      end
    end
  end

  // Contexts that can still be taken before the watched one: those the search meets
  // before it, or a held offer of another context and the contexts after that one, as
  // the hold lapses when the held context stops being complete.
  wire [WR_CTX_W-1:0] turn = u_ctx.done_turn_q;
  wire [WR_CTX_W-1:0] held = u_ctx.done_held_q;
  wire hold_other = u_ctx.done_hold_q && held != watch_ctx;
  wire [1:0] search_gap = ring_gap(turn, watch_ctx);
  wire [1:0] held_gap = 2'd1 + ring_gap(held + 2'd1 == 2'd3 ? 2'd0 : held + 2'd1, watch_ctx);
  wire [1:0] ahead = hold_other ? (held_gap > search_gap ? held_gap : search_gap)
      : u_ctx.done_hold_q ? 2'd0 : search_gap;

  function automatic [1:0] ring_gap(input [1:0] from, input [1:0] to);
    ring_gap = (to >= from) ? to - from : to + 2'd3 - from;
  endfunction

  // Helpers: the context's own walk of the sums unit, started before its abort, is the only
  // thing it can wait for, and that walk clears one allocation per cycle.
  wire [ALLOCS-1:0] walk = u_ctx.u_sum.walk_q;
  reg [5:0] walk_left;
  integer a;

  always @(*) begin
    walk_left = 6'd0;
    for (a = 0; a < ALLOCS; a = a + 1) walk_left = walk_left + {5'd0, walk[a]};
  end

  always @(*) begin
    if (!init_q) begin
      assert (wait_q < DONE_GAP);
      if (offered_q) assert (u_ctx.done_ok[watch_ctx]);
`ifndef COVER
      if (finished && u_ctx.done_ok[watch_ctx]) begin
        assert (passed_q <= 2'd2);
        assert ({1'b0, passed_q} + {1'b0, ahead} <= 3'd2);
      end
`else
      cover (finished && done_hs && u_ctx.done_pick == watch_ctx && passed_q == 2'd2);
`endif
      assert (turn < WR_CTX && held < WR_CTX);
      if (finished && wait_q != 6'd0) begin
        if (walk != {ALLOCS{1'b0}}) begin
          assert (u_ctx.u_sum.walk_ctx_q == watch_ctx);
          assert (wait_q + walk_left <= ALLOCS);
        end else begin
          assert (wait_q <= ALLOCS + 1);
        end
      end
    end
  end
`endif

endmodule
