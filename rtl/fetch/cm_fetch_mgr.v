// One read manager of the fetch unit: job splitter, AXI4 read port with trackers, reorder ring.
module cm_fetch_mgr #(
    parameter integer ANTENNAS = 64,
    parameter integer RING_DEPTH = 1280,
    parameter [1:0] MAIN_KIND = 2'd1,
    parameter [1:0] TAIL_KIND = 2'd0,
    parameter integer SIDE = 0,  // descriptor reads share the port
    parameter integer ADDR_W = 40,
    parameter integer ID_W = 5,
    parameter integer CTX_W = 3,
    parameter integer RING_W = 11,
    parameter integer TILE_DEPTH_MAX = 64
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire quiesce,
    input wire [15:0] cfg_timeout,

    // JOBS
    input  wire                  job_valid,
    output wire                  job_ready,
    input  wire [     CTX_W-1:0] job_ctx,
    input  wire                  job_has_exp,
    input  wire [    ADDR_W-1:0] job_exp_addr,
    input  wire [    ADDR_W-1:0] job_addr,
    input  wire [           8:0] job_beats,
    input  wire [    ADDR_W-1:0] job_tail_addr,
    input  wire [           5:0] job_tail_beats,
    input  wire [(1<<CTX_W)-1:0] ctx_skip,

    // DESCRIPTOR BURSTS, AHEAD OF JOB BURSTS AT EVERY BURST BOUNDARY
    input  wire              side_valid,
    output wire              side_ready,
    input  wire [ADDR_W-1:0] side_addr,
    input  wire [       7:0] side_len,
    input  wire              side_final,

    // AXI4 READ MANAGER
    output wire [      ID_W-1:0] m_axi_arid,
    output wire [    ADDR_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    input  wire [      ID_W-1:0] m_axi_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,

    // BURSTS ISSUED AND JOBS FINISHED
    output wire             iss_valid,
    output wire [CTX_W-1:0] iss_ctx,
    output wire             done_valid,
    output wire [CTX_W-1:0] done_ctx,

    // LANDED BEATS AND TIMEOUTS
    output wire                  beat_valid,
    output wire [           1:0] beat_kind,
    output wire [     CTX_W-1:0] beat_ctx,
    output wire [           1:0] beat_group,
    output wire                  beat_last,
    output wire                  beat_final,
    output wire                  beat_err,
    output wire [8*ANTENNAS-1:0] beat_data,
    output wire                  tmo_valid,
    output wire [           1:0] tmo_kind,
    output wire [     CTX_W-1:0] tmo_ctx,
    output wire                  idle,

    // IN-ORDER RING READ
    input  wire                  ring_re,
    output wire [8*ANTENNAS-1:0] ring_rdata
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FREE_W = $clog2(RING_DEPTH + 1);

  // SPLITTER
  wire [FREE_W-1:0] ring_free;
  wire [RING_W-1:0] ring_base;
  wire              resv_valid;
  wire [       8:0] resv_beats;
  wire              sreq_valid;
  wire              sreq_ready;
  wire [ADDR_W-1:0] sreq_addr;
  wire [       7:0] sreq_len;
  wire [       1:0] sreq_kind;
  wire [ CTX_W-1:0] sreq_ctx;
  wire [RING_W-1:0] sreq_ptr;
  wire [       1:0] sreq_group;
  wire [RING_W-1:0] beat_ptr;

  cm_fetch_split #(
      .ANTENNAS  (ANTENNAS),
      .RING_DEPTH(RING_DEPTH),
      .MAIN_KIND (MAIN_KIND),
      .TAIL_KIND (TAIL_KIND),
      .ADDR_W    (ADDR_W),
      .CTX_W     (CTX_W),
      .RING_W    (RING_W)
  ) u_split (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_ctx       (job_ctx),
      .job_has_exp   (job_has_exp),
      .job_exp_addr  (job_exp_addr),
      .job_addr      (job_addr),
      .job_beats     (job_beats),
      .job_tail_addr (job_tail_addr),
      .job_tail_beats(job_tail_beats),
      .ctx_skip      (ctx_skip),
      .ring_free     (ring_free),
      .ring_base     (ring_base),
      .resv_valid    (resv_valid),
      .resv_beats    (resv_beats),
      .req_valid     (sreq_valid),
      .req_ready     (sreq_ready),
      .req_addr      (sreq_addr),
      .req_len       (sreq_len),
      .req_kind      (sreq_kind),
      .req_ctx       (sreq_ctx),
      .req_ptr       (sreq_ptr),
      .req_group     (sreq_group),
      .done_valid    (done_valid),
      .done_ctx      (done_ctx)
  );

  // REQUEST SELECT
  // Side bursts carry no ring slot and no beat group.
  wire req_ready;
  wire [1:0] req_group = (SIDE != 0) ? 2'd0 : sreq_group;
  wire unused_group = ^sreq_group;

  assign side_ready = req_ready;
  assign sreq_ready = req_ready && !side_valid;
  assign iss_valid  = sreq_valid && sreq_ready;
  assign iss_ctx    = sreq_ctx;

  // READ PORT AND TRACKERS
  cm_fetch_rdm #(
      .ANTENNAS  (ANTENNAS),
      .RING_DEPTH(RING_DEPTH),
      .ADDR_W    (ADDR_W),
      .ID_W      (ID_W),
      .CTX_W     (CTX_W),
      .RING_W    (RING_W)
  ) u_rdm (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .quiesce      (quiesce),
      .cfg_timeout  (cfg_timeout),
      .req_valid    (side_valid || sreq_valid),
      .req_ready    (req_ready),
      .req_addr     (side_valid ? side_addr : sreq_addr),
      .req_len      (side_valid ? side_len : sreq_len),
      .req_kind     (side_valid ? CM_FET_K_DRD : sreq_kind),
      .req_ctx      (sreq_ctx),
      .req_ptr      (sreq_ptr),
      .req_group    (req_group),
      .req_final    (side_final),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .beat_valid   (beat_valid),
      .beat_kind    (beat_kind),
      .beat_ctx     (beat_ctx),
      .beat_ptr     (beat_ptr),
      .beat_group   (beat_group),
      .beat_last    (beat_last),
      .beat_final   (beat_final),
      .beat_err     (beat_err),
      .beat_data    (beat_data),
      .tmo_valid    (tmo_valid),
      .tmo_kind     (tmo_kind),
      .tmo_ctx      (tmo_ctx),
      .idle         (idle)
  );

  // REORDER RING
  // Returning beats of an aborted or erased PRB are dropped here. Their slots are read
  // as usual and sent as zeros.
  wire ring_we = beat_valid && (beat_kind != CM_FET_K_DRD) && !ctx_skip[beat_ctx];

  cm_fetch_ring #(
      .ANTENNAS(ANTENNAS),
      .DEPTH   (RING_DEPTH),
      .RING_W  (RING_W),
      .TILE_DEPTH_MAX(TILE_DEPTH_MAX)
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .resv_valid(resv_valid),
      .resv_beats(resv_beats),
      .resv_base (ring_base),
      .free      (ring_free),
      .we        (ring_we),
      .waddr     (beat_ptr),
      .wdata     (beat_data),
      .re        (ring_re),
      .rdata     (ring_rdata)
  );

endmodule
