// Deprecoder sequencer: allocation queue, pass plan, twiddles and addresses of the lanes, readout.
module cm_tpd_seq #(
    parameter integer PRBS   = 273,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    done_valid,
    done_alloc,
    owner_bank,
    sum_mu,
    sum_sq,
    sym_burst,
    sym_erased,
    engine_held,
    engine_busy,
    store_fence,
    store_fenced,
    in_req,
    in_bank,
    radix,
    shift,
    rd_en,
    rd_row,
    leg_bank,
    tw,
    wr_en,
    wr_en_next,
    wr_row,
    wr_leg,
    ro_valid,
    ro_head,
    ro_half,
    ro_lane,
    ro_swap,
    ro_rot,
    ro_f,
    ro_e,
    ro_chk,
    out_room,
    out_idle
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
  localparam integer RW = CM_TPD_ROW_W;
  localparam integer UW = CM_TPD_U_IDX_W;
  localparam integer TW = CM_TPD_TW_W;
  localparam integer NB = CM_TPD_BANKS;
  localparam integer BW = CM_TPD_BANK_W;
  localparam integer NL = CM_TPD_LEGS;
  localparam integer NT = CM_TPD_TWIDDLES;
  localparam integer NP = CM_TPD_PASSES;
  localparam integer PSW = CM_TPD_PASS_W;
  localparam integer REC_SLOTS = 32;  // reach of a 5-bit allocation index
  localparam integer REC_SPARE = REC_SLOTS - CM_MAX_ALLOCS;
  localparam integer ACC_W = $clog2(2 * NALLOC);
  localparam integer ACC_SPAN = 1 << ACC_W;
  localparam integer ACC_SPARE = ACC_SPAN - 2 * NALLOC;
  localparam integer FLAG_SPAN = 512;  // reach of the 9-bit flag index

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_PLAN = 4'd1;
  localparam [3:0] S_PLAN_READ = 4'd2;
  localparam [3:0] S_SCAL0 = 4'd3;
  localparam [3:0] S_SCAL1 = 4'd4;
  localparam [3:0] S_WEIGHTS = 4'd5;
  localparam [3:0] S_PASS_INIT = 4'd6;
  localparam [3:0] S_PASS_STEPS = 4'd7;
  localparam [3:0] S_PASS = 4'd8;
  localparam [3:0] S_DRAIN = 4'd9;
  localparam [3:0] S_RO_HEAD = 4'd10;
  localparam [3:0] S_RO_DATA = 4'd11;
  localparam [3:0] S_FINISH = 4'd12;

  input wire clk;
  input wire rst_in_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire done_valid;
  input wire [CM_ALLOC_IDX_W-1:0] done_alloc;
  input wire owner_bank;
  input wire [NALLOC*2*CM_TPD_SM_W-1:0] sum_mu;
  input wire [NALLOC*2*CM_TPD_SQ_W-1:0] sum_sq;
  input wire [NALLOC*NJ-1:0] sym_burst;
  input wire [NALLOC*NJ-1:0] sym_erased;
  output wire engine_held;
  output wire [1:0] engine_busy;
  output wire store_fence;
  input wire store_fenced;
  input wire in_req;
  input wire [BW-1:0] in_bank;
  output wire [1:0] radix;
  output wire [1:0] shift;
  output wire [NB-1:0] rd_en;
  output wire [NB*RW-1:0] rd_row;
  output wire [NL*BW-1:0] leg_bank;
  output wire [NT*2*TW-1:0] tw;
  output wire [NB-1:0] wr_en;
  output wire [NB-1:0] wr_en_next;
  output wire [NB*RW-1:0] wr_row;
  output wire [NB*3-1:0] wr_leg;
  output wire ro_valid;
  output wire ro_head;
  output wire ro_half;
  output wire [CM_TPD_J_W-1:0] ro_lane;
  output wire ro_swap;
  output wire [3:0] ro_rot;
  output wire [16:0] ro_f;
  output wire [3:0] ro_e;
  output wire [CM_CHK_W-1:0] ro_chk;
  input wire out_room;
  input wire out_idle;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  // STATE
  reg [3:0] st_q;
  reg eng_bank_q;
  reg [4:0] alloc_q;
  reg [NALLOC-1:0] pending_q;
  reg [CM_TPD_PLAN_W-1:0] plan_q;
  reg [2:0] pass_q;
  reg [3:0] j_q;
  reg [3:0] sym_q;
  reg [2:0] wait_q;
  reg bubble_q;
  reg [1:0] stall_q;

  wire eng_abort = ctl_abort[eng_bank_q];

  // ALLOCATION RECORD
  // Only some fields of the slot record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_BANK_W-1:0] eng_tab = eng_bank_q ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Allocation indexes past the last record never occur. They read copies of the records
  // 8 places below, which the record mux selects with no logic of its own.
  wire [REC_SLOTS*CM_AR_W-1:0] eng_recs = {
    eng_tab[CM_BANK_W-REC_SPARE*CM_AR_W+:REC_SPARE*CM_AR_W], eng_tab[CM_SR_W+:CM_MAX_ALLOCS*CM_AR_W]
  };
  // Only some fields of the record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_AR_W-1:0] rec = eng_recs[alloc_q*CM_AR_W+:CM_AR_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CM_PRB_W-1:0] rec_nprb = rec[CM_AR_NPRB_LO+:CM_PRB_W];
  wire [CM_SYMBOLS-1:0] rec_bitmap = rec[CM_AR_BITMAP_LO+:CM_SYMBOLS];
  wire [3:0] rec_nsym = rec[CM_AR_NSYM_LO+:4];
  wire [2:0] rec_mod = rec[CM_AR_MOD_LO+:3];
  // Offsets are multiples of 4, so bits 1:0 are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] rec_off = rec[CM_AR_STOREOFF_LO+:AW];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [7:0] slot_num = eng_tab[CM_SR_SLOTNUM_LO+:8];
  wire [1:0] slot_nupd = eng_tab[CM_SR_NUPD_LO+:2];
  wire [4:0] usym_sum = {1'b0, eng_tab[CM_SR_USYM0_LO+:4]} + {1'b0, eng_tab[CM_SR_USYM1_LO+:4]};

  // PENDING ALLOCATIONS
  reg [4:0] pick;
  integer pi;
  integer di;

  always @* begin
    pick = 5'd0;
    for (pi = NALLOC - 1; pi >= 0; pi = pi - 1) begin
      if (pending_q[pi]) begin
        pick = pi[4:0];
      end
    end
  end

  // PLAN
  wire [CM_TPD_PLAN_W-1:0] plan_rom;

  cm_tpd_plan_rom #(
      .PRBS(PRBS)
  ) u_plan (
      .clk (clk),
      .en  (st_q == S_PLAN),
      .nprb(rec_nprb),
      .plan(plan_rom)
  );

  wire [2:0] npass = plan_q[CM_TPD_PL_NPASS+:3];
  wire [11:0] plan_m = plan_q[CM_TPD_PL_M+:12];
  wire [PSW-1:0] pass_word = plan_q[pass_q*PSW+:PSW];
  reg [1:0] code[0:NP-1];
  reg [NP-1:0] used;
  integer ci;

  always @* begin
    for (ci = 0; ci < NP; ci = ci + 1) begin
      code[ci] = plan_q[ci*PSW+CM_TPD_PS_RADIX+:2];
      used[ci] = (ci < npass);
    end
  end

  // SCALARS
  wire scal_busy;
  wire scal_valid;
  wire scal_upd;
  wire [16:0] scal_f;
  wire [3:0] scal_e;
  wire [15:0] scal_llrm;
  wire [4:0] scal_llrs;
  wire scal_start = (st_q == S_SCAL0) || (st_q == S_SCAL1);
  wire scal_start_upd = (st_q == S_SCAL1);
  wire [ACC_W-1:0] sum_index = {alloc_q[ACC_W-2:0], scal_start_upd};

  // The sums are read across the whole slot index, with copies of the top sums past the
  // end. The index keeps only the bits that the real allocations need.
  wire [ACC_SPAN*CM_TPD_SM_W-1:0] mu_words;
  wire [ACC_SPAN*CM_TPD_SQ_W-1:0] sq_words;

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

  cm_tpd_scal u_scal (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl_clear (ctl_clear),
      .start     (scal_start),
      .start_upd (scal_start_upd),
      .start_sm  (mu_words[sum_index*CM_TPD_SM_W+:CM_TPD_SM_W]),
      .start_sq  (sq_words[sum_index*CM_TPD_SQ_W+:CM_TPD_SQ_W]),
      .start_nprb(rec_nprb),
      .start_rn  (plan_q[CM_TPD_PL_RN+:25]),
      .start_kn  (plan_q[CM_TPD_PL_KN+:16]),
      .start_mod (rec_mod),
      .busy      (scal_busy),
      .res_valid (scal_valid),
      .res_upd   (scal_upd),
      .res_f     (scal_f),
      .res_e     (scal_e),
      .res_llrm  (scal_llrm),
      .res_llrs  (scal_llrs)
  );

  reg [16:0] sc_f_q[0:1];
  reg [3:0] sc_e_q[0:1];
  reg [15:0] sc_llrm_q[0:1];
  reg [4:0] sc_llrs_q[0:1];
  reg [1:0] sc_have_q;

  always @(posedge clk) begin
    if (scal_valid) begin
      sc_f_q[scal_upd]    <= scal_f;
      sc_e_q[scal_upd]    <= scal_e;
      sc_llrm_q[scal_upd] <= scal_llrm;
      sc_llrs_q[scal_upd] <= scal_llrs;
    end
  end

  // STORE LAYOUT OF THE ALLOCATION
  // The digits q of an RE give its bank {B, L} and row, with t = q0 + 4 u the time index after
  // the last pass: L = q0 + sum of (q >> 1) and B = xor of q[0] over the upper digits. Row
  // u / 2 holds t / 8 in every bank. An allocation at an odd multiple of four keeps its last
  // t / 4 group in the row below, with B flipped so that half rows of neighbours never meet.
  reg [UW-1:0] last_u_q;
  reg [RW-1:0] row_lo_q;
  reg [RW-1:0] row_hi_q;
  reg wrap_q;
  reg flip_q;
  reg last_parity;
  integer wi;

  always @* begin
    last_parity = 1'b0;
    for (wi = 1; wi < NP; wi = wi + 1) begin
      if (used[wi] && !code[wi][0]) begin
        last_parity = ~last_parity;
      end
    end
  end

  wire [10:0] nprb_three = {2'b00, rec_nprb} + {1'b0, rec_nprb, 1'b0};

  always @(posedge clk) begin
    last_u_q <= nprb_three[UW-1:0] - {{(UW - 1) {1'b0}}, 1'b1};
    row_lo_q <= rec_off[AW-1:3];
    row_hi_q <= rec_off[AW-1:3] + {{(RW - 1) {1'b0}}, rec_off[2]};
    wrap_q   <= rec_off[2];
    flip_q   <= rec_off[2] && !last_parity;
  end

  // A store write that has waited two cycles for its bank gets a butterfly slot left empty,
  // which reaches the write stage with the same timing as the missing butterfly would have.
  // The store address block forms the same acknowledge from wr_en_next for itself.
  wire in_ack = in_req && !wr_en[in_bank];
  wire take_bubble = in_req && !in_ack && stall_q[1] && !bubble_q;
  wire issue = (st_q == S_PASS) && !eng_abort && !take_bubble;

  // PASS COUNTERS AND LEG ADDRESSES
  wire [2*NP-1:0] codes;
  wire pass_end;
  wire iss_valid;
  wire [NB-1:0] iss_en;
  wire [NB*RW-1:0] iss_row;
  wire tokens_idle;

  genvar cg;
  generate
    for (cg = 0; cg < NP; cg = cg + 1) begin : g_codes
      assign codes[2*cg+:2] = code[cg];
    end
  endgenerate

  cm_tpd_pass #(
      .PRBS(PRBS)
  ) u_pass (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl_clear (ctl_clear),
      .init      (st_q == S_PASS_INIT),
      .steps     (st_q == S_PASS_STEPS),
      .issue     (issue),
      .pass_q    (pass_q),
      .pass_word (pass_word),
      .plan_m    (plan_m),
      .codes     (codes),
      .used      (used),
      .flip      (flip_q),
      .wrap      (wrap_q),
      .last_u    (last_u_q),
      .row_lo    (row_lo_q),
      .row_hi    (row_hi_q),
      .radix     (radix),
      .shift     (shift),
      .pass_end  (pass_end),
      .iss_valid (iss_valid),
      .iss_en    (iss_en),
      .iss_row   (iss_row),
      .leg_bank  (leg_bank),
      .tw        (tw),
      .wr_en     (wr_en),
      .wr_en_next(wr_en_next),
      .wr_row    (wr_row),
      .wr_leg    (wr_leg),
      .idle      (tokens_idle)
  );

  // STORE WRITES OF THE INPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 2'b00;
    end else if (ctl_clear) begin
      stall_q <= 2'b00;
    end else begin
      stall_q <= (in_req && !in_ack) ? {stall_q[0], 1'b1} : 2'b00;
    end
  end

  // CHUNK OF THE CURRENT DATA SYMBOL
  wire [CM_SYMBOLS-1:0] later_syms = rec_bitmap & ~((14'd2 << sym_q) - 14'd1);
  reg [3:0] first_sym;
  reg [3:0] next_sym;

  always @* begin
    first_sym = 4'd0;
    next_sym  = 4'd0;
    for (di = CM_SYMBOLS - 1; di >= 0; di = di - 1) begin
      if (rec_bitmap[di]) begin
        first_sym = di[3:0];
      end
      if (later_syms[di]) begin
        next_sym = di[3:0];
      end
    end
  end

  wire sym_upd = (slot_nupd == 2'd2) && ({sym_q, 1'b0} > usym_sum);
  wire [8:0] flag_index = {1'b0, alloc_q, 3'b000} + {2'b00, alloc_q, 2'b00} + {4'd0, alloc_q} +
      {5'd0, j_q};
  wire [FLAG_SPAN-1:0] burst_span = {{(FLAG_SPAN - NALLOC * NJ) {1'b0}}, sym_burst};
  wire [FLAG_SPAN-1:0] erased_span = {{(FLAG_SPAN - NALLOC * NJ) {1'b0}}, sym_erased};
  reg [CM_CHK_W-1:0] chunk_head;

  always @* begin
    chunk_head = {CM_CHK_W{1'b0}};
    chunk_head[CM_CHK_BANK] = eng_bank_q;
    chunk_head[CM_CHK_ALLOC_LO+:5] = alloc_q;
    chunk_head[CM_CHK_J_LO+:4] = j_q;
    chunk_head[CM_CHK_SYM_LO+:4] = sym_q;
    chunk_head[CM_CHK_MOD_LO+:3] = rec_mod;
    chunk_head[CM_CHK_LLRM_LO+:16] = sc_llrm_q[sym_upd];
    chunk_head[CM_CHK_LLRS_LO+:5] = sc_llrs_q[sym_upd];
    chunk_head[CM_CHK_FLAGS_LO+CM_FL_POWER_BURST] = burst_span[flag_index];
    chunk_head[CM_CHK_FLAGS_LO+CM_FL_ERASED] = erased_span[flag_index];
    chunk_head[CM_CHK_NPRB_LO+:9] = rec_nprb;
    chunk_head[CM_CHK_SLOT_LO+:8] = slot_num;
  end

  wire ro_issue_head = (st_q == S_RO_HEAD) && !eng_abort && out_room && (&sc_have_q);
  wire ro_issue_data = (st_q == S_RO_DATA) && out_room;
  wire ro_end;
  wire [NB*RW-1:0] ro_rows;

  cm_tpd_rdout u_rdout (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl_clear (ctl_clear),
      .head_go   (ro_issue_head),
      .data_go   (ro_issue_data),
      .head_chk  (chunk_head),
      .head_f    (sc_f_q[sym_upd]),
      .head_e    (sc_e_q[sym_upd]),
      .head_lane (j_q),
      .codes     (codes),
      .used      (used),
      .flip      (flip_q),
      .wrap      (wrap_q),
      .last_u    (last_u_q),
      .row_lo    (row_lo_q),
      .row_hi    (row_hi_q),
      .nprb_three(nprb_three),
      .chunk_end (ro_end),
      .ro_valid  (ro_valid),
      .ro_head   (ro_head),
      .ro_half   (ro_half),
      .ro_lane   (ro_lane),
      .ro_swap   (ro_swap),
      .ro_rot    (ro_rot),
      .ro_f      (ro_f),
      .ro_e      (ro_e),
      .ro_chk    (ro_chk),
      .ro_rows   (ro_rows)
  );

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q       <= S_IDLE;
      eng_bank_q <= 1'b0;
      alloc_q    <= 5'd0;
      pending_q  <= {NALLOC{1'b0}};
      plan_q     <= {CM_TPD_PLAN_W{1'b0}};
      pass_q     <= 3'd0;
      j_q        <= 4'd0;
      sym_q      <= 4'd0;
      wait_q     <= 3'd0;
      bubble_q   <= 1'b0;
      sc_have_q  <= 2'b00;
    end else if (ctl_clear) begin
      st_q      <= S_IDLE;
      pending_q <= {NALLOC{1'b0}};
      bubble_q  <= 1'b0;
      sc_have_q <= 2'b00;
    end else begin
      if (done_valid) begin
        pending_q[done_alloc] <= 1'b1;
      end
      if (ctl_abort[owner_bank]) begin
        pending_q <= {NALLOC{1'b0}};
      end

      if (take_bubble && (st_q == S_PASS)) begin
        bubble_q <= 1'b1;
      end
      if (in_ack) begin
        bubble_q <= 1'b0;
      end

      if (scal_valid) begin
        sc_have_q[scal_upd] <= 1'b1;
      end

      case (st_q)
        S_IDLE: begin
          if ((|pending_q) && !ctl_abort[owner_bank] && !scal_busy) begin
            st_q            <= S_PLAN;
            eng_bank_q      <= owner_bank;
            alloc_q         <= pick;
            pending_q[pick] <= 1'b0;
            sc_have_q       <= 2'b00;
          end
        end

        S_PLAN: begin
          st_q <= S_PLAN_READ;
        end

        S_PLAN_READ: begin
          plan_q <= plan_rom;
          st_q   <= S_SCAL0;
        end

        S_SCAL0: begin
          st_q <= S_SCAL1;
        end

        S_SCAL1: begin
          st_q   <= S_WEIGHTS;
          wait_q <= 3'd0;
          pass_q <= 3'd0;
        end

        // the weights settle, and store writes taken before the pick land
        S_WEIGHTS: begin
          if (eng_abort) begin
            st_q <= S_FINISH;
          end else if (wait_q != 3'd7) begin
            wait_q <= wait_q + 3'd1;
          end else if (!store_fenced) begin
            st_q <= S_PASS_INIT;
          end
        end

        S_PASS_INIT: begin
          st_q <= eng_abort ? S_FINISH : S_PASS_STEPS;
        end

        S_PASS_STEPS: begin
          st_q <= eng_abort ? S_FINISH : S_PASS;
        end

        S_PASS: begin
          if (eng_abort) begin
            st_q <= S_FINISH;
          end else if (issue) begin
            if (pass_end) begin
              st_q <= S_DRAIN;
            end
          end
        end

        S_DRAIN: begin
          if (eng_abort) begin
            st_q <= S_FINISH;
          end else if (tokens_idle) begin
            if (pass_q == npass - 3'd1) begin
              st_q  <= S_RO_HEAD;
              j_q   <= 4'd0;
              sym_q <= first_sym;
            end else begin
              pass_q <= pass_q + 3'd1;
              st_q   <= S_PASS_INIT;
            end
          end
        end

        S_RO_HEAD: begin
          if (eng_abort) begin
            st_q <= S_FINISH;
          end else if (ro_issue_head) begin
            st_q <= S_RO_DATA;
          end
        end

        // a chunk once started is finished so the stream stays framed
        S_RO_DATA: begin
          if (ro_issue_data) begin
            if (ro_end) begin
              if (eng_abort || (j_q == rec_nsym - 4'd1)) begin
                st_q <= S_FINISH;
              end else begin
                j_q   <= j_q + 4'd1;
                sym_q <= next_sym;
                st_q  <= S_RO_HEAD;
              end
            end
          end
        end

        S_FINISH: begin
          if (tokens_idle && !ro_valid && out_idle && !scal_busy) begin
            st_q <= S_IDLE;
          end
        end

        default: st_q <= S_IDLE;
      endcase
    end
  end

  // LANE READ PORTS
  wire ro_read = ro_valid && !ro_head;

  assign rd_en = iss_valid ? iss_en : {NB{ro_read}};
  assign rd_row = iss_valid ? iss_row : ro_rows;

  // STORE FENCE
  assign store_fence = (st_q == S_IDLE) && (|pending_q) && !ctl_abort[owner_bank] && !scal_busy;

  // BANK OWNERSHIP
  wire active = (st_q != S_IDLE);

  assign engine_held = (|pending_q) || active || !tokens_idle;
  assign engine_busy[0] = ((|pending_q) && !owner_bank) || (active && !eng_bank_q);
  assign engine_busy[1] = ((|pending_q) && owner_bank) || (active && eng_bank_q);

endmodule
