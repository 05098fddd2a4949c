// Report builder: per-allocation means by a shared serial divider, then a 128-byte write.
module cm_wr_rpt #(
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24
) (
    clk,
    rst_n,
    ctl_clear,
    ctx_ar,
    ctx_acc,
    ctx_sr,
    ctx_aborted,
    ctx_rpt_ready,
    ctx_older,
    grant_valid,
    grant_tag,
    ev_chunk_valid,
    ev_chunk_ctx,
    ev_tph_valid,
    ev_tph_ctx,
    sum_req,
    sum_grant,
    sum_data,
    ev_done_valid,
    ev_done_ctx,
    ev_done_alloc,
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

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  input wire [WR_CTX*ALLOCS*CM_AR_W-1:0] ctx_ar;
  input wire [WR_CTX*ALLOCS*WR_ACC_W-1:0] ctx_acc;
  input wire [WR_CTX*CM_SR_W-1:0] ctx_sr;
  input wire [WR_CTX-1:0] ctx_aborted;
  input wire [WR_CTX*ALLOCS-1:0] ctx_rpt_ready;
  input wire [WR_CTX*WR_CTX-1:0] ctx_older;  // [i * WR_CTX + j]: context i started before j

  // LLR WRITES STARTED IN THIS CYCLE
  input wire grant_valid;  // grant of any write source
  input wire [WR_TAG_W-1:0] grant_tag;
  input wire ev_chunk_valid;  // CP-OFDM chunk formed
  input wire [WR_CTX_W-1:0] ev_chunk_ctx;
  input wire ev_tph_valid;  // DFT-s-OFDM chunk formed
  input wire [WR_CTX_W-1:0] ev_tph_ctx;

  // REPORT SUMS, READ BY CONTEXT AND ALLOCATION OF THIS REPORT
  output wire sum_req;
  input wire sum_grant;
  input wire [WR_SUM_W-1:0] sum_data;

  output wire ev_done_valid;
  output wire [WR_CTX_W-1:0] ev_done_ctx;
  output wire [4:0] ev_done_alloc;

  // WRITE SOURCE
  output wire req_valid;
  output wire [39:0] req_addr;
  output wire [8:0] req_len;
  output wire [WR_TAG_W-1:0] req_tag;
  input wire grant;
  input wire take;
  output wire [8*ANTENNAS-1:0] beat_data;
  output wire [ANTENNAS-1:0] beat_strb;

  localparam integer BEAT = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer RPT_W = CM_REPORT_BYTES * 8;
  // The image is rounded up to a power of two beats, so every beat number reads a defined beat.
  localparam integer IMG_BEATS_USED = (CM_REPORT_BYTES + BEAT - 1) / BEAT;
  localparam integer IMG_IDX_W = (IMG_BEATS_USED > 1) ? $clog2(IMG_BEATS_USED) : 1;
  localparam integer IMG_BEATS = 1 << IMG_IDX_W;
  localparam integer IMG_W = IMG_BEATS * DW;
  localparam integer QUO_W = WR_SINR_SUM_W;
  localparam integer LANES = 9;  // four SINR, four gains, residual power
  localparam integer LANE_PA = 8;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIV = 3'd1;
  localparam [2:0] ST_BUILD = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_READ = 3'd6;
  localparam [2:0] ST_SUMS = 3'd7;

  reg [2:0] state_q;
  reg [WR_CTX_W-1:0] ctx_q;
  reg [4:0] alloc_q;
  reg [CM_AR_W-1:0] rec_q;
  reg [WR_ACC_W-1:0] acc_q;
  reg [WR_SUM_W-1:0] sum_q;
  // Only some fields of the record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CM_SR_W-1:0] sr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg aborted_q;
  reg issued_q;  // first burst granted
  reg gate_q;  // ready in the last cycle, and no LLR write of its slot started then
  reg [5:0] step_q;
  reg [LANES*QUO_W-1:0] num_q;  // dividends, shifted out from the top
  reg [LANES*QUO_W-1:0] quo_q;
  reg [LANES*(WR_NSET_W+1)-1:0] rem_q;
  reg [IMG_W-1:0] img_q;

  // NEXT REPORT
  // The oldest slot with a ready report goes first, and within it the lowest allocation.
  reg [WR_CTX*5-1:0] first_alloc;
  reg [WR_CTX-1:0] any_ready;
  reg [WR_CTX-1:0] oldest;
  reg [WR_CTX_W-1:0] pick_ctx;
  reg [4:0] pick_alloc;
  reg pick_valid;
  integer c, a, o;
  always @* begin
    first_alloc = {(WR_CTX * 5) {1'b0}};
    any_ready   = {WR_CTX{1'b0}};
    for (c = 0; c < WR_CTX; c = c + 1) begin
      for (a = ALLOCS - 1; a >= 0; a = a - 1) begin
        if (ctx_rpt_ready[c*ALLOCS+a]) begin
          first_alloc[c*5+:5] = a[4:0];
          any_ready[c] = 1'b1;
        end
      end
    end

    oldest = any_ready;
    for (c = 0; c < WR_CTX; c = c + 1) begin
      for (o = 0; o < WR_CTX; o = o + 1) begin
        if (o != c && any_ready[o] && ctx_older[o*WR_CTX+c]) begin
          oldest[c] = 1'b0;
        end
      end
    end

    pick_ctx   = {WR_CTX_W{1'b0}};
    pick_alloc = 5'd0;
    pick_valid = 1'b0;
    for (c = WR_CTX - 1; c >= 0; c = c - 1) begin
      if (oldest[c]) begin
        pick_ctx   = c[WR_CTX_W-1:0];
        pick_alloc = first_alloc[c*5+:5];
        pick_valid = 1'b1;
      end
    end
  end

  // Context tables padded with zeros to every context and allocation number
  localparam integer PAD_CTX = WR_CTX_ALL - WR_CTX;
  localparam integer PAD_ALLOCS = 32 - ALLOCS;
  wire [WR_CTX_ALL*ALLOCS*CM_AR_W-1:0] ar_tab = {{(PAD_CTX * ALLOCS * CM_AR_W) {1'b0}}, ctx_ar};
  wire [WR_CTX_ALL*ALLOCS*WR_ACC_W-1:0] acc_tab = {{(PAD_CTX * ALLOCS * WR_ACC_W) {1'b0}}, ctx_acc};
  wire [WR_CTX_ALL*CM_SR_W-1:0] sr_tab = {{(PAD_CTX * CM_SR_W) {1'b0}}, ctx_sr};
  wire [WR_CTX_ALL-1:0] aborted_tab = {{PAD_CTX{1'b0}}, ctx_aborted};
  wire [WR_CTX_ALL*ALLOCS-1:0] ready_tab = {{(PAD_CTX * ALLOCS) {1'b0}}, ctx_rpt_ready};
  wire [32*CM_AR_W-1:0] ar_ctx = {
    {(PAD_ALLOCS * CM_AR_W) {1'b0}}, ar_tab[pick_ctx*ALLOCS*CM_AR_W+:ALLOCS*CM_AR_W]
  };
  wire [32*WR_ACC_W-1:0] acc_ctx = {
    {(PAD_ALLOCS * WR_ACC_W) {1'b0}}, acc_tab[pick_ctx*ALLOCS*WR_ACC_W+:ALLOCS*WR_ACC_W]
  };

  wire [CM_AR_W-1:0] pick_rec = ar_ctx[pick_alloc*CM_AR_W+:CM_AR_W];
  wire pick_unaligned = pick_rec[CM_AR_REPORT_LO+:6] != 6'd0;

  // READY AGAIN AT THE FIRST BURST
  // The slot can start LLR writes or be aborted while the sums are divided, so the first
  // burst waits until the report is ready again. Meanwhile it gives way to a ready report,
  // and a report built before its slot's abort is built again with the abort's fields.
  // The gate is registered to keep the ready terms off the arbiter's path. A ready term
  // falls only in the cycle after a grant of an LLR or zero-fill burst of its slot, a
  // chunk formed for the slot or the slot's abort, so the gate is cleared by the first two
  // in their own cycle and the abort is caught by the stale image.
  wire [31:0] ready_ctx = {{PAD_ALLOCS{1'b0}}, ready_tab[ctx_q*ALLOCS+:ALLOCS]};
  wire own_ready = ready_ctx[alloc_q];
  wire stale = aborted_tab[ctx_q] != aborted_q;
  wire [2:0] grant_src = grant_tag[WR_TAG_SRC_LO+:3];
  wire llr_grant = grant_valid && (grant_src != WR_SRC_RPT[2:0])
      && (grant_src != WR_SRC_CQE[2:0]) && (grant_tag[WR_TAG_CTX_LO+:WR_CTX_W] == ctx_q);
  wire llr_start = llr_grant || (ev_chunk_valid && (ev_chunk_ctx == ctx_q))
      || (ev_tph_valid && (ev_tph_ctx == ctx_q));
  wire restart = (state_q == ST_RUN) && !issued_q && !req_valid
      && (stale || (!own_ready && pick_valid));
  wire pl_req_valid;

  wire [WR_NSET_W-1:0] nset = sum_q[WR_SUM_NSET_LO+:WR_NSET_W];
  wire [WR_NSET_W-1:0] pa_sets = sum_q[WR_SUM_PAN_LO+:WR_NSET_W];
  wire planner_idle;

  // SERIAL DIVIDER, NINE QUOTIENTS IN PARALLEL
  reg [LANES*QUO_W-1:0] num_next;
  reg [LANES*QUO_W-1:0] quo_next;
  reg [LANES*(WR_NSET_W+1)-1:0] rem_next;
  reg [WR_NSET_W+1:0] trial;
  reg [WR_NSET_W-1:0] divisor;
  integer d;
  always @* begin
    num_next = num_q;
    quo_next = quo_q;
    rem_next = rem_q;
    for (d = 0; d < LANES; d = d + 1) begin
      divisor = (d == LANE_PA) ? pa_sets : nset;
      trial = {rem_q[d*(WR_NSET_W+1)+:WR_NSET_W+1], num_q[d*QUO_W+QUO_W-1]};
      num_next[d*QUO_W+:QUO_W] = {num_q[d*QUO_W+:QUO_W-1], 1'b0};
      if (trial >= {2'b00, divisor}) begin
        rem_next[d*(WR_NSET_W+1)+:WR_NSET_W+1] = trial[WR_NSET_W:0] - {1'b0, divisor};
        quo_next[d*QUO_W+:QUO_W] = {quo_q[d*QUO_W+:QUO_W-1], 1'b1};
      end else begin
        rem_next[d*(WR_NSET_W+1)+:WR_NSET_W+1] = trial[WR_NSET_W:0];
        quo_next[d*QUO_W+:QUO_W] = {quo_q[d*QUO_W+:QUO_W-1], 1'b0};
      end
    end
  end

  // REPORT FIELDS
  wire rec_active = rec_q[CM_AR_ACTIVE];
  wire rec_zfill = rec_q[CM_AR_ZFILL];
  wire [7:0] reason = (aborted_q && rec_active) ? CM_RS_ABORTED : rec_q[CM_AR_REASON_LO+:8];
  wire [23:0] fz = {4'd0, acc_q[WR_ACC_LZ_LO+:WR_CNT_W]} + {4'd0, acc_q[WR_ACC_LZ_LO+WR_CNT_W+:WR_CNT_W]}
      + {4'd0, acc_q[WR_ACC_LZ_LO+2*WR_CNT_W+:WR_CNT_W]}
      + {4'd0, acc_q[WR_ACC_LZ_LO+3*WR_CNT_W+:WR_CNT_W]};
  wire [11:0] pb = acc_q[WR_ACC_PB_LO+:12];
  wire [11:0] db = acc_q[WR_ACC_DB_LO+:12];
  wire [8:0] er = acc_q[WR_ACC_ER_LO+:9];
  wire [11:0] we = acc_q[WR_ACC_WE_LO+:12];
  wire [3:0] drop = sum_q[WR_SUM_DROP_LO+:4];
  wire [63:0] clip = sum_q[WR_SUM_CLIP_LO+:64];
  wire [63:0] dead = sum_q[WR_SUM_DEAD_LO+:64];
  wire [63:0] nflr = sum_q[WR_SUM_NF_LO+:64];
  wire [CM_KP_W-1:0] kpc = sum_q[WR_SUM_KPC_LO+:CM_KP_W];
  wire [CM_KP_W-1:0] kp_min = (kpc == {CM_KP_W{1'b0}}) ? {CM_KP_W{1'b0}} : ~kpc;
  wire [WR_FB_W-1:0] fb = sum_q[WR_SUM_FB_LO+:WR_FB_W];
  wire [WR_VDROP_SUM_W-1:0] vdrop = sum_q[WR_SUM_VDROP_LO+:WR_VDROP_SUM_W];
  wire [31:0] pa_mean = (pa_sets == {WR_NSET_W{1'b0}}) ? 32'd0 : quo_q[LANE_PA*QUO_W+:32];
  wire [31:0] flags = {
    12'd0,
    kp_min,
    2'd0,
    vdrop != {WR_VDROP_SUM_W{1'b0}},
    fb != {WR_FB_W{1'b0}},
    db != 12'd0,
    pb != 12'd0,
    we != 12'd0,
    nflr != 64'd0,
    drop,
    er != 9'd0,
    !rec_active && !rec_zfill,
    rec_zfill,
    aborted_q && (rec_active || rec_zfill)
  };

  reg [RPT_W-1:0] report;
  integer i;
  always @* begin
    report = {RPT_W{1'b0}};
    report[0+:16] = sr_q[CM_SR_ID_LO+:16];
    report[16+:5] = alloc_q;
    report[24+:8] = reason;
    report[32+:32] = flags;
    report[64+:32] = rec_q[CM_AR_COUNT_LO+:32];
    report[96+:32] = {8'd0, fz};
    report[128+:32] = {20'd0, pb};
    report[160+:32] = {23'd0, er};
    report[192+:32] = {20'd0, we};
    report[224+:32] = {20'd0, db};
    for (i = 0; i < 4; i = i + 1) begin
      if (nset != {WR_NSET_W{1'b0}}) begin
        report[256+32*i+:32] = quo_q[i*QUO_W+:32];
        report[384+32*i+:16] = quo_q[(4+i)*QUO_W+:16];
      end
      report[512+32*i+:32] = {12'd0, acc_q[WR_ACC_SAT_LO+i*WR_CNT_W+:WR_CNT_W]};
      report[640+32*i+:32] = {12'd0, acc_q[WR_ACC_LZ_LO+i*WR_CNT_W+:WR_CNT_W]};
    end

    // MMSE-IRC fields in the upper halves of the gain words
    report[400+:16] = pa_mean[15:0];
    report[432+:16] = pa_mean[31:16];
    report[464+:16] = {{(16 - WR_FB_W) {1'b0}}, fb};
    report[496+:16] = {{(16 - WR_VDROP_SUM_W) {1'b0}}, vdrop};
    report[768+:64] = sr_q[CM_SR_HEALTH_LO+:64];
    report[832+:64] = clip;
    report[896+:64] = dead;
    report[960+:64] = nflr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      step_q   <= 6'd0;
      issued_q <= 1'b0;
      gate_q   <= 1'b0;
    end else if (ctl_clear) begin
      state_q  <= ST_IDLE;
      step_q   <= 6'd0;
      issued_q <= 1'b0;
      gate_q   <= 1'b0;
    end else begin
      gate_q <= own_ready && !llr_start;
      if (state_q == ST_LOAD) begin
        issued_q <= 1'b0;
      end else if (grant) begin
        issued_q <= 1'b1;
      end
      case (state_q)
        ST_IDLE: begin
          // A report address off its 64-byte line gets no report.
          if (pick_valid) begin
            state_q <= pick_unaligned ? ST_DONE : ST_READ;
          end
        end
        ST_READ: begin
          if (sum_grant) begin
            state_q <= ST_SUMS;
          end
        end
        ST_SUMS: begin
          state_q <= ST_DIV;
          step_q  <= 6'd0;
        end
        ST_DIV: begin
          step_q <= step_q + 6'd1;
          if (step_q == QUO_W[5:0]) begin
            state_q <= ST_BUILD;
          end
        end
        ST_BUILD: state_q <= ST_LOAD;
        ST_LOAD:  state_q <= ST_RUN;
        ST_RUN: begin
          if (restart) begin
            state_q <= ST_IDLE;
          end else if (planner_idle) begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE:  state_q <= ST_IDLE;
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  integer f;
  always @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      ctx_q <= pick_ctx;
      alloc_q <= pick_alloc;
      rec_q <= pick_rec;
      acc_q <= acc_ctx[pick_alloc*WR_ACC_W+:WR_ACC_W];
      sr_q <= sr_tab[pick_ctx*CM_SR_W+:CM_SR_W];
      aborted_q <= aborted_tab[pick_ctx];
    end
    if (state_q == ST_SUMS) begin
      sum_q <= sum_data;
    end
    if (state_q == ST_IDLE || state_q == ST_DONE) begin
      quo_q <= {(LANES * QUO_W) {1'b0}};
      rem_q <= {(LANES * (WR_NSET_W + 1)) {1'b0}};
    end
    if (state_q == ST_DIV) begin
      if (step_q == 6'd0) begin
        for (f = 0; f < 4; f = f + 1) begin
          num_q[f*QUO_W+:QUO_W] <= sum_q[WR_SUM_SINR_LO+f*WR_SINR_SUM_W+:WR_SINR_SUM_W];
          num_q[(4+f)*QUO_W+:QUO_W] <= {
            {(QUO_W - WR_MU_SUM_W) {1'b0}}, sum_q[WR_SUM_MU_LO+f*WR_MU_SUM_W+:WR_MU_SUM_W]
          };
        end
        num_q[LANE_PA*QUO_W+:QUO_W] <= sum_q[WR_SUM_PA_LO+:WR_PA_SUM_W];
      end else begin
        num_q <= num_next;
        quo_q <= quo_next;
        rem_q <= rem_next;
      end
    end
    if (state_q == ST_BUILD) begin
      img_q <= {{(IMG_W - RPT_W) {1'b0}}, report};
    end
  end

  wire [15:0] pl_idx;
  wire pl_req_last;
  wire pl_beat_valid;
  wire pl_beat_end;

  cm_wr_burst #(
      .BEAT   (BEAT),
      .MAXLEN (WR_RPT_MAX_BEATS),
      .BYTES_W(8),
      .IDX_W  (16)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear || restart),
      .load      (state_q == ST_LOAD),
      .load_addr (rec_q[CM_AR_REPORT_LO+:40]),
      .load_bytes(CM_REPORT_BYTES[7:0]),
      .grant     (grant),
      .take      (take),
      .idle      (planner_idle),
      .req_valid (pl_req_valid),
      .req_addr  (req_addr),
      .req_len   (req_len),
      .req_last  (pl_req_last),
      .beat_valid(pl_beat_valid),
      .beat_idx  (pl_idx),
      .beat_strb (beat_strb),
      .beat_end  (pl_beat_end)
  );

  assign sum_req = (state_q == ST_READ);
  assign req_valid = pl_req_valid && (issued_q || (gate_q && !stale));
  assign req_tag = {1'b0, WR_SRC_RPT[2:0], ctx_q, alloc_q};
  assign beat_data = img_q[pl_idx[IMG_IDX_W-1:0]*DW+:DW];

  assign ev_done_valid = (state_q == ST_DONE);
  assign ev_done_ctx = ctx_q;
  assign ev_done_alloc = alloc_q;

  wire unused = ^{
    pl_req_last,
    pl_beat_valid,
    pl_beat_end,
    pl_idx[15:IMG_IDX_W],
    grant_tag[WR_TAG_END],
    grant_tag[WR_TAG_ALLOC_LO+:5]
  };

endmodule
