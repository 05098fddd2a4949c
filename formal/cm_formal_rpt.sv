module cm_formal_rpt (
    clk,
    rst_n,
    ctl_clear,
    ctx_ar,
    ctx_acc,
    ctx_sr,
    ctx_aborted,
    ctx_rpt_ready,
    ctx_older,
    grant_valid,
    grant_tag,
    ev_chunk_valid,
    ev_chunk_ctx,
    ev_tph_valid,
    ev_tph_ctx,
    sum_grant,
    sum_data,
    grant,
    take
);

  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [WR_CTX*ALLOCS*CM_AR_W-1:0] ctx_ar;
  input wire [WR_CTX*ALLOCS*WR_ACC_W-1:0] ctx_acc;
  input wire [WR_CTX*CM_SR_W-1:0] ctx_sr;
  input wire [WR_CTX-1:0] ctx_aborted;
  input wire [WR_CTX*ALLOCS-1:0] ctx_rpt_ready;
  input wire [WR_CTX*WR_CTX-1:0] ctx_older;
  input wire grant_valid;
  input wire [WR_TAG_W-1:0] grant_tag;
  input wire ev_chunk_valid;
  input wire [WR_CTX_W-1:0] ev_chunk_ctx;
  input wire ev_tph_valid;
  input wire [WR_CTX_W-1:0] ev_tph_ctx;
  input wire sum_grant;
  input wire [WR_SUM_W-1:0] sum_data;
  input wire grant;
  input wire take;

  // UNIT UNDER PROOF
  wire sum_req;
  wire ev_done_valid;
  wire req_valid;

  cm_wr_rpt #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_rpt (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .ctx_ar       (ctx_ar),
      .ctx_acc      (ctx_acc),
      .ctx_sr       (ctx_sr),
      .ctx_aborted  (ctx_aborted),
      .ctx_rpt_ready(ctx_rpt_ready),
      .ctx_older    (ctx_older),
      .grant_valid  (grant_valid),
      .grant_tag    (grant_tag),
      .ev_chunk_valid(ev_chunk_valid),
      .ev_chunk_ctx (ev_chunk_ctx),
      .ev_tph_valid (ev_tph_valid),
      .ev_tph_ctx   (ev_tph_ctx),
      .sum_req      (sum_req),
      .sum_grant    (sum_grant),
      .sum_data     (sum_data),
      .ev_done_valid(ev_done_valid),
      .ev_done_ctx  (),
      .ev_done_alloc(),
      .req_valid    (req_valid),
      .req_addr     (),
      .req_len      (),
      .req_tag      (),
      .grant        (grant),
      .take         (take),
      .beat_data    (),
      .beat_strb    ()
  );

  // RESET
  reg init_q = 1'b1;
  reg init_late_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
    init_late_q <= init_q;
  end

  // ENVIRONMENT
  // The sums RAM grants only a request, and the arbiter grants only an offered burst once
  // the previous burst's beats have gone (or with its last beat) and takes only a waiting
  // beat.
  wire beat_valid = u_rpt.pl_beat_valid;
  wire [8:0] beats_left = u_rpt.u_burst.push_q;

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    assume (!ctl_clear);
    if (!init_q) begin
      if (sum_grant) assume (sum_req);
      if (grant) assume (req_valid && (beats_left == 9'd0 || (beats_left == 9'd1 && take)));
      if (take) assume (beat_valid);
      assume (grant == (grant_valid && grant_tag[WR_TAG_SRC_LO+:3] == WR_SRC_RPT[2:0]));
    end
  end

  // OWN CYCLES OF A REPORT
  // A cycle of a report with no sums read waiting, no request up and no beat waiting is
  // the writer's own. A first burst held back until the report is ready again counts as a
  // request up. A report spends at most 47 own cycles: the sums step, 43 divider steps,
  // the build and load steps and the planner's last idle cycle.
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIV = 3'd1;
  localparam [2:0] ST_BUILD = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_READ = 3'd6;
  localparam [2:0] ST_SUMS = 3'd7;

  wire [2:0] state = u_rpt.state_q;
  wire [5:0] step = u_rpt.step_q;
  reg [6:0] own_q;

  // CONTEXT CONTRACT
  // A report's ready bit falls only in the cycle after a grant of an LLR or zero-fill
  // burst of its context, a chunk formed for the context, the context's abort or the
  // report's own done event, as the ready term of cm_wr_alloc gives (read from the RTL,
  // with the landed marks rising while a context keeps its slot).
  reg [WR_CTX*ALLOCS-1:0] ready_q;
  reg [WR_CTX-1:0] aborted_hq;
  reg [WR_CTX-1:0] started_q;  // an LLR write of the context started
  reg done_q;
  reg [WR_CTX_W-1:0] done_ctx_q;
  reg [4:0] done_alloc_q;
  integer k;

  always @(posedge clk) begin
    ready_q <= ctx_rpt_ready;
    aborted_hq <= ctx_aborted;
    done_q <= ev_done_valid;
    done_ctx_q <= u_rpt.ev_done_ctx;
    done_alloc_q <= u_rpt.ev_done_alloc;
    for (k = 0; k < WR_CTX; k = k + 1) begin
      started_q[k] <= (grant_valid && grant_tag[WR_TAG_SRC_LO+:3] != WR_SRC_RPT[2:0]
          && grant_tag[WR_TAG_SRC_LO+:3] != WR_SRC_CQE[2:0]
          && grant_tag[WR_TAG_CTX_LO+:WR_CTX_W] == k)
          || (ev_chunk_valid && ev_chunk_ctx == k) || (ev_tph_valid && ev_tph_ctx == k);
    end
  end

  // The order proof takes the ready bits free.
