// Background zero-fill: writes zeros over rejected allocations and the unwritten ranges of aborted slots.
module cm_wr_zf #(
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24
) (
    clk,
    rst_n,
    ctl_clear,
    ctx_ar,
    ctx_ndone,
    ctx_jdone,
    ctx_tpmask,
    ctx_zf_pend,
    ev_add_valid,
    ev_add_ctx,
    ev_add_alloc,
    ev_add_bytes,
    ev_add_layer,
    ev_done_valid,
    ev_done_ctx,
    ev_done_alloc,
    pending,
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
  input wire [WR_CTX*ALLOCS*9-1:0] ctx_ndone;
  input wire [WR_CTX*ALLOCS*4-1:0] ctx_jdone;
  input wire [WR_CTX*ALLOCS*13-1:0] ctx_tpmask;
  input wire [WR_CTX*ALLOCS-1:0] ctx_zf_pend;

  // CONTEXT EVENTS
  output wire ev_add_valid;
  output wire [WR_CTX_W-1:0] ev_add_ctx;
  output wire [4:0] ev_add_alloc;
  output wire [WR_BYTES_W-1:0] ev_add_bytes;
  output wire [WR_CNT_W-1:0] ev_add_layer;
  output wire ev_done_valid;
  output wire [WR_CTX_W-1:0] ev_done_ctx;
  output wire [4:0] ev_done_alloc;

  // WRITE SOURCE
  output wire pending;
  output wire req_valid;
  output wire [39:0] req_addr;
  output wire [8:0] req_len;
  output wire [WR_TAG_W-1:0] req_tag;
  input wire grant;
  input wire take;
  output wire [8*ANTENNAS-1:0] beat_data;
  output wire [ANTENNAS-1:0] beat_strb;

  localparam integer BEAT = ANTENNAS;
  localparam integer SLOTS = WR_CTX * ALLOCS;
  localparam integer PAD_CTX = WR_CTX_ALL - WR_CTX;
  localparam integer PAD_ALLOCS = 32 - ALLOCS;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CALC1 = 3'd1;
  localparam [2:0] ST_CALC2 = 3'd2;
  localparam [2:0] ST_CALC3 = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_NEXT = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  reg [2:0] state_q;
  reg [CM_AR_W-1:0] rec_q;
  reg [8:0] ndone_q;
  reg [3:0] jdone_q;
  reg [12:0] tpmask_q;
  reg [3:0] j_q;
  reg skip_q;
  reg [12:0] jn_q;
  reg [8:0] nrem_q;
  reg [27:0] off_q;
  reg [WR_BYTES_W-1:0] bytes_q;
  reg [WR_CNT_W-1:0] layer_q;
  reg [WR_CTX_W-1:0] ctx_q;
  reg [4:0] alloc_q;

  // NEXT ALLOCATION WITH WORK
  reg [WR_CTX_W-1:0] pick_ctx;
  reg [4:0] pick_alloc;
  integer c, a;
  always @* begin
    pick_ctx   = {WR_CTX_W{1'b0}};
    pick_alloc = 5'd0;
    for (c = WR_CTX - 1; c >= 0; c = c - 1) begin
      for (a = ALLOCS - 1; a >= 0; a = a - 1) begin
        if (ctx_zf_pend[c*ALLOCS+a]) begin
          pick_ctx   = c[WR_CTX_W-1:0];
          pick_alloc = a[4:0];
        end
      end
    end
  end

  // RECORD FIELDS
  wire rec_zfill = rec_q[CM_AR_ZFILL];
  wire rec_tp = rec_q[CM_AR_TP];
  wire [8:0] rec_n = rec_q[CM_AR_NPRB_LO+:9];
  wire [3:0] rec_s = rec_q[CM_AR_NSYM_LO+:4];
  wire [3:0] rec_qm = rec_q[CM_AR_QM_LO+:4];
  wire [14:0] rec_chunk = rec_q[CM_AR_CHUNK_LO+:15];
  wire [39:0] rec_base = rec_q[CM_AR_LLRBASE_LO+:40];
  wire [31:0] rec_count = rec_q[CM_AR_COUNT_LO+:32];
  wire [6:0] re_bytes = {rec_qm, 3'b000} + {1'b0, rec_qm, 2'b00};  // 12 Qm

  wire [8:0] first = ndone_q + {8'd0, (j_q < jdone_q)};
  wire [15:0] tpmask_sym = {3'b111, tpmask_q};  // symbols past the thirteenth are skipped
  wire planner_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      j_q <= 4'd0;
      skip_q <= 1'b0;
    end else if (ctl_clear) begin
      state_q <= ST_IDLE;
      j_q <= 4'd0;
      skip_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (ctx_zf_pend != {SLOTS{1'b0}}) begin
            j_q <= 4'd0;
            state_q <= ST_CALC1;
          end
        end
        ST_CALC1: state_q <= ST_CALC2;
        ST_CALC2: state_q <= ST_CALC3;
        ST_CALC3: state_q <= skip_q ? ST_NEXT : ST_RUN;
        ST_RUN: begin
          if (planner_idle) begin
            state_q <= ST_NEXT;
          end
        end
        ST_NEXT: begin
          if (rec_zfill || (j_q + 4'd1 >= rec_s)) begin
            state_q <= ST_DONE;
          end else begin
            j_q <= j_q + 4'd1;
            state_q <= ST_CALC1;
          end
        end
        ST_DONE:  state_q <= ST_IDLE;
        default:  state_q <= ST_IDLE;
      endcase
      if (state_q == ST_CALC1) begin
        skip_q <= rec_zfill ? (rec_count == 32'd0) : rec_tp ? tpmask_sym[j_q] : (first >= rec_n);
      end
    end
  end

  // RANGE ARITHMETIC
  // The context tables are padded with zeros to every context and allocation number.
  wire [WR_CTX_ALL*ALLOCS*CM_AR_W-1:0] ar_tab = {{(PAD_CTX * ALLOCS * CM_AR_W) {1'b0}}, ctx_ar};
  wire [WR_CTX_ALL*ALLOCS*9-1:0] ndone_tab = {{(PAD_CTX * ALLOCS * 9) {1'b0}}, ctx_ndone};
  wire [WR_CTX_ALL*ALLOCS*4-1:0] jdone_tab = {{(PAD_CTX * ALLOCS * 4) {1'b0}}, ctx_jdone};
  wire [WR_CTX_ALL*ALLOCS*13-1:0] tpmask_tab = {{(PAD_CTX * ALLOCS * 13) {1'b0}}, ctx_tpmask};
  wire [32*CM_AR_W-1:0] ar_ctx = {
    {(PAD_ALLOCS * CM_AR_W) {1'b0}}, ar_tab[pick_ctx*ALLOCS*CM_AR_W+:ALLOCS*CM_AR_W]
  };
  wire [32*9-1:0] ndone_ctx = {{(PAD_ALLOCS * 9) {1'b0}}, ndone_tab[pick_ctx*ALLOCS*9+:ALLOCS*9]};
  wire [32*4-1:0] jdone_ctx = {{(PAD_ALLOCS * 4) {1'b0}}, jdone_tab[pick_ctx*ALLOCS*4+:ALLOCS*4]};
  wire [32*13-1:0] tpmask_ctx = {
    {(PAD_ALLOCS * 13) {1'b0}}, tpmask_tab[pick_ctx*ALLOCS*13+:ALLOCS*13]
  };

  always @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      rec_q <= ar_ctx[pick_alloc*CM_AR_W+:CM_AR_W];
      ndone_q <= ndone_ctx[pick_alloc*9+:9];
      jdone_q <= jdone_ctx[pick_alloc*4+:4];
      tpmask_q <= tpmask_ctx[pick_alloc*13+:13];
      ctx_q <= pick_ctx;
      alloc_q <= pick_alloc;
    end
    if (state_q == ST_CALC1) begin
      if (rec_zfill) begin
        jn_q   <= 13'd0;
        nrem_q <= 9'd0;
      end else if (rec_tp) begin
        jn_q   <= {9'd0, j_q};
        nrem_q <= 9'd1;
      end else begin
        jn_q   <= {9'd0, j_q} * {4'd0, rec_n} + {4'd0, first};
        nrem_q <= rec_n - first;
      end
    end
    if (state_q == ST_CALC2) begin
      off_q <= {15'd0, jn_q} * {13'd0, rec_chunk};
      if (rec_zfill) begin
        bytes_q <= rec_count[WR_BYTES_W-1:0];
        layer_q <= ({11'd0, rec_n} * {16'd0, rec_s}) * {13'd0, re_bytes};
      end else if (rec_tp) begin
        bytes_q <= {9'd0, rec_chunk};
        layer_q <= {5'd0, rec_chunk};
      end else begin
        bytes_q <= {6'd0, nrem_q} * {9'd0, rec_chunk};
        layer_q <= {11'd0, nrem_q} * {13'd0, re_bytes};
      end
    end
  end

  wire pl_load = (state_q == ST_CALC3) && !skip_q;

  wire [BEAT-1:0] pl_strb;
  wire pl_req_last;
  wire pl_beat_valid;
  wire pl_beat_end;
  wire [23:0] pl_beat_idx;

  cm_wr_burst #(
      .BEAT   (BEAT),
      .MAXLEN (WR_ZF_MAX_BEATS),
      .BYTES_W(WR_BYTES_W),
      .IDX_W  (24)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear),
      .load      (pl_load),
      .load_addr (rec_base + {12'd0, off_q}),
      .load_bytes(bytes_q),
      .grant     (grant),
      .take      (take),
      .idle      (planner_idle),
      .req_valid (req_valid),
      .req_addr  (req_addr),
      .req_len   (req_len),
      .req_last  (pl_req_last),
      .beat_valid(pl_beat_valid),
      .beat_idx  (pl_beat_idx),
      .beat_strb (pl_strb),
      .beat_end  (pl_beat_end)
  );

  assign req_tag = {1'b0, WR_SRC_ZF[2:0], ctx_q, alloc_q};
  assign beat_data = {(8 * ANTENNAS) {1'b0}};
  assign beat_strb = pl_strb;
  assign pending = (state_q != ST_IDLE) || (ctx_zf_pend != {SLOTS{1'b0}});

  assign ev_add_valid = pl_load;
  assign ev_add_ctx = ctx_q;
  assign ev_add_alloc = alloc_q;
  assign ev_add_bytes = bytes_q;
  assign ev_add_layer = layer_q;
  assign ev_done_valid = (state_q == ST_DONE);
  assign ev_done_ctx = ctx_q;
  assign ev_done_alloc = alloc_q;

  wire unused = ^{pl_req_last, pl_beat_valid, pl_beat_end, pl_beat_idx};

endmodule
