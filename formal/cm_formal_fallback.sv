module cm_formal_fallback (
    clk,
    rst_n,
    ctl_clear,
    ctl_cmd_valid,
    ctl_cmd_hdr,
    ctl_abort,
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
    est_done
);

  `include "cm_defs.vh"
  `include "cm_fetch.vh"

  localparam integer HDR_W = CM_HDR_W;
  localparam integer CTX = CM_FET_CTX;
  localparam integer CTX_W = CM_FET_CTX_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_cmd_valid;
  input wire [HDR_W-1:0] ctl_cmd_hdr;
  input wire [1:0] ctl_abort;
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
  input wire beat_c_res;
  input wire tmo_a_valid;
  input wire [CTX_W-1:0] tmo_a_ctx;
  input wire tmo_b_valid;
  input wire [CTX_W-1:0] tmo_b_ctx;
  input wire tmo_c_valid;
  input wire [CTX_W-1:0] tmo_c_ctx;
  input wire tmo_c_res;
  input wire [CTX_W-1:0] smp_ptr;
  input wire smp_freeze;
  input wire smp_done;
  input wire [CTX_W-1:0] est_ptr;
  input wire est_freeze;
  input wire est_done;

  // UNIT UNDER PROOF
  wire ctl_cmd_ready;
  wire start_valid;
  wire [CTX_W-1:0] start_ctx;
  wire [CTX-1:0] ctx_live;
  wire [CTX*HDR_W-1:0] ctx_hdr;
  wire [CTX*HDR_W-1:0] ctx_final;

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
      .start_valid  (start_valid),
      .start_ctx    (start_ctx),
      .wr_ptr       (),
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
      .beat_c_valid (beat_c_valid),
      .beat_c_ctx   (beat_c_ctx),
      .beat_c_last  (beat_c_last),
      .beat_c_err   (beat_c_err),
      .beat_c_res   (beat_c_res),
      .tmo_a_valid  (tmo_a_valid),
      .tmo_a_ctx    (tmo_a_ctx),
      .tmo_b_valid  (tmo_b_valid),
      .tmo_b_ctx    (tmo_b_ctx),
      .tmo_c_valid  (tmo_c_valid),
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
      .ctx_smp_sent (),
      .ctx_est_sent (),
      .ctx_skip     (),
      .ctx_complete (),
      .ctx_final    (ctx_final)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    assume (!ctl_cmd_hdr[CM_HDR_FALLBACK]);  // the scheduler never sets it
  end

  // READ FAULTS SINCE EACH PRB'S COMMAND
  // Sorted by the request they hit: residual records on manager C, and everything else.
  reg [CTX-1:0] res_fault_q;
  reg [CTX-1:0] other_fault_q;
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_fault_q   <= {CTX{1'b0}};
      other_fault_q <= {CTX{1'b0}};
    end else if (ctl_clear) begin
      res_fault_q   <= {CTX{1'b0}};
      other_fault_q <= {CTX{1'b0}};
    end else begin
      for (c = 0; c < CTX; c = c + 1) begin
        if (start_valid && start_ctx == c) begin
          res_fault_q[c]   <= 1'b0;
          other_fault_q[c] <= 1'b0;
        end else begin
          if ((beat_c_valid && beat_c_err && beat_c_res && beat_c_ctx == c)
              || (tmo_c_valid && tmo_c_res && tmo_c_ctx == c)) begin
            res_fault_q[c] <= 1'b1;
          end
          if ((beat_a_valid && beat_a_err && beat_a_ctx == c)
              || (beat_b_valid && beat_b_err && beat_b_ctx == c)
              || (beat_c_valid && beat_c_err && !beat_c_res && beat_c_ctx == c)
              || (tmo_a_valid && tmo_a_ctx == c) || (tmo_b_valid && tmo_b_ctx == c)
              || (tmo_c_valid && !tmo_c_res && tmo_c_ctx == c)) begin
            other_fault_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES
  // A residual fault alone makes the PRB fall back and leaves its erase flag as the
  // command gave it, any other fault erases it, and an erased PRB never falls back.
  genvar gc;
  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx
      wire [HDR_W-1:0] cmd = ctx_hdr[gc*HDR_W+:HDR_W];
      wire [HDR_W-1:0] fin = ctx_final[gc*HDR_W+:HDR_W];
      wire aborted = u_ctx.abort_q[gc];

      always @(*) begin
        if (!init_q && rst_n && ctx_live[gc]) begin
          assert (fin[CM_HDR_ERASE] == (cmd[CM_HDR_ERASE] || other_fault_q[gc] || aborted));
          assert (fin[CM_HDR_FALLBACK] == (res_fault_q[gc] && !fin[CM_HDR_ERASE]));
          assert (fin[CM_HDR_RDERR] == (cmd[CM_HDR_RDERR] || other_fault_q[gc]));
          assert (!(fin[CM_HDR_FALLBACK] && fin[CM_HDR_ERASE]));
        end
      end
    end
  endgenerate

`ifdef COVER
  always @(*) begin
    if (!init_q) cover (ctx_live[3] && ctx_final[3*HDR_W+CM_HDR_FALLBACK] && tmo_c_valid);
  end
`endif

endmodule
