module cm_formal_sum (
    clk,
    rst_n,
    ctl_clear,
    start_valid,
    start_ctx,
    ctx_ar,
    sol_rpt_valid,
    sol_rpt_sinr,
    sol_rpt_mu,
    sol_rpt_drop,
    sol_hits,
    cond_rpt_valid,
    cond_rpt_clip,
    cond_rpt_dead,
    cond_rpt_nfloor,
    cond_hits,
    sol_ctx_hit,
    sol_prb,
    sol_upd,
    cond_ctx_hit,
    cond_prb,
    rd_req,
    rd_ctx,
    rd_alloc
);

  localparam integer LAYERS = 4;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  localparam integer ENTRIES = WR_CTX * ALLOCS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire start_valid;
  input wire [WR_CTX_W-1:0] start_ctx;
  input wire [ENTRIES*CM_AR_W-1:0] ctx_ar;
  input wire sol_rpt_valid;
  input wire [LAYERS*CM_SINR_W-1:0] sol_rpt_sinr;
  input wire [LAYERS*CM_MU_W-1:0] sol_rpt_mu;
  input wire [LAYERS-1:0] sol_rpt_drop;
  input wire [ENTRIES-1:0] sol_hits;
  input wire cond_rpt_valid;
  input wire [63:0] cond_rpt_clip;
  input wire [63:0] cond_rpt_dead;
  input wire [63:0] cond_rpt_nfloor;
  input wire [ENTRIES-1:0] cond_hits;
  input wire [WR_CTX-1:0] sol_ctx_hit;
  input wire [8:0] sol_prb;
  input wire sol_upd;
  input wire [WR_CTX-1:0] cond_ctx_hit;
  input wire [8:0] cond_prb;
  input wire rd_req;
  input wire [WR_CTX_W-1:0] rd_ctx;
  input wire [4:0] rd_alloc;

  // UNIT UNDER PROOF
  wire sol_rpt_ready;
  wire cond_rpt_ready;
  wire rd_grant;
  wire [WR_SUM_W-1:0] rd_data;
  wire [WR_CTX-1:0] ctx_drop;
  wire [WR_CTX-1:0] ctx_busy;

  cm_wr_sum #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .start_valid    (start_valid),
      .start_ctx      (start_ctx),
      .ctx_ar         (ctx_ar),
      .sol_rpt_valid  (sol_rpt_valid),
      .sol_rpt_sinr   (sol_rpt_sinr),
      .sol_rpt_mu     (sol_rpt_mu),
      .sol_rpt_drop   (sol_rpt_drop),
      .sol_hits       (sol_hits),
      .cond_rpt_valid (cond_rpt_valid),
      .cond_rpt_clip  (cond_rpt_clip),
      .cond_rpt_dead  (cond_rpt_dead),
      .cond_rpt_nfloor(cond_rpt_nfloor),
      .cond_hits      (cond_hits),
      .sol_ctx_hit    (sol_ctx_hit),
      .sol_prb        (sol_prb),
      .sol_upd        (sol_upd),
      .cond_ctx_hit   (cond_ctx_hit),
      .cond_prb       (cond_prb),
      .rd_req         (rd_req),
      .rd_ctx         (rd_ctx),
      .rd_alloc       (rd_alloc),
      .sol_rpt_ready  (sol_rpt_ready),
      .cond_rpt_ready (cond_rpt_ready),
      .rd_grant       (rd_grant),
      .rd_data        (rd_data),
      .ctx_drop       (ctx_drop),
      .ctx_busy       (ctx_busy),
      .ctx_landed     ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // The report writer holds its read request until it is granted.
  reg wait_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_req_q <= 1'b0;
    else wait_req_q <= rd_req && !rd_grant && !ctl_clear;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (!init_q && wait_req_q) assume (rd_req);
  end

  // READ GRANT
  // A read request stops the intake of new records, so the walk in progress drains one
  // allocation a cycle and the request is granted after at most ALLOCS + 1 waiting cycles.
  reg [5:0] wait_q;
  reg [5:0] walk_left;
  integer a;

  always @(*) begin
    walk_left = 6'd0;
    for (a = 0; a < ALLOCS; a = a + 1) walk_left = walk_left + {5'd0, u_sum.walk_q[a]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 6'd0;
    else if (ctl_clear || !rd_req || rd_grant) wait_q <= 6'd0;
    else wait_q <= wait_q + 6'd1;
  end

  always @(*) begin
    if (!init_q && !ctl_clear && rd_req) begin
      assert (wait_q + walk_left + {5'd0, u_sum.upd_valid_q} <= ALLOCS + 1);
    end
  end

endmodule
