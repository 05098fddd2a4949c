// Read front end of the detector, from PRB commands to the sample and estimate streams.
module cm_fetch #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer HDR_W = 256,  // CM_HDR_W
    parameter integer TAB_W = 10704  // 2 x CM_BANK_W
) (
    input  wire clk,
    input  wire rst_n,
    input  wire ctl_clear,
    input  wire ctl_quiesce,
    output wire fet_idle,

    // READ MANAGER A
    output wire [           4:0] m_axi_a_arid,
    output wire [          39:0] m_axi_a_araddr,
    output wire [           7:0] m_axi_a_arlen,
    output wire [           2:0] m_axi_a_arsize,
    output wire [           1:0] m_axi_a_arburst,
    output wire                  m_axi_a_arvalid,
    input  wire                  m_axi_a_arready,
    input  wire [           4:0] m_axi_a_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_a_rdata,
    input  wire [           1:0] m_axi_a_rresp,
    input  wire                  m_axi_a_rlast,
    input  wire                  m_axi_a_rvalid,
    output wire                  m_axi_a_rready,

    // READ MANAGER B
    output wire [           4:0] m_axi_b_arid,
    output wire [          39:0] m_axi_b_araddr,
    output wire [           7:0] m_axi_b_arlen,
    output wire [           2:0] m_axi_b_arsize,
    output wire [           1:0] m_axi_b_arburst,
    output wire                  m_axi_b_arvalid,
    input  wire                  m_axi_b_arready,
    input  wire [           4:0] m_axi_b_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_b_rdata,
    input  wire [           1:0] m_axi_b_rresp,
    input  wire                  m_axi_b_rlast,
    input  wire                  m_axi_b_rvalid,
    output wire                  m_axi_b_rready,

    // READ MANAGER C
    output wire [           4:0] m_axi_c_arid,
    output wire [          39:0] m_axi_c_araddr,
    output wire [           7:0] m_axi_c_arlen,
    output wire [           2:0] m_axi_c_arsize,
    output wire [           1:0] m_axi_c_arburst,
    output wire                  m_axi_c_arvalid,
    input  wire                  m_axi_c_arready,
    input  wire [           4:0] m_axi_c_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_c_rdata,
    input  wire [           1:0] m_axi_c_rresp,
    input  wire                  m_axi_c_rlast,
    input  wire                  m_axi_c_rvalid,
    output wire                  m_axi_c_rready,

    // PRB COMMANDS
    input  wire             ctl_cmd_valid,
    output wire             ctl_cmd_ready,
    input  wire [HDR_W-1:0] ctl_cmd_hdr,

    // DESCRIPTOR READS
    input  wire                  ctl_drd_valid,
    output wire                  ctl_drd_ready,
    input  wire [          39:0] ctl_drd_addr,
    input  wire [          10:0] ctl_drd_bytes,
    output wire                  fet_drd_valid,
    output wire [8*ANTENNAS-1:0] fet_drd_data,
    output wire                  fet_drd_last,
    output wire                  fet_drd_err,

    // TABLES AND CONFIGURATION
    input wire [TAB_W-1:0] ctl_tab,
    input wire [      1:0] ctl_abort,
    input wire [     15:0] ctl_cfg_clip_thresh,
    input wire [     15:0] ctl_cfg_rd_timeout,

    // SAMPLE STREAM
    output wire                  fet_smp_valid,
    input  wire                  fet_smp_ready,
    output wire [           1:0] fet_smp_kind,
    output wire [     HDR_W-1:0] fet_smp_hdr,
    output wire [8*ANTENNAS-1:0] fet_smp_data,

    // ESTIMATE STREAM
    output wire                  fet_est_valid,
    input  wire                  fet_est_ready,
    output wire [           1:0] fet_est_kind,
    output wire [     HDR_W-1:0] fet_est_hdr,
    output wire [          63:0] fet_est_clip,
    output wire [8*ANTENNAS-1:0] fet_est_data
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = 8 * ANTENNAS;
  localparam integer CTX = CM_FET_CTX;
  localparam integer CTX_W = CM_FET_CTX_W;
  localparam integer RING_W = CM_FET_RING_W;
  localparam integer OUT_W = CM_FET_OUT_W;
  localparam integer REC_BEATS = 4 * LAYERS + LAYERS / 2 + 2;
  localparam integer SFREE_W = $clog2(CM_FET_SRING_DEPTH + 1);
  localparam integer EFREE_W = $clog2(CM_FET_ERING_DEPTH + 1);

  // PRB CONTEXTS
  reg  [CTX*HDR_W-1:0] ctx_hdr_q;
  reg  [      CTX-1:0] live_q;
  reg  [      CTX-1:0] smp_done_q;
  reg  [      CTX-1:0] est_done_q;
  reg  [      CTX-1:0] rderr_q;
  reg  [      CTX-1:0] abort_q;
  reg  [      CTX-1:0] frozen_q;
  reg  [          4:0] jobs_q                       [0:CTX-1];
  reg  [    OUT_W-1:0] out_a_q                      [0:CTX-1];
  reg  [    OUT_W-1:0] out_b_q                      [0:CTX-1];
  reg  [    OUT_W-1:0] out_c_q                      [0:CTX-1];
  reg  [      CTX_W:0] wr_ptr_q;

  wire [    CTX_W-1:0] wr_idx = wr_ptr_q[CTX_W-1:0];
  // No command is taken in the cycle that reset ends.
  reg                  run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign ctl_cmd_ready = run_q && !live_q[wr_idx];
  wire cmd_fire = ctl_cmd_valid && ctl_cmd_ready;

  // JOBS OF A NEW PRB
  wire [13:0] cmd_sym = ctl_cmd_hdr[CM_HDR_SYM_LO+:14];
  wire [1:0] cmd_upd = ctl_cmd_hdr[CM_HDR_UPD_LO+:2];
  reg [4:0] cmd_jobs;
  integer i;
  always @* begin
    cmd_jobs = {4'd0, cmd_upd[0]} + {4'd0, cmd_upd[1]};
    for (i = 0; i < 14; i = i + 1) begin
      cmd_jobs = cmd_jobs + {4'd0, cmd_sym[i]};
    end
  end

  // EVENTS FROM THE MANAGERS
  wire iss_a_valid;
  wire iss_b_valid;
  wire iss_c_valid;
  wire [CTX_W-1:0] iss_a_ctx;
  wire [CTX_W-1:0] iss_b_ctx;
  wire [CTX_W-1:0] iss_c_ctx;
  wire done_a_valid;
  wire done_b_valid;
  wire done_c_valid;
  wire [CTX_W-1:0] done_a_ctx;
  wire [CTX_W-1:0] done_b_ctx;
  wire [CTX_W-1:0] done_c_ctx;

  wire beat_a_valid;
  wire beat_b_valid;
  wire beat_c_valid;
  wire [1:0] beat_a_kind;
  wire [1:0] beat_b_kind;
  wire [1:0] beat_c_kind;
  wire [CTX_W-1:0] beat_a_ctx;
  wire [CTX_W-1:0] beat_b_ctx;
  wire [CTX_W-1:0] beat_c_ctx;
  wire [RING_W-1:0] beat_a_ptr;
  wire [RING_W-1:0] beat_b_ptr;
  wire [RING_W-1:0] beat_c_ptr;
  wire [1:0] beat_a_group;
  wire [1:0] beat_b_group;
  wire [1:0] beat_c_group;
  wire beat_a_last;
  wire beat_b_last;
  wire beat_c_last;
  wire beat_a_final;
  wire beat_b_final;
  wire beat_c_final;
  wire beat_a_err;
  wire beat_b_err;
  wire beat_c_err;
  wire [DW-1:0] beat_a_data;
  wire [DW-1:0] beat_b_data;
  wire [DW-1:0] beat_c_data;
  wire tmo_a_valid;
  wire tmo_b_valid;
  wire tmo_c_valid;
  wire [1:0] tmo_a_kind;
  wire [1:0] tmo_b_kind;
  wire [1:0] tmo_c_kind;
  wire [CTX_W-1:0] tmo_a_ctx;
  wire [CTX_W-1:0] tmo_b_ctx;
  wire [CTX_W-1:0] tmo_c_ctx;

  wire beat_c_est = beat_c_valid && (beat_c_kind == CM_FET_K_EST);
  wire beat_c_drd = beat_c_valid && (beat_c_kind == CM_FET_K_DRD);
  wire tmo_c_est = tmo_c_valid && (tmo_c_kind == CM_FET_K_EST);
  wire tmo_c_drd = tmo_c_valid && (tmo_c_kind == CM_FET_K_DRD);

  wire [CTX_W-1:0] smp_ptr;
  wire [CTX_W-1:0] est_ptr;
  wire smp_freeze;
  wire est_freeze;
  wire smp_done;
  wire est_done;

  // CONTEXT STATE
  wire [CTX-1:0] ctx_bank;
  wire [CTX-1:0] ctx_skip;
  wire [CTX-1:0] ctx_complete;
  wire [CTX*HDR_W-1:0] ctx_final;

  genvar c;
  generate
    for (c = 0; c < CTX; c = c + 1) begin : g_ctx
      wire [HDR_W-1:0] hdr = ctx_hdr_q[c*HDR_W+:HDR_W];
      wire erased = rderr_q[c] || abort_q[c];
      assign ctx_bank[c] = hdr[CM_HDR_BANK];
      assign ctx_skip[c] = hdr[CM_HDR_ERASE] || abort_q[c] || ctl_abort[hdr[CM_HDR_BANK]];
      assign ctx_complete[c] = live_q[c] && (jobs_q[c] == 5'd0) && (out_a_q[c] == {OUT_W{1'b0}}) &&
          (out_b_q[c] == {OUT_W{1'b0}}) && (out_c_q[c] == {OUT_W{1'b0}});

      reg [HDR_W-1:0] final_hdr;
      always @* begin
        final_hdr = hdr;
        final_hdr[CM_HDR_ERASE] = hdr[CM_HDR_ERASE] || erased;
        final_hdr[CM_HDR_ABORT] = hdr[CM_HDR_ABORT] || abort_q[c];
        final_hdr[CM_HDR_RDERR] = hdr[CM_HDR_RDERR] || rderr_q[c];
      end
      assign ctx_final[c*HDR_W+:HDR_W] = final_hdr;

      wire start = cmd_fire && (wr_idx == c);
      wire freeze_now = (smp_freeze && (smp_ptr == c)) || (est_freeze && (est_ptr == c));
      wire release_now = smp_done_q[c] && est_done_q[c];
      wire err_now = (beat_a_valid && beat_a_err && (beat_a_ctx == c)) ||
          (beat_b_valid && beat_b_err && (beat_b_ctx == c)) ||
          (beat_c_est && beat_c_err && (beat_c_ctx == c)) ||
          (tmo_a_valid && (tmo_a_ctx == c)) || (tmo_b_valid && (tmo_b_ctx == c)) ||
          (tmo_c_est && (tmo_c_ctx == c));
      wire [4:0] jobs_dec = {4'd0, done_a_valid && (done_a_ctx == c)} +
          {4'd0, done_b_valid && (done_b_ctx == c)} + {4'd0, done_c_valid && (done_c_ctx == c)};
      wire [OUT_W-1:0] a_inc = {{(OUT_W - 1) {1'b0}}, iss_a_valid && (iss_a_ctx == c)};
      wire [OUT_W-1:0] a_dec = {{(OUT_W - 1) {1'b0}}, beat_a_valid && beat_a_last && (beat_a_ctx == c)} +
          {{(OUT_W - 1) {1'b0}}, tmo_a_valid && (tmo_a_ctx == c)};
      wire [OUT_W-1:0] b_inc = {{(OUT_W - 1) {1'b0}}, iss_b_valid && (iss_b_ctx == c)};
      wire [OUT_W-1:0] b_dec = {{(OUT_W - 1) {1'b0}}, beat_b_valid && beat_b_last && (beat_b_ctx == c)} +
          {{(OUT_W - 1) {1'b0}}, tmo_b_valid && (tmo_b_ctx == c)};
      wire [OUT_W-1:0] c_inc = {{(OUT_W - 1) {1'b0}}, iss_c_valid && (iss_c_ctx == c)};
      wire [OUT_W-1:0] c_dec = {{(OUT_W - 1) {1'b0}}, beat_c_est && beat_c_last && (beat_c_ctx == c)} +
          {{(OUT_W - 1) {1'b0}}, tmo_c_est && (tmo_c_ctx == c)};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q[c]     <= 1'b0;
          smp_done_q[c] <= 1'b0;
          est_done_q[c] <= 1'b0;
          rderr_q[c]    <= 1'b0;
          abort_q[c]    <= 1'b0;
          frozen_q[c]   <= 1'b0;
          jobs_q[c]     <= 5'd0;
          out_a_q[c]    <= {OUT_W{1'b0}};
          out_b_q[c]    <= {OUT_W{1'b0}};
          out_c_q[c]    <= {OUT_W{1'b0}};
        end else if (ctl_clear) begin
          live_q[c]     <= 1'b0;
          smp_done_q[c] <= 1'b0;
          est_done_q[c] <= 1'b0;
          rderr_q[c]    <= 1'b0;
          abort_q[c]    <= 1'b0;
          frozen_q[c]   <= 1'b0;
          jobs_q[c]     <= 5'd0;
          out_a_q[c]    <= {OUT_W{1'b0}};
          out_b_q[c]    <= {OUT_W{1'b0}};
          out_c_q[c]    <= {OUT_W{1'b0}};
        end else begin
          out_a_q[c] <= out_a_q[c] + a_inc - a_dec;
          out_b_q[c] <= out_b_q[c] + b_inc - b_dec;
          out_c_q[c] <= out_c_q[c] + c_inc - c_dec;
          if (start) begin
            live_q[c]   <= 1'b1;
            rderr_q[c]  <= 1'b0;
            abort_q[c]  <= 1'b0;
            frozen_q[c] <= 1'b0;
            jobs_q[c]   <= cmd_jobs;
          end else begin
            jobs_q[c] <= jobs_q[c] - jobs_dec;
            if (err_now) begin
              rderr_q[c] <= 1'b1;
            end
            if (live_q[c] && !frozen_q[c] && !freeze_now && ctl_abort[ctx_bank[c]]) begin
              abort_q[c] <= 1'b1;
            end
            if (freeze_now) begin
              frozen_q[c] <= 1'b1;
            end
            if (smp_done && (smp_ptr == c)) begin
              smp_done_q[c] <= 1'b1;
            end
            if (est_done && (est_ptr == c)) begin
              est_done_q[c] <= 1'b1;
            end
            if (release_now) begin
              live_q[c]     <= 1'b0;
              smp_done_q[c] <= 1'b0;
              est_done_q[c] <= 1'b0;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (start) begin
          ctx_hdr_q[c*HDR_W+:HDR_W] <= ctl_cmd_hdr;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {(CTX_W + 1) {1'b0}};
    end else if (ctl_clear) begin
      wr_ptr_q <= {(CTX_W + 1) {1'b0}};
    end else if (cmd_fire) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  // PLANNER
  wire job_a_valid;
  wire job_b_valid;
  wire job_c_valid;
  wire job_a_ready;
  wire job_b_ready;
  wire job_c_ready;
  wire [CTX_W-1:0] job_a_ctx;
  wire [CTX_W-1:0] job_b_ctx;
  wire [CTX_W-1:0] job_c_ctx;
  wire [39:0] job_a_exp_addr;
  wire [39:0] job_a_addr;
  wire [39:0] job_b_exp_addr;
  wire [39:0] job_b_addr;
  wire [39:0] job_c_addr;

  cm_fetch_plan #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .ADDR_W  (CM_ADDR_W),
      .CTX_W   (CTX_W),
      .HDR_W   (HDR_W),
      .TAB_W   (TAB_W)
  ) u_plan (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_clear),
      .ctx_hdr       (ctx_hdr_q),
      .ctx_wr_ptr    (wr_ptr_q),
      .ctl_tab       (ctl_tab),
      .job_a_valid   (job_a_valid),
      .job_a_ready   (job_a_ready),
      .job_a_ctx     (job_a_ctx),
      .job_a_exp_addr(job_a_exp_addr),
      .job_a_addr    (job_a_addr),
      .job_b_valid   (job_b_valid),
      .job_b_ready   (job_b_ready),
      .job_b_ctx     (job_b_ctx),
      .job_b_exp_addr(job_b_exp_addr),
      .job_b_addr    (job_b_addr),
      .job_c_valid   (job_c_valid),
      .job_c_ready   (job_c_ready),
      .job_c_ctx     (job_c_ctx),
      .job_c_addr    (job_c_addr)
  );

  // RINGS
  // Returning beats of an aborted or erased PRB are dropped here. Their slots are read
  // as usual and sent as zeros.
  wire [SFREE_W-1:0] ring_a_free;
  wire [SFREE_W-1:0] ring_b_free;
  wire [EFREE_W-1:0] ring_c_free;
  wire [RING_W-1:0] ring_a_base;
  wire [RING_W-1:0] ring_b_base;
  wire [RING_W-1:0] ring_c_base;
  wire ring_a_resv;
  wire ring_b_resv;
  wire ring_c_resv;
  wire [8:0] ring_a_beats;
  wire [8:0] ring_b_beats;
  wire [8:0] ring_c_beats;
  wire ring_a_re;
  wire ring_b_re;
  wire ring_c_re;
  wire [DW-1:0] ring_a_rdata;
  wire [DW-1:0] ring_b_rdata;
  wire [DW-1:0] ring_c_rdata;

  cm_fetch_ring #(
      .ANTENNAS(ANTENNAS),
      .DEPTH   (CM_FET_SRING_DEPTH),
      .RING_W  (RING_W)
  ) u_ring_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear),
      .resv_valid(ring_a_resv),
      .resv_beats(ring_a_beats),
      .resv_base (ring_a_base),
      .free      (ring_a_free),
      .we        (beat_a_valid && !ctx_skip[beat_a_ctx]),
      .waddr     (beat_a_ptr),
      .wdata     (beat_a_data),
      .re        (ring_a_re),
      .rdata     (ring_a_rdata)
  );

  cm_fetch_ring #(
      .ANTENNAS(ANTENNAS),
      .DEPTH   (CM_FET_SRING_DEPTH),
      .RING_W  (RING_W)
  ) u_ring_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear),
      .resv_valid(ring_b_resv),
      .resv_beats(ring_b_beats),
      .resv_base (ring_b_base),
      .free      (ring_b_free),
      .we        (beat_b_valid && !ctx_skip[beat_b_ctx]),
      .waddr     (beat_b_ptr),
      .wdata     (beat_b_data),
      .re        (ring_b_re),
      .rdata     (ring_b_rdata)
  );

  cm_fetch_ring #(
      .ANTENNAS(ANTENNAS),
      .DEPTH   (CM_FET_ERING_DEPTH),
      .RING_W  (RING_W)
  ) u_ring_c (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear),
      .resv_valid(ring_c_resv),
      .resv_beats(ring_c_beats),
      .resv_base (ring_c_base),
      .free      (ring_c_free),
      .we        (beat_c_est && !ctx_skip[beat_c_ctx]),
      .waddr     (beat_c_ptr),
      .wdata     (beat_c_data),
      .re        (ring_c_re),
      .rdata     (ring_c_rdata)
  );

  // SPLITTERS
  wire sreq_a_valid;
  wire sreq_b_valid;
  wire sreq_c_valid;
  wire sreq_a_ready;
  wire sreq_b_ready;
  wire sreq_c_ready;
  wire [39:0] sreq_a_addr;
  wire [39:0] sreq_b_addr;
  wire [39:0] sreq_c_addr;
  wire [7:0] sreq_a_len;
  wire [7:0] sreq_b_len;
  wire [7:0] sreq_c_len;
  wire [1:0] sreq_a_kind;
  wire [1:0] sreq_b_kind;
  wire [1:0] sreq_c_kind;
  wire [CTX_W-1:0] sreq_a_ctx;
  wire [CTX_W-1:0] sreq_b_ctx;
  wire [CTX_W-1:0] sreq_c_ctx;
  wire [RING_W-1:0] sreq_a_ptr;
  wire [RING_W-1:0] sreq_b_ptr;
  wire [RING_W-1:0] sreq_c_ptr;
  wire [1:0] sreq_a_group;
  wire [1:0] sreq_b_group;
  wire [1:0] sreq_c_group;

  cm_fetch_split #(
      .ANTENNAS  (ANTENNAS),
      .RING_DEPTH(CM_FET_SRING_DEPTH),
      .MAIN_KIND (CM_FET_K_SMP),
      .ADDR_W    (CM_ADDR_W),
      .CTX_W     (CTX_W),
      .RING_W    (RING_W)
  ) u_split_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_clear),
      .job_valid   (job_a_valid),
      .job_ready   (job_a_ready),
      .job_ctx     (job_a_ctx),
      .job_has_exp (1'b1),
      .job_exp_addr(job_a_exp_addr),
      .job_addr    (job_a_addr),
      .job_beats   (CM_BEATS_PER_PRB_SYMBOL[8:0]),
      .ctx_skip    (ctx_skip),
      .ring_free   (ring_a_free),
      .ring_base   (ring_a_base),
      .resv_valid  (ring_a_resv),
      .resv_beats  (ring_a_beats),
      .req_valid   (sreq_a_valid),
      .req_ready   (sreq_a_ready),
      .req_addr    (sreq_a_addr),
      .req_len     (sreq_a_len),
      .req_kind    (sreq_a_kind),
      .req_ctx     (sreq_a_ctx),
      .req_ptr     (sreq_a_ptr),
      .req_group   (sreq_a_group),
      .done_valid  (done_a_valid),
      .done_ctx    (done_a_ctx)
  );

  cm_fetch_split #(
      .ANTENNAS  (ANTENNAS),
      .RING_DEPTH(CM_FET_SRING_DEPTH),
      .MAIN_KIND (CM_FET_K_SMP),
      .ADDR_W    (CM_ADDR_W),
      .CTX_W     (CTX_W),
      .RING_W    (RING_W)
  ) u_split_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_clear),
      .job_valid   (job_b_valid),
      .job_ready   (job_b_ready),
      .job_ctx     (job_b_ctx),
      .job_has_exp (1'b1),
      .job_exp_addr(job_b_exp_addr),
      .job_addr    (job_b_addr),
      .job_beats   (CM_BEATS_PER_PRB_SYMBOL[8:0]),
      .ctx_skip    (ctx_skip),
      .ring_free   (ring_b_free),
      .ring_base   (ring_b_base),
      .resv_valid  (ring_b_resv),
      .resv_beats  (ring_b_beats),
      .req_valid   (sreq_b_valid),
      .req_ready   (sreq_b_ready),
      .req_addr    (sreq_b_addr),
      .req_len     (sreq_b_len),
      .req_kind    (sreq_b_kind),
      .req_ctx     (sreq_b_ctx),
      .req_ptr     (sreq_b_ptr),
      .req_group   (sreq_b_group),
      .done_valid  (done_b_valid),
      .done_ctx    (done_b_ctx)
  );

  cm_fetch_split #(
      .ANTENNAS  (ANTENNAS),
      .RING_DEPTH(CM_FET_ERING_DEPTH),
      .MAIN_KIND (CM_FET_K_EST),
      .ADDR_W    (CM_ADDR_W),
      .CTX_W     (CTX_W),
      .RING_W    (RING_W)
  ) u_split_c (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_clear),
      .job_valid   (job_c_valid),
      .job_ready   (job_c_ready),
      .job_ctx     (job_c_ctx),
      .job_has_exp (1'b0),
      .job_exp_addr(job_c_addr),
      .job_addr    (job_c_addr),
      .job_beats   (REC_BEATS[8:0]),
      .ctx_skip    (ctx_skip),
      .ring_free   (ring_c_free),
      .ring_base   (ring_c_base),
      .resv_valid  (ring_c_resv),
      .resv_beats  (ring_c_beats),
      .req_valid   (sreq_c_valid),
      .req_ready   (sreq_c_ready),
      .req_addr    (sreq_c_addr),
      .req_len     (sreq_c_len),
      .req_kind    (sreq_c_kind),
      .req_ctx     (sreq_c_ctx),
      .req_ptr     (sreq_c_ptr),
      .req_group   (sreq_c_group),
      .done_valid  (done_c_valid),
      .done_ctx    (done_c_ctx)
  );

  // DESCRIPTOR READS, AHEAD OF ESTIMATES AT EVERY BURST BOUNDARY
  wire        dreq_valid;
  wire        dreq_ready;
  wire [39:0] dreq_addr;
  wire [ 7:0] dreq_len;
  wire        dreq_final;
  wire        creq_ready;

  cm_fetch_drd #(
      .ANTENNAS(ANTENNAS),
      .ADDR_W  (CM_ADDR_W)
  ) u_drd (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_clear),
      .ctl_drd_valid(ctl_drd_valid),
      .ctl_drd_ready(ctl_drd_ready),
      .ctl_drd_addr (ctl_drd_addr),
      .ctl_drd_bytes(ctl_drd_bytes),
      .req_valid    (dreq_valid),
      .req_ready    (dreq_ready),
      .req_addr     (dreq_addr),
      .req_len      (dreq_len),
      .req_final    (dreq_final),
      .beat_valid   (beat_c_drd),
      .beat_last    (beat_c_last),
      .beat_final   (beat_c_final),
      .beat_err     (beat_c_err),
      .beat_data    (beat_c_data),
      .tmo_valid    (tmo_c_drd),
      .fet_drd_valid(fet_drd_valid),
      .fet_drd_data (fet_drd_data),
      .fet_drd_last (fet_drd_last),
      .fet_drd_err  (fet_drd_err)
  );

  assign dreq_ready   = creq_ready;
  assign sreq_c_ready = creq_ready && !dreq_valid;

  // MANAGER EVENTS
  wire unused_events = ^beat_c_group ^ ^sreq_c_group ^ beat_a_final ^ beat_b_final ^
      ^tmo_a_kind ^ ^tmo_b_kind;
  assign iss_a_valid = sreq_a_valid && sreq_a_ready;
  assign iss_a_ctx   = sreq_a_ctx;
  assign iss_b_valid = sreq_b_valid && sreq_b_ready;
  assign iss_b_ctx   = sreq_b_ctx;
  assign iss_c_valid = sreq_c_valid && sreq_c_ready;
  assign iss_c_ctx   = sreq_c_ctx;

  // READ MANAGERS
  wire idle_a;
  wire idle_b;
  wire idle_c;

  cm_fetch_rdm #(
      .ANTENNAS  (ANTENNAS),
      .RING_DEPTH(CM_FET_SRING_DEPTH),
      .ADDR_W    (CM_ADDR_W),
      .ID_W      (CM_RID_W),
      .CTX_W     (CTX_W),
      .RING_W    (RING_W)
  ) u_rdm_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_clear),
      .quiesce      (ctl_quiesce),
      .cfg_timeout  (ctl_cfg_rd_timeout),
      .req_valid    (sreq_a_valid),
      .req_ready    (sreq_a_ready),
      .req_addr     (sreq_a_addr),
      .req_len      (sreq_a_len),
      .req_kind     (sreq_a_kind),
      .req_ctx      (sreq_a_ctx),
      .req_ptr      (sreq_a_ptr),
      .req_group    (sreq_a_group),
      .req_final    (1'b0),
      .m_axi_arid   (m_axi_a_arid),
      .m_axi_araddr (m_axi_a_araddr),
      .m_axi_arlen  (m_axi_a_arlen),
      .m_axi_arsize (m_axi_a_arsize),
      .m_axi_arburst(m_axi_a_arburst),
      .m_axi_arvalid(m_axi_a_arvalid),
      .m_axi_arready(m_axi_a_arready),
      .m_axi_rid    (m_axi_a_rid),
      .m_axi_rdata  (m_axi_a_rdata),
      .m_axi_rresp  (m_axi_a_rresp),
      .m_axi_rlast  (m_axi_a_rlast),
      .m_axi_rvalid (m_axi_a_rvalid),
      .m_axi_rready (m_axi_a_rready),
      .beat_valid   (beat_a_valid),
      .beat_kind    (beat_a_kind),
      .beat_ctx     (beat_a_ctx),
      .beat_ptr     (beat_a_ptr),
      .beat_group   (beat_a_group),
      .beat_last    (beat_a_last),
      .beat_final   (beat_a_final),
      .beat_err     (beat_a_err),
      .beat_data    (beat_a_data),
      .tmo_valid    (tmo_a_valid),
      .tmo_kind     (tmo_a_kind),
      .tmo_ctx      (tmo_a_ctx),
      .idle         (idle_a)
  );

  cm_fetch_rdm #(
      .ANTENNAS  (ANTENNAS),
      .RING_DEPTH(CM_FET_SRING_DEPTH),
      .ADDR_W    (CM_ADDR_W),
      .ID_W      (CM_RID_W),
      .CTX_W     (CTX_W),
      .RING_W    (RING_W)
  ) u_rdm_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_clear),
      .quiesce      (ctl_quiesce),
      .cfg_timeout  (ctl_cfg_rd_timeout),
      .req_valid    (sreq_b_valid),
      .req_ready    (sreq_b_ready),
      .req_addr     (sreq_b_addr),
      .req_len      (sreq_b_len),
      .req_kind     (sreq_b_kind),
      .req_ctx      (sreq_b_ctx),
      .req_ptr      (sreq_b_ptr),
      .req_group    (sreq_b_group),
      .req_final    (1'b0),
      .m_axi_arid   (m_axi_b_arid),
      .m_axi_araddr (m_axi_b_araddr),
      .m_axi_arlen  (m_axi_b_arlen),
      .m_axi_arsize (m_axi_b_arsize),
      .m_axi_arburst(m_axi_b_arburst),
      .m_axi_arvalid(m_axi_b_arvalid),
      .m_axi_arready(m_axi_b_arready),
      .m_axi_rid    (m_axi_b_rid),
      .m_axi_rdata  (m_axi_b_rdata),
      .m_axi_rresp  (m_axi_b_rresp),
      .m_axi_rlast  (m_axi_b_rlast),
      .m_axi_rvalid (m_axi_b_rvalid),
      .m_axi_rready (m_axi_b_rready),
      .beat_valid   (beat_b_valid),
      .beat_kind    (beat_b_kind),
      .beat_ctx     (beat_b_ctx),
      .beat_ptr     (beat_b_ptr),
      .beat_group   (beat_b_group),
      .beat_last    (beat_b_last),
      .beat_final   (beat_b_final),
      .beat_err     (beat_b_err),
      .beat_data    (beat_b_data),
      .tmo_valid    (tmo_b_valid),
      .tmo_kind     (tmo_b_kind),
      .tmo_ctx      (tmo_b_ctx),
      .idle         (idle_b)
  );

  cm_fetch_rdm #(
      .ANTENNAS  (ANTENNAS),
      .RING_DEPTH(CM_FET_ERING_DEPTH),
      .ADDR_W    (CM_ADDR_W),
      .ID_W      (CM_RID_W),
      .CTX_W     (CTX_W),
      .RING_W    (RING_W)
  ) u_rdm_c (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_clear),
      .quiesce      (ctl_quiesce),
      .cfg_timeout  (ctl_cfg_rd_timeout),
      .req_valid    (dreq_valid || sreq_c_valid),
      .req_ready    (creq_ready),
      .req_addr     (dreq_valid ? dreq_addr : sreq_c_addr),
      .req_len      (dreq_valid ? dreq_len : sreq_c_len),
      .req_kind     (dreq_valid ? CM_FET_K_DRD : sreq_c_kind),
      .req_ctx      (sreq_c_ctx),
      .req_ptr      (sreq_c_ptr),
      .req_group    (2'd0),
      .req_final    (dreq_final),
      .m_axi_arid   (m_axi_c_arid),
      .m_axi_araddr (m_axi_c_araddr),
      .m_axi_arlen  (m_axi_c_arlen),
      .m_axi_arsize (m_axi_c_arsize),
      .m_axi_arburst(m_axi_c_arburst),
      .m_axi_arvalid(m_axi_c_arvalid),
      .m_axi_arready(m_axi_c_arready),
      .m_axi_rid    (m_axi_c_rid),
      .m_axi_rdata  (m_axi_c_rdata),
      .m_axi_rresp  (m_axi_c_rresp),
      .m_axi_rlast  (m_axi_c_rlast),
      .m_axi_rvalid (m_axi_c_rvalid),
      .m_axi_rready (m_axi_c_rready),
      .beat_valid   (beat_c_valid),
      .beat_kind    (beat_c_kind),
      .beat_ctx     (beat_c_ctx),
      .beat_ptr     (beat_c_ptr),
      .beat_group   (beat_c_group),
      .beat_last    (beat_c_last),
      .beat_final   (beat_c_final),
      .beat_err     (beat_c_err),
      .beat_data    (beat_c_data),
      .tmo_valid    (tmo_c_valid),
      .tmo_kind     (tmo_c_kind),
      .tmo_ctx      (tmo_c_ctx),
      .idle         (idle_c)
  );

  assign fet_idle = idle_a && idle_b && idle_c;

  // CLIP COUNTS
  wire [ANTENNAS-1:0] clip_flags;

  cm_fetch_clip #(
      .ANTENNAS(ANTENNAS),
      .CTX_W   (CTX_W),
      .CLIP_W  (CM_FET_CLIP_W)
  ) u_clip (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctl_clear),
      .start_valid(cmd_fire),
      .start_ctx  (wr_idx),
      .a_valid    (beat_a_valid && (beat_a_kind == CM_FET_K_SMP)),
      .a_ctx      (beat_a_ctx),
      .a_group    (beat_a_group),
      .a_data     (beat_a_data),
      .b_valid    (beat_b_valid && (beat_b_kind == CM_FET_K_SMP)),
      .b_ctx      (beat_b_ctx),
      .b_group    (beat_b_group),
      .b_data     (beat_b_data),
      .sel_ctx    (est_ptr),
      .thresh     (ctl_cfg_clip_thresh),
      .sel_flags  (clip_flags)
  );

  // STREAM EMITTERS
  cm_fetch_smp_out #(
      .ANTENNAS(ANTENNAS),
      .CTX_W   (CTX_W),
      .HDR_W   (HDR_W)
  ) u_smp_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_clear),
      .ptr          (smp_ptr),
      .sel_live     (live_q[smp_ptr] && !smp_done_q[smp_ptr]),
      .sel_complete (ctx_complete[smp_ptr]),
      .sel_hdr      (ctx_final[smp_ptr*HDR_W+:HDR_W]),
      .freeze       (smp_freeze),
      .done         (smp_done),
      .ring_a_re    (ring_a_re),
      .ring_a_rdata (ring_a_rdata),
      .ring_b_re    (ring_b_re),
      .ring_b_rdata (ring_b_rdata),
      .fet_smp_valid(fet_smp_valid),
      .fet_smp_ready(fet_smp_ready),
      .fet_smp_kind (fet_smp_kind),
      .fet_smp_hdr  (fet_smp_hdr),
      .fet_smp_data (fet_smp_data)
  );

  cm_fetch_est_out #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .CTX_W   (CTX_W),
      .HDR_W   (HDR_W)
  ) u_est_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_clear),
      .ptr          (est_ptr),
      .sel_live     (live_q[est_ptr] && !est_done_q[est_ptr]),
      .sel_complete (ctx_complete[est_ptr]),
      .sel_hdr      (ctx_final[est_ptr*HDR_W+:HDR_W]),
      .sel_clip     (clip_flags),
      .freeze       (est_freeze),
      .done         (est_done),
      .ring_re      (ring_c_re),
      .ring_rdata   (ring_c_rdata),
      .fet_est_valid(fet_est_valid),
      .fet_est_ready(fet_est_ready),
      .fet_est_kind (fet_est_kind),
      .fet_est_hdr  (fet_est_hdr),
      .fet_est_clip (fet_est_clip),
      .fet_est_data (fet_est_data)
  );

endmodule
