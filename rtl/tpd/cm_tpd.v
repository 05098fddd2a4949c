// DFT-s-OFDM deprecoder front: tracks transform-precoded allocations and emits their chunks.
module cm_tpd #(
    parameter integer LAYERS = 16
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    tpd_bank_busy,
    comb_t_valid,
    comb_t_ready,
    comb_t_kind,
    comb_t_hdr,
    comb_t_sym,
    comb_t_lvalid,
    comb_t_data,
    comb_t_mu,
    comb_t_var,
    comb_t_flags,
    tpd_x_valid,
    tpd_x_ready,
    tpd_x_kind,
    tpd_x_chk,
    tpd_x_data
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  output wire [1:0] tpd_bank_busy;
  input wire comb_t_valid;
  output wire comb_t_ready;
  input wire [1:0] comb_t_kind;
  input wire [CM_HDR_W-1:0] comb_t_hdr;
  input wire [CM_SYM_W-1:0] comb_t_sym;
  input wire [LAYERS-1:0] comb_t_lvalid;
  input wire [LAYERS*32-1:0] comb_t_data;
  input wire [LAYERS*CM_MU_W-1:0] comb_t_mu;
  input wire [LAYERS*CM_MU_W-1:0] comb_t_var;
  input wire [7:0] comb_t_flags;
  output wire tpd_x_valid;
  input wire tpd_x_ready;
  output wire [1:0] tpd_x_kind;
  output wire [CM_CHK_W-1:0] tpd_x_chk;
  output wire [CM_TP_LANES*32-1:0] tpd_x_data;

  localparam integer NALLOC = CM_MAX_ALLOCS;
  localparam integer ITEM_W = 12;  // items in one chunk, up to 410

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SYMBOL = 2'd1;
  localparam [1:0] ST_HEAD = 2'd2;
  localparam [1:0] ST_DATA = 2'd3;

  // The IDFT store and lanes are not built yet: every chunk of a transform-precoded
  // allocation is emitted with zero REs and the erased flag, so LLR counts stay exact.
  // The combiner's biased estimates are consumed and dropped.

  // INPUT
  wire in_head = comb_t_valid && (comb_t_kind == CM_KIND_HEAD);
  wire in_bank = comb_t_hdr[CM_HDR_BANK];
  wire [CM_PRB_W-1:0] in_prb = comb_t_hdr[CM_HDR_PRB_LO+:CM_PRB_W];
  wire [CM_BANK_W-1:0] in_tab = in_bank ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];

  assign comb_t_ready = 1'b1;

  // LAST PRB OF EACH TRANSFORM-PRECODED ALLOCATION
  reg [NALLOC-1:0] done_hit;
  integer alloc_index;

  always @* begin
    for (alloc_index = 0; alloc_index < NALLOC; alloc_index = alloc_index + 1) begin
      done_hit[alloc_index] =
          in_tab[CM_SR_W+alloc_index*CM_AR_W+CM_AR_ACTIVE] &&
          in_tab[CM_SR_W+alloc_index*CM_AR_W+CM_AR_TP] &&
          ({1'b0, in_prb} == {1'b0, in_tab[CM_SR_W+alloc_index*CM_AR_W+CM_AR_PRB0_LO+:CM_PRB_W]} +
           {1'b0, in_tab[CM_SR_W+alloc_index*CM_AR_W+CM_AR_NPRB_LO+:CM_PRB_W]} - 10'd1);
    end
  end

  // PENDING ALLOCATIONS PER BANK
  reg     [NALLOC-1:0] pending_q                                                 [0:1];
  reg     [       1:0] state_q;
  reg                  emit_bank_q;
  reg     [       4:0] emit_alloc_q;
  reg     [       3:0] emit_sym_q;
  reg     [       3:0] emit_j_q;
  reg     [ITEM_W-1:0] items_left_q;

  wire    [NALLOC-1:0] bank_pending = emit_bank_q ? pending_q[1] : pending_q[0];
  wire    [NALLOC-1:0] other_pending = emit_bank_q ? pending_q[0] : pending_q[1];
  wire                 any_pending = |bank_pending;

  // lowest pending allocation of the bank being served
  reg     [       4:0] pick_alloc;
  integer              pick_index;

  always @* begin
    pick_alloc = 5'd0;
    for (pick_index = NALLOC - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (bank_pending[pick_index]) begin
        pick_alloc = pick_index[4:0];
      end
    end
  end

  // EMITTED ALLOCATION FIELDS
  wire [CM_BANK_W-1:0] emit_tab = emit_bank_q ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];
  // Only some fields of the record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_AR_W-1:0] emit_rec = emit_tab[CM_SR_W+emit_alloc_q*CM_AR_W+:CM_AR_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CM_PRB_W-1:0] emit_nprb = emit_rec[CM_AR_NPRB_LO+:CM_PRB_W];
  wire [CM_SYMBOLS-1:0] emit_bitmap = emit_rec[CM_AR_BITMAP_LO+:CM_SYMBOLS];
  wire [CM_MOD_W-1:0] emit_mod = emit_rec[CM_AR_MOD_LO+:CM_MOD_W];
  wire [7:0] emit_slot = emit_tab[CM_SR_SLOTNUM_LO+:8];

  // items of 8 REs in a chunk of 12 N REs, rounded up
  wire [ITEM_W-1:0] chunk_items = ({3'd0, emit_nprb} * 12'd3 + 12'd1) >> 1;

  wire emit_abort = ctl_abort[emit_bank_q];
  wire sym_in_map = emit_bitmap[emit_sym_q];
  wire last_sym = (emit_sym_q == CM_SYMBOLS[3:0] - 4'd1);
  wire out_fire = tpd_x_valid && tpd_x_ready;

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q[0] <= {NALLOC{1'b0}};
      pending_q[1] <= {NALLOC{1'b0}};
      state_q <= ST_IDLE;
      emit_bank_q <= 1'b0;
      emit_alloc_q <= 5'd0;
      emit_sym_q <= 4'd0;
      emit_j_q <= 4'd0;
      items_left_q <= {ITEM_W{1'b0}};
    end else if (ctl_clear) begin
      pending_q[0] <= {NALLOC{1'b0}};
      pending_q[1] <= {NALLOC{1'b0}};
      state_q <= ST_IDLE;
      emit_bank_q <= 1'b0;
      emit_alloc_q <= 5'd0;
      emit_sym_q <= 4'd0;
      emit_j_q <= 4'd0;
      items_left_q <= {ITEM_W{1'b0}};
    end else begin
      // pending set on the last PRB's head, cleared by abort
      if (in_head && !ctl_abort[in_bank]) begin
        pending_q[in_bank] <= pending_q[in_bank] | done_hit;
      end
      if (ctl_abort[0]) begin
        pending_q[0] <= {NALLOC{1'b0}};
      end
      if (ctl_abort[1]) begin
        pending_q[1] <= {NALLOC{1'b0}};
      end

      case (state_q)
        ST_IDLE: begin
          if (any_pending && !emit_abort) begin
            state_q <= ST_SYMBOL;
            emit_alloc_q <= pick_alloc;
            emit_sym_q <= 4'd0;
            emit_j_q <= 4'd0;
            pending_q[emit_bank_q][pick_alloc] <= 1'b0;
          end else if (|other_pending) begin
            emit_bank_q <= !emit_bank_q;
          end
        end

        // walk the bitmap one symbol a cycle
        ST_SYMBOL: begin
          if (emit_abort) begin
            state_q <= ST_IDLE;
          end else if (sym_in_map) begin
            state_q <= ST_HEAD;
            items_left_q <= chunk_items;
          end else if (last_sym) begin
            state_q <= ST_IDLE;
          end else begin
            emit_sym_q <= emit_sym_q + 4'd1;
          end
        end

        ST_HEAD: begin
          if (out_fire) begin
            state_q <= ST_DATA;
          end
        end

        // a chunk once started is finished so the stream stays framed
        ST_DATA: begin
          if (out_fire) begin
            items_left_q <= items_left_q - {{(ITEM_W - 1) {1'b0}}, 1'b1};
            if (items_left_q == {{(ITEM_W - 1) {1'b0}}, 1'b1}) begin
              emit_j_q <= emit_j_q + 4'd1;
              if (last_sym || emit_abort) begin
                state_q <= ST_IDLE;
              end else begin
                state_q <= ST_SYMBOL;
                emit_sym_q <= emit_sym_q + 4'd1;
              end
            end
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // CHUNK HEAD
  reg [CM_CHK_W-1:0] chunk_head;

  always @* begin
    chunk_head = {CM_CHK_W{1'b0}};
    chunk_head[CM_CHK_BANK] = emit_bank_q;
    chunk_head[CM_CHK_ALLOC_LO+:5] = emit_alloc_q;
    chunk_head[CM_CHK_J_LO+:4] = emit_j_q;
    chunk_head[CM_CHK_SYM_LO+:4] = emit_sym_q;
    chunk_head[CM_CHK_MOD_LO+:3] = emit_mod;
    chunk_head[CM_CHK_FLAGS_LO+CM_FL_ERASED] = 1'b1;
    chunk_head[CM_CHK_NPRB_LO+:9] = emit_nprb;
    chunk_head[CM_CHK_SLOT_LO+:8] = emit_slot;
  end

  assign tpd_x_valid = (state_q == ST_HEAD) || (state_q == ST_DATA);
  assign tpd_x_kind  = (state_q == ST_HEAD) ? CM_KIND_HEAD : CM_KIND_DATA;
  assign tpd_x_chk   = chunk_head;
  assign tpd_x_data  = {(CM_TP_LANES * 32) {1'b0}};

  // BANK OWNERSHIP
  wire emitting = (state_q != ST_IDLE);

  assign tpd_bank_busy[0] = (|pending_q[0]) || (emitting && !emit_bank_q);
  assign tpd_bank_busy[1] = (|pending_q[1]) || (emitting && emit_bank_q);

  // Unused inputs of the zero-output form
  wire unused_inputs = ^{comb_t_sym, comb_t_lvalid, comb_t_data, comb_t_mu, comb_t_var, comb_t_flags};

endmodule
