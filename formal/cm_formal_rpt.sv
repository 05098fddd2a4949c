module cm_formal_rpt (
    clk,
    rst_n,
    ctl_clear,
    ctx_ar,
    ctx_acc,
    ctx_sr,
    ctx_aborted,
    ctx_rpt_ready,
    sum_grant,
    sum_data,
    grant,
    take
);

  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [WR_CTX*ALLOCS*CM_AR_W-1:0] ctx_ar;
  input wire [WR_CTX*ALLOCS*WR_ACC_W-1:0] ctx_acc;
  input wire [WR_CTX*CM_SR_W-1:0] ctx_sr;
  input wire [WR_CTX-1:0] ctx_aborted;
  input wire [WR_CTX*ALLOCS-1:0] ctx_rpt_ready;
  input wire sum_grant;
  input wire [WR_SUM_W-1:0] sum_data;
  input wire grant;
  input wire take;

  // UNIT UNDER PROOF
  wire sum_req;
  wire ev_done_valid;
  wire req_valid;

  cm_wr_rpt #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_rpt (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .ctx_ar       (ctx_ar),
      .ctx_acc      (ctx_acc),
      .ctx_sr       (ctx_sr),
      .ctx_aborted  (ctx_aborted),
      .ctx_rpt_ready(ctx_rpt_ready),
      .sum_req      (sum_req),
      .sum_grant    (sum_grant),
      .sum_data     (sum_data),
      .ev_done_valid(ev_done_valid),
      .ev_done_ctx  (),
      .ev_done_alloc(),
      .req_valid    (req_valid),
      .req_addr     (),
      .req_len      (),
      .req_tag      (),
      .grant        (grant),
      .take         (take),
      .beat_data    (),
      .beat_strb    ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ENVIRONMENT
  // The sums RAM grants only a request, and the arbiter grants only an offered burst once
  // the previous burst's beats have gone (or with its last beat) and takes only a waiting
  // beat.
  wire beat_valid = u_rpt.pl_beat_valid;
  wire [8:0] beats_left = u_rpt.u_burst.push_q;

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    assume (!ctl_clear);
    if (!init_q) begin
      if (sum_grant) assume (sum_req);
      if (grant) assume (req_valid && (beats_left == 9'd0 || (beats_left == 9'd1 && take)));
      if (take) assume (beat_valid);
    end
  end

  // OWN CYCLES OF A REPORT
  // A cycle of a report with no sums read waiting, no request up and no beat waiting is
  // the writer's own. A report spends at most 47 of them: the sums step, 43 divider steps,
  // the build and load steps and the planner's last idle cycle.
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIV = 3'd1;
  localparam [2:0] ST_BUILD = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_READ = 3'd6;
  localparam [2:0] ST_SUMS = 3'd7;

  wire [2:0] state = u_rpt.state_q;
  wire [5:0] step = u_rpt.step_q;
  reg [6:0] own_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_q <= 7'd0;
    else if (state == ST_IDLE) own_q <= 7'd0;
    else if (state != ST_READ && !req_valid && !beat_valid) own_q <= own_q + 7'd1;
  end

  always @(*) begin
    if (!init_q) begin
      if (state != ST_RUN) assert (u_rpt.planner_idle);
      if (state == ST_READ || state == ST_SUMS) assert (own_q == 7'd0);
      if (state == ST_DIV) assert (step <= 6'd42 && own_q <= 7'd1 + {1'b0, step});
      if (state == ST_BUILD) assert (own_q <= 7'd44);
      if (state == ST_LOAD) assert (own_q <= 7'd45);
      if (state == ST_RUN) assert (own_q <= 7'd46);
      if (state == ST_DONE) assert (own_q <= 7'd47);
    end
  end

endmodule
