// Allocation validation, one record at a time against every admitted record at once.
module cm_ctl_valid #(
    parameter integer LAYERS = 16,
    parameter integer PRBS   = 273,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_n,
    clear,
    start,
    fill_bank,
    header_bad,
    alloc_count,
    tab,
    rec_we,
    rec_index,
    rec_data,
    done,
    any_zfill,
    any_malformed
);

  // Most names of the shared constant files are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire start;
  input wire fill_bank;
  input wire header_bad;  // zero-fill every well-formed allocation
  input wire [4:0] alloc_count;
  input wire [2*CM_BANK_W-1:0] tab;

  output wire rec_we;
  output wire [4:0] rec_index;
  output wire [CM_AR_W-1:0] rec_data;
  output wire done;
  output wire any_zfill;
  output wire any_malformed;

  // STEPS
  localparam [2:0] V_IDLE = 3'd0;
  localparam [2:0] V_LOAD = 3'd1;
  localparam [2:0] V_DECODE = 3'd2;
  localparam [2:0] V_PRODUCT = 3'd3;
  localparam [2:0] V_COUNT = 3'd4;
  localparam [2:0] V_DECIDE = 3'd5;
  localparam [2:0] V_WRITE = 3'd6;

  localparam [4:0] LAST_INDEX = ALLOCS[4:0] - 5'd1;
  localparam integer SLOT_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1;

  reg [2:0] state_q;
  reg [4:0] index_q;
  wire [SLOT_W-1:0] slot = index_q[SLOT_W-1:0];

  // RAW RECORD OF THE FILL BANK
  wire [CM_BANK_W-1:0] fill_tab = fill_bank ? tab[CM_BANK_W+:CM_BANK_W] : tab[0+:CM_BANK_W];
  reg [CM_AR_W-1:0] raw;
  integer record;

  always @(*) begin
    raw = {CM_AR_W{1'b0}};
    for (record = 0; record < ALLOCS; record = record + 1) begin
      if (index_q == record[4:0]) begin
        raw = fill_tab[CM_SR_W+record*CM_AR_W+:CM_AR_W];
      end
    end
  end

  reg used_q;
  reg [8:0] prb0_q;
  reg [8:0] nprb_q;
  reg [15:0] layers_q;
  reg [2:0] nlay_q;
  reg [2:0] mod_q;
  reg tp_q;
  reg [13:0] bitmap_q;
  reg [39:0] llr_base_q;
  reg [39:0] report_q;

  // DECODED FIELDS
  reg [3:0] qm_q;
  reg [3:0] nsym_q;
  reg [8:0] last_prb_q;
  reg bad_prb_q;
  reg bad_layers_q;
  reg bad_mod_q;
  reg bad_bitmap_q;
  reg bad_align_q;
  reg [15:0] layer_mask_q;
  reg repeat_q;
  reg tp_size_ok_q;
  reg [6:0] nu_qm_q;

  // PRODUCTS AND CONFLICTS
  reg [10:0] chunk_q;  // 12 nu Qm
  reg [14:0] tp_chunk_q;  // 12 N Qm
  reg [12:0] prb_symbols_q;  // N S
  reg [ALLOCS-1:0] conflict_vec_q;
  reg capacity_ok_q;
  reg [23:0] count_q;
  reg conflict_q;

  // DECISION
  reg [CM_AR_W-1:0] rec_q;
  reg admit_q;

  // ADMITTED SET
  reg [ALLOCS-1:0] adm_valid_q;
  reg [15:0] adm_mask_q[0:ALLOCS-1];
  reg [8:0] adm_first_q[0:ALLOCS-1];
  reg [8:0] adm_last_q[0:ALLOCS-1];
  reg [9:0] tp_used_q;  // PRBs of admitted transform-precoded allocations
  reg any_zfill_q;
  reg any_malformed_q;

  // DECODE
  reg [3:0] qm_next;
  reg [3:0] nsym_next;
  reg [15:0] mask_next;
  reg index_bad_next;
  reg repeat_next;
  integer bit_index;
  integer first_pos;
  integer second_pos;

  wire [9:0] end_prb = {1'b0, prb0_q} + {1'b0, nprb_q};

  always @(*) begin
    case (mod_q)
      CM_MOD_PI2BPSK: qm_next = 4'd1;
      CM_MOD_QPSK: qm_next = 4'd2;
      CM_MOD_QAM16: qm_next = 4'd4;
      CM_MOD_QAM64: qm_next = 4'd6;
      CM_MOD_QAM256: qm_next = 4'd8;
      default: qm_next = 4'd0;
    endcase
    nsym_next = 4'd0;
    for (bit_index = 0; bit_index < 14; bit_index = bit_index + 1) begin
      nsym_next = nsym_next + {3'd0, bitmap_q[bit_index]};
    end
    mask_next = 16'd0;
    index_bad_next = 1'b0;
    for (first_pos = 0; first_pos < CM_MAX_ALLOC_LAYERS; first_pos = first_pos + 1) begin
      if (first_pos < nlay_q) begin
        mask_next[layers_q[4*first_pos+:4]] = 1'b1;
        if ({1'b0, layers_q[4*first_pos+:4]} >= LAYERS[4:0]) begin
          index_bad_next = 1'b1;
        end
      end
    end
    repeat_next = 1'b0;
    for (first_pos = 0; first_pos < CM_MAX_ALLOC_LAYERS; first_pos = first_pos + 1) begin
      for (
          second_pos = first_pos + 1; second_pos < CM_MAX_ALLOC_LAYERS; second_pos = second_pos + 1
      ) begin
        if ((second_pos < nlay_q) && (layers_q[4*first_pos+:4] == layers_q[4*second_pos+:4])) begin
          repeat_next = 1'b1;
        end
      end
    end
  end

  // CONFLICTS AGAINST THE ADMITTED SET
  reg [ALLOCS-1:0] conflict_next;
  integer other;

  always @(*) begin
    for (other = 0; other < ALLOCS; other = other + 1) begin
      conflict_next[other] = adm_valid_q[other] && (adm_first_q[other] <= last_prb_q) &&
          (prb0_q <= adm_last_q[other]) && |(adm_mask_q[other] & layer_mask_q);
    end
  end

  // DECISION
  wire [40:0] llr_end = {1'b0, llr_base_q} + {17'd0, count_q};
  wire        bad_addr = bad_align_q || (llr_end[40] && (llr_end[39:0] != 40'd0));
  wire        malformed = bad_prb_q || bad_layers_q || bad_mod_q || bad_bitmap_q || bad_addr;
  wire        bpsk_layers = (mod_q == CM_MOD_PI2BPSK) && (nlay_q > 3'd1);
  wire        tp_layers = tp_q && (nlay_q > 3'd1);
  wire        tp_size = tp_q && !tp_size_ok_q;
  wire        tp_capacity = tp_q && !capacity_ok_q;

  reg  [ 7:0] reason;
  reg         admit;
  reg         zfill;

  always @(*) begin
    admit = 1'b0;
    zfill = 1'b0;
    if (bad_prb_q) begin
      reason = CM_RS_BAD_PRB;
    end else if (bad_layers_q) begin
      reason = CM_RS_BAD_LAYERS;
    end else if (bad_mod_q) begin
      reason = CM_RS_BAD_MOD;
    end else if (bad_bitmap_q) begin
      reason = CM_RS_BAD_BITMAP;
    end else if (bad_addr) begin
      reason = CM_RS_BAD_ADDR;
    end else if (header_bad) begin
      reason = CM_RS_SLOT_HEADER;
      zfill  = 1'b1;
    end else if (conflict_q) begin
      reason = CM_RS_LAYER_CONFLICT;
      zfill  = 1'b1;
    end else if (repeat_q) begin
      reason = CM_RS_LAYER_REPEAT;
      zfill  = 1'b1;
    end else if (bpsk_layers) begin
      reason = CM_RS_BPSK_LAYERS;
      zfill  = 1'b1;
    end else if (tp_layers) begin
      reason = CM_RS_TP_LAYERS;
      zfill  = 1'b1;
    end else if (tp_size) begin
      reason = CM_RS_TP_SIZE;
      zfill  = 1'b1;
    end else if (tp_capacity) begin
      reason = CM_RS_TP_CAPACITY;
      zfill  = 1'b1;
    end else begin
      reason = CM_RS_OK;
      admit  = 1'b1;
    end
  end

  wire [11:0] store_offset = {tp_used_q[8:0], 3'd0} + {1'b0, tp_used_q[8:0], 2'd0};
  wire [14:0] chunk_bytes = tp_q ? tp_chunk_q : {4'd0, chunk_q};

  reg [CM_AR_W-1:0] rec_next;

  always @(*) begin
    rec_next = {CM_AR_W{1'b0}};
    if (used_q) begin
      rec_next[CM_AR_ACTIVE] = admit;
      rec_next[CM_AR_ZFILL] = zfill;
      rec_next[CM_AR_PRB0_LO+:9] = prb0_q;
      rec_next[CM_AR_NPRB_LO+:9] = nprb_q;
      rec_next[CM_AR_LAYERS_LO+:16] = layers_q;
      rec_next[CM_AR_NLAY_LO+:3] = nlay_q;
      rec_next[CM_AR_MOD_LO+:3] = mod_q;
      rec_next[CM_AR_TP] = tp_q;
      rec_next[CM_AR_BITMAP_LO+:14] = bitmap_q;
      rec_next[CM_AR_NSYM_LO+:4] = nsym_q;
      rec_next[CM_AR_QM_LO+:4] = qm_q;
      rec_next[CM_AR_CHUNK_LO+:15] = chunk_bytes;
      rec_next[CM_AR_LLRBASE_LO+:40] = llr_base_q;
      rec_next[CM_AR_REPORT_LO+:40] = report_q;
      rec_next[CM_AR_STOREOFF_LO+:12] = (admit && tp_q) ? store_offset : 12'd0;
      rec_next[CM_AR_REASON_LO+:8] = reason;
      rec_next[CM_AR_COUNT_LO+:32] = malformed ? 32'd0 : {8'd0, count_q};
    end
  end

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= V_IDLE;
      index_q <= 5'd0;
    end else if (clear) begin
      state_q <= V_IDLE;
      index_q <= 5'd0;
    end else begin
      case (state_q)
        V_IDLE: begin
          if (start) begin
            state_q <= V_LOAD;
            index_q <= 5'd0;
          end
        end
        V_LOAD:    state_q <= V_DECODE;
        V_DECODE:  state_q <= V_PRODUCT;
        V_PRODUCT: state_q <= V_COUNT;
        V_COUNT:   state_q <= V_DECIDE;
        V_DECIDE:  state_q <= V_WRITE;
        V_WRITE: begin
          if (index_q == LAST_INDEX) begin
            state_q <= V_IDLE;
          end else begin
            state_q <= V_LOAD;
            index_q <= index_q + 5'd1;
          end
        end
        default: state_q <= V_IDLE;
      endcase
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (state_q == V_LOAD) begin
      used_q     <= (index_q < alloc_count);
      prb0_q     <= raw[CM_AR_PRB0_LO+:9];
      nprb_q     <= raw[CM_AR_NPRB_LO+:9];
      layers_q   <= raw[CM_AR_LAYERS_LO+:16];
      nlay_q     <= raw[CM_AR_NLAY_LO+:3];
      mod_q      <= raw[CM_AR_MOD_LO+:3];
      tp_q       <= raw[CM_AR_TP];
      bitmap_q   <= raw[CM_AR_BITMAP_LO+:14];
      llr_base_q <= raw[CM_AR_LLRBASE_LO+:40];
      report_q   <= raw[CM_AR_REPORT_LO+:40];
    end
    if (state_q == V_DECODE) begin
      qm_q         <= qm_next;
      nsym_q       <= nsym_next;
      last_prb_q   <= end_prb[8:0] - 9'd1;
      bad_prb_q    <= (nprb_q == 9'd0) || (end_prb > PRBS[9:0]);
      bad_layers_q <= (nlay_q == 3'd0) || (nlay_q > 3'd4) || index_bad_next;
      bad_mod_q    <= (mod_q > CM_MOD_QAM256);
      bad_bitmap_q <= (bitmap_q == 14'd0) || (bitmap_q == 14'h3FFF);
      bad_align_q  <= (llr_base_q[5:0] != 6'd0) || (report_q[5:0] != 6'd0);
      layer_mask_q <= mask_next;
      repeat_q     <= repeat_next;
      tp_size_ok_q <= CM_CTL_TP_SIZES[nprb_q];
      nu_qm_q      <= nlay_q * qm_next;
    end
    if (state_q == V_PRODUCT) begin
      chunk_q        <= 11'd12 * nu_qm_q;
      tp_chunk_q     <= 15'd12 * (nprb_q * qm_q);
      prb_symbols_q  <= nprb_q * nsym_q;
      conflict_vec_q <= conflict_next;
      capacity_ok_q  <= (tp_used_q + {1'b0, nprb_q}) <= CM_CTL_TP_STORE_PRBS[9:0];
    end
    if (state_q == V_COUNT) begin
      count_q    <= chunk_q * prb_symbols_q;
      conflict_q <= |conflict_vec_q;
    end
    if (state_q == V_DECIDE) begin
      rec_q   <= rec_next;
      admit_q <= used_q && admit;
    end
  end

  // ADMITTED SET AND SUMMARY
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_valid_q     <= {ALLOCS{1'b0}};
      tp_used_q       <= 10'd0;
      any_zfill_q     <= 1'b0;
      any_malformed_q <= 1'b0;
      for (entry = 0; entry < ALLOCS; entry = entry + 1) begin
        adm_mask_q[entry]  <= 16'd0;
        adm_first_q[entry] <= 9'd0;
        adm_last_q[entry]  <= 9'd0;
      end
    end else if (clear || (state_q == V_IDLE && start)) begin
      adm_valid_q     <= {ALLOCS{1'b0}};
      tp_used_q       <= 10'd0;
      any_zfill_q     <= 1'b0;
      any_malformed_q <= 1'b0;
    end else if (state_q == V_WRITE) begin
      if (admit_q) begin
        adm_valid_q[slot] <= 1'b1;
        adm_mask_q[slot]  <= layer_mask_q;
        adm_first_q[slot] <= prb0_q;
        adm_last_q[slot]  <= last_prb_q;
        if (tp_q) begin
          tp_used_q <= tp_used_q + {1'b0, nprb_q};
        end
      end
      if (rec_q[CM_AR_ZFILL]) begin
        any_zfill_q <= 1'b1;
      end
      if (used_q && !rec_q[CM_AR_ZFILL] && !rec_q[CM_AR_ACTIVE]) begin
        any_malformed_q <= 1'b1;
      end
    end
  end

  assign rec_we = (state_q == V_WRITE);
  assign rec_index = index_q;
  assign rec_data = rec_q;
  assign done = (state_q == V_WRITE) && (index_q == LAST_INDEX);
  assign any_zfill = any_zfill_q;
  assign any_malformed = any_malformed_q;

endmodule
