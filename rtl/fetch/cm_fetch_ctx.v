// PRB contexts of the fetch unit: headers, job and burst counts, erase and abort flags.
module cm_fetch_ctx #(
    parameter integer HDR_W = 256
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_cmd_valid,
    ctl_cmd_ready,
    ctl_cmd_hdr,
    ctl_abort,
    start_valid,
    start_ctx,
    wr_ptr,
    iss_a_valid,
    iss_a_ctx,
    iss_b_valid,
    iss_b_ctx,
    iss_c_valid,
    iss_c_ctx,
    done_a_valid,
    done_a_ctx,
    done_b_valid,
    done_b_ctx,
    done_c_valid,
    done_c_ctx,
    beat_a_valid,
    beat_a_ctx,
    beat_a_last,
    beat_a_err,
    beat_b_valid,
    beat_b_ctx,
    beat_b_last,
    beat_b_err,
    beat_c_valid,
    beat_c_ctx,
    beat_c_last,
    beat_c_err,
    beat_c_res,
    tmo_a_valid,
    tmo_a_ctx,
    tmo_b_valid,
    tmo_b_ctx,
    tmo_c_valid,
    tmo_c_ctx,
    tmo_c_res,
    smp_ptr,
    smp_freeze,
    smp_done,
    est_ptr,
    est_freeze,
    est_done,
    ctx_hdr,
    ctx_live,
    ctx_smp_sent,
    ctx_est_sent,
    ctx_skip,
    ctx_complete,
    ctx_final
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CTX = CM_FET_CTX;
  localparam integer CTX_W = CM_FET_CTX_W;
  localparam integer OUT_W = CM_FET_OUT_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  // PRB COMMANDS
  input wire ctl_cmd_valid;
  output wire ctl_cmd_ready;
  input wire [HDR_W-1:0] ctl_cmd_hdr;
  input wire [1:0] ctl_abort;
  output wire start_valid;
  output wire [CTX_W-1:0] start_ctx;
  output wire [CTX_W:0] wr_ptr;

  // BURSTS ISSUED AND JOBS FINISHED
  input wire iss_a_valid;
  input wire [CTX_W-1:0] iss_a_ctx;
  input wire iss_b_valid;
  input wire [CTX_W-1:0] iss_b_ctx;
  input wire iss_c_valid;
  input wire [CTX_W-1:0] iss_c_ctx;
  input wire done_a_valid;
  input wire [CTX_W-1:0] done_a_ctx;
  input wire done_b_valid;
  input wire [CTX_W-1:0] done_b_ctx;
  input wire done_c_valid;
  input wire [CTX_W-1:0] done_c_ctx;

  // BEATS AND TIMEOUTS OF PRB READS
  input wire beat_a_valid;
  input wire [CTX_W-1:0] beat_a_ctx;
  input wire beat_a_last;
  input wire beat_a_err;
  input wire beat_b_valid;
  input wire [CTX_W-1:0] beat_b_ctx;
  input wire beat_b_last;
  input wire beat_b_err;
  input wire beat_c_valid;
  input wire [CTX_W-1:0] beat_c_ctx;
  input wire beat_c_last;
  input wire beat_c_err;
  input wire beat_c_res;  // the beat belongs to a residual record
  input wire tmo_a_valid;
  input wire [CTX_W-1:0] tmo_a_ctx;
  input wire tmo_b_valid;
  input wire [CTX_W-1:0] tmo_b_ctx;
  input wire tmo_c_valid;
  input wire [CTX_W-1:0] tmo_c_ctx;
  input wire tmo_c_res;

  // STREAM EMITTERS
  input wire [CTX_W-1:0] smp_ptr;
  input wire smp_freeze;
  input wire smp_done;
  input wire [CTX_W-1:0] est_ptr;
  input wire est_freeze;
  input wire est_done;

  // CONTEXT STATE
  output wire [CTX*HDR_W-1:0] ctx_hdr;
  output wire [CTX-1:0] ctx_live;
  output wire [CTX-1:0] ctx_smp_sent;
  output wire [CTX-1:0] ctx_est_sent;
  output wire [CTX-1:0] ctx_skip;
  output wire [CTX-1:0] ctx_complete;
  output wire [CTX*HDR_W-1:0] ctx_final;

  reg  [CTX*HDR_W-1:0] ctx_hdr_q;
  reg  [      CTX-1:0] live_q;
  reg  [      CTX-1:0] smp_done_q;
  reg  [      CTX-1:0] est_done_q;
  reg  [      CTX-1:0] rderr_q;
  reg  [      CTX-1:0] fallback_q;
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

  // CONTEXT STATE
  wire [CTX-1:0] ctx_bank;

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
        final_hdr[CM_HDR_FALLBACK] = fallback_q[c] && !final_hdr[CM_HDR_ERASE];
      end
      assign ctx_final[c*HDR_W+:HDR_W] = final_hdr;

      wire start = cmd_fire && (wr_idx == c);
      wire freeze_now = (smp_freeze && (smp_ptr == c)) || (est_freeze && (est_ptr == c));
      wire release_now = smp_done_q[c] && est_done_q[c];
      wire err_now = (beat_a_valid && beat_a_err && (beat_a_ctx == c)) ||
          (beat_b_valid && beat_b_err && (beat_b_ctx == c)) ||
          (beat_c_valid && beat_c_err && !beat_c_res && (beat_c_ctx == c)) ||
          (tmo_a_valid && (tmo_a_ctx == c)) || (tmo_b_valid && (tmo_b_ctx == c)) ||
          (tmo_c_valid && !tmo_c_res && (tmo_c_ctx == c));

      // A failed residual read makes the PRB fall back to plain MMSE instead of erasing it.
      wire fallback_now = (beat_c_valid && beat_c_err && beat_c_res && (beat_c_ctx == c)) ||
          (tmo_c_valid && tmo_c_res && (tmo_c_ctx == c));
      wire [4:0] jobs_dec = {4'd0, done_a_valid && (done_a_ctx == c)} +
          {4'd0, done_b_valid && (done_b_ctx == c)} + {4'd0, done_c_valid && (done_c_ctx == c)};
      wire [OUT_W-1:0] a_inc = {{(OUT_W - 1) {1'b0}}, iss_a_valid && (iss_a_ctx == c)};
      wire [OUT_W-1:0] a_dec = {{(OUT_W - 1) {1'b0}}, beat_a_valid && beat_a_last && (beat_a_ctx == c)} +
          {{(OUT_W - 1) {1'b0}}, tmo_a_valid && (tmo_a_ctx == c)};
      wire [OUT_W-1:0] b_inc = {{(OUT_W - 1) {1'b0}}, iss_b_valid && (iss_b_ctx == c)};
      wire [OUT_W-1:0] b_dec = {{(OUT_W - 1) {1'b0}}, beat_b_valid && beat_b_last && (beat_b_ctx == c)} +
          {{(OUT_W - 1) {1'b0}}, tmo_b_valid && (tmo_b_ctx == c)};
      wire [OUT_W-1:0] c_inc = {{(OUT_W - 1) {1'b0}}, iss_c_valid && (iss_c_ctx == c)};
      wire [OUT_W-1:0] c_dec = {{(OUT_W - 1) {1'b0}}, beat_c_valid && beat_c_last && (beat_c_ctx == c)} +
          {{(OUT_W - 1) {1'b0}}, tmo_c_valid && (tmo_c_ctx == c)};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q[c]     <= 1'b0;
          smp_done_q[c] <= 1'b0;
          est_done_q[c] <= 1'b0;
          rderr_q[c]    <= 1'b0;
          fallback_q[c] <= 1'b0;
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
          fallback_q[c] <= 1'b0;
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
            rderr_q[c]    <= 1'b0;
            fallback_q[c] <= 1'b0;
            abort_q[c]  <= 1'b0;
            frozen_q[c] <= 1'b0;
            jobs_q[c]   <= cmd_jobs;
          end else begin
            jobs_q[c] <= jobs_q[c] - jobs_dec;
            if (err_now) begin
              rderr_q[c] <= 1'b1;
            end
            if (fallback_now) begin
              fallback_q[c] <= 1'b1;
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

  assign start_valid = cmd_fire;
  assign start_ctx = wr_idx;
  assign wr_ptr = wr_ptr_q;
  assign ctx_hdr = ctx_hdr_q;
  assign ctx_live = live_q;
  assign ctx_smp_sent = smp_done_q;
  assign ctx_est_sent = est_done_q;

endmodule
