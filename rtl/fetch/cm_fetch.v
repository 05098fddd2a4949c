// Read front end of the detector, from PRB commands to the sample and estimate streams.
module cm_fetch #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer HDR_W = 256,  // CM_HDR_W
    parameter integer TAB_W = 10836,  // 2 x CM_BANK_W
    parameter integer RING_TILE_DEPTH_MAX = 64  // deepest register file of the rings
) (
    input  wire clk,
    input  wire rst_in_n,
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

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  localparam integer DW = 8 * ANTENNAS;
  localparam integer CTX = CM_FET_CTX;
  localparam integer CTX_W = CM_FET_CTX_W;
  localparam integer RING_W = CM_FET_RING_W;
  localparam integer REC_BEATS = 4 * LAYERS + LAYERS / 2 + 2;

  // EVENTS OF THE MANAGERS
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

  // Manager C carries estimate and residual records and descriptor reads.
  wire beat_c_res = (beat_c_kind == CM_FET_K_RES);
  wire beat_c_est = beat_c_valid && ((beat_c_kind == CM_FET_K_EST) || beat_c_res);
  wire beat_c_drd = beat_c_valid && (beat_c_kind == CM_FET_K_DRD);
  wire tmo_c_res = (tmo_c_kind == CM_FET_K_RES);
  wire tmo_c_est = tmo_c_valid && ((tmo_c_kind == CM_FET_K_EST) || tmo_c_res);
  wire tmo_c_drd = tmo_c_valid && (tmo_c_kind == CM_FET_K_DRD);
  wire unused_events = ^beat_c_group ^ beat_a_final ^ beat_b_final ^ ^tmo_a_kind ^ ^tmo_b_kind;

  // PRB CONTEXTS
  wire cmd_start;
  wire [CTX_W-1:0] cmd_ctx;
  wire [CTX_W:0] ctx_wr_ptr;
  wire [CTX*HDR_W-1:0] ctx_hdr;
  wire [CTX-1:0] ctx_live;
  wire [CTX-1:0] ctx_smp_sent;
  wire [CTX-1:0] ctx_est_sent;
  wire [CTX-1:0] ctx_skip;
  wire [CTX-1:0] ctx_complete;
  wire [CTX*HDR_W-1:0] ctx_final;
  wire [CTX_W-1:0] smp_ptr;
  wire [CTX_W-1:0] est_ptr;
  wire smp_freeze;
  wire est_freeze;
  wire smp_done;
  wire est_done;

  cm_fetch_ctx #(
      .HDR_W(HDR_W)
  ) u_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .ctl_cmd_valid(ctl_cmd_valid),
      .ctl_cmd_ready(ctl_cmd_ready),
      .ctl_cmd_hdr  (ctl_cmd_hdr),
      .ctl_abort    (ctl_abort),
      .start_valid  (cmd_start),
      .start_ctx    (cmd_ctx),
      .wr_ptr       (ctx_wr_ptr),
      .iss_a_valid  (iss_a_valid),
      .iss_a_ctx    (iss_a_ctx),
      .iss_b_valid  (iss_b_valid),
      .iss_b_ctx    (iss_b_ctx),
      .iss_c_valid  (iss_c_valid),
      .iss_c_ctx    (iss_c_ctx),
      .done_a_valid (done_a_valid),
      .done_a_ctx   (done_a_ctx),
      .done_b_valid (done_b_valid),
      .done_b_ctx   (done_b_ctx),
      .done_c_valid (done_c_valid),
      .done_c_ctx   (done_c_ctx),
      .beat_a_valid (beat_a_valid),
      .beat_a_ctx   (beat_a_ctx),
      .beat_a_last  (beat_a_last),
      .beat_a_err   (beat_a_err),
      .beat_b_valid (beat_b_valid),
      .beat_b_ctx   (beat_b_ctx),
      .beat_b_last  (beat_b_last),
      .beat_b_err   (beat_b_err),
      .beat_c_valid (beat_c_est),
      .beat_c_ctx   (beat_c_ctx),
      .beat_c_last  (beat_c_last),
      .beat_c_err   (beat_c_err),
      .beat_c_res   (beat_c_res),
      .tmo_a_valid  (tmo_a_valid),
      .tmo_a_ctx    (tmo_a_ctx),
      .tmo_b_valid  (tmo_b_valid),
      .tmo_b_ctx    (tmo_b_ctx),
      .tmo_c_valid  (tmo_c_est),
      .tmo_c_ctx    (tmo_c_ctx),
      .tmo_c_res    (tmo_c_res),
      .smp_ptr      (smp_ptr),
      .smp_freeze   (smp_freeze),
      .smp_done     (smp_done),
      .est_ptr      (est_ptr),
      .est_freeze   (est_freeze),
      .est_done     (est_done),
      .ctx_hdr      (ctx_hdr),
      .ctx_live     (ctx_live),
      .ctx_smp_sent (ctx_smp_sent),
      .ctx_est_sent (ctx_est_sent),
      .ctx_skip     (ctx_skip),
      .ctx_complete (ctx_complete),
      .ctx_final    (ctx_final)
  );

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
  wire [39:0] job_c_res_addr;
  wire [5:0] job_c_res_beats;

  cm_fetch_plan #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .ADDR_W  (CM_ADDR_W),
      .CTX_W   (CTX_W),
      .HDR_W   (HDR_W),
      .TAB_W   (TAB_W)
  ) u_plan (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctl_clear),
      .ctx_hdr        (ctx_hdr),
      .ctx_wr_ptr     (ctx_wr_ptr),
      .ctl_tab        (ctl_tab),
      .job_a_valid    (job_a_valid),
      .job_a_ready    (job_a_ready),
      .job_a_ctx      (job_a_ctx),
      .job_a_exp_addr (job_a_exp_addr),
      .job_a_addr     (job_a_addr),
      .job_b_valid    (job_b_valid),
      .job_b_ready    (job_b_ready),
      .job_b_ctx      (job_b_ctx),
      .job_b_exp_addr (job_b_exp_addr),
      .job_b_addr     (job_b_addr),
      .job_c_valid    (job_c_valid),
      .job_c_ready    (job_c_ready),
      .job_c_ctx      (job_c_ctx),
      .job_c_addr     (job_c_addr),
      .job_c_res_addr (job_c_res_addr),
      .job_c_res_beats(job_c_res_beats)
  );

  // DESCRIPTOR READS
  wire        dreq_valid;
  wire        dreq_ready;
  wire [39:0] dreq_addr;
  wire [ 7:0] dreq_len;
  wire        dreq_final;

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

  // READ MANAGERS
  wire ring_a_re;
  wire ring_b_re;
  wire ring_c_re;
  wire [DW-1:0] ring_a_rdata;
  wire [DW-1:0] ring_b_rdata;
  wire [DW-1:0] ring_c_rdata;
  wire idle_a;
  wire idle_b;
  wire idle_c;
  wire unused_side_ready_a;
  wire unused_side_ready_b;

  cm_fetch_mgr #(
      .ANTENNAS      (ANTENNAS),
      .RING_DEPTH    (CM_FET_SRING_DEPTH),
      .MAIN_KIND     (CM_FET_K_SMP),
      .SIDE          (0),
      .ADDR_W        (CM_ADDR_W),
      .ID_W          (CM_RID_W),
      .CTX_W         (CTX_W),
      .RING_W        (RING_W),
      .TILE_DEPTH_MAX(RING_TILE_DEPTH_MAX)
  ) u_mgr_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_clear),
      .quiesce       (ctl_quiesce),
      .cfg_timeout   (ctl_cfg_rd_timeout),
      .job_valid     (job_a_valid),
      .job_ready     (job_a_ready),
      .job_ctx       (job_a_ctx),
      .job_has_exp   (1'b1),
      .job_exp_addr  (job_a_exp_addr),
      .job_addr      (job_a_addr),
      .job_beats     (CM_BEATS_PER_PRB_SYMBOL[8:0]),
      .job_tail_addr ({CM_ADDR_W{1'b0}}),
      .job_tail_beats(6'd0),
      .ctx_skip      (ctx_skip),
      .side_valid    (1'b0),
      .side_ready    (unused_side_ready_a),
      .side_addr     ({CM_ADDR_W{1'b0}}),
      .side_len      (8'd0),
      .side_final    (1'b0),
      .m_axi_arid    (m_axi_a_arid),
      .m_axi_araddr  (m_axi_a_araddr),
      .m_axi_arlen   (m_axi_a_arlen),
      .m_axi_arsize  (m_axi_a_arsize),
      .m_axi_arburst (m_axi_a_arburst),
      .m_axi_arvalid (m_axi_a_arvalid),
      .m_axi_arready (m_axi_a_arready),
      .m_axi_rid     (m_axi_a_rid),
      .m_axi_rdata   (m_axi_a_rdata),
      .m_axi_rresp   (m_axi_a_rresp),
      .m_axi_rlast   (m_axi_a_rlast),
      .m_axi_rvalid  (m_axi_a_rvalid),
      .m_axi_rready  (m_axi_a_rready),
      .iss_valid     (iss_a_valid),
      .iss_ctx       (iss_a_ctx),
      .done_valid    (done_a_valid),
      .done_ctx      (done_a_ctx),
      .beat_valid    (beat_a_valid),
      .beat_kind     (beat_a_kind),
      .beat_ctx      (beat_a_ctx),
      .beat_group    (beat_a_group),
      .beat_last     (beat_a_last),
      .beat_final    (beat_a_final),
      .beat_err      (beat_a_err),
      .beat_data     (beat_a_data),
      .tmo_valid     (tmo_a_valid),
      .tmo_kind      (tmo_a_kind),
      .tmo_ctx       (tmo_a_ctx),
      .idle          (idle_a),
      .ring_re       (ring_a_re),
      .ring_rdata    (ring_a_rdata)
  );

  cm_fetch_mgr #(
      .ANTENNAS      (ANTENNAS),
      .RING_DEPTH    (CM_FET_SRING_DEPTH),
      .MAIN_KIND     (CM_FET_K_SMP),
      .SIDE          (0),
      .ADDR_W        (CM_ADDR_W),
      .ID_W          (CM_RID_W),
      .CTX_W         (CTX_W),
      .RING_W        (RING_W),
      .TILE_DEPTH_MAX(RING_TILE_DEPTH_MAX)
  ) u_mgr_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_clear),
      .quiesce       (ctl_quiesce),
      .cfg_timeout   (ctl_cfg_rd_timeout),
      .job_valid     (job_b_valid),
      .job_ready     (job_b_ready),
      .job_ctx       (job_b_ctx),
      .job_has_exp   (1'b1),
      .job_exp_addr  (job_b_exp_addr),
      .job_addr      (job_b_addr),
      .job_beats     (CM_BEATS_PER_PRB_SYMBOL[8:0]),
      .job_tail_addr ({CM_ADDR_W{1'b0}}),
      .job_tail_beats(6'd0),
      .ctx_skip      (ctx_skip),
      .side_valid    (1'b0),
      .side_ready    (unused_side_ready_b),
      .side_addr     ({CM_ADDR_W{1'b0}}),
      .side_len      (8'd0),
      .side_final    (1'b0),
      .m_axi_arid    (m_axi_b_arid),
      .m_axi_araddr  (m_axi_b_araddr),
      .m_axi_arlen   (m_axi_b_arlen),
      .m_axi_arsize  (m_axi_b_arsize),
      .m_axi_arburst (m_axi_b_arburst),
      .m_axi_arvalid (m_axi_b_arvalid),
      .m_axi_arready (m_axi_b_arready),
      .m_axi_rid     (m_axi_b_rid),
      .m_axi_rdata   (m_axi_b_rdata),
      .m_axi_rresp   (m_axi_b_rresp),
      .m_axi_rlast   (m_axi_b_rlast),
      .m_axi_rvalid  (m_axi_b_rvalid),
      .m_axi_rready  (m_axi_b_rready),
      .iss_valid     (iss_b_valid),
      .iss_ctx       (iss_b_ctx),
      .done_valid    (done_b_valid),
      .done_ctx      (done_b_ctx),
      .beat_valid    (beat_b_valid),
      .beat_kind     (beat_b_kind),
      .beat_ctx      (beat_b_ctx),
      .beat_group    (beat_b_group),
      .beat_last     (beat_b_last),
      .beat_final    (beat_b_final),
      .beat_err      (beat_b_err),
      .beat_data     (beat_b_data),
      .tmo_valid     (tmo_b_valid),
      .tmo_kind      (tmo_b_kind),
      .tmo_ctx       (tmo_b_ctx),
      .idle          (idle_b),
      .ring_re       (ring_b_re),
      .ring_rdata    (ring_b_rdata)
  );

  cm_fetch_mgr #(
      .ANTENNAS      (ANTENNAS),
      .RING_DEPTH    (CM_FET_ERING_DEPTH),
      .MAIN_KIND     (CM_FET_K_EST),
      .TAIL_KIND     (CM_FET_K_RES),
      .SIDE          (1),
      .ADDR_W        (CM_ADDR_W),
      .ID_W          (CM_RID_W),
      .CTX_W         (CTX_W),
      .RING_W        (RING_W),
      .TILE_DEPTH_MAX(RING_TILE_DEPTH_MAX)
  ) u_mgr_c (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_clear),
      .quiesce       (ctl_quiesce),
      .cfg_timeout   (ctl_cfg_rd_timeout),
      .job_valid     (job_c_valid),
      .job_ready     (job_c_ready),
      .job_ctx       (job_c_ctx),
      .job_has_exp   (1'b0),
      .job_exp_addr  (job_c_addr),
      .job_addr      (job_c_addr),
      .job_beats     (REC_BEATS[8:0]),
      .job_tail_addr (job_c_res_addr),
      .job_tail_beats(job_c_res_beats),
      .ctx_skip      (ctx_skip),
      .side_valid    (dreq_valid),
      .side_ready    (dreq_ready),
      .side_addr     (dreq_addr),
      .side_len      (dreq_len),
      .side_final    (dreq_final),
      .m_axi_arid    (m_axi_c_arid),
      .m_axi_araddr  (m_axi_c_araddr),
      .m_axi_arlen   (m_axi_c_arlen),
      .m_axi_arsize  (m_axi_c_arsize),
      .m_axi_arburst (m_axi_c_arburst),
      .m_axi_arvalid (m_axi_c_arvalid),
      .m_axi_arready (m_axi_c_arready),
      .m_axi_rid     (m_axi_c_rid),
      .m_axi_rdata   (m_axi_c_rdata),
      .m_axi_rresp   (m_axi_c_rresp),
      .m_axi_rlast   (m_axi_c_rlast),
      .m_axi_rvalid  (m_axi_c_rvalid),
      .m_axi_rready  (m_axi_c_rready),
      .iss_valid     (iss_c_valid),
      .iss_ctx       (iss_c_ctx),
      .done_valid    (done_c_valid),
      .done_ctx      (done_c_ctx),
      .beat_valid    (beat_c_valid),
      .beat_kind     (beat_c_kind),
      .beat_ctx      (beat_c_ctx),
      .beat_group    (beat_c_group),
      .beat_last     (beat_c_last),
      .beat_final    (beat_c_final),
      .beat_err      (beat_c_err),
      .beat_data     (beat_c_data),
      .tmo_valid     (tmo_c_valid),
      .tmo_kind      (tmo_c_kind),
      .tmo_ctx       (tmo_c_ctx),
      .idle          (idle_c),
      .ring_re       (ring_c_re),
      .ring_rdata    (ring_c_rdata)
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
      .start_valid(cmd_start),
      .start_ctx  (cmd_ctx),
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
      .sel_live     (ctx_live[smp_ptr] && !ctx_smp_sent[smp_ptr]),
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
      .sel_live     (ctx_live[est_ptr] && !ctx_est_sent[est_ptr]),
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
