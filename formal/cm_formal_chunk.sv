module cm_formal_chunk (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    bank_ctx_valid,
    bank_ctx,
    rd_full,
    rd_job,
    grant,
    take
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  localparam integer JOB_W = 58 + 16 * LAYERS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [1:0] bank_ctx_valid;
  input wire [2*WR_CTX_W-1:0] bank_ctx;
  input wire rd_full;
  input wire [JOB_W-1:0] rd_job;
  input wire grant;
  input wire take;

  // UNIT UNDER PROOF
  wire rd_buf;
  wire rd_release;
  wire ev_chunk_valid;
  wire ev_tp_prb_valid;
  wire [4:0] ev_chunk_alloc;
  wire req_valid;

  cm_wr_chunk #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_chunk (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .ctl_abort         (ctl_abort),
      .bank_ctx_valid    (bank_ctx_valid),
      .bank_ctx          (bank_ctx),
      .rd_buf            (rd_buf),
      .rd_release        (rd_release),
      .rd_full           (rd_full),
      .rd_data           ({(12 * LAYERS * 64) {1'b0}}),
      .rd_job            (rd_job),
      .wr_prb_retire     (),
      .wr_prb_retire_bank(),
      .ev_chunk_valid    (ev_chunk_valid),
      .ev_chunk_ctx      (),
      .ev_chunk_alloc    (ev_chunk_alloc),
      .ev_chunk_j        (),
      .ev_chunk_erase    (),
      .ev_chunk_flags    (),
      .ev_chunk_sat      (),
      .ev_chunk_zero     (),
      .ev_tp_prb_valid   (ev_tp_prb_valid),
      .ev_prb_valid      (),
      .ev_prb_ctx        (),
      .ev_last_valid     (),
      .ev_last_ctx       (),
      .req_valid         (req_valid),
      .req_addr          (),
      .req_len           (),
      .req_tag           (),
      .grant             (grant),
      .take              (take),
      .beat_data         (),
      .beat_strb         (),
      .busy              ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // REFERENCE OF THE RUNNING JOB
  // Chunks of the staged symbol: admitted, not transform precoded, data on the symbol.
  // Walks: transform precoded, data on the symbol, and either the first data symbol of an
  // erased PRB, a power flag or a distance flag.
  wire job_bank = rd_job[WR_JOB_BANK];
  wire job_erase = rd_job[WR_JOB_ERASE];
  wire [7:0] job_flags = rd_job[WR_JOB_FLAGS_LO+:8];
  wire [23:0] job_amap = rd_job[WR_JOB_AMAP_LO+:24];
  wire [3:0] job_sym = rd_job[WR_JOB_SYM_LO+:4];
  wire [13:0] sym_below = (14'd1 << job_sym) - 14'd1;
  wire [CM_BANK_W-1:0] bank_tab = job_bank ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];
  reg [23:0] want;
  reg [23:0] walk;
  reg [13:0] bitmap;
  integer a;

  always @(*) begin
    for (a = 0; a < 24; a = a + 1) begin
      bitmap = bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_BITMAP_LO+:14];
      want[a] = job_amap[a] && bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_ACTIVE]
          && !bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_TP] && bitmap[job_sym];
      walk[a] = job_amap[a] && bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_ACTIVE]
          && bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_TP] && bitmap[job_sym]
          && ((job_erase && ((bitmap & sym_below) == 14'd0)) || job_flags[CM_FL_DIST_BURST]
          || job_flags[CM_FL_POWER_BURST]);
    end
  end

  wire [23:0] all = want | walk;

  reg running_q;
  reg live_q;  // no abort of the job's bank seen since the job started
  reg [23:0] issued_q;
  reg [JOB_W-1:0] job_q;
  reg [2*CM_BANK_W-1:0] tab_q;
  reg [1:0] ctx_valid_q;

  wire job_live = bank_ctx_valid[job_bank] && !ctl_abort[job_bank];
  reg [4:0] lowest;

  always @(*) begin
    lowest = 5'd0;
    for (a = 23; a >= 0; a = a - 1) begin
      if (all[a] && !issued_q[a]) lowest = a[4:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      live_q    <= 1'b0;
      issued_q  <= 24'd0;
    end else if (ctl_clear) begin
      running_q <= 1'b0;
      live_q    <= 1'b0;
      issued_q  <= 24'd0;
    end else begin
      if (rd_full && !running_q && u_chunk.u_sched.state_q == 2'd0) begin
        running_q <= 1'b1;
        live_q    <= job_live;
        issued_q  <= 24'd0;
      end else if (running_q) begin
        if (!job_live) live_q <= 1'b0;
        if (ev_chunk_valid || ev_tp_prb_valid) issued_q[ev_chunk_alloc] <= 1'b1;
        if (rd_release) running_q <= 1'b0;
      end
      job_q       <= rd_job;
      tab_q       <= ctl_tab;
      ctx_valid_q <= bank_ctx_valid;
    end
  end

  // ENVIRONMENT
  // A staged job and its table bank stay unchanged until the job is released, and a
  // context stays valid while its job runs. Writes are granted only while offered.
  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (rst_n && !init_q && running_q) begin
      assume (rd_full);
      assume (rd_job == job_q);
      assume (ctl_tab == tab_q);
      assume (bank_ctx_valid == ctx_valid_q);
    end
    if (rd_full) assume (job_sym < 4'd14);
    if (grant) assume (req_valid);
  end

  // HELPER INVARIANTS
  wire [1:0] state = u_chunk.u_sched.state_q;

  always @(*) begin
    if (rst_n && !init_q && !ctl_clear) begin
      assert (running_q == (state != 2'd0));
      assert (state != 2'd3);
      if (state == 2'd1) begin
        assert (u_chunk.u_sched.todo_q == (live_q ? all & ~issued_q : 24'd0));
      end
      if (state == 2'd2) begin
        assert (u_chunk.u_sched.todo_q == 24'd0);
        assert (!live_q || issued_q == all);
      end
      if (running_q) assert ((issued_q & ~all) == 24'd0);
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q && !ctl_clear) begin
      if (ev_chunk_valid) begin
        assert (running_q && live_q && !ctl_abort[job_bank]);  // never for an aborted bank
        assert (want[ev_chunk_alloc] && !issued_q[ev_chunk_alloc]);  // a candidate, once
        assert (ev_chunk_alloc == lowest);  // lowest index first
      end
      if (ev_tp_prb_valid) begin
        assert (running_q && live_q && !ctl_abort[job_bank]);
        assert (walk[ev_chunk_alloc] && !issued_q[ev_chunk_alloc]);  // a walk, once
        assert (ev_chunk_alloc == lowest);
      end
      assert (!(ev_chunk_valid && ev_tp_prb_valid));
      if (running_q && rd_release && live_q && job_live) begin
        assert (issued_q == all);  // every chunk and walk issued before the release
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (rd_release && live_q && issued_q[3] && issued_q[17]);
  end
`endif

endmodule
