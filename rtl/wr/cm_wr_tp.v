// DFT-s-OFDM chunk writer: packs time-ordered LLRs of one chunk into beats.
module cm_wr_tp #(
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
    dt_llr_valid,
    dt_llr_ready,
    dt_llr_kind,
    dt_llr_chk,
    dt_llr_data,
    dt_llr_sat,
    dt_llr_zero,
    dt_llr_flags,
    ev_head_valid,
    ev_head_ctx,
    ev_head_alloc,
    ev_head_j,
    ev_side_valid,
    ev_side_ctx,
    ev_side_alloc,
    ev_side_j,
    ev_side_sat,
    ev_side_zero,
    ev_side_flags,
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

  input wire dt_llr_valid;
  output wire dt_llr_ready;
  input wire [1:0] dt_llr_kind;
  input wire [CM_CHK_W-1:0] dt_llr_chk;
  input wire [CM_TP_LANES*64-1:0] dt_llr_data;
  input wire [15:0] dt_llr_sat;
  input wire [15:0] dt_llr_zero;
  input wire [7:0] dt_llr_flags;

  // CONTEXT EVENTS
  output wire ev_head_valid;
  output wire [WR_CTX_W-1:0] ev_head_ctx;
  output wire [4:0] ev_head_alloc;
  output wire [3:0] ev_head_j;
  output wire ev_side_valid;
  output wire [WR_CTX_W-1:0] ev_side_ctx;
  output wire [4:0] ev_side_alloc;
  output wire [3:0] ev_side_j;
  output wire [15:0] ev_side_sat;
  output wire [15:0] ev_side_zero;
  output wire [7:0] ev_side_flags;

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

  localparam integer BEAT = ANTENNAS;
  localparam integer BEAT_W = $clog2(BEAT);
  localparam integer DW = 8 * ANTENNAS;
  localparam integer WIN = 64 + 2 * BEAT;
  localparam integer BF_CNT_W = $clog2(WR_TP_FIFO_DEPTH + 1);
  localparam integer FILL_W = $clog2(WIN + 1);
  localparam [FILL_W-1:0] BEAT_F = BEAT[FILL_W-1:0];
  localparam integer OWED_W = $clog2(WR_TP_MAX_BEATS + 1);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CALC1 = 3'd1;
  localparam [2:0] ST_CALC2 = 3'd2;
  localparam [2:0] ST_DATA = 3'd3;

  reg [2:0] state_q;
  reg drop_q;
  reg bank_q;
  reg [WR_CTX_W-1:0] ctx_q;
  reg [4:0] alloc_q;
  reg [3:0] j_q;
  reg [3:0] qm_q;
  reg [14:0] chunk_q;
  reg [39:0] base_q;
  reg [18:0] off_q;
  reg [12:0] re_left_q;
  reg [WIN*8-1:0] win_q;
  reg [WIN-1:0] mask_q;
  reg [FILL_W-1:0] fill_q;
  reg [OWED_W-1:0] owed_q;  // beats of the granted burst not yet taken

  // HEAD FIELDS
  wire h_bank = dt_llr_chk[CM_CHK_BANK];
  wire [4:0] h_alloc = dt_llr_chk[CM_CHK_ALLOC_LO+:5];
  wire [3:0] h_j = dt_llr_chk[CM_CHK_J_LO+:4];
  // Only the allocation records, and some fields of them, are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_BANK_W-1:0] h_tab = h_bank ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];
  wire [32*CM_AR_W-1:0] h_recs = {
    {((32 - CM_MAX_ALLOCS) * CM_AR_W) {1'b0}}, h_tab[CM_SR_W+:CM_MAX_ALLOCS*CM_AR_W]
  };
  wire [CM_AR_W-1:0] h_rec = h_recs[h_alloc*CM_AR_W+:CM_AR_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire h_live = bank_ctx_valid[h_bank] && !ctl_abort[h_bank] && ({27'd0, h_alloc} < ALLOCS);

  wire is_head = (dt_llr_kind == CM_KIND_HEAD);
  wire is_data = (dt_llr_kind == CM_KIND_DATA);
  wire is_side = (dt_llr_kind == CM_KIND_EXP);

  // PLANNER AND BEAT FIFO
  wire pl_idle;
  wire pl_req_valid;
  wire [39:0] pl_req_addr;
  wire [8:0] pl_req_len;
  wire pl_req_last;
  wire pl_beat_valid;
  wire [15:0] pl_beat_idx;
  wire [BEAT-1:0] pl_beat_strb;
  wire pl_beat_end;
  wire bf_in_ready;
  wire bf_out_valid;
  wire [DW+BEAT-1:0] bf_out_data;
  wire [BF_CNT_W-1:0] bf_count;

  // PACKER
  wire [2:0] nre = (re_left_q < 13'd8) ? re_left_q[2:0] : 3'd0;  // zero means eight
  wire [6:0] item_bytes = (nre == 3'd0) ? {qm_q, 3'b000} : {3'd0, qm_q} * {4'd0, nre};
  wire data_phase = (state_q == ST_DATA);
  wire flush = data_phase && dt_llr_valid && is_side && (fill_q != {FILL_W{1'b0}});
  wire emit = ((fill_q >= BEAT_F) || flush) && bf_in_ready && !drop_q;
  wire [FILL_W-1:0] fill_after = emit ? ((fill_q >= BEAT_F) ? fill_q - BEAT_F : {FILL_W{1'b0}}) : fill_q;
  wire room = (fill_after < BEAT_F);

  reg [511:0] item;
  reg [63:0] item_mask;
  integer p;
  always @* begin
    item = 512'd0;
    item_mask = 64'd0;
    for (p = 0; p < 64; p = p + 1) begin
      case (qm_q)
        4'd1: item[p*8+:8] = (p < 8) ? dt_llr_data[p*64+:8] : 8'h00;
        4'd2: item[p*8+:8] = (p < 16) ? dt_llr_data[(p/2)*64+(p%2)*8+:8] : 8'h00;
        4'd4: item[p*8+:8] = (p < 32) ? dt_llr_data[(p/4)*64+(p%4)*8+:8] : 8'h00;
        4'd6: item[p*8+:8] = (p < 48) ? dt_llr_data[(p/6)*64+(p%6)*8+:8] : 8'h00;
        default: item[p*8+:8] = dt_llr_data[(p/8)*64+(p%8)*8+:8];
      endcase
      item_mask[p] = (p < item_bytes);
    end
  end

  wire take_data = data_phase && dt_llr_valid && is_data && (drop_q || room);
  wire take_side = data_phase && dt_llr_valid && is_side && (drop_q || (fill_q == {FILL_W{1'b0}}));
  wire take_head = (state_q == ST_IDLE) && dt_llr_valid && is_head && pl_idle && !bf_out_valid;

  assign dt_llr_ready = take_head || take_data || take_side || ((state_q == ST_IDLE) && !is_head);

  wire [WIN*8-1:0] win_shift = emit ? (win_q >> (BEAT * 8)) : win_q;
  wire [WIN-1:0] mask_shift = emit ? (mask_q >> BEAT) : mask_q;
  wire [WIN*8-1:0] item_wide = {{((WIN - 64) * 8) {1'b0}}, item};
  wire [WIN-1:0] mask_wide = {{(WIN - 64) {1'b0}}, item_mask};
  wire [BEAT_W-1:0] start_off = off_q[BEAT_W-1:0] + base_q[BEAT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      drop_q <= 1'b0;
      fill_q <= {FILL_W{1'b0}};
      mask_q <= {WIN{1'b0}};
      re_left_q <= 13'd0;
    end else if (ctl_clear) begin
      state_q <= ST_IDLE;
      drop_q <= 1'b0;
      fill_q <= {FILL_W{1'b0}};
      mask_q <= {WIN{1'b0}};
      re_left_q <= 13'd0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (take_head) begin
            drop_q <= !h_live;
            state_q <= ST_CALC1;
            re_left_q <= {h_rec[CM_AR_NPRB_LO+:9], 3'b000} + {1'b0, h_rec[CM_AR_NPRB_LO+:9], 2'b00};
          end
        end
        ST_CALC1: state_q <= ST_CALC2;
        ST_CALC2: begin
          state_q <= ST_DATA;
          fill_q  <= {{(FILL_W - BEAT_W) {1'b0}}, start_off};
          mask_q  <= {WIN{1'b0}};
        end
        ST_DATA: begin
          if (take_side) begin
            state_q <= ST_IDLE;
          end
          if (take_data) begin
            re_left_q <= (re_left_q > 13'd8) ? re_left_q - 13'd8 : 13'd0;
          end
          if (!drop_q) begin
            if (take_data) begin
              fill_q <= fill_after + {{(FILL_W - 7) {1'b0}}, item_bytes};
              mask_q <= mask_shift | (mask_wide << fill_after);
            end else begin
              fill_q <= fill_after;
              mask_q <= mask_shift;
            end
          end
        end
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (take_head) begin
      bank_q <= h_bank;
      ctx_q <= bank_ctx[h_bank*WR_CTX_W+:WR_CTX_W];
      alloc_q <= h_alloc;
      j_q <= h_j;
      qm_q <= h_rec[CM_AR_QM_LO+:4];
      chunk_q <= h_rec[CM_AR_CHUNK_LO+:15];
      base_q <= h_rec[CM_AR_LLRBASE_LO+:40];
    end
    if (state_q == ST_CALC1) begin
      off_q <= {15'd0, j_q} * {4'd0, chunk_q};
    end
    if (state_q == ST_CALC2) begin
      win_q <= {(WIN * 8) {1'b0}};
    end else if (data_phase && !drop_q) begin
      win_q <= take_data ? (win_shift | (item_wide << {fill_after, 3'b000})) : win_shift;
    end
  end

  wire pl_load = (state_q == ST_CALC2) && !drop_q;

  cm_wr_burst #(
      .BEAT   (BEAT),
      .MAXLEN (WR_TP_MAX_BEATS),
      .BYTES_W(15),
      .IDX_W  (16)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear),
      .load      (pl_load),
      .load_addr (base_q + {21'd0, off_q}),
      .load_bytes(chunk_q),
      .grant     (grant),
      .take      (take),
      .idle      (pl_idle),
      .req_valid (pl_req_valid),
      .req_addr  (pl_req_addr),
      .req_len   (pl_req_len),
      .req_last  (pl_req_last),
      .beat_valid(pl_beat_valid),
      .beat_idx  (pl_beat_idx),
      .beat_strb (pl_beat_strb),
      .beat_end  (pl_beat_end)
  );

  cm_fifo #(
      .WIDTH(DW + BEAT),
      .DEPTH(WR_TP_FIFO_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (emit),
      .in_ready (bf_in_ready),
      .in_data  ({mask_q[BEAT-1:0], win_q[DW-1:0]}),
      .out_valid(bf_out_valid),
      .out_ready(take),
      .out_data (bf_out_data),
      .count    (bf_count)
  );

  // BURST OFFER
  // A burst is offered only when all its beats are packed, so the W channel never waits on it.
  // The arbiter can grant it in the cycle in which the previous burst hands over its last
  // beat, so the beats still owed to that burst do not count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= {OWED_W{1'b0}};
    end else if (ctl_clear) begin
      owed_q <= {OWED_W{1'b0}};
    end else if (grant) begin
      owed_q <= pl_req_len[OWED_W-1:0];
    end else if (take) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  wire [9:0] fifo_beats = {{(10 - BF_CNT_W) {1'b0}}, bf_count};
  wire [9:0] owed_beats = {{(10 - OWED_W) {1'b0}}, owed_q};
  wire [9:0] spare_beats = fifo_beats - owed_beats;

  assign req_valid = pl_req_valid && (fifo_beats >= owed_beats) && (spare_beats >= {1'b0, pl_req_len});
  assign req_addr = pl_req_addr;
  assign req_len = pl_req_len;
  assign req_tag = {pl_req_last, WR_SRC_TP[2:0], ctx_q, alloc_q};
  assign beat_data = bf_out_data[DW-1:0];
  assign beat_strb = bf_out_data[DW+:BEAT];
  assign busy = (state_q != ST_IDLE) || !pl_idle || bf_out_valid;

  // CONTEXT EVENTS
  // A head counts as issued in the cycle it is taken, which is also when the abort is checked.
  assign ev_head_valid = take_head && h_live;
  assign ev_head_ctx = bank_ctx[h_bank*WR_CTX_W+:WR_CTX_W];
  assign ev_head_alloc = h_alloc;
  assign ev_head_j = h_j;
  assign ev_side_valid = take_side && !drop_q;
  assign ev_side_ctx = ctx_q;
  assign ev_side_alloc = alloc_q;
  assign ev_side_j = j_q;
  assign ev_side_sat = dt_llr_sat;
  assign ev_side_zero = dt_llr_zero;
  assign ev_side_flags = dt_llr_flags;

  wire unused = ^{bank_q, pl_beat_valid, pl_beat_idx, pl_beat_strb, pl_beat_end};

endmodule
