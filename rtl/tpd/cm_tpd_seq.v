// Deprecoder sequencer: allocation queue, pass plan, twiddles and addresses of the lanes, readout.
module cm_tpd_seq #(
    parameter integer PRBS   = 273,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_n,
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
    in_ack,
    radix,
    shift,
    rd_en,
    rd_row,
    leg_bank,
    tw,
    wr_en,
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
  input wire rst_n;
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
  output wire in_ack;
  output reg [1:0] radix;
  output reg [1:0] shift;
  output wire [NB-1:0] rd_en;
  output wire [NB*RW-1:0] rd_row;
  output wire [NL*BW-1:0] leg_bank;
  output wire [NT*2*TW-1:0] tw;
  output wire [NB-1:0] wr_en;
  output wire [NB*RW-1:0] wr_row;
  output wire [NB*3-1:0] wr_leg;
  output reg ro_valid;
  output reg ro_head;
  output reg ro_half;
  output reg [CM_TPD_J_W-1:0] ro_lane;
  output reg ro_swap;
  output reg [3:0] ro_rot;
  output reg [16:0] ro_f;
  output reg [3:0] ro_e;
  output reg [CM_CHK_W-1:0] ro_chk;
  input wire out_room;
  input wire out_idle;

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
  reg pair;  // two butterflies a cycle in this pass

  wire eng_abort = ctl_abort[eng_bank_q];

  // ALLOCATION RECORD
  wire [CM_BANK_W-1:0] eng_tab = eng_bank_q ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];
  // Only some fields of the record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_AR_W-1:0] rec = eng_tab[CM_SR_W+alloc_q*CM_AR_W+:CM_AR_W];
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
  integer bi;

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
  wire [5:0] sum_index = {alloc_q, scal_start_upd};

  cm_tpd_scal u_scal (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl_clear (ctl_clear),
      .start     (scal_start),
      .start_upd (scal_start_upd),
      .start_sm  (sum_mu[sum_index*CM_TPD_SM_W+:CM_TPD_SM_W]),
      .start_sq  (sum_sq[sum_index*CM_TPD_SQ_W+:CM_TPD_SQ_W]),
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

  function automatic [UW-1:0] times_radix;
    input [UW-1:0] value;
    input [1:0] radix_code;
    begin
      case (radix_code)
        CM_TPD_R2: times_radix = value << 1;
        CM_TPD_R3: times_radix = (value << 1) + value;
        CM_TPD_R4: times_radix = value << 2;
        default:   times_radix = (value << 2) + value;
      endcase
    end
  endfunction

  function automatic [2:0] radix_of;
    input [1:0] radix_code;
    begin
      radix_of = {1'b0, radix_code} + 3'd2;
    end
  endfunction

  // Weight of digit k in u, the product of the radices of digits 1 .. k-1. The chain settles
  // within NP cycles of the plan load, which S_WEIGHTS waits for.
  reg [UW-1:0] weight_q [1:NP-1];
  reg [UW-1:0] weight3_q[1:NP-1];

  always @(posedge clk) begin
    weight_q[1] <= {{(UW - 1) {1'b0}}, 1'b1};
    for (wi = 2; wi < NP; wi = wi + 1) begin
      weight_q[wi] <= times_radix(weight_q[wi-1], code[wi-1]);
    end
    for (wi = 1; wi < NP; wi = wi + 1) begin
      weight3_q[wi] <= (weight_q[wi] << 1) + weight_q[wi];
    end
  end

  function automatic [UW-1:0] digit_times;
    input [2:0] digit;
    input [UW-1:0] weight;
    input [UW-1:0] weight3;
    begin
      case (digit)
        3'd1: digit_times = weight;
        3'd2: digit_times = weight << 1;
        3'd3: digit_times = weight3;
        3'd4: digit_times = weight << 2;
        default: digit_times = {UW{1'b0}};
      endcase
    end
  endfunction

  // PASS COUNTERS
  reg [AW-1:0] len_q;
  reg [AW-1:0] sub_q;
  reg [9:0] d2_q[1:NT];
  reg [9:0] d3_q[1:NT];
  reg [6:0] d5_q[1:NT];
  reg [AW-1:0] i0_q;
  reg [AW-1:0] blk_q;
  reg [9:0] t2_q[1:NT];
  reg [9:0] t3_q[1:NT];
  reg [6:0] t5_q[1:NT];
  reg [2:0] dig_q[0:NP-1];
  reg [UW-1:0] leg_u_q[0:NL-1];
  reg first_pass_q;

  wire [2:0] pass_digit = (pass_q == 3'd0) ? 3'd1 : pass_q;  // first pass has no weight

  // Radix 2 and 3 after the first pass run two butterflies a cycle, q1 and q1 + 2.
  wire [1:0] pass_code = pass_word[CM_TPD_PS_RADIX+:2];
  wire pass_pair = (pass_q != 3'd0) && ((pass_code == CM_TPD_R2) || (pass_code == CM_TPD_R3));
  reg [2:0] pass_leg_digit[0:NL-1];

  always @* begin
    for (ci = 0; ci < NL; ci = ci + 1) begin
      pass_leg_digit[ci] = (pass_pair && (ci >= radix_of(pass_code))) ?
          ci[2:0] - radix_of(pass_code) : ci[2:0];
    end
  end
  wire i0_end = (i0_q == sub_q - {{(AW - 1) {1'b0}}, 1'b1});
  wire [AW:0] blk_next = {1'b0, blk_q} + {1'b0, len_q};
  // A paired pass ends after the blocks of q1 = 0 and 1, the first half of the store.
  wire [AW:0] pass_blocks = pair ? {2'b00, plan_m[AW-1:1]} : {1'b0, plan_m};
  wire pass_end = i0_end && (blk_next == pass_blocks);

  function automatic [9:0] add_mod729;
    input [9:0] x;
    input [9:0] y;
    reg [10:0] total;
    begin
      total = {1'b0, x} + {1'b0, y};
      add_mod729 = (total >= 11'd729) ? total[9:0] - 10'd729 : total[9:0];
    end
  endfunction

  function automatic [6:0] add_mod125;
    input [6:0] x;
    input [6:0] y;
    reg [7:0] total;
    begin
      total = {1'b0, x} + {1'b0, y};
      add_mod125 = (total >= 8'd125) ? total[6:0] - 7'd125 : total[6:0];
    end
  endfunction

  // The digit counter runs over every digit but the pass digit, the last digit fastest, in the
  // order of i0 within a block and of the blocks.
  reg [NP-1:0] digit_full;
  reg [NP-1:0] digit_step;
  reg carry;

  always @* begin
    carry = 1'b1;
    for (ci = NP - 1; ci >= 0; ci = ci - 1) begin
      digit_full[ci] = !used[ci] || (ci == {29'd0, pass_q}) ||
          (dig_q[ci] == ((pair && (ci == 0)) ? 3'd1 : radix_of(code[ci]) - 3'd1));
      digit_step[ci] = carry && used[ci] && (ci != {29'd0, pass_q});
      if (digit_step[ci] && !digit_full[ci]) begin
        carry = 1'b0;
      end
    end
  end

  // A store write that has waited two cycles for its bank gets a butterfly slot left empty,
  // which reaches the write stage with the same timing as the missing butterfly would have.
  wire take_bubble = in_req && !in_ack && stall_q[1] && !bubble_q;
  wire issue = (st_q == S_PASS) && !eng_abort && !take_bubble;

  // LEG ADDRESSES, TWIDDLES AND WRITES
  wire [NP*3-1:0] digits;
  wire [NT*10-1:0] steps2;
  wire [NT*10-1:0] steps3;
  wire [NT*7-1:0] steps5;
  wire [(NP-1)*UW-1:0] weights;
  wire [(NP-1)*UW-1:0] weights3;
  wire [NL*UW-1:0] leg_offsets;
  wire iss_valid;
  wire [NB-1:0] iss_en;
  wire [NB*RW-1:0] iss_row;
  wire tokens_idle;

  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_digits
      assign digits[g*3+:3] = dig_q[g];
    end
    for (g = 1; g <= NT; g = g + 1) begin : g_steps
      assign steps2[(g-1)*10+:10] = t2_q[g];
      assign steps3[(g-1)*10+:10] = t3_q[g];
      assign steps5[(g-1)*7+:7]   = t5_q[g];
    end
    for (g = 1; g < NP; g = g + 1) begin : g_weights
      assign weights[(g-1)*UW+:UW]  = weight_q[g];
      assign weights3[(g-1)*UW+:UW] = weight3_q[g];
    end
    for (g = 0; g < NL; g = g + 1) begin : g_offsets
      assign leg_offsets[g*UW+:UW] = leg_u_q[g];
    end
  endgenerate

  cm_tpd_legs #(
      .PRBS(PRBS)
  ) u_legs (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl_clear (ctl_clear),
      .issue     (issue),
      .digits    (digits),
      .t2        (steps2),
      .t3        (steps3),
      .t5        (steps5),
      .weights   (weights),
      .weights3  (weights3),
      .offsets   (leg_offsets),
      .first_pass(first_pass_q),
      .radix     (radix),
      .pair      (pair),
      .flip      (flip_q),
      .wrap      (wrap_q),
      .last_u    (last_u_q),
      .row_lo    (row_lo_q),
      .row_hi    (row_hi_q),
      .iss_valid (iss_valid),
      .iss_en    (iss_en),
      .iss_row   (iss_row),
      .leg_bank  (leg_bank),
      .tw        (tw),
      .wr_en     (wr_en),
      .wr_row    (wr_row),
      .wr_leg    (wr_leg),
      .idle      (tokens_idle)
  );

  // STORE WRITES OF THE INPUT
  assign in_ack = in_req && !wr_en[in_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 2'b00;
    end else if (ctl_clear) begin
      stall_q <= 2'b00;
    end else begin
      stall_q <= (in_req && !in_ack) ? {stall_q[0], 1'b1} : 2'b00;
    end
  end

  // READOUT ORDER
  // Each output item is the group t / 8 = g: u = 2 g and 2 g + 1, four t each. Their B differ,
  // so bank half B(2 g) holds u = 2 g, rotated by L(2 g), and the other half u = 2 g + 1.
  reg [9:0] grp_q;
  reg [2:0] ro_dig0_q[1:NP-1];
  reg [2:0] ro_dig1_q[1:NP-1];
  reg [2:0] ro_next0[1:NP-1];
  reg [2:0] ro_next1[1:NP-1];
  reg [1:0] ro_low0;
  reg [1:0] ro_low1;
  reg ro_high0;
  reg ro_carry0;
  reg ro_carry1;
  reg [NB*RW-1:0] ro_rows_q;

  // add two to u: digit 1 is the lowest digit of u
  always @* begin
    ro_carry0 = 1'b0;
    ro_carry1 = 1'b0;
    for (ci = 1; ci < NP; ci = ci + 1) begin
      if (ci == 1) begin
        ro_next0[ci] = ro_dig0_q[ci] + 3'd2;
        ro_next1[ci] = ro_dig1_q[ci] + 3'd2;
      end else begin
        ro_next0[ci] = ro_dig0_q[ci] + {2'b00, ro_carry0};
        ro_next1[ci] = ro_dig1_q[ci] + {2'b00, ro_carry1};
      end
      ro_carry0 = used[ci] && (ro_next0[ci] >= radix_of(code[ci]));
      ro_carry1 = used[ci] && (ro_next1[ci] >= radix_of(code[ci]));
      if (ro_carry0) begin
        ro_next0[ci] = ro_next0[ci] - radix_of(code[ci]);
      end
      if (ro_carry1) begin
        ro_next1[ci] = ro_next1[ci] - radix_of(code[ci]);
      end
    end
    ro_low0  = 2'd0;
    ro_low1  = 2'd0;
    ro_high0 = flip_q;
    for (ci = 1; ci < NP; ci = ci + 1) begin
      ro_low0  = ro_low0 + ro_dig0_q[ci][2:1];
      ro_low1  = ro_low1 + ro_dig1_q[ci][2:1];
      ro_high0 = ro_high0 ^ ro_dig0_q[ci][0];
    end
  end

  wire [UW-1:0] grp_u0 = {grp_q[UW-2:0], 1'b0};
  wire [UW-1:0] grp_u1 = {grp_q[UW-2:0], 1'b1};
  wire [RW-1:0] grp_row = row_hi_q + grp_q[RW-1:0];
  wire [RW-1:0] ro_row0 = (wrap_q && (grp_u0 == last_u_q)) ? row_lo_q : grp_row;
  wire [RW-1:0] ro_row1 = (wrap_q && (grp_u1 == last_u_q)) ? row_lo_q : grp_row;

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
    chunk_head[CM_CHK_FLAGS_LO+CM_FL_POWER_BURST] = sym_burst[flag_index];
    chunk_head[CM_CHK_FLAGS_LO+CM_FL_ERASED] = sym_erased[flag_index];
    chunk_head[CM_CHK_NPRB_LO+:9] = rec_nprb;
    chunk_head[CM_CHK_SLOT_LO+:8] = slot_num;
  end

  wire ro_issue_head = (st_q == S_RO_HEAD) && !eng_abort && out_room && (&sc_have_q);
  wire ro_issue_data = (st_q == S_RO_DATA) && out_room;
  wire [10:0] grp_next2 = {grp_q, 1'b0} + 11'd2;
  wire ro_end = (grp_next2 >= nprb_three);

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q         <= S_IDLE;
      eng_bank_q   <= 1'b0;
      alloc_q      <= 5'd0;
      pending_q    <= {NALLOC{1'b0}};
      plan_q       <= {CM_TPD_PLAN_W{1'b0}};
      pass_q       <= 3'd0;
      j_q          <= 4'd0;
      sym_q        <= 4'd0;
      wait_q       <= 3'd0;
      bubble_q     <= 1'b0;
      sc_have_q    <= 2'b00;
      radix        <= 2'd0;
      pair         <= 1'b0;
      shift        <= 2'd0;
      first_pass_q <= 1'b0;
      len_q        <= {AW{1'b0}};
      sub_q        <= {AW{1'b0}};
      i0_q         <= {AW{1'b0}};
      blk_q        <= {AW{1'b0}};
      grp_q        <= 10'd0;
      ro_valid     <= 1'b0;
      ro_head      <= 1'b0;
      ro_half      <= 1'b0;
      ro_lane      <= {CM_TPD_J_W{1'b0}};
      ro_swap      <= 1'b0;
      ro_rot       <= 4'd0;
      ro_f         <= 17'd0;
      ro_e         <= 4'd0;
      ro_chk       <= {CM_CHK_W{1'b0}};
      ro_rows_q    <= {(NB * RW) {1'b0}};
      for (ci = 0; ci < NP; ci = ci + 1) begin
        dig_q[ci] <= 3'd0;
      end
      for (ci = 1; ci < NP; ci = ci + 1) begin
        ro_dig0_q[ci] <= 3'd0;
        ro_dig1_q[ci] <= 3'd0;
      end
      for (ci = 0; ci < NL; ci = ci + 1) begin
        leg_u_q[ci] <= {UW{1'b0}};
      end
      for (ci = 1; ci <= NT; ci = ci + 1) begin
        d2_q[ci] <= 10'd0;
        d3_q[ci] <= 10'd0;
        d5_q[ci] <= 7'd0;
        t2_q[ci] <= 10'd0;
        t3_q[ci] <= 10'd0;
        t5_q[ci] <= 7'd0;
      end
    end else if (ctl_clear) begin
      st_q      <= S_IDLE;
      pending_q <= {NALLOC{1'b0}};
      bubble_q  <= 1'b0;
      sc_have_q <= 2'b00;
      ro_valid  <= 1'b0;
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

      ro_valid <= ro_issue_head || ro_issue_data;
      ro_head  <= ro_issue_head;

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
          radix        <= pass_word[CM_TPD_PS_RADIX+:2];
          pair         <= pass_pair;
          shift        <= pass_word[CM_TPD_PS_SHIFT+:2];
          first_pass_q <= (pass_q == 3'd0);
          len_q        <= pass_word[CM_TPD_PS_LEN+:AW];
          sub_q        <= pass_word[CM_TPD_PS_SUB+:AW];
          d2_q[1]      <= pass_word[CM_TPD_PS_D2+:10];
          d3_q[1]      <= pass_word[CM_TPD_PS_D3+:10];
          d5_q[1]      <= pass_word[CM_TPD_PS_D5+:7];
          i0_q         <= {AW{1'b0}};
          blk_q        <= {AW{1'b0}};
          for (ci = 0; ci < NP; ci = ci + 1) begin
            dig_q[ci] <= 3'd0;
          end
          for (ci = 1; ci <= NT; ci = ci + 1) begin
            t2_q[ci] <= 10'd0;
            t3_q[ci] <= 10'd0;
            t5_q[ci] <= 7'd0;
          end
          leg_u_q[0] <= {UW{1'b0}};
          for (ci = 1; ci < NL; ci = ci + 1) begin
            leg_u_q[ci] <= (pass_q == 3'd0) ? {UW{1'b0}} :
                digit_times(pass_leg_digit[ci], weight_q[pass_digit], weight3_q[pass_digit]);
          end
          st_q <= eng_abort ? S_FINISH : S_PASS_STEPS;
        end

        // twiddle steps of outputs 2, 3 and 4
        S_PASS_STEPS: begin
          // a paired radix 2 takes output 1 again on slot 2, a paired radix 3 outputs 1
          // and 2 on slots 3 and 4
          if (pair && (radix == CM_TPD_R2)) begin
            d2_q[2] <= d2_q[1];
            d3_q[2] <= d3_q[1];
            d5_q[2] <= d5_q[1];
          end else begin
            d2_q[2] <= d2_q[1] << 1;
            d3_q[2] <= add_mod729(d3_q[1], d3_q[1]);
            d5_q[2] <= add_mod125(d5_q[1], d5_q[1]);
          end
          if (pair) begin
            d2_q[3] <= d2_q[1];
            d3_q[3] <= d3_q[1];
            d5_q[3] <= d5_q[1];
            d2_q[4] <= d2_q[1] << 1;
            d3_q[4] <= add_mod729(d3_q[1], d3_q[1]);
            d5_q[4] <= add_mod125(d5_q[1], d5_q[1]);
          end else begin
            d2_q[3] <= d2_q[1] + (d2_q[1] << 1);
            d3_q[3] <= add_mod729(add_mod729(d3_q[1], d3_q[1]), d3_q[1]);
            d5_q[3] <= add_mod125(add_mod125(d5_q[1], d5_q[1]), d5_q[1]);
            d2_q[4] <= d2_q[1] << 2;
            d3_q[4] <= add_mod729(add_mod729(d3_q[1], d3_q[1]), add_mod729(d3_q[1], d3_q[1]));
            d5_q[4] <= add_mod125(add_mod125(d5_q[1], d5_q[1]), add_mod125(d5_q[1], d5_q[1]));
          end
          st_q <= eng_abort ? S_FINISH : S_PASS;
        end

        S_PASS: begin
          if (eng_abort) begin
            st_q <= S_FINISH;
          end else if (issue) begin
            for (ci = 0; ci < NP; ci = ci + 1) begin
              if (digit_step[ci]) begin
                dig_q[ci] <= digit_full[ci] ? 3'd0 : dig_q[ci] + 3'd1;
              end
            end
            if (!i0_end) begin
              i0_q <= i0_q + {{(AW - 1) {1'b0}}, 1'b1};
              for (ci = 1; ci <= NT; ci = ci + 1) begin
                t2_q[ci] <= t2_q[ci] + d2_q[ci];
                t3_q[ci] <= add_mod729(t3_q[ci], d3_q[ci]);
                t5_q[ci] <= add_mod125(t5_q[ci], d5_q[ci]);
              end
            end else begin
              i0_q  <= {AW{1'b0}};
              blk_q <= blk_next[AW-1:0];
              for (ci = 1; ci <= NT; ci = ci + 1) begin
                t2_q[ci] <= 10'd0;
                t3_q[ci] <= 10'd0;
                t5_q[ci] <= 7'd0;
              end
            end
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
            ro_chk  <= chunk_head;
            ro_f    <= sc_f_q[sym_upd];
            ro_e    <= sc_e_q[sym_upd];
            ro_lane <= j_q;
            grp_q   <= 10'd0;
            for (ci = 1; ci < NP; ci = ci + 1) begin
              ro_dig0_q[ci] <= 3'd0;
              ro_dig1_q[ci] <= (ci == 1) ? 3'd1 : 3'd0;
            end
            st_q <= S_RO_DATA;
          end
        end

        // a chunk once started is finished so the stream stays framed
        S_RO_DATA: begin
          if (ro_issue_data) begin
            ro_half <= (grp_u1 == nprb_three[UW-1:0]);
            ro_swap <= ro_high0;
            ro_rot  <= {ro_low1, ro_low0};
            for (bi = 0; bi < NB; bi = bi + 1) begin
              ro_rows_q[bi*RW+:RW] <= ((bi >= NB / 2) == ro_high0) ? ro_row0 : ro_row1;
            end
            grp_q <= grp_q + 10'd1;
            for (ci = 1; ci < NP; ci = ci + 1) begin
              ro_dig0_q[ci] <= ro_next0[ci];
              ro_dig1_q[ci] <= ro_next1[ci];
            end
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
  assign rd_row = iss_valid ? iss_row : ro_rows_q;

  // STORE FENCE
  assign store_fence = (st_q == S_IDLE) && (|pending_q) && !ctl_abort[owner_bank] && !scal_busy;

  // BANK OWNERSHIP
  wire active = (st_q != S_IDLE);

  assign engine_held = (|pending_q) || active || !tokens_idle;
  assign engine_busy[0] = ((|pending_q) && !owner_bank) || (active && !eng_bank_q);
  assign engine_busy[1] = ((|pending_q) && owner_bank) || (active && eng_bank_q);

endmodule
