// CP-OFDM chunk writer: the scheduler with its packer, and the image slots that offer the bursts.
module cm_wr_chunk #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    bank_ctx_valid,
    bank_ctx,
    rd_buf,
    rd_release,
    rd_full,
    rd_data,
    rd_job,
    wr_prb_retire,
    wr_prb_retire_bank,
    ev_chunk_valid,
    ev_chunk_ctx,
    ev_chunk_alloc,
    ev_chunk_j,
    ev_chunk_erase,
    ev_chunk_flags,
    ev_chunk_sat,
    ev_chunk_zero,
    ev_tp_prb_valid,
    ev_prb_valid,
    ev_prb_ctx,
    ev_last_valid,
    ev_last_ctx,
    req_valid,
    req_addr,
    req_len,
    req_tag,
    grant,
    take,
    beat_data,
    beat_strb,
    busy
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [1:0] bank_ctx_valid;
  input wire [2*WR_CTX_W-1:0] bank_ctx;

  // STAGING
  output wire rd_buf;
  output wire rd_release;
  input wire rd_full;
  input wire [12*LAYERS*64-1:0] rd_data;
  input wire [58+16*LAYERS-1:0] rd_job;

  output wire wr_prb_retire;
  output wire wr_prb_retire_bank;

  // CONTEXT EVENTS
  output wire ev_chunk_valid;
  output wire [WR_CTX_W-1:0] ev_chunk_ctx;
  output wire [4:0] ev_chunk_alloc;
  output wire [3:0] ev_chunk_j;
  output wire ev_chunk_erase;
  output wire [7:0] ev_chunk_flags;
  output wire [31:0] ev_chunk_sat;
  output wire [31:0] ev_chunk_zero;
  output wire ev_tp_prb_valid;  // DFT-s-OFDM PRB-symbol, with the chunk fields
  output wire ev_prb_valid;
  output wire [WR_CTX_W-1:0] ev_prb_ctx;
  output wire ev_last_valid;
  output wire [WR_CTX_W-1:0] ev_last_ctx;

  // WRITE SOURCE
  output wire req_valid;
  output wire [39:0] req_addr;
  output wire [8:0] req_len;
  output wire [WR_TAG_W-1:0] req_tag;
  input wire grant;
  input wire take;
  output wire [8*ANTENNAS-1:0] beat_data;
  output wire [ANTENNAS-1:0] beat_strb;
  output wire busy;

  localparam integer IMG_W = (384 + ANTENNAS) * 8;

  // SCHEDULER AND PACKER
  wire img_valid;
  wire img_full;
  wire [39:0] img_addr;
  wire [14:0] img_bytes;
  wire [WR_CTX_W-1:0] img_ctx;
  wire [4:0] img_alloc;
  wire [IMG_W-1:0] img_data;
  wire sched_busy;
  wire img_busy;

  cm_wr_sched #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_sched (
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
      .rd_data           (rd_data),
      .rd_job            (rd_job),
      .wr_prb_retire     (wr_prb_retire),
      .wr_prb_retire_bank(wr_prb_retire_bank),
      .ev_chunk_valid    (ev_chunk_valid),
      .ev_chunk_ctx      (ev_chunk_ctx),
      .ev_chunk_alloc    (ev_chunk_alloc),
      .ev_chunk_j        (ev_chunk_j),
      .ev_chunk_erase    (ev_chunk_erase),
      .ev_chunk_flags    (ev_chunk_flags),
      .ev_chunk_sat      (ev_chunk_sat),
      .ev_chunk_zero     (ev_chunk_zero),
      .ev_tp_prb_valid   (ev_tp_prb_valid),
      .ev_prb_valid      (ev_prb_valid),
      .ev_prb_ctx        (ev_prb_ctx),
      .ev_last_valid     (ev_last_valid),
      .ev_last_ctx       (ev_last_ctx),
      .img_valid         (img_valid),
      .img_full          (img_full),
      .img_addr          (img_addr),
      .img_bytes         (img_bytes),
      .img_ctx           (img_ctx),
      .img_alloc         (img_alloc),
      .img_data          (img_data),
      .busy              (sched_busy)
  );

  // IMAGE SLOTS
  cm_wr_img #(
      .ANTENNAS(ANTENNAS)
  ) u_img (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl_clear(ctl_clear),
      .img_valid(img_valid),
      .img_full (img_full),
      .img_addr (img_addr),
      .img_bytes(img_bytes),
      .img_ctx  (img_ctx),
      .img_alloc(img_alloc),
      .img_data (img_data),
      .req_valid(req_valid),
      .req_addr (req_addr),
      .req_len  (req_len),
      .req_tag  (req_tag),
      .grant    (grant),
      .take     (take),
      .beat_data(beat_data),
      .beat_strb(beat_strb),
      .busy     (img_busy)
  );

  assign busy = sched_busy || img_busy;

endmodule
