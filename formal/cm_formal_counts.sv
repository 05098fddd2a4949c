module cm_formal_counts (
    clk,
    rst_n,
    ctl_clear,
    start,
    start_rec,
    ev_chunk_valid,
    ev_chunk_ctx,
    ev_chunk_alloc,
    ev_chunk_j,
    track_sym,
    track_prb
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire start;
  input wire [CM_AR_W-1:0] start_rec;
  input wire ev_chunk_valid;
  input wire [WR_CTX_W-1:0] ev_chunk_ctx;
  input wire [4:0] ev_chunk_alloc;
  input wire [3:0] ev_chunk_j;

  // One chunk of the allocation, chosen at its start
  input wire [3:0] track_sym;
  input wire [8:0] track_prb;

  // UNIT UNDER PROOF
  // Only the start and the chunk events reach the counts, so every other input is tied off.
  wire [8:0] ndone;
  wire [3:0] jdone;

  cm_wr_alloc #(
      .CTX  (1),
      .INDEX(5)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .start          (start),
      .start_rec      (start_rec),
      .start_nalloc   (5'd6),
      .nalloc         (5'd6),
      .nupd           (2'd1),
      .usym_sum       (5'd0),
      .live           (1'b1),
      .aborted        (1'b0),
      .capture        (1'b0),
      .llr_quiet      (1'b1),
      .landed         ({WR_LAND_W{1'b0}}),
      .ev_chunk_valid (ev_chunk_valid),
      .ev_chunk_ctx   (ev_chunk_ctx),
      .ev_chunk_alloc (ev_chunk_alloc),
      .ev_chunk_j     (ev_chunk_j),
      .cnt_chunk_valid(1'b0),
      .cnt_tp_valid   (1'b0),
      .cnt_ctx        (2'd0),
      .cnt_alloc      (5'd0),
      .cnt_j          (4'd0),
      .cnt_erase      (1'b0),
      .cnt_flags      (8'd0),
      .cnt_sat        (32'd0),
      .cnt_zero       (32'd0),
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
      .ev_tps_dist    (1'b0),
      .resp_err       (1'b0),
      .resp_alloc     (5'd0),
      .ev_zfa_valid   (1'b0),
      .ev_zfa_ctx     (2'd0),
      .ev_zfa_alloc   (5'd0),
      .ev_zfa_layer   ({WR_CNT_W{1'b0}}),
      .ev_zfd_valid   (1'b0),
      .ev_zfd_ctx     (2'd0),
      .ev_zfd_alloc   (5'd0),
      .ev_rpd_valid   (1'b0),
      .ev_rpd_ctx     (2'd0),
      .ev_rpd_alloc   (5'd0),
      .sol_hit        (1'b0),
      .sol_upd        (1'b0),
      .sol_lmask      (16'd0),
      .sol_owner      (80'd0),
      .cond_hit       (1'b0),
      .ar             (),
      .ndone          (ndone),
      .jdone          (jdone),
      .tpmask         (),
      .zf_pend        (),
      .rpt_done       (),
      .rpt_ready      (),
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

  // CHUNK ORDER
  // The k-th chunk of the allocation since its start is PRB k div S on data symbol k mod S,
  // which is the staging order of its jobs. The reference walks that order.
  wire [CM_AR_W-1:0] rec = u_alloc.ar_q;
  wire [8:0] n_prb = rec[CM_AR_NPRB_LO+:9];
  wire [3:0] n_sym = rec[CM_AR_NSYM_LO+:4];
  wire hit = ev_chunk_valid && ev_chunk_ctx == 2'd1 && ev_chunk_alloc == 5'd5;
  wire start_tp = start_rec[CM_AR_TP];
  wire [8:0] start_nprb = start_rec[CM_AR_NPRB_LO+:9];
  wire [3:0] start_nsym = start_rec[CM_AR_NSYM_LO+:4];

  reg [8:0] prb_q;
  reg [3:0] sym_q;
  reg [3:0] track_sym_q;
  reg [8:0] track_prb_q;
  reg written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_q <= 9'd0;
      sym_q <= 4'd0;
      written_q <= 1'b0;
    end else if (ctl_clear || start) begin
      prb_q <= 9'd0;
      sym_q <= 4'd0;
      written_q <= 1'b0;
    end else if (hit) begin
      if (sym_q + 4'd1 == n_sym) begin
        prb_q <= prb_q + 9'd1;
        sym_q <= 4'd0;
      end else begin
        sym_q <= sym_q + 4'd1;
      end
      if (prb_q == track_prb_q && sym_q == track_sym_q) written_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      track_sym_q <= track_sym;
      track_prb_q <= track_prb;
    end
  end

  // ENVIRONMENT
  // A CP-OFDM allocation of 1 to 273 PRBs and 1 to 13 data symbols, whose chunk events
  // carry the data-symbol index of the staging order and stop after its last chunk.
  reg started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else if (ctl_clear) started_q <= 1'b0;
    else if (start) started_q <= 1'b1;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (start) begin
      assume (!start_tp);
      assume (start_nprb != 9'd0 && start_nprb <= 9'd273);
      assume (start_nsym != 4'd0 && start_nsym <= 4'd13);
      assume (track_sym < start_nsym && track_prb < start_nprb);
    end
    if (hit && !start && !ctl_clear) begin
      assume (started_q);
      assume (ev_chunk_j == sym_q && prb_q < n_prb);
    end
  end

  // HELPER INVARIANTS
  always @(*) begin
    if (rst_n && !init_q && started_q) begin
      assert (!rec[CM_AR_TP] && n_sym != 4'd0 && n_sym <= 4'd13);
      assert (n_prb != 9'd0 && n_prb <= 9'd273);
      assert (track_sym_q < n_sym && track_prb_q < n_prb);
      assert (sym_q < n_sym && prb_q <= n_prb);
      if (prb_q == n_prb) assert (sym_q == 4'd0);
      assert (u_alloc.ndone_q == prb_q && u_alloc.jdone_q == sym_q);
      assert (written_q == (track_prb_q < prb_q || (track_prb_q == prb_q && track_sym_q < sym_q)));
    end
  end

  // PROPERTIES
  // The counts hold exactly the chunks issued: every symbol of the PRBs below ndone and
  // the symbols below jdone of PRB ndone.
  always @(*) begin
    if (rst_n && !init_q && started_q) begin
      assert (ndone <= n_prb && jdone < n_sym);
      if (ndone == n_prb) assert (jdone == 4'd0);
      assert (written_q == (track_prb_q < ndone || (track_prb_q == ndone && track_sym_q < jdone)));
    end
    if (rst_n && !init_q && !started_q) assert (ndone == 9'd0 && jdone == 4'd0);
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (started_q && written_q && ndone == 9'd2 && jdone == 4'd1 && n_sym == 4'd3);
  end
`endif

endmodule
