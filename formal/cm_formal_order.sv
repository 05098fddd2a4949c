module cm_formal_order (
    clk,
    rst_n,
    clear,
    quiesce,
    tab,
    ready_valid,
    ready_bank,
    abort,
    ctl_slot_ready,
    ctl_cmd_ready,
    track,
    track_alloc
);

  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire [2*CM_BANK_W-1:0] tab;
  input wire ready_valid;
  input wire ready_bank;
  input wire [1:0] abort;
  input wire ctl_slot_ready;
  input wire ctl_cmd_ready;
  input wire [8:0] track;  // one PRB, chosen when the slot goes live
  input wire [4:0] track_alloc;  // one allocation, chosen likewise

  // UNIT UNDER PROOF
  wire go_live;
  wire ctl_cmd_valid;
  wire [CM_HDR_W-1:0] ctl_cmd_hdr;

  cm_ctl_sched #(
      .ALLOCS(ALLOCS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .quiesce       (quiesce),
      .tab           (tab),
      .ready_valid   (ready_valid),
      .ready_bank    (ready_bank),
      .abort         (abort),
      .go_live       (go_live),
      .live_bank     (),
      .wseq_we       (),
      .wseq_value    (),
      .ctl_slot_valid(),
      .ctl_slot_ready(ctl_slot_ready),
      .ctl_slot_bank (),
      .ctl_slot_empty(),
      .slot_sent     (),
      .ctl_cmd_valid (ctl_cmd_valid),
      .ctl_cmd_ready (ctl_cmd_ready),
      .ctl_cmd_hdr   (ctl_cmd_hdr),
      .cmd_issued    (),
      .sched_done    ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ENVIRONMENT
  // Validation admits only allocations of 1 to 273 PRBs that end inside the carrier.
  wire [CM_BANK_W-1:0] live_tab = u_sched.live_tab;
  integer v;

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (go_live) assume (track_alloc < ALLOCS);
    if (u_sched.state_q == 3'd1) begin
      for (v = 0; v < ALLOCS; v = v + 1) begin
        if (live_tab[CM_SR_W+v*CM_AR_W+CM_AR_ACTIVE]) begin
          assume (live_tab[CM_SR_W+v*CM_AR_W+CM_AR_NPRB_LO+:9] != 9'd0);
          assume ({1'b0, live_tab[CM_SR_W+v*CM_AR_W+CM_AR_PRB0_LO+:9]}
              + {1'b0, live_tab[CM_SR_W+v*CM_AR_W+CM_AR_NPRB_LO+:9]} <= 10'd273);
        end
      end
    end
  end

  reg [8:0] track_q;
  reg [4:0] track_alloc_q;
  reg seen_q;  // a command of this slot has been issued
  reg [8:0] last_q;  // its PRB
  reg track_done_q;  // the tracked PRB has been commanded

  // COVERED PRBS
  // The scheduler reads the table only in its load cycle, so coverage is taken from the
  // ranges it loaded.
  wire [2:0] state = u_sched.state_q;
  wire fire = ctl_cmd_valid && ctl_cmd_ready;
  wire [8:0] cmd_prb = ctl_cmd_hdr[CM_HDR_PRB_LO+:9];
  wire [ALLOCS-1:0] cmd_amap = ctl_cmd_hdr[CM_HDR_AMAP_LO+:ALLOCS];
  wire cmd_first = ctl_cmd_hdr[CM_HDR_FIRST];
  wire cmd_last = ctl_cmd_hdr[CM_HDR_LAST];

  reg [ALLOCS-1:0] cover_cmd;
  reg [ALLOCS-1:0] cover_track;
  integer a;

  always @(*) begin
    for (a = 0; a < ALLOCS; a = a + 1) begin
      cover_cmd[a] = u_sched.active_q[a] && u_sched.first_prb_q[a] <= cmd_prb
          && {1'b0, cmd_prb} < u_sched.end_prb_q[a];
      cover_track[a] = u_sched.active_q[a] && u_sched.first_prb_q[a] <= track_q
          && {1'b0, track_q} < u_sched.end_prb_q[a];
    end
  end

  wire track_covered = cover_track[track_alloc_q];

  // COMMAND HISTORY OF THE SLOT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      track_done_q <= 1'b0;
    end else if (clear || go_live) begin
      seen_q <= 1'b0;
      track_done_q <= 1'b0;
    end else if (fire) begin
      seen_q <= 1'b1;
      if (cmd_prb == track_q) track_done_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (go_live) begin
      track_q <= track;
      track_alloc_q <= track_alloc;
    end
    if (fire) last_q <= cmd_prb;
  end

  // HELPER INVARIANTS
  // The scheduler's search pipeline holds, stage by stage, the candidates, group minima
  // and next covered PRB for from_q once its wait counter has passed them, and the
  // command holds the PRB prb_q, which is the lowest covered PRB above the last command.
  localparam [9:0] NONE = 10'h3FF;
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_LOAD = 3'd1;
  localparam [2:0] S_SLOT = 3'd2;
  localparam [2:0] S_FIRST = 3'd3;
  localparam [2:0] S_BUILD = 3'd4;
  localparam [2:0] S_ISSUE = 3'd5;

  wire [1:0] wait_count = u_sched.wait_q;
  wire [9:0] from = u_sched.from_q;
  wire [8:0] prb = u_sched.prb_q;
  wire [9:0] next = u_sched.next_q;
  reg [ALLOCS-1:0] cover_prb;
  reg [ALLOCS-1:0] candidates_ok;
  reg [9:0] candidate;
  reg ranges_ok;
  reg groups_ok;
  reg next_ok;
  reg group_hit;
  reg next_hit;
  reg next_least;
  reg next_taken;
  reg gap_free;
  reg [9:0] gap_lo;
  reg [9:0] gap_hi;
  wire [9:0] low = seen_q ? {1'b0, last_q} + 10'd1 : 10'd0;
  integer g;

  // The minima are stated as bounds and membership, which the solver checks far faster
  // than a second minimum tree.
  always @(*) begin
    ranges_ok = 1'b1;
    gap_free = 1'b1;
    next_least = 1'b1;
    next_taken = next == NONE;
    for (a = 0; a < ALLOCS; a = a + 1) begin
      gap_lo = ({1'b0, u_sched.first_prb_q[a]} > low) ? {1'b0, u_sched.first_prb_q[a]} : low;
      gap_hi = (u_sched.end_prb_q[a] < {1'b0, prb}) ? u_sched.end_prb_q[a] : {1'b0, prb};
      if (a == track_alloc_q) gap_free = !u_sched.active_q[a] || gap_lo >= gap_hi;
      cover_prb[a] = u_sched.active_q[a] && u_sched.first_prb_q[a] <= prb
          && {1'b0, prb} < u_sched.end_prb_q[a];
      candidate = NONE;
      if (u_sched.active_q[a] && u_sched.end_prb_q[a] > from) begin
        candidate = ({1'b0, u_sched.first_prb_q[a]} > from) ? {1'b0, u_sched.first_prb_q[a]} : from;
      end
      candidates_ok[a] = u_sched.candidate_q[a] == candidate;
      next_least = next_least && next <= candidate;
      next_taken = next_taken || next == candidate;
      if (u_sched.active_q[a]) begin
        ranges_ok = ranges_ok && {1'b0, u_sched.first_prb_q[a]} < u_sched.end_prb_q[a]
            && u_sched.end_prb_q[a] <= 10'd273;
      end
    end
    groups_ok = 1'b1;
    for (g = 0; g < ALLOCS / 4; g = g + 1) begin
      group_hit = u_sched.group_min_q[g] == NONE;
      for (a = 4 * g; a < 4 * g + 4; a = a + 1) begin
        groups_ok = groups_ok && u_sched.group_min_q[g] <= u_sched.candidate_q[a];
        group_hit = group_hit || u_sched.group_min_q[g] == u_sched.candidate_q[a];
      end
      groups_ok = groups_ok && group_hit;
    end
    next_ok = 1'b1;
    next_hit = next == NONE;
    for (g = 0; g < ALLOCS / 4; g = g + 1) begin
      next_ok  = next_ok && next <= u_sched.group_min_q[g];
      next_hit = next_hit || next == u_sched.group_min_q[g];
    end
    next_ok = next_ok && next_hit;
  end

  wire candidates_due = state == S_ISSUE || (state == S_FIRST)
      || (state == S_BUILD && wait_count >= 2'd1);
  wire groups_due = state == S_ISSUE || (state == S_FIRST && wait_count >= 2'd1)
      || (state == S_BUILD && wait_count >= 2'd2);
  wire next_due = state == S_ISSUE || (state == S_FIRST && wait_count >= 2'd2)
      || (state == S_BUILD && wait_count == 2'd3);

  // The search and the order are proved apart. The search proof shows that next_q is
  // the least candidate whenever it is due, and the order proof takes that as given with
  // next_q cut free, which keeps the minimum tree out of it.
  always @(*) begin
    if (rst_n && !init_q && !clear) begin
      assert (state <= S_ISSUE);
      if (state != S_IDLE && state != S_LOAD) assert (ranges_ok);
      if (state == S_FIRST) assert (u_sched.active_q != {ALLOCS{1'b0}});
`ifndef ORDER
      if (candidates_due) assert (candidates_ok == {ALLOCS{1'b1}});
      if (groups_due) assert (groups_ok);
      if (next_due) assert (next_ok && next_least && next_taken);
`else
      if (next_due) assume (next_least && next_taken);
`endif
`ifndef SEARCH
      if (state == S_LOAD) assert (!seen_q && !track_done_q);
      if (state != S_IDLE) assert (track_alloc_q < ALLOCS);
      if (state == S_SLOT || state == S_FIRST) begin
        assert (from == 10'd0 && !seen_q && !track_done_q);
      end
      if (state == S_FIRST) assert (u_sched.first_q);
      if (state == S_BUILD || state == S_ISSUE) begin
        assert (from == {1'b0, prb} + 10'd1);
        assert (cover_prb != {ALLOCS{1'b0}});
        assert (u_sched.first_q == !seen_q);
        if (seen_q) assert (last_q < prb);
        assert (gap_free);
        if (track_covered) assert (track_done_q == (seen_q && track_q <= last_q));
        if (track_done_q) assert (seen_q && track_q <= last_q);
        if (state == S_BUILD && wait_count != 2'd0) assert (u_sched.covered_q == cover_prb);
      end
      if (state == S_ISSUE) begin
        assert (u_sched.covered_q == cover_prb);
        assert (u_sched.hdr_q[CM_HDR_PRB_LO+:9] == prb);
        assert (u_sched.hdr_q[CM_HDR_AMAP_LO+:ALLOCS] == cover_prb);
        assert (u_sched.hdr_q[CM_HDR_FIRST] == u_sched.first_q);
        assert (u_sched.hdr_q[CM_HDR_LAST] == (next == NONE));
      end
`endif
    end
  end

  // PROPERTIES
  // Commands of a slot carry strictly ascending PRBs, so none is commanded twice. Each
  // carries exactly the allocations that cover its PRB, the first is marked first, and no
  // covered PRB is passed over or left after the last.
  always @(*) begin
`ifndef SEARCH
    if (rst_n && !init_q && !clear && fire) begin
      assert (cmd_first == !seen_q);
      if (seen_q) assert (cmd_prb > last_q);
      assert (cmd_amap == cover_cmd && cmd_amap != {ALLOCS{1'b0}});
      if (track_covered && track_q < cmd_prb) assert (track_done_q);
      if (track_covered && cmd_last) assert (track_done_q || track_q == cmd_prb);
    end
`endif
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (fire && cmd_last && seen_q && track_done_q);
  end
`endif

endmodule
