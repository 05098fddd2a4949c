// Completion entry source: one 32-byte entry at a time, then its response flags.
module cm_wr_cqe #(
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_cqe_valid,
    ctl_cqe_ready,
    ctl_cqe_addr,
    ctl_cqe_data,
    wr_cqe_done,
    wr_cqe_err,
    resp_valid,
    resp_tag,
    resp_err,
    req_valid,
    req_addr,
    req_len,
    req_tag,
    grant,
    take,
    beat_data,
    beat_strb
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT = ANTENNAS;
  localparam integer BEAT_W = $clog2(BEAT);
  localparam integer DW = 8 * ANTENNAS;
  // The image is rounded up to a power of two beats, so every beat number reads a defined beat.
  localparam integer CQE_IDX_W = $clog2((CM_CQE_BYTES + BEAT + BEAT - 1) / BEAT);
  localparam integer CQE_BEATS = 1 << CQE_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  input wire ctl_cqe_valid;
  output wire ctl_cqe_ready;
  input wire [CM_ADDR_W-1:0] ctl_cqe_addr;
  input wire [255:0] ctl_cqe_data;
  output wire wr_cqe_done;
  output wire wr_cqe_err;

  input wire resp_valid;
  input wire [WR_TAG_W-1:0] resp_tag;
  input wire resp_err;

  // WRITE SOURCE
  output wire req_valid;
  output wire [39:0] req_addr;
  output wire [8:0] req_len;
  output wire [WR_TAG_W-1:0] req_tag;
  input wire grant;
  input wire take;
  output wire [DW-1:0] beat_data;
  output wire [BEAT-1:0] beat_strb;

  reg  [CQE_BEATS*DW-1:0] cqe_img_q;
  reg                     cqe_busy_q;
  reg                     cqe_done_q;
  reg                     cqe_err_q;
  reg                     run_q;
  wire                    cqe_idle;
  wire [            15:0] cqe_idx;
  wire                    cqe_req_last;
  wire                    cqe_beat_valid;
  wire                    cqe_beat_end;

  assign ctl_cqe_ready = run_q && !cqe_busy_q;
  wire cqe_hs = ctl_cqe_valid && ctl_cqe_ready;
  wire [CQE_BEATS*DW-1:0] cqe_wide = {{(CQE_BEATS * DW - 256) {1'b0}}, ctl_cqe_data};
  wire cqe_resp = resp_valid && (resp_tag[WR_TAG_SRC_LO+:3] == WR_SRC_CQE[2:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      cqe_busy_q <= 1'b0;
      cqe_done_q <= 1'b0;
      cqe_err_q <= 1'b0;
    end else if (ctl_clear) begin
      run_q <= 1'b1;
      cqe_busy_q <= 1'b0;
      cqe_done_q <= 1'b0;
      cqe_err_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (cqe_hs) begin
        cqe_busy_q <= 1'b1;
      end else if (cqe_busy_q && cqe_idle) begin
        cqe_busy_q <= 1'b0;
      end
      cqe_done_q <= cqe_resp;
      cqe_err_q  <= cqe_resp && resp_err;
    end
  end

  always @(posedge clk) begin
    if (cqe_hs) begin
      cqe_img_q <= cqe_wide << {ctl_cqe_addr[BEAT_W-1:0], 3'b000};
    end
  end

  cm_wr_burst #(
      .BEAT   (BEAT),
      .MAXLEN (WR_CQE_MAX_BEATS),
      .BYTES_W(6),
      .IDX_W  (16)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear),
      .load      (cqe_hs),
      .load_addr (ctl_cqe_addr),
      .load_bytes(CM_CQE_BYTES[5:0]),
      .grant     (grant),
      .take      (take),
      .idle      (cqe_idle),
      .req_valid (req_valid),
      .req_addr  (req_addr),
      .req_len   (req_len),
      .req_last  (cqe_req_last),
      .beat_valid(cqe_beat_valid),
      .beat_idx  (cqe_idx),
      .beat_strb (beat_strb),
      .beat_end  (cqe_beat_end)
  );

  assign req_tag = {1'b0, WR_SRC_CQE[2:0], {WR_CTX_W{1'b0}}, 5'd0};
  assign beat_data = cqe_img_q[cqe_idx[CQE_IDX_W-1:0]*DW+:DW];
  assign wr_cqe_done = cqe_done_q;
  assign wr_cqe_err = cqe_err_q;

  // The beat flags, the high beat number bits and the remaining tag fields are not needed here.
  wire unused = ^{cqe_req_last, cqe_beat_valid, cqe_beat_end, cqe_idx[15:CQE_IDX_W], resp_tag};

endmodule
