// Report sums: SINR, gain, W set and antenna flag accumulators of every context in two RAMs.
module cm_wr_sum #(
    parameter integer LAYERS = 16,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_n,
    ctl_clear,
    start_valid,
    start_ctx,
    ctx_ar,
    sol_rpt_valid,
    sol_rpt_ready,
    sol_rpt_sinr,
    sol_rpt_mu,
    sol_rpt_drop,
    sol_rpt_vdrop,
    sol_hits,
    cond_rpt_valid,
    cond_rpt_ready,
    cond_rpt_clip,
    cond_rpt_dead,
    cond_rpt_nfloor,
    cond_kp,
    cond_fallback,
    cond_erase,
    cond_rpt_pa,
    cond_hits,
    sol_ctx_hit,
    sol_prb,
    sol_upd,
    cond_ctx_hit,
    cond_prb,
    ctx_use,
    rd_req,
    rd_ctx,
    rd_alloc,
    rd_grant,
    rd_data,
    ctx_drop,
    ctx_fallback,
    ctx_busy,
    ctx_landed
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = WR_CTX * ALLOCS;
  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam integer PAD_ENTRIES = (1 << ENTRY_W) - ENTRIES;
  localparam integer ALLOC_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1;
  localparam integer PAD_CTX = WR_CTX_ALL - WR_CTX;
  localparam integer PAD_ALLOCS = (1 << ALLOC_W) - ALLOCS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  input wire start_valid;
  input wire [WR_CTX_W-1:0] start_ctx;
  input wire [ENTRIES*CM_AR_W-1:0] ctx_ar;

  // W SET AND ANTENNA REPORTS
  input wire sol_rpt_valid;
  output wire sol_rpt_ready;
  input wire [LAYERS*CM_SINR_W-1:0] sol_rpt_sinr;
  input wire [LAYERS*CM_MU_W-1:0] sol_rpt_mu;
  input wire [LAYERS-1:0] sol_rpt_drop;
  input wire [CM_VDROP_W-1:0] sol_rpt_vdrop;
  input wire [ENTRIES-1:0] sol_hits;  // allocations that use the offered set
  input wire cond_rpt_valid;
  output wire cond_rpt_ready;
  input wire [63:0] cond_rpt_clip;
  input wire [63:0] cond_rpt_dead;
  input wire [63:0] cond_rpt_nfloor;
  input wire [CM_KP_W-1:0] cond_kp;
  input wire cond_fallback;
  input wire cond_erase;
  input wire [63:0] cond_rpt_pa;  // updates 1 and 0
  input wire [ENTRIES-1:0] cond_hits;  // allocations on the offered PRB
  input wire [WR_CTX-1:0] sol_ctx_hit;  // context of the offered set, erased or not
  input wire [8:0] sol_prb;
  input wire sol_upd;
  input wire [WR_CTX-1:0] cond_ctx_hit;
  input wire [8:0] cond_prb;
  input wire [2*ENTRIES-1:0] ctx_use;  // updates that each allocation's data symbols use

  // REPORT READ
  input wire rd_req;
  input wire [WR_CTX_W-1:0] rd_ctx;
  input wire [4:0] rd_alloc;
  output wire rd_grant;
  output wire [WR_SUM_W-1:0] rd_data;  // the cycle after the grant

  output wire [WR_CTX-1:0] ctx_drop;
  output wire [WR_CTX-1:0] ctx_fallback;
  output wire [WR_CTX-1:0] ctx_busy;
  output wire [WR_CTX*WR_LAND_W-1:0] ctx_landed;

  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // RECORD INTAKE
  // One record at a time: its allocations are walked one per cycle. Intake waits for the
  // walk and the update stage to empty and yields to a report read, and sol and cond
  // records take turns when both wait. Only the stream whose turn it is sees ready, so that
  // neither ready depends on the other stream's valid. The turn passes to the other stream
  // when that one waits and the holder has nothing, also while a walk is running.
  reg [ALLOCS-1:0] walk_q;
  reg [WR_CTX_W-1:0] walk_ctx_q;
  reg walk_sol_q;
  reg cond_turn_q;
  reg upd_valid_q;

  wire intake_free = run_q && (walk_q == {ALLOCS{1'b0}}) && !upd_valid_q && !rd_req;
  assign sol_rpt_ready  = intake_free && !cond_turn_q;
  assign cond_rpt_ready = intake_free && cond_turn_q;
  wire sol_take = sol_rpt_valid && sol_rpt_ready;
  wire cond_take = cond_rpt_valid && cond_rpt_ready;

  // context and allocations hit by the record taken
  reg [ALLOCS-1:0] take_mask;
  reg [WR_CTX_W-1:0] take_ctx;
  integer c;
  always @* begin
    take_mask = {ALLOCS{1'b0}};
    take_ctx  = {WR_CTX_W{1'b0}};
    for (c = 0; c < WR_CTX; c = c + 1) begin
      if (sol_take && (sol_hits[c*ALLOCS+:ALLOCS] != {ALLOCS{1'b0}})) begin
        take_mask = sol_hits[c*ALLOCS+:ALLOCS];
        take_ctx  = c[WR_CTX_W-1:0];
      end
      if (cond_take && (cond_hits[c*ALLOCS+:ALLOCS] != {ALLOCS{1'b0}})) begin
        take_mask = cond_hits[c*ALLOCS+:ALLOCS];
        take_ctx  = c[WR_CTX_W-1:0];
      end
    end
  end

  reg [LAYERS*CM_SINR_W-1:0] sinr_q;
  reg [LAYERS*CM_MU_W-1:0] mu_q;
  reg [LAYERS-1:0] drop_q;
  reg [CM_VDROP_W-1:0] vdrop_q;
  reg [191:0] flags_q;  // clip, dead and noise floor
  reg [CM_KP_W-1:0] kpc_q;  // ~K_p, zero on an erased PRB
  reg fb_q;
  reg res_ok_q;  // the PRB read its residuals without error
  reg [CM_PRES_W-1:0] pa0_q;
  reg [CM_PRES_W-1:0] pa1_q;
  reg [CM_PRES_W:0] pa_both_q;

  always @(posedge clk) begin
    if (sol_take) begin
      sinr_q  <= sol_rpt_sinr;
      mu_q    <= sol_rpt_mu;
      drop_q  <= sol_rpt_drop;
      vdrop_q <= sol_rpt_vdrop;
    end
    if (cond_take) begin
      flags_q <= {cond_rpt_nfloor, cond_rpt_dead, cond_rpt_clip};
      kpc_q <= cond_erase ? {CM_KP_W{1'b0}} : ~cond_kp;
      fb_q <= cond_fallback && !cond_erase;
      res_ok_q <= (cond_kp != {CM_KP_W{1'b0}}) && !cond_fallback && !cond_erase;
      pa0_q <= cond_rpt_pa[0+:CM_PRES_W];
      pa1_q <= cond_rpt_pa[32+:CM_PRES_W];
      pa_both_q <= {1'b0, cond_rpt_pa[0+:CM_PRES_W]} + {1'b0, cond_rpt_pa[32+:CM_PRES_W]};
    end
  end

  // WALK
  reg [ALLOC_W-1:0] pick;
  integer a;
  always @* begin
    pick = {ALLOC_W{1'b0}};
    for (a = ALLOCS - 1; a >= 0; a = a - 1) begin
      if (walk_q[a]) begin
        pick = a[ALLOC_W-1:0];
      end
    end
  end

  wire issue = (walk_q != {ALLOCS{1'b0}});
  wire [WR_CTX_ALL*ALLOCS*CM_AR_W-1:0] ar_tab = {{(PAD_CTX * ALLOCS * CM_AR_W) {1'b0}}, ctx_ar};
  wire [(1<<ALLOC_W)*CM_AR_W-1:0] ar_ctx = {
    {(PAD_ALLOCS * CM_AR_W) {1'b0}}, ar_tab[walk_ctx_q*ALLOCS*CM_AR_W+:ALLOCS*CM_AR_W]
  };
  wire [ENTRY_W-1:0] issue_entry = walk_ctx_q * ALLOCS[ENTRY_W-1:0] + {{(ENTRY_W - ALLOC_W) {1'b0}}, pick};
  // Only the layer list and count of the record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_AR_W-1:0] issue_rec = ar_ctx[pick*CM_AR_W+:CM_AR_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] issue_layers = issue_rec[CM_AR_LAYERS_LO+:16];
  wire [2:0] issue_nu = issue_rec[CM_AR_NLAY_LO+:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= {ALLOCS{1'b0}};
      walk_ctx_q <= {WR_CTX_W{1'b0}};
      walk_sol_q <= 1'b0;
    end else if (ctl_clear) begin
      walk_q <= {ALLOCS{1'b0}};
      walk_ctx_q <= {WR_CTX_W{1'b0}};
      walk_sol_q <= 1'b0;
    end else if (sol_take || cond_take) begin
      walk_q <= take_mask;
      walk_ctx_q <= take_ctx;
      walk_sol_q <= sol_take;
    end else if (issue) begin
      walk_q[pick] <= 1'b0;
    end
  end

  // TURN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_turn_q <= 1'b0;
    end else if (ctl_clear) begin
      cond_turn_q <= 1'b0;
    end else if (cond_turn_q) begin
      cond_turn_q <= !(sol_rpt_valid && (cond_take || !cond_rpt_valid));
    end else begin
      cond_turn_q <= cond_rpt_valid && (sol_take || !sol_rpt_valid);
    end
  end

  // SET SCALARS IN LIST ORDER
  reg [4*CM_SINR_W-1:0] sel_sinr;
  reg [4*CM_MU_W-1:0] sel_mu;
  reg [3:0] sel_drop;
  reg [3:0] lk;
  integer i, m;
  always @* begin
    sel_sinr = {(4 * CM_SINR_W) {1'b0}};
    sel_mu   = {(4 * CM_MU_W) {1'b0}};
    sel_drop = 4'd0;
    for (i = 0; i < 4; i = i + 1) begin
      lk = issue_layers[i*4+:4];
      for (m = 0; m < LAYERS; m = m + 1) begin
        if (i < issue_nu && lk == m[3:0]) begin
          sel_sinr[i*CM_SINR_W+:CM_SINR_W] = sinr_q[m*CM_SINR_W+:CM_SINR_W];
          sel_mu[i*CM_MU_W+:CM_MU_W] = mu_q[m*CM_MU_W+:CM_MU_W];
          sel_drop[i] = drop_q[m];
        end
      end
    end
  end

  // RESIDUAL POWER OF THE ALLOCATION'S SETS
  wire [(1<<ENTRY_W)*2-1:0] use_tab = {{(PAD_ENTRIES * 2) {1'b0}}, ctx_use};
  wire [1:0] issue_use = use_tab[issue_entry*2+:2] & {2{res_ok_q}};
  reg [CM_PRES_W:0] sel_pa;
  always @* begin
    case (issue_use)
      2'b01:   sel_pa = {1'b0, pa0_q};
      2'b10:   sel_pa = {1'b0, pa1_q};
      2'b11:   sel_pa = pa_both_q;
      default: sel_pa = {(CM_PRES_W + 1) {1'b0}};
    endcase
  end
  wire [1:0] sel_pan = {1'b0, issue_use[0]} + {1'b0, issue_use[1]};

  // READ STAGE
  reg upd_sol_q;
  reg [ENTRY_W-1:0] upd_entry_q;
  reg [WR_CTX_W-1:0] upd_ctx_q;
  reg [4*CM_SINR_W-1:0] upd_sinr_q;
  reg [4*CM_MU_W-1:0] upd_mu_q;
  reg [3:0] upd_drop_q;
  reg [CM_PRES_W:0] upd_pa_q;
  reg [1:0] upd_pan_q;
  reg upd_fresh_q;
  reg [ENTRIES-1:0] fresh_q;  // entries not written since their slot started
  wire [(1<<ENTRY_W)-1:0] fresh_tab = {{PAD_ENTRIES{1'b0}}, fresh_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else if (ctl_clear) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      upd_sol_q <= walk_sol_q;
      upd_entry_q <= issue_entry;
      upd_ctx_q <= walk_ctx_q;
      upd_sinr_q <= sel_sinr;
      upd_mu_q <= sel_mu;
      upd_drop_q <= sel_drop;
      upd_pa_q <= sel_pa;
      upd_pan_q <= sel_pan;
      upd_fresh_q <= fresh_tab[issue_entry];
    end
  end

  // UPDATE STAGE
  // The RAM would return the old word if the previous update wrote the same entry in the
  // cycle of this read. That never happens, because a walk visits distinct allocations and
  // the next record is taken only after the update stage has emptied. An entry not
  // written since its slot started reads as zero. Its flag is taken with the read, to keep
  // the flag select off the path into the RAM's write data, and cannot change before the
  // update for the same reasons. The record fields held at the intake stay put until the
  // update stage has emptied.
  wire [WR_SUM_W-1:0] ram_rdata;

  wire [WR_SUM_W-1:0] old_sum = upd_fresh_q ? {WR_SUM_W{1'b0}} : ram_rdata;

  reg [WR_SUM_W-1:0] new_sum;
  integer f;
  always @* begin
    new_sum = old_sum;
    if (upd_sol_q) begin
      for (f = 0; f < 4; f = f + 1) begin
        new_sum[WR_SUM_SINR_LO+f*WR_SINR_SUM_W+:WR_SINR_SUM_W] =
            old_sum[WR_SUM_SINR_LO+f*WR_SINR_SUM_W+:WR_SINR_SUM_W]
            + {{(WR_SINR_SUM_W - CM_SINR_W) {1'b0}}, upd_sinr_q[f*CM_SINR_W+:CM_SINR_W]};
        new_sum[WR_SUM_MU_LO+f*WR_MU_SUM_W+:WR_MU_SUM_W] =
            old_sum[WR_SUM_MU_LO+f*WR_MU_SUM_W+:WR_MU_SUM_W]
            + {{(WR_MU_SUM_W - CM_MU_W) {1'b0}}, upd_mu_q[f*CM_MU_W+:CM_MU_W]};
      end
      new_sum[WR_SUM_NSET_LO+:WR_NSET_W] = old_sum[WR_SUM_NSET_LO+:WR_NSET_W]
          + {{(WR_NSET_W - 1) {1'b0}}, 1'b1};
      new_sum[WR_SUM_DROP_LO+:4] = old_sum[WR_SUM_DROP_LO+:4] | upd_drop_q;
      new_sum[WR_SUM_VDROP_LO+:WR_VDROP_SUM_W] = old_sum[WR_SUM_VDROP_LO+:WR_VDROP_SUM_W]
          + {{(WR_VDROP_SUM_W - CM_VDROP_W) {1'b0}}, vdrop_q};
    end else begin
      new_sum[WR_SUM_CLIP_LO+:192] = old_sum[WR_SUM_CLIP_LO+:192] | flags_q;
      if (kpc_q > old_sum[WR_SUM_KPC_LO+:CM_KP_W]) begin
        new_sum[WR_SUM_KPC_LO+:CM_KP_W] = kpc_q;
      end
      new_sum[WR_SUM_FB_LO+:WR_FB_W] = old_sum[WR_SUM_FB_LO+:WR_FB_W]
          + {{(WR_FB_W - 1) {1'b0}}, fb_q};
      new_sum[WR_SUM_PA_LO+:WR_PA_SUM_W] = old_sum[WR_SUM_PA_LO+:WR_PA_SUM_W]
          + {{(WR_PA_SUM_W - CM_PRES_W - 1) {1'b0}}, upd_pa_q};
      new_sum[WR_SUM_PAN_LO+:WR_NSET_W] = old_sum[WR_SUM_PAN_LO+:WR_NSET_W]
          + {{(WR_NSET_W - 2) {1'b0}}, upd_pan_q};
    end
  end

  // REPORT READ PORT
  wire [ENTRY_W-1:0] rd_entry = rd_ctx * ALLOCS[ENTRY_W-1:0]
      + {{(ENTRY_W - ALLOC_W) {1'b0}}, rd_alloc[ALLOC_W-1:0]};
  reg rd_fresh_q;

  assign rd_grant = rd_req && !issue && !upd_valid_q;

  // The set sums and the antenna flag ORs, each with some MMSE-IRC fields, sit in two RAMs
  // that are always accessed together. Each stays under the memory limit at four allocations, so that size is built
  // from flops, and at 24 allocations they take as many macros as one RAM would.
  wire ram_re = issue || rd_grant;
  wire [ENTRY_W-1:0] ram_raddr = rd_grant ? rd_entry : issue_entry;

  cm_ram_2p #(
      .WIDTH(WR_SUM_CLIP_LO),
      .DEPTH(ENTRIES)
  ) u_ram_sets (
      .clk  (clk),
      .we   (upd_valid_q),
      .waddr(upd_entry_q),
      .wdata(new_sum[0+:WR_SUM_CLIP_LO]),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata[0+:WR_SUM_CLIP_LO])
  );

  cm_ram_2p #(
      .WIDTH(WR_SUM_W - WR_SUM_CLIP_LO),
      .DEPTH(ENTRIES)
  ) u_ram_flags (
      .clk  (clk),
      .we   (upd_valid_q),
      .waddr(upd_entry_q),
      .wdata(new_sum[WR_SUM_W-1:WR_SUM_CLIP_LO]),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata[WR_SUM_W-1:WR_SUM_CLIP_LO])
  );

  assign rd_data = rd_fresh_q ? {WR_SUM_W{1'b0}} : ram_rdata;

  // ENTRY AND CONTEXT FLAGS
  reg [WR_CTX-1:0] drop_any_q;
  reg [WR_CTX-1:0] fb_any_q;
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= {ENTRIES{1'b1}};
      drop_any_q <= {WR_CTX{1'b0}};
      fb_any_q <= {WR_CTX{1'b0}};
      rd_fresh_q <= 1'b0;
    end else if (ctl_clear) begin
      fresh_q <= {ENTRIES{1'b1}};
      drop_any_q <= {WR_CTX{1'b0}};
      fb_any_q <= {WR_CTX{1'b0}};
      rd_fresh_q <= 1'b0;
    end else begin
      if (rd_grant) begin
        rd_fresh_q <= fresh_tab[rd_entry];
      end
      if (upd_valid_q) begin
        fresh_q[upd_entry_q] <= 1'b0;
        if (upd_sol_q && (upd_drop_q != 4'd0)) begin
          drop_any_q[upd_ctx_q] <= 1'b1;
        end
        if (!upd_sol_q && fb_q) begin
          fb_any_q[upd_ctx_q] <= 1'b1;
        end
      end
      if (start_valid) begin
        drop_any_q[start_ctx] <= 1'b0;
        fb_any_q[start_ctx]   <= 1'b0;
        for (e = 0; e < ALLOCS; e = e + 1) begin
          fresh_q[start_ctx*ALLOCS+e] <= 1'b1;
        end
      end
    end
  end

  // LANDED MARKS
  // The kind and PRB of the record taken wait here until its last update is written.
  // A context that starts a slot in the same cycle as a landing keeps its cleared marks.
  reg land_valid_q;
  reg [WR_CTX-1:0] land_ctx_q;
  reg [1:0] land_kind_q;  // update 0, update 1 or antenna record
  reg [8:0] land_prb_q;
  reg [WR_CTX*WR_LAND_W-1:0] landed_q;

  wire landing = land_valid_q && !issue && !upd_valid_q;
  integer lc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
      land_ctx_q <= {WR_CTX{1'b0}};
      land_kind_q <= 2'd0;
      land_prb_q <= 9'd0;
      landed_q <= {(WR_CTX * WR_LAND_W) {1'b0}};
    end else if (ctl_clear) begin
      land_valid_q <= 1'b0;
      land_ctx_q <= {WR_CTX{1'b0}};
      land_kind_q <= 2'd0;
      land_prb_q <= 9'd0;
      landed_q <= {(WR_CTX * WR_LAND_W) {1'b0}};
    end else begin
      if (sol_take || cond_take) begin
        land_valid_q <= sol_take ? (sol_ctx_hit != {WR_CTX{1'b0}}) : (cond_ctx_hit != {WR_CTX{1'b0}});
        land_ctx_q <= sol_take ? sol_ctx_hit : cond_ctx_hit;
        land_kind_q <= sol_take ? {1'b0, sol_upd} : WR_LAND_COND[1:0];
        land_prb_q <= sol_take ? sol_prb : cond_prb;
      end else if (landing) begin
        land_valid_q <= 1'b0;
      end
      for (lc = 0; lc < WR_CTX; lc = lc + 1) begin
        if (start_valid && start_ctx == lc[WR_CTX_W-1:0]) begin
          landed_q[lc*WR_LAND_W+:WR_LAND_W] <= {WR_LAND_W{1'b0}};
        end else if (landing && land_ctx_q[lc]) begin
          landed_q[lc*WR_LAND_W+land_kind_q*WR_MARK_W+:WR_MARK_W] <= land_prb_q + 9'd1;
        end
      end
    end
  end

  assign ctx_landed = landed_q;

  genvar gc;
  generate
    for (gc = 0; gc < WR_CTX; gc = gc + 1) begin : g_busy
      assign ctx_busy[gc] = (issue && (walk_ctx_q == gc)) || (upd_valid_q && (upd_ctx_q == gc));
    end
  endgenerate

  assign ctx_drop = drop_any_q;
  assign ctx_fallback = fb_any_q;

endmodule
