// Deprecoder input: takes the combiner's transform-precoded estimates and sums the scalars.
module cm_tpd_in #(
    parameter integer LAYERS = 16,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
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
    engine_held,
    store_busy,
    re_valid,
    re_ready,
    re_tab,
    re_lane,
    re_addr,
    re_nprb,
    re_off,
    re_data,
    done_valid,
    done_alloc,
    owner_bank,
    engine_busy,
    tpd_bank_busy,
    sum_mu,
    sum_sq,
    sym_burst,
    sym_erased
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NALLOC = ALLOCS;
  localparam integer NJ = CM_TPD_LANES;
  localparam integer AW = CM_TPD_ADDR_W;
  localparam integer ZW = CM_TPD_Z_W;
  localparam integer LIDX_W = (LAYERS > 1) ? $clog2(LAYERS) : 1;
  localparam integer COUNT_W = 8;  // items left in a PRB, at most 13 x 14
  localparam integer REC_SLOTS = 32;  // reach of a 5-bit allocation index
  localparam integer REC_SPARE = REC_SLOTS - CM_MAX_ALLOCS;
  localparam integer ACC_W = $clog2(2 * NALLOC);
  localparam integer ACC_SPAN = 1 << ACC_W;
  localparam integer ACC_SPARE = ACC_SPAN - 2 * NALLOC;
  localparam [31:0] ACC_COUNT32 = 2 * NALLOC;
  localparam [5:0] ACC_COUNT = ACC_COUNT32[5:0];
  localparam integer FLAG_SPAN = 512;  // reach of the 9-bit flag index

  input wire clk;
  input wire rst_in_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire comb_t_valid;
  output wire comb_t_ready;
  input wire [1:0] comb_t_kind;
  input wire [CM_HDR_W-1:0] comb_t_hdr;
  input wire [CM_SYM_W-1:0] comb_t_sym;
  input wire [LAYERS-1:0] comb_t_lvalid;
  input wire [LAYERS*32-1:0] comb_t_data;
  input wire [LAYERS*CM_MU_W-1:0] comb_t_mu;
  input wire [LAYERS*CM_VAR_W-1:0] comb_t_var;
  input wire [7:0] comb_t_flags;
  input wire engine_held;
  input wire [1:0] store_busy;
  output reg re_valid;
  input wire re_ready;
  output reg re_tab;
  output reg [CM_TPD_J_W-1:0] re_lane;
  output reg [AW-1:0] re_addr;
  output reg [CM_PRB_W-1:0] re_nprb;
  output reg [AW-1:0] re_off;
  output reg [2*ZW-1:0] re_data;
  output reg done_valid;
  output reg [CM_ALLOC_IDX_W-1:0] done_alloc;
  output reg owner_bank;
  input wire [1:0] engine_busy;
  output wire [1:0] tpd_bank_busy;
  output wire [NALLOC*2*CM_TPD_SM_W-1:0] sum_mu;
  output wire [NALLOC*2*CM_TPD_SQ_W-1:0] sum_sq;
  output wire [NALLOC*NJ-1:0] sym_burst;
  output wire [NALLOC*NJ-1:0] sym_erased;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  // LIVENESS
  // Ready stays low in reset and in the clear cycle.
  reg alive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // CURRENT PRB
  reg cur_bank_q;
  reg [CM_PRB_W-1:0] cur_prb_q;
  reg [5*CM_MAX_LAYERS-1:0] cur_owner_q;
  reg [COUNT_W-1:0] left_q;

  // Only some fields of the slot record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_BANK_W-1:0] cur_tab = cur_bank_q ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire cur_abort = ctl_abort[cur_bank_q];

  // items of a new PRB: 13 for every union symbol on which a transform-precoded allocation has data
  wire head_bank = comb_t_hdr[CM_HDR_BANK];
  wire [CM_BANK_W-1:0] head_tab = head_bank ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];
  wire [NALLOC-1:0] head_amap = comb_t_hdr[CM_HDR_AMAP_LO+:NALLOC];
  reg [CM_SYMBOLS-1:0] head_syms;
  reg [3:0] head_nsym;
  integer ai;

  always @* begin
    head_syms = {CM_SYMBOLS{1'b0}};
    for (ai = 0; ai < NALLOC; ai = ai + 1) begin
      if (head_amap[ai] && head_tab[CM_SR_W+ai*CM_AR_W+CM_AR_TP]) begin
        head_syms = head_syms | head_tab[CM_SR_W+ai*CM_AR_W+CM_AR_BITMAP_LO+:CM_SYMBOLS];
      end
    end
    head_syms = head_syms & comb_t_hdr[CM_HDR_SYM_LO+:CM_SYMBOLS];
    head_nsym = 4'd0;
    for (ai = 0; ai < CM_SYMBOLS; ai = ai + 1) begin
      head_nsym = head_nsym + {3'd0, head_syms[ai]};
    end
  end

  // HELD ITEM
  reg it_valid_q;
  reg it_side_q;
  reg [CM_SYM_W-1:0] it_sym_q;
  reg [LAYERS-1:0] it_mask_q;
  reg [LAYERS*32-1:0] it_data_q;
  reg [LAYERS*CM_MU_W-1:0] it_mu_q;
  reg [LAYERS*CM_VAR_W-1:0] it_var_q;
  reg [7:0] it_flags_q;
  reg [3:0] sc_q;  // subcarrier of the next data item
  reg [3:0] it_sc_q;
  reg side_busy;

  wire open_any;
  wire store_held = engine_held || open_any || done_valid;
  wire conflict = store_held && (owner_bank != cur_bank_q) && !cur_abort;

  wire is_head = (comb_t_kind == CM_KIND_HEAD);
  assign comb_t_ready = alive_q && !ctl_clear && !it_valid_q && (is_head ? !side_busy : !conflict);
  wire accept = comb_t_valid && comb_t_ready;

  // LAYER STEP
  reg [LIDX_W-1:0] pick;
  integer li;

  always @* begin
    pick = {LIDX_W{1'b0}};
    for (li = LAYERS - 1; li >= 0; li = li - 1) begin
      if (it_mask_q[li]) begin
        pick = li[LIDX_W-1:0];
      end
    end
  end

  wire [4:0] pick_alloc = cur_owner_q[5*pick+:5];

  // Allocation indexes past the last record never occur. They read copies of the records
  // 8 places below, which the record mux selects with no logic of its own.
  wire [REC_SLOTS*CM_AR_W-1:0] cur_recs = {
    cur_tab[CM_BANK_W-REC_SPARE*CM_AR_W+:REC_SPARE*CM_AR_W], cur_tab[CM_SR_W+:CM_MAX_ALLOCS*CM_AR_W]
  };
  // Only some fields of the record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_AR_W-1:0] rec = cur_recs[pick_alloc*CM_AR_W+:CM_AR_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CM_PRB_W-1:0] rec_prb0 = rec[CM_AR_PRB0_LO+:CM_PRB_W];
  wire [CM_PRB_W-1:0] rec_nprb = rec[CM_AR_NPRB_LO+:CM_PRB_W];
  wire [CM_SYMBOLS-1:0] rec_bitmap = rec[CM_AR_BITMAP_LO+:CM_SYMBOLS];
  wire [3:0] rec_nsym = rec[CM_AR_NSYM_LO+:4];
  wire [AW-1:0] rec_off = rec[CM_AR_STOREOFF_LO+:AW];
  wire [CM_PRB_W-1:0] rel_prb = cur_prb_q - rec_prb0;

  // data-symbol index of the item's symbol within the allocation
  wire [CM_SYMBOLS-1:0] below = rec_bitmap & ((14'd1 << it_sym_q) - 14'd1);
  reg [3:0] sym_j;

  always @* begin
    sym_j = 4'd0;
    for (li = 0; li < CM_SYMBOLS; li = li + 1) begin
      sym_j = sym_j + {3'd0, below[li]};
    end
  end

  // update of the item's symbol and the allocation's first symbol of that update
  wire [ 1:0] slot_nupd = cur_tab[CM_SR_NUPD_LO+:2];
  wire [ 4:0] usym_sum = {1'b0, cur_tab[CM_SR_USYM0_LO+:4]} + {1'b0, cur_tab[CM_SR_USYM1_LO+:4]};
  // The map spans every value of the 4-bit symbol, past the 14 symbols of a slot
  reg  [15:0] upd1_map;

  always @* begin
    for (li = 0; li < 16; li = li + 1) begin
      upd1_map[li] = (slot_nupd == 2'd2) && ({li[3:0], 1'b0} > usym_sum);
    end
  end

  wire it_upd = upd1_map[it_sym_q];
  wire [CM_SYMBOLS-1:0] slot_upd1 = upd1_map[CM_SYMBOLS-1:0];
  wire [CM_SYMBOLS-1:0] same_upd = rec_bitmap & (it_upd ? slot_upd1 : ~slot_upd1);
  wire first_of_upd = ~|(same_upd & ((14'd1 << it_sym_q) - 14'd1));

  wire [AW-1:0] rel_re = {rel_prb, 3'b000} + {1'b0, rel_prb, 2'b00} + {8'd0, it_sc_q};

  wire step_data = it_valid_q && !it_side_q && !cur_abort && (|it_mask_q) &&
      (!re_valid || re_ready);
  wire step_side = it_valid_q && it_side_q && !cur_abort && (|it_mask_q) && !re_valid;
  wire last_step = ~|(it_mask_q & ~({{(LAYERS - 1) {1'b0}}, 1'b1} << pick));

  wire [31:0] pick_data = it_data_q[32*pick+:32];

  // ITEM AND WRITE REQUEST
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_bank_q  <= 1'b0;
      cur_prb_q   <= {CM_PRB_W{1'b0}};
      cur_owner_q <= {(5 * CM_MAX_LAYERS) {1'b0}};
      left_q      <= {COUNT_W{1'b0}};
      it_valid_q  <= 1'b0;
      it_side_q   <= 1'b0;
      it_sym_q    <= {CM_SYM_W{1'b0}};
      it_mask_q   <= {LAYERS{1'b0}};
      it_flags_q  <= 8'd0;
      it_sc_q     <= 4'd0;
      sc_q        <= 4'd0;
      re_valid    <= 1'b0;
    end else if (ctl_clear) begin
      cur_bank_q <= 1'b0;
      left_q     <= {COUNT_W{1'b0}};
      it_valid_q <= 1'b0;
      it_mask_q  <= {LAYERS{1'b0}};
      sc_q       <= 4'd0;
      re_valid   <= 1'b0;
    end else begin
      if (re_ready) begin
        re_valid <= 1'b0;
      end

      if (accept && is_head) begin
        cur_bank_q  <= head_bank;
        cur_prb_q   <= comb_t_hdr[CM_HDR_PRB_LO+:CM_PRB_W];
        cur_owner_q <= comb_t_hdr[CM_HDR_OWNER_LO+:5*CM_MAX_LAYERS];
        left_q      <= {1'b0, head_nsym, 3'b000} + {2'b00, head_nsym, 2'b00} + {4'd0, head_nsym};
        sc_q        <= 4'd0;
      end else if (accept) begin
        it_valid_q <= 1'b1;
        it_side_q  <= (comb_t_kind != CM_KIND_DATA);
        it_sym_q   <= comb_t_sym;
        it_mask_q  <= comb_t_lvalid;
        it_flags_q <= comb_t_flags;
        left_q     <= left_q - {{(COUNT_W - 1) {1'b0}}, 1'b1};
        it_sc_q    <= sc_q;
        sc_q       <= (comb_t_kind == CM_KIND_DATA) ? sc_q + 4'd1 : 4'd0;
      end

      // an item of an aborted bank or without layers leaves at once
      if (it_valid_q && (cur_abort || !(|it_mask_q))) begin
        it_valid_q <= 1'b0;
        it_mask_q  <= {LAYERS{1'b0}};
      end else if (step_data || step_side) begin
        it_mask_q[pick] <= 1'b0;
        if (last_step) begin
          it_valid_q <= 1'b0;
        end
      end

      if (step_data) begin
        re_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept && !is_head) begin
      it_data_q <= comb_t_data;
      it_mu_q   <= comb_t_mu;
      it_var_q  <= comb_t_var;
    end
    if (step_data) begin
      re_tab <= cur_bank_q;
      re_lane <= sym_j;
      re_addr <= rel_re;
      re_nprb <= rec_nprb;
      re_off <= rec_off;
      re_data <= {
        {(ZW - 16) {pick_data[31]}}, pick_data[31:16], {(ZW - 16) {pick_data[15]}}, pick_data[15:0]
      };
    end
  end

  // SIDE PIPELINE
  // Stage 1 registers the layer's scalars, stage 2 squares mu, stage 3 accumulates.
  reg s1_valid;
  reg [4:0] s1_alloc;
  reg s1_upd;
  reg [3:0] s1_j;
  reg s1_first;
  reg s1_init;
  reg s1_last;
  reg [CM_MU_W-1:0] s1_mu;
  reg [CM_VAR_W-1:0] s1_var;
  reg s1_burst;
  reg s1_erased;
  reg s2_valid;
  reg [4:0] s2_alloc;
  reg s2_upd;
  reg [3:0] s2_j;
  reg s2_first;
  reg s2_init;
  reg s2_last;
  reg [CM_MU_W-1:0] s2_mu;
  reg [CM_VAR_W-1:0] s2_var;
  reg [2*CM_MU_W-1:0] s2_mu2;
  reg s2_burst;
  reg s2_erased;

  always @* begin
    side_busy = s1_valid || s2_valid || (it_valid_q && it_side_q);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else if (ctl_clear) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= step_side;
      s2_valid <= s1_valid && !ctl_abort[owner_bank];
    end
  end

  always @(posedge clk) begin
    if (step_side) begin
      s1_alloc <= pick_alloc;
      s1_upd <= it_upd;
      s1_j <= sym_j;
      s1_first <= first_of_upd;
      s1_init <= (cur_prb_q == rec_prb0);
      s1_last   <= ({1'b0, cur_prb_q} == {1'b0, rec_prb0} + {1'b0, rec_nprb} - 10'd1) &&
          (sym_j == rec_nsym - 4'd1);
      s1_mu <= it_mu_q[CM_MU_W*pick+:CM_MU_W];
      s1_var <= it_var_q[CM_VAR_W*pick+:CM_VAR_W];
      s1_burst <= it_flags_q[CM_FL_POWER_BURST];
      s1_erased <= it_flags_q[CM_FL_ERASED];
    end
    s2_alloc  <= s1_alloc;
    s2_upd    <= s1_upd;
    s2_j      <= s1_j;
    s2_first  <= s1_first;
    s2_init   <= s1_init;
    s2_last   <= s1_last;
    s2_mu     <= s1_mu;
    s2_var    <= s1_var;
    s2_mu2    <= s1_mu * s1_mu;
    s2_burst  <= s1_burst;
    s2_erased <= s1_erased;
  end

  // ACCUMULATORS
  reg [CM_TPD_SM_W-1:0] acc_mu_q[0:2*NALLOC-1];
  reg [CM_TPD_SQ_W-1:0] acc_sq_q[0:2*NALLOC-1];
  reg [NALLOC*NJ-1:0] burst_q;
  reg [NALLOC*NJ-1:0] erased_q;
  reg [NALLOC-1:0] open_q;

  wire [5:0] acc_index = {s2_alloc, s2_upd};
  wire [ACC_W-1:0] acc_slot = acc_index[ACC_W-1:0];
  wire acc_write = s2_valid && s2_first && (acc_index < ACC_COUNT);
  wire [8:0] flag_index = {1'b0, s2_alloc, 3'b000} + {2'b00, s2_alloc, 2'b00} + {4'd0, s2_alloc} +
      {5'd0, s2_j};

  // SUM AND FLAG READS
  // The sums are read across the whole slot index, with copies of the top sums past the
  // end, and the flags across the whole flag index, with zero past the end. Neither end
  // is passed by a real allocation.
  wire [ACC_SPAN*CM_TPD_SM_W-1:0] mu_words;
  wire [ACC_SPAN*CM_TPD_SQ_W-1:0] sq_words;
  wire [FLAG_SPAN-1:0] burst_span = {{(FLAG_SPAN - NALLOC * NJ) {1'b0}}, burst_q};
  wire [FLAG_SPAN-1:0] erased_span = {{(FLAG_SPAN - NALLOC * NJ) {1'b0}}, erased_q};

  assign mu_words[2*NALLOC*CM_TPD_SM_W-1:0] = sum_mu;
  assign sq_words[2*NALLOC*CM_TPD_SQ_W-1:0] = sum_sq;

  generate
    if (ACC_SPARE > 0) begin : g_acc_spare
      assign mu_words[ACC_SPAN*CM_TPD_SM_W-1:2*NALLOC*CM_TPD_SM_W] =
          sum_mu[(2*NALLOC-ACC_SPARE)*CM_TPD_SM_W+:ACC_SPARE*CM_TPD_SM_W];
      assign sq_words[ACC_SPAN*CM_TPD_SQ_W-1:2*NALLOC*CM_TPD_SQ_W] =
          sum_sq[(2*NALLOC-ACC_SPARE)*CM_TPD_SQ_W+:ACC_SPARE*CM_TPD_SQ_W];
    end
  endgenerate

  wire [CM_TPD_SM_W-1:0] acc_mu_old = mu_words[acc_slot*CM_TPD_SM_W+:CM_TPD_SM_W];
  wire [CM_TPD_SQ_W-1:0] acc_sq_old = sq_words[acc_slot*CM_TPD_SQ_W+:CM_TPD_SQ_W];
  wire flag_burst_old = burst_span[flag_index];
  wire flag_erased_old = erased_span[flag_index];

  always @(posedge clk) begin
    if (acc_write) begin
      acc_mu_q[acc_slot] <= (s2_init ? {CM_TPD_SM_W{1'b0}} : acc_mu_old) +
          {{(CM_TPD_SM_W - CM_MU_W) {1'b0}}, s2_mu};
      acc_sq_q[acc_slot] <= (s2_init ? {CM_TPD_SQ_W{1'b0}} : acc_sq_old) +
          {{(CM_TPD_SQ_W - 32) {1'b0}}, s2_var, 8'd0} + {{(CM_TPD_SQ_W - 32) {1'b0}}, s2_mu2};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q    <= {(NALLOC * NJ) {1'b0}};
      erased_q   <= {(NALLOC * NJ) {1'b0}};
      open_q     <= {NALLOC{1'b0}};
      owner_bank <= 1'b0;
      done_valid <= 1'b0;
      done_alloc <= 5'd0;
    end else if (ctl_clear) begin
      open_q     <= {NALLOC{1'b0}};
      owner_bank <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      if (step_data && !store_held) begin
        owner_bank <= cur_bank_q;
      end
      if (step_data) begin
        open_q[pick_alloc] <= 1'b1;
      end
      if (s2_valid) begin
        burst_q[flag_index]  <= s2_burst || (!s2_init && flag_burst_old);
        erased_q[flag_index] <= s2_erased && (s2_init || flag_erased_old);
        if (s2_last) begin
          open_q[s2_alloc] <= 1'b0;
          done_valid <= 1'b1;
          done_alloc <= s2_alloc;
        end
      end
      if (ctl_abort[owner_bank]) begin
        open_q <= {NALLOC{1'b0}};
      end
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < 2 * NALLOC; g = g + 1) begin : g_sums
      assign sum_mu[g*CM_TPD_SM_W+:CM_TPD_SM_W] = acc_mu_q[g];
      assign sum_sq[g*CM_TPD_SQ_W+:CM_TPD_SQ_W] = acc_sq_q[g];
    end
  endgenerate

  assign sym_burst  = burst_q;
  assign sym_erased = erased_q;
  assign open_any   = |open_q;

  wire [1:0] in_busy;
  wire prb_busy = it_valid_q || re_valid || s1_valid || s2_valid || (left_q != {COUNT_W{1'b0}});
  wire head_wait = comb_t_valid && is_head;

  assign in_busy[0] = (prb_busy && !cur_bank_q) || (head_wait && !head_bank) || store_busy[0];
  assign in_busy[1] = (prb_busy && cur_bank_q) || (head_wait && head_bank) || store_busy[1];

  // BANK OWNERSHIP
  // A finished allocation passes from the input to the queue with a one-cycle pulse.
  wire held = open_any || done_valid;

  assign tpd_bank_busy[0] = in_busy[0] || engine_busy[0] || (held && !owner_bank);
  assign tpd_bank_busy[1] = in_busy[1] || engine_busy[1] || (held && owner_bank);

endmodule
