module cm_formal_chain (
    clk,
    rst_n,
    clear,
    cycle,
    fill_bank,
    fill_start,
    fill_start_bank,
    fill_done,
    fill_refuse,
    fill_entry,
    fill_deadline,
    go_live,
    slot_valid,
    slot_empty,
    cmd_issued,
    sched_done,
    wr_prb_retire,
    wr_prb_retire_bank,
    tpd_bank_busy,
    wr_done_ready
);

  localparam integer LAYERS = 4;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"
  `include "cm_ctl.vh"

  localparam integer TAB_W = CM_SR_W + ALLOCS * CM_AR_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [63:0] cycle;
  input wire fill_bank;
  input wire fill_start;
  input wire fill_start_bank;
  input wire fill_done;
  input wire fill_refuse;
  input wire [1:0] fill_entry;
  input wire [63:0] fill_deadline;
  input wire go_live;
  input wire slot_valid;
  input wire slot_empty;
  input wire cmd_issued;
  input wire sched_done;
  input wire wr_prb_retire;
  input wire wr_prb_retire_bank;
  input wire [1:0] tpd_bank_busy;
  input wire wr_done_ready;

  // FREE TABLE
  // Left undriven, so it is a free input of the proof.
  wire [2*TAB_W-1:0] tab_recs;

  // UNITS UNDER PROOF
  wire ready_valid;
  wire ready_bank;
  wire [1:0] ctl_abort;
  wire [5:0] bank_state;
  wire slot_ready;
  wire [1:0] wr_abort_ack;
  wire [1:0] bank_ctx_valid;
  wire [2*WR_CTX_W-1:0] bank_ctx;
  wire [WR_CTX-1:0] ctx_aborted;
  wire wr_done_valid;
  wire [7:0] wr_done_slot;
  reg live_bank_q;

  wire slot_sent = slot_valid && slot_ready;

  cm_ctl_bank #(
      .ENTRY_W(2)
  ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .cycle             (cycle),
      .fill_bank         (fill_bank),
      .fill_start        (fill_start),
      .fill_start_bank   (fill_start_bank),
      .fill_done         (fill_done),
      .fill_refuse       (fill_refuse),
      .fill_entry        (fill_entry),
      .fill_deadline     (fill_deadline),
      .live_bank         (live_bank_q),
      .go_live           (go_live),
      .go_live_bank      (ready_bank),
      .slot_sent         (slot_sent),
      .cmd_issued        (cmd_issued),
      .sched_done        (sched_done),
      .wr_prb_retire     (wr_prb_retire),
      .wr_prb_retire_bank(wr_prb_retire_bank),
      .wr_abort_ack      (wr_abort_ack),
      .tpd_bank_busy     (tpd_bank_busy),
      .done_valid        (wr_done_valid),
      .done_fire         (wr_done_valid && wr_done_ready),
      .done_entry        (wr_done_slot[1:0]),
      .bank_free         (),
      .ready_valid       (ready_valid),
      .ready_bank        (ready_bank),
      .ctl_abort         (ctl_abort),
      .abort_event       (),
      .abort_entry       (),
      .bank_state        (bank_state)
  );

  cm_wr_ctx #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (clear),
      .tab_recs       (tab_recs),
      .ctl_abort      (ctl_abort),
      .ctl_slot_valid (slot_valid),
      .ctl_slot_ready (slot_ready),
      .ctl_slot_bank  (live_bank_q),
      .ctl_slot_empty (slot_empty),
      .wr_abort_ack   (wr_abort_ack),
      .bank_ctx_valid (bank_ctx_valid),
      .bank_ctx       (bank_ctx),
      .ev_chunk_valid (1'b0),
      .ev_chunk_ctx   (2'd0),
      .ev_chunk_alloc (5'd0),
      .ev_chunk_j     (4'd0),
      .ev_chunk_erase (1'b0),
      .ev_chunk_flags (8'd0),
      .ev_chunk_sat   (32'd0),
      .ev_chunk_zero  (32'd0),
      .ev_tp_prb_valid(1'b0),
      .ev_prb_valid   (1'b0),
      .ev_prb_ctx     (2'd0),
      .ev_last_valid  (1'b0),
      .ev_last_ctx    (2'd0),
      .ev_tph_valid   (1'b0),
      .ev_tph_ctx     (2'd0),
      .ev_tph_alloc   (5'd0),
      .ev_tph_j       (4'd0),
      .ev_tps_valid   (1'b0),
      .ev_tps_ctx     (2'd0),
      .ev_tps_alloc   (5'd0),
      .ev_tps_j       (4'd0),
      .ev_tps_sat     (16'd0),
      .ev_tps_zero    (16'd0),
      .ev_tps_flags   (8'd0),
      .grant_valid    (1'b0),
      .grant_tag      ({WR_TAG_W{1'b0}}),
      .resp_valid     (1'b0),
      .resp_tag       ({WR_TAG_W{1'b0}}),
      .resp_err       (1'b0),
      .ev_zfa_valid   (1'b0),
      .ev_zfa_ctx     (2'd0),
      .ev_zfa_alloc   (5'd0),
      .ev_zfa_bytes   ({WR_BYTES_W{1'b0}}),
      .ev_zfa_layer   ({WR_CNT_W{1'b0}}),
      .ev_zfd_valid   (1'b0),
      .ev_zfd_ctx     (2'd0),
      .ev_zfd_alloc   (5'd0),
      .ev_rpd_valid   (1'b0),
      .ev_rpd_ctx     (2'd0),
      .ev_rpd_alloc   (5'd0),
      .sol_rpt_valid  (1'b0),
      .sol_rpt_ready  (),
      .sol_rpt_info   ({CM_INFO_W{1'b0}}),
      .sol_rpt_sinr   ({(LAYERS * CM_SINR_W) {1'b0}}),
      .sol_rpt_mu     ({(LAYERS * CM_MU_W) {1'b0}}),
      .sol_rpt_drop   ({LAYERS{1'b0}}),
      .cond_rpt_valid (1'b0),
      .cond_rpt_ready (),
      .cond_rpt_hdr   ({CM_HDR_W{1'b0}}),
      .cond_rpt_clip  (64'd0),
      .cond_rpt_dead  (64'd0),
      .cond_rpt_nfloor(64'd0),
      .sum_req        (1'b0),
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
      .wr_done_slot   (wr_done_slot),
      .wr_done_wrerr  (),
      .wr_done_erased (),
      .wr_done_flags  ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // SCHEDULER MODEL
  // The scheduler takes the ready bank live and offers its slot once, with the bank's slot
  // record in the table.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_bank_q <= 1'b0;
    else if (go_live) live_bank_q <= ready_bank;
  end

  wire [2:0] state[0:1];
  wire [1:0] entry[0:1];
  wire [1:0] sent;

  assign state[0] = bank_state[2:0];
  assign state[1] = bank_state[5:3];
  assign entry[0] = u_bank.g_bank[0].entry_q;
  assign entry[1] = u_bank.g_bank[1].entry_q;
  assign sent = {u_bank.g_bank[1].sent_q, u_bank.g_bank[0].sent_q};

  wire [TAB_W-1:0] offered_tab = live_bank_q ? tab_recs[TAB_W+:TAB_W] : tab_recs[0+:TAB_W];

  // CONTEXT STATE
  wire [WR_CTX-1:0] live;
  wire [WR_CTX-1:0] bank;
  wire [1:0] slot_of[0:WR_CTX-1];

  assign live = {u_ctx.g_ctx[2].live_q, u_ctx.g_ctx[1].live_q, u_ctx.g_ctx[0].live_q};
  assign bank = {u_ctx.g_ctx[2].bank_q, u_ctx.g_ctx[1].bank_q, u_ctx.g_ctx[0].bank_q};
  assign slot_of[0] = u_ctx.g_ctx[0].sr_q[CM_SR_SLOTNUM_LO+:2];
  assign slot_of[1] = u_ctx.g_ctx[1].sr_q[CM_SR_SLOTNUM_LO+:2];
  assign slot_of[2] = u_ctx.g_ctx[2].sr_q[CM_SR_SLOTNUM_LO+:2];

  // ENVIRONMENT
  // Slot numbers of banks and live contexts are distinct, as the completion queue hands
  // out only free entries, and a slot carries its bank's entry. The completion condition
  // of the contexts is cut to a free input, and only a live context may finish.
  integer b, c, k;

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (!init_q) begin
      assume (!clear);
      assume (!go_live || ready_valid);
      if (slot_valid) begin
        assume (state[live_bank_q] == CM_BANK_LIVE && !sent[live_bank_q]);
        assume (offered_tab[CM_SR_SLOTNUM_LO+:2] == entry[live_bank_q]);
      end
      for (c = 0; c < WR_CTX; c = c + 1) begin
        if (u_ctx.done_ok[c]) assume (live[c]);
      end
      if (fill_done) begin
        for (b = 0; b < 2; b = b + 1) begin
          if (state[b] != CM_BANK_FREE && state[b] != CM_BANK_FILL) assume (fill_entry != entry[b]);
        end
        for (c = 0; c < WR_CTX; c = c + 1) begin
          if (live[c]) assume (fill_entry != slot_of[c]);
        end
      end
    end
  end

  // PROPERTIES
  // A live, unaborted context holds a bank exactly while that bank runs a sent slot, with
  // the bank's entry, so the writer has the bank mapped when its abort rises and
  // acknowledges it in the next cycle.
  reg [1:0] abort_q;
  reg [1:0] rose_q;

  always @(posedge clk) begin
    abort_q <= ctl_abort;
    rose_q  <= ctl_abort & ~abort_q & {2{rst_n}};
  end

  always @(*) begin
    if (!init_q && rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        if (ctl_abort[b] && !abort_q[b]) assert (bank_ctx_valid[b]);
        if (rose_q[b]) assert (wr_abort_ack[b]);
        if ((state[b] == CM_BANK_LIVE || state[b] == CM_BANK_DRAIN) && sent[b]) begin
          assert (bank_ctx_valid[b]);
          assert (slot_of[bank_ctx[b*WR_CTX_W+:WR_CTX_W]] == entry[b]);
        end
        if (state[b] == CM_BANK_ABORT && !abort_q[b]) assert (bank_ctx_valid[b]);
      end
      if (state[0] > CM_BANK_FILL && state[1] > CM_BANK_FILL) assert (entry[0] != entry[1]);
      // The completion round-robin offers only a context, and holds only a live one.
      assert (u_ctx.done_turn_q < WR_CTX && u_ctx.done_held_q < WR_CTX);
      if (u_ctx.done_hold_q) assert (live[u_ctx.done_held_q]);
      for (c = 0; c < WR_CTX; c = c + 1) begin
        for (k = 0; k < WR_CTX; k = k + 1) begin
          if (k != c && live[c] && live[k]) assert (slot_of[c] != slot_of[k]);
        end
        for (b = 0; b < 2; b = b + 1) begin
          if (live[c] && ctx_aborted[c] && state[b] > CM_BANK_FILL && state[b] < CM_BANK_ABORT) begin
            assert (slot_of[c] != entry[b]);
          end
        end
        if (live[c] && !ctx_aborted[c]) begin
          assert (state[bank[c]] == CM_BANK_LIVE || state[bank[c]] == CM_BANK_DRAIN
              || (state[bank[c]] == CM_BANK_ABORT && !abort_q[bank[c]]));
          assert (sent[bank[c]]);
          assert (slot_of[c] == entry[bank[c]]);
        end
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (!init_q && rst_n) cover (rose_q[1] && live[0] && live[1]);
  end
`endif

endmodule
