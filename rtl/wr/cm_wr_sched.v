// CP-OFDM chunk scheduler: picks the allocations of a staged symbol, addresses and packs each chunk.
module cm_wr_sched #(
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
    img_valid,
    img_full,
    img_addr,
    img_bytes,
    img_ctx,
    img_alloc,
    img_data,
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

  // The slot records and any records past ALLOCS are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // CHUNK IMAGE
  output wire img_valid;
  input wire img_full;  // the image slot at the write pointer still holds a chunk
  output wire [39:0] img_addr;
  output wire [14:0] img_bytes;
  output wire [WR_CTX_W-1:0] img_ctx;
  output wire [4:0] img_alloc;
  output wire [(384+ANTENNAS)*8-1:0] img_data;
  output wire busy;

  localparam integer BEAT = ANTENNAS;
  localparam integer BEAT_W = $clog2(BEAT);
  localparam integer PICK_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1;

  // JOB FIELDS
  wire job_bank = rd_job[WR_JOB_BANK];
  wire [8:0] job_prb = rd_job[WR_JOB_PRB_LO+:9];
  wire [23:0] job_amap = rd_job[WR_JOB_AMAP_LO+:24];
  wire job_erase = rd_job[WR_JOB_ERASE];
  wire job_lastprb = rd_job[WR_JOB_LASTPRB];
  wire job_lastsym = rd_job[WR_JOB_LASTSYM];
  wire job_first = rd_job[WR_JOB_FIRST];
  wire [3:0] job_sym = rd_job[WR_JOB_SYM_LO+:4];
  wire [7:0] job_flags = rd_job[WR_JOB_FLAGS_LO+:8];
  wire [LAYERS*8-1:0] job_sat = rd_job[WR_JOB_SAT_LO+:LAYERS*8];
  wire [LAYERS*8-1:0] job_zero = rd_job[WR_JOB_SAT_LO+LAYERS*8+:LAYERS*8];

  wire [ALLOCS*CM_AR_W-1:0] bank_recs = job_bank ? ctl_tab[CM_BANK_W+CM_SR_W+:ALLOCS*CM_AR_W]
      : ctl_tab[CM_SR_W+:ALLOCS*CM_AR_W];
  wire job_live = bank_ctx_valid[job_bank] && !ctl_abort[job_bank];
  wire [WR_CTX_W-1:0] job_ctx = bank_ctx[job_bank*WR_CTX_W+:WR_CTX_W];

  // CANDIDATE ALLOCATIONS
  // A transform-precoded allocation is walked on the first data symbol of an erased PRB
  // and where the power or the distance check fired, so that its report counts them. It
  // gets no chunk.
  wire [13:0] sym_below = (14'd1 << job_sym) - 14'd1;
  wire [ALLOCS-1:0] cand;
  wire [ALLOCS-1:0] tp_cand;
  genvar ga;
  generate
    for (ga = 0; ga < ALLOCS; ga = ga + 1) begin : g_cand
      wire [CM_AR_W-1:0] rec = bank_recs[ga*CM_AR_W+:CM_AR_W];
      wire [13:0] bitmap = rec[CM_AR_BITMAP_LO+:14];
      wire [15:0] bitmap_sym = {2'b00, bitmap};
      wire on_symbol = job_amap[ga] && rec[CM_AR_ACTIVE] && bitmap_sym[job_sym];
      assign cand[ga] = on_symbol && !rec[CM_AR_TP];
      assign tp_cand[ga] = on_symbol && rec[CM_AR_TP]
          && ((job_erase && ((bitmap & sym_below) == 14'd0)) || job_flags[CM_FL_DIST_BURST]
          || job_flags[CM_FL_POWER_BURST]);
    end
  endgenerate

  // JOB SEQUENCE
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;

  reg     [       1:0] state_q;
  reg                  buf_q;
  reg     [ALLOCS-1:0] todo_q;
  reg                  s1_v_q;
  reg                  s2_v_q;
  reg                  s3_v_q;
  reg                  s4_v_q;
  wire                 stall;
  wire                 adv = !stall;

  wire                 start = (state_q == ST_IDLE) && rd_full;
  wire    [ALLOCS-1:0] todo_now = todo_q;
  wire                 pipe_empty = !s1_v_q && !s2_v_q && !s3_v_q && !s4_v_q;
  wire                 finish = (state_q == ST_DRAIN) && pipe_empty;

  // lowest pending allocation
  reg     [       4:0] pick;
  integer              k;
  always @* begin
    pick = 5'd0;
    for (k = ALLOCS - 1; k >= 0; k = k - 1) begin
      if (todo_now[k]) begin
        pick = k[4:0];
      end
    end
  end

  wire issue = (state_q == ST_RUN) && adv && (todo_now != {ALLOCS{1'b0}}) && job_live;
  // Only some fields of the record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32*CM_AR_W-1:0] bank_tab = {{((32 - ALLOCS) * CM_AR_W) {1'b0}}, bank_recs};
  wire [CM_AR_W-1:0] prec = bank_tab[pick*CM_AR_W+:CM_AR_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire p_tp = prec[CM_AR_TP];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      buf_q   <= 1'b0;
      todo_q  <= {ALLOCS{1'b0}};
    end else if (ctl_clear) begin
      state_q <= ST_IDLE;
      buf_q   <= 1'b0;
      todo_q  <= {ALLOCS{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (rd_full) begin
            todo_q  <= job_live ? (cand | tp_cand) : {ALLOCS{1'b0}};
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (!job_live || todo_now == {ALLOCS{1'b0}}) begin
            todo_q  <= {ALLOCS{1'b0}};
            state_q <= ST_DRAIN;
          end else if (issue) begin
            todo_q[pick[PICK_W-1:0]] <= 1'b0;
          end
        end
        ST_DRAIN: begin
          if (pipe_empty) begin
            buf_q   <= !buf_q;
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign rd_buf = buf_q;
  assign rd_release = finish;
  assign wr_prb_retire = finish && job_lastsym;
  assign wr_prb_retire_bank = job_bank;

  assign ev_prb_valid = start && job_live && job_first && job_erase;
  assign ev_prb_ctx = job_ctx;
  assign ev_last_valid = finish && bank_ctx_valid[job_bank] && job_lastsym && job_lastprb;
  assign ev_last_ctx = job_ctx;

  // STAGE 1: FIELDS, DATA-SYMBOL INDEX AND COUNTS
  wire    [13:0] p_bitmap = prec[CM_AR_BITMAP_LO+:14];
  wire    [13:0] below = p_bitmap & ((14'd1 << job_sym) - 14'd1);
  reg     [ 3:0] p_j;
  integer        b;
  always @* begin
    p_j = 4'd0;
    for (b = 0; b < 14; b = b + 1) begin
      p_j = p_j + {3'd0, below[b]};
    end
  end

  wire [15:0] p_layers = prec[CM_AR_LAYERS_LO+:16];
  reg  [31:0] p_sat;
  reg  [31:0] p_zero;
  integer i, m;
  always @* begin
    p_sat  = 32'd0;
    p_zero = 32'd0;
    for (i = 0; i < 4; i = i + 1) begin
      for (m = 0; m < LAYERS; m = m + 1) begin
        if (p_layers[i*4+:4] == m[3:0]) begin
          p_sat[i*8+:8]  = job_sat[m*8+:8];
          p_zero[i*8+:8] = job_zero[m*8+:8];
        end
      end
    end
  end

  assign ev_chunk_valid = issue && !p_tp;
  assign ev_tp_prb_valid = issue && p_tp;
  assign ev_chunk_ctx = job_ctx;
  assign ev_chunk_alloc = pick;
  assign ev_chunk_j = p_j;
  assign ev_chunk_erase = job_erase;
  assign ev_chunk_flags = job_flags;
  assign ev_chunk_sat = p_sat;
  assign ev_chunk_zero = p_zero;

  reg [WR_CTX_W-1:0] s1_ctx_q;
  reg [4:0] s1_alloc_q;
  reg [3:0] s1_j_q;
  reg [8:0] s1_diff_q;
  reg [8:0] s1_n_q;
  reg [14:0] s1_chunk_q;
  reg [39:0] s1_base_q;
  reg [15:0] s1_layers_q;
  reg [3:0] s1_qm_q;
  reg [5:0] s1_rec_q;
  reg [12:0] s2_idx_q;
  reg [27:0] s3_off_q;
  reg [WR_CTX_W-1:0] s2_ctx_q, s3_ctx_q, s4_ctx_q;
  reg [4:0] s2_alloc_q, s3_alloc_q, s4_alloc_q;
  reg [14:0] s2_chunk_q, s3_chunk_q, s4_chunk_q;
  reg [39:0] s2_base_q, s3_base_q;
  reg [15:0] s2_layers_q, s3_layers_q, s4_layers_q;
  reg [3:0] s2_qm_q, s3_qm_q, s4_qm_q;
  reg [5:0] s2_rec_q, s3_rec_q, s4_rec_q;
  reg  [39:0] s4_addr_q;

  wire [ 2:0] p_nu = prec[CM_AR_NLAY_LO+:3];
  wire [ 3:0] p_qm = prec[CM_AR_QM_LO+:4];
  wire [ 5:0] p_rec = {3'd0, p_nu} * {2'd0, p_qm};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_v_q <= 1'b0;
      s2_v_q <= 1'b0;
      s3_v_q <= 1'b0;
      s4_v_q <= 1'b0;
    end else if (ctl_clear) begin
      s1_v_q <= 1'b0;
      s2_v_q <= 1'b0;
      s3_v_q <= 1'b0;
      s4_v_q <= 1'b0;
    end else if (adv) begin
      s1_v_q <= issue && !p_tp;
      s2_v_q <= s1_v_q;
      s3_v_q <= s2_v_q;
      s4_v_q <= s3_v_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      s1_ctx_q <= job_ctx;
      s1_alloc_q <= pick;
      s1_j_q <= p_j;
      s1_diff_q <= job_prb - prec[CM_AR_PRB0_LO+:9];
      s1_n_q <= prec[CM_AR_NPRB_LO+:9];
      s1_chunk_q <= prec[CM_AR_CHUNK_LO+:15];
      s1_base_q <= prec[CM_AR_LLRBASE_LO+:40];
      s1_layers_q <= p_layers;
      s1_qm_q <= p_qm;
      s1_rec_q <= p_rec;

      // STAGE 2: CHUNK INDEX
      s2_idx_q <= ({9'd0, s1_j_q} * {4'd0, s1_n_q}) + {4'd0, s1_diff_q};
      s2_ctx_q <= s1_ctx_q;
      s2_alloc_q <= s1_alloc_q;
      s2_chunk_q <= s1_chunk_q;
      s2_base_q <= s1_base_q;
      s2_layers_q <= s1_layers_q;
      s2_qm_q <= s1_qm_q;
      s2_rec_q <= s1_rec_q;

      // STAGE 3: BYTE OFFSET
      s3_off_q <= {15'd0, s2_idx_q} * {13'd0, s2_chunk_q};
      s3_ctx_q <= s2_ctx_q;
      s3_alloc_q <= s2_alloc_q;
      s3_chunk_q <= s2_chunk_q;
      s3_base_q <= s2_base_q;
      s3_layers_q <= s2_layers_q;
      s3_qm_q <= s2_qm_q;
      s3_rec_q <= s2_rec_q;

      // STAGE 4: ADDRESS
      s4_addr_q <= s3_base_q + {12'd0, s3_off_q};
      s4_ctx_q <= s3_ctx_q;
      s4_alloc_q <= s3_alloc_q;
      s4_chunk_q <= s3_chunk_q;
      s4_layers_q <= s3_layers_q;
      s4_qm_q <= s3_qm_q;
      s4_rec_q <= s3_rec_q;
    end
  end

  // PACKER
  cm_wr_pack #(
      .LAYERS(LAYERS),
      .BEAT  (BEAT)
  ) u_pack (
      .stg      (rd_data),
      .layers   (s4_layers_q),
      .qm       (s4_qm_q),
      .rec_bytes(s4_rec_q),
      .offset   (s4_addr_q[BEAT_W-1:0]),
      .image    (img_data)
  );

  assign stall = s4_v_q && img_full;
  assign img_valid = s4_v_q;
  assign img_addr = s4_addr_q;
  assign img_bytes = s4_chunk_q;
  assign img_ctx = s4_ctx_q;
  assign img_alloc = s4_alloc_q;
  assign busy = (state_q != ST_IDLE) || rd_full;

  wire unused = ^{job_amap};

endmodule