`ifndef ORDER
  always @(*) begin
    if (!init_q && !init_late_q) begin
      // A context stays aborted while a report of it is being built.
      if (state != ST_IDLE && aborted_hq[u_rpt.ctx_q]) assume (ctx_aborted[u_rpt.ctx_q]);
      for (k = 0; k < WR_CTX * ALLOCS; k = k + 1) begin
        if (ready_q[k] && !started_q[k/ALLOCS] && ctx_aborted[k/ALLOCS] == aborted_hq[k/ALLOCS]
            && !(done_q && done_ctx_q == k / ALLOCS && done_alloc_q == k % ALLOCS)) begin
          assume (ctx_rpt_ready[k]);
        end
      end
    end
  end
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_q <= 7'd0;
    else if (state == ST_IDLE) own_q <= 7'd0;
    else if (state != ST_READ && !u_rpt.pl_req_valid && !beat_valid) own_q <= own_q + 7'd1;
  end

`ifndef ORDER
  always @(*) begin
    if (!init_q) begin
      if (state != ST_RUN) assert (u_rpt.planner_idle);
      if (state == ST_READ || state == ST_SUMS) assert (own_q == 7'd0);
      if (state == ST_DIV) assert (step <= 6'd42 && own_q <= 7'd1 + {1'b0, step});
      if (state == ST_BUILD) assert (own_q <= 7'd44);
      if (state == ST_LOAD) assert (own_q <= 7'd45);
      if (state == ST_RUN) assert (own_q <= 7'd46);
      if (state == ST_DONE) assert (own_q <= 7'd47);

      // The first burst is requested only while the report is ready and built for its
      // slot's abort state, never for a report address off its 64-byte line, and only an
      // admitted or zero-filled allocation's report has the aborted flag.
      if (state != ST_IDLE) assert (u_rpt.ctx_q < WR_CTX && u_rpt.alloc_q < ALLOCS);
      if (state != ST_IDLE && u_rpt.aborted_q && !init_late_q) assert (aborted_hq[u_rpt.ctx_q]);
      if (state != ST_IDLE && state != ST_READ && state != ST_DONE && !init_late_q) begin
        assert (u_rpt.gate_q == (ready_q[{5'd0, u_rpt.ctx_q}*ALLOCS[6:0]+{2'd0, u_rpt.alloc_q}]
            && !started_q[u_rpt.ctx_q]));
      end
      if (req_valid && !u_rpt.issued_q) begin
        assert (ctx_rpt_ready[{5'd0, u_rpt.ctx_q}*ALLOCS[6:0]+{2'd0, u_rpt.alloc_q}]);
        assert (ctx_aborted[u_rpt.ctx_q] == u_rpt.aborted_q);
      end
      if (state != ST_IDLE && state != ST_DONE) begin
        assert (u_rpt.rec_q[CM_AR_REPORT_LO+:6] == 6'd0);
      end
      if (state == ST_LOAD || state == ST_RUN) begin
        assert (!u_rpt.img_q[32] || u_rpt.rec_active || u_rpt.rec_zfill);
      end
    end
  end
`endif

`ifdef ORDER
  // REPORT ORDER
  // The contexts with a ready report are in start order (the older matrix is a strict
  // order among them). A report is then taken ahead of a ready report of the watched
  // allocation only if its slot is older or it is of the same slot with a lower index.
  reg [WR_CTX_W-1:0] watch_ctx_q;
  reg [4:0] watch_alloc_q;
  wire [WR_CTX_W-1:0] watch_ctx;
  wire [4:0] watch_alloc;
  wire [WR_CTX*ALLOCS-1:0] ready = ctx_rpt_ready;
  wire [WR_CTX-1:0] live_ready;
  wire [6:0] watch_slot = {5'd0, watch_ctx} * ALLOCS[6:0] + {2'd0, watch_alloc};
  wire picking = state == ST_IDLE && u_rpt.pick_valid;
  wire [WR_CTX_W-1:0] pick_ctx = u_rpt.pick_ctx;
  wire [4:0] pick_alloc = u_rpt.pick_alloc;
  integer x, y, z;

  genvar gr;
  generate
    for (gr = 0; gr < WR_CTX; gr = gr + 1) begin : g_ready
      assign live_ready[gr] = ready[gr*ALLOCS+:ALLOCS] != {ALLOCS{1'b0}};
    end
  endgenerate

  // The done event of a report names the report picked last.
  reg [WR_CTX_W-1:0] picked_ctx_q;
  reg [4:0] picked_alloc_q;

  always @(posedge clk) begin
    watch_ctx_q <= watch_ctx;
    watch_alloc_q <= watch_alloc;
    if (picking) begin
      picked_ctx_q <= pick_ctx;
      picked_alloc_q <= pick_alloc;
    end
  end

  always @(*) begin
    if (!init_q) begin
      assume (watch_ctx == watch_ctx_q && watch_alloc == watch_alloc_q);
      assume (watch_ctx < WR_CTX && watch_alloc < ALLOCS);
      for (x = 0; x < WR_CTX; x = x + 1) begin
        for (y = 0; y < WR_CTX; y = y + 1) begin
          if (live_ready[x] && live_ready[y]) begin
            if (x == y) assume (!ctx_older[x*WR_CTX+y]);
            else assume (ctx_older[x*WR_CTX+y] != ctx_older[y*WR_CTX+x]);
            for (z = 0; z < WR_CTX; z = z + 1) begin
              if (live_ready[z] && ctx_older[x*WR_CTX+y] && ctx_older[y*WR_CTX+z]) begin
                assume (ctx_older[x*WR_CTX+z]);
              end
            end
          end
        end
      end
      if (state != ST_IDLE) assert (u_rpt.ctx_q == picked_ctx_q && u_rpt.alloc_q == picked_alloc_q);
      if (state == ST_DONE) begin
        assert (u_rpt.ev_done_valid && u_rpt.ev_done_ctx == picked_ctx_q);
        assert (u_rpt.ev_done_alloc == picked_alloc_q);
      end
      if (picking && ready[watch_slot]) begin
        assert (ready[{5'd0, pick_ctx} * ALLOCS[6:0] + {2'd0, pick_alloc}]);
        assert ((pick_ctx == watch_ctx && pick_alloc <= watch_alloc)
            || ctx_older[pick_ctx*WR_CTX+watch_ctx]);
      end
    end
  end

`endif

endmodule
