// Deprecoder sequencer: allocation queue, pass plan, twiddles and addresses of the lanes, readout.
module cm_tpd_seq (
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
    in_req,
    in_ack,
    radix,
    shift,
    rd_en,
    rd_all,
    rd_bank,
    rd_row,
    col_en,
    col_leg,
    fire,
    out_load,
    tw_i,
    tw_q,
    wr_en,
    wr_bank,
    wr_row,
    ro_valid,
    ro_head,
    ro_last,
    ro_lane,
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

  localparam integer NALLOC = CM_MAX_ALLOCS;
  localparam integer NJ = CM_TPD_LANES;
  localparam integer AW = CM_TPD_ADDR_W;
  localparam integer RW = CM_TPD_ROW_W;
  localparam integer TW = CM_TPD_TW_W;
  localparam integer TD = CM_TPD_TOK_DEPTH;
  localparam integer PSW = CM_TPD_PASS_W;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_PLAN = 4'd1;
  localparam [3:0] S_PLAN_READ = 4'd2;
  localparam [3:0] S_SCAL0 = 4'd3;
  localparam [3:0] S_SCAL1 = 4'd4;
  localparam [3:0] S_PASS_INIT = 4'd5;
  localparam [3:0] S_PASS = 4'd6;
  localparam [3:0] S_DRAIN = 4'd7;
  localparam [3:0] S_RO_HEAD = 4'd8;
  localparam [3:0] S_RO_DATA = 4'd9;
  localparam [3:0] S_FINISH = 4'd10;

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
  input wire in_req;
  output wire in_ack;
  output reg [1:0] radix;
  output reg [1:0] shift;
  output wire rd_en;
  output wire rd_all;
  output wire [1:0] rd_bank;
  output wire [RW-1:0] rd_row;
  output wire col_en;
  output wire [2:0] col_leg;
  output wire fire;
  output wire out_load;
  output wire [TW-1:0] tw_i;
  output wire [TW-1:0] tw_q;
  output wire wr_en;
  output wire [1:0] wr_bank;
  output wire [RW-1:0] wr_row;
  output reg ro_valid;
  output reg ro_head;
  output reg ro_last;
  output reg [CM_TPD_J_W-1:0] ro_lane;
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
  reg [AW-1:0] t_q;
  reg bubble_q;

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
  // Only the row part of the offset is used: offsets are multiples of 12.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] rec_off = rec[CM_AR_STOREOFF_LO+:AW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-1:0] off_row = rec_off[AW-1:2];
  wire [RW-1:0] quarter = {rec_nprb[RW-2:0], 1'b0} + {1'b0, rec_nprb[RW-2:0]};  // 3 N

  wire [7:0] slot_num = eng_tab[CM_SR_SLOTNUM_LO+:8];
  wire [1:0] slot_nupd = eng_tab[CM_SR_NUPD_LO+:2];
  wire [4:0] usym_sum = {1'b0, eng_tab[CM_SR_USYM0_LO+:4]} + {1'b0, eng_tab[CM_SR_USYM1_LO+:4]};

  // PENDING ALLOCATIONS
  reg [4:0] pick;
  integer pi;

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

  cm_tpd_plan_rom u_plan (
      .clk (clk),
      .en  (st_q == S_PLAN),
      .nprb(rec_nprb),
      .plan(plan_rom)
  );

  wire [2:0] npass = plan_q[CM_TPD_PL_NPASS+:3];
  wire [11:0] plan_m = plan_q[CM_TPD_PL_M+:12];
  wire [PSW-1:0] pass_word = plan_q[pass_q*PSW+:PSW];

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

  // PASS COUNTERS
  reg [AW-1:0] len_q;
  reg [AW-1:0] sub_q;
  reg [9:0] d2_q;
  reg [9:0] d3_q;
  reg [6:0] d5_q;
  reg [2:0] leg_q;
  reg [AW-1:0] leg_addr_q;
  reg [AW-1:0] bf_base_q;
  reg [AW-1:0] i0_q;
  reg [AW-1:0] blk_q;
  reg [9:0] base_t2_q;
  reg [9:0] base_t3_q;
  reg [6:0] base_t5_q;
  reg [9:0] leg_t2_q;
  reg [9:0] leg_t3_q;
  reg [6:0] leg_t5_q;

  wire [2:0] last_leg = {1'b0, radix} + 3'd1;
  wire leg_end = (leg_q == last_leg);
  wire i0_end = (i0_q == sub_q - {{(AW - 1) {1'b0}}, 1'b1});
  wire [AW:0] blk_next = {1'b0, blk_q} + {1'b0, len_q};
  wire pass_end = leg_end && i0_end && (blk_next == {1'b0, plan_m});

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

  // A bubble is placed between butterflies for a waiting store write, so its slot reaches the
  // write stage of the lanes with the same timing as the missing butterfly would have.
  wire take_bubble = (leg_q == 3'd0) && in_req && !bubble_q;
  wire issue = (st_q == S_PASS) && !eng_abort && !take_bubble;

  // STORE BANK AND ROW
  // RE a of the allocation is in bank a / 3N at row store_off / 4 + a mod 3N.
  wire [AW:0] quarter1 = {3'b000, quarter};
  wire [AW:0] quarter2 = {2'b00, quarter, 1'b0};
  wire [AW:0] quarter3 = quarter2 + quarter1;
  wire [AW:0] leg_wide = {1'b0, leg_addr_q};
  wire [1:0] leg_bank = (leg_wide >= quarter3) ? 2'd3 : (leg_wide >= quarter2) ? 2'd2 :
      (leg_wide >= quarter1) ? 2'd1 : 2'd0;
  wire [AW:0] leg_sub = (leg_bank == 2'd3) ? quarter3 : (leg_bank == 2'd2) ? quarter2 :
      (leg_bank == 2'd1) ? quarter1 : {(AW + 1) {1'b0}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW:0] leg_row = leg_wide - leg_sub + {3'd0, off_row};
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUE REGISTERS
  reg iss_valid;
  reg [2:0] iss_leg;
  reg iss_last;
  reg [1:0] iss_bank;
  reg [RW-1:0] iss_row;
  reg [9:0] iss_t2;
  reg [9:0] iss_t3;
  reg [6:0] iss_t5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid <= 1'b0;
    end else if (ctl_clear) begin
      iss_valid <= 1'b0;
    end else begin
      iss_valid <= issue;
    end
  end

  always @(posedge clk) begin
    iss_leg  <= leg_q;
    iss_last <= leg_end;
    iss_bank <= leg_bank;
    iss_row  <= leg_row[RW-1:0];
    iss_t2   <= leg_t2_q;
    iss_t3   <= leg_t3_q;
    iss_t5   <= leg_t5_q;
  end

  // TOKEN LINE
  reg [TD:1] tok_valid;
  reg [TD:1] tok_last;
  reg [2:0] tok_leg[1:TD];
  reg [1:0] tok_bank[1:TD];
  reg [RW-1:0] tok_row[1:TD];
  integer ti;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid <= {TD{1'b0}};
    end else if (ctl_clear) begin
      tok_valid <= {TD{1'b0}};
    end else begin
      tok_valid <= {tok_valid[TD-1:1], iss_valid};
    end
  end

  always @(posedge clk) begin
    tok_last[1] <= iss_last;
    tok_leg[1]  <= iss_leg;
    tok_bank[1] <= iss_bank;
    tok_row[1]  <= iss_row;
    for (ti = 2; ti <= TD; ti = ti + 1) begin
      tok_last[ti] <= tok_last[ti-1];
      tok_leg[ti]  <= tok_leg[ti-1];
      tok_bank[ti] <= tok_bank[ti-1];
      tok_row[ti]  <= tok_row[ti-1];
    end
  end

  wire [3:0] wr_tap = {2'b00, radix} + 4'd2 + CM_TPD_WR_LAT[3:0];

  assign col_en = tok_valid[1];
  assign col_leg = tok_leg[1];
  assign fire = tok_valid[2] && tok_last[2];
  assign out_load = tok_valid[7] && tok_last[7];
  assign wr_en = tok_valid[wr_tap];
  assign wr_bank = tok_bank[wr_tap];
  assign wr_row = tok_row[wr_tap];

  wire tokens_idle = !iss_valid && !(|tok_valid);

  // STORE WRITES OF THE INPUT
  assign in_ack = in_req && !wr_en;

  // TWIDDLES
  wire [35:0] rom_t2;
  wire [35:0] rom_t3;
  wire [35:0] rom_t5;

  cm_tpd_twiddle_rom u_twiddle (
      .clk (clk),
      .en  (1'b1),
      .t2  (iss_t2),
      .t3  (iss_t3),
      .t5  (iss_t5),
      .t2_w(rom_t2),
      .t3_w(rom_t3),
      .t5_w(rom_t5)
  );

  reg signed [35:0] tw_p1[0:3];
  reg signed [TW-1:0] tw_a_i;
  reg signed [TW-1:0] tw_a_q;
  reg signed [TW-1:0] tw5_i;
  reg signed [TW-1:0] tw5_q;
  reg signed [TW-1:0] tw5d_i;
  reg signed [TW-1:0] tw5d_q;
  reg signed [35:0] tw_p2[0:3];
  reg signed [TW-1:0] tw_w_i;
  reg signed [TW-1:0] tw_w_q;
  reg [2*TW-1:0] tw_line[0:6];

  function automatic signed [TW-1:0] rhu16;
    input signed [35:0] x;
    input signed [35:0] y;
    input sub;
    reg signed [36:0] total;
    begin
      total = sub ? ({x[35], x} - {y[35], y}) : ({x[35], x} + {y[35], y});
      total = total + 37'sd32768;
      rhu16 = total[TW+15:16];
    end
  endfunction

  always @(posedge clk) begin
    tw_p1[0] <= $signed(rom_t2[17:0]) * $signed(rom_t3[17:0]);
    tw_p1[1] <= $signed(rom_t2[35:18]) * $signed(rom_t3[35:18]);
    tw_p1[2] <= $signed(rom_t2[17:0]) * $signed(rom_t3[35:18]);
    tw_p1[3] <= $signed(rom_t2[35:18]) * $signed(rom_t3[17:0]);
    tw5_i    <= rom_t5[17:0];
    tw5_q    <= rom_t5[35:18];

    tw_a_i   <= rhu16(tw_p1[0], tw_p1[1], 1'b1);
    tw_a_q   <= rhu16(tw_p1[2], tw_p1[3], 1'b0);
    tw5d_i   <= tw5_i;
    tw5d_q   <= tw5_q;

    tw_p2[0] <= tw_a_i * tw5d_i;
    tw_p2[1] <= tw_a_q * tw5d_q;
    tw_p2[2] <= tw_a_i * tw5d_q;
    tw_p2[3] <= tw_a_q * tw5d_i;

    tw_w_i   <= rhu16(tw_p2[0], tw_p2[1], 1'b1);
    tw_w_q   <= rhu16(tw_p2[2], tw_p2[3], 1'b0);

    tw_line[0] <= {tw_w_q, tw_w_i};
    for (ti = 1; ti < 7; ti = ti + 1) begin
      tw_line[ti] <= tw_line[ti-1];
    end
  end

  wire [2:0] tw_tap = {1'b0, radix} + 3'd3;

  assign tw_i = tw_line[tw_tap][TW-1:0];
  assign tw_q = tw_line[tw_tap][2*TW-1:TW];

  // READOUT ORDER
  reg [2:0] digit_q[0:CM_TPD_PASSES-1];
  reg [AW-1:0] ro_addr_q;
  reg [RW-1:0] ro_raddr_q;
  reg [CM_TPD_PASSES-1:0] digit_wrap;
  reg [2:0] carry_pass;
  integer di;

  always @* begin
    for (di = 0; di < CM_TPD_PASSES; di = di + 1) begin
      digit_wrap[di] = (di < npass) &&
          (digit_q[di] == {1'b0, plan_q[di*PSW+CM_TPD_PS_RADIX+:2]} + 3'd1);
    end
    // the first digit selects the bank, so the row counter starts at the second
    digit_wrap[0] = 1'b1;
    carry_pass = 3'd0;
    for (di = CM_TPD_PASSES - 1; di >= 0; di = di - 1) begin
      if (!digit_wrap[di]) begin
        carry_pass = di[2:0];
      end
    end
  end

  // Only the lengths of the pass word are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PSW-1:0] carry_word = plan_q[carry_pass*PSW+:PSW];
  wire [AW:0] ro_step = {1'b0, carry_word[CM_TPD_PS_SUB+:AW]} + {1'b0, carry_word[CM_TPD_PS_LEN+:AW]} -
      quarter1;
  wire [AW:0] ro_next = {1'b0, ro_addr_q} + ro_step;
  /* verilator lint_on UNUSEDSIGNAL */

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
  wire ro_end = (t_q == {2'b00, quarter} - {{(AW - 1) {1'b0}}, 1'b1});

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
      t_q        <= {AW{1'b0}};
      bubble_q   <= 1'b0;
      sc_have_q  <= 2'b00;
      radix      <= 2'd0;
      shift      <= 2'd0;
      len_q      <= {AW{1'b0}};
      sub_q      <= {AW{1'b0}};
      d2_q       <= 10'd0;
      d3_q       <= 10'd0;
      d5_q       <= 7'd0;
      leg_q      <= 3'd0;
      leg_addr_q <= {AW{1'b0}};
      bf_base_q  <= {AW{1'b0}};
      i0_q       <= {AW{1'b0}};
      blk_q      <= {AW{1'b0}};
      base_t2_q  <= 10'd0;
      base_t3_q  <= 10'd0;
      base_t5_q  <= 7'd0;
      leg_t2_q   <= 10'd0;
      leg_t3_q   <= 10'd0;
      leg_t5_q   <= 7'd0;
      ro_addr_q  <= {AW{1'b0}};
      ro_raddr_q <= {RW{1'b0}};
      ro_valid   <= 1'b0;
      ro_head    <= 1'b0;
      ro_last    <= 1'b0;
      ro_lane    <= {CM_TPD_J_W{1'b0}};
      ro_f       <= 17'd0;
      ro_e       <= 4'd0;
      ro_chk     <= {CM_CHK_W{1'b0}};
      for (di = 0; di < CM_TPD_PASSES; di = di + 1) begin
        digit_q[di] <= 3'd0;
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
          st_q   <= eng_abort ? S_FINISH : S_PASS_INIT;
          pass_q <= 3'd0;
        end

        S_PASS_INIT: begin
          radix      <= pass_word[CM_TPD_PS_RADIX+:2];
          shift      <= pass_word[CM_TPD_PS_SHIFT+:2];
          len_q      <= pass_word[CM_TPD_PS_LEN+:AW];
          sub_q      <= pass_word[CM_TPD_PS_SUB+:AW];
          d2_q       <= pass_word[CM_TPD_PS_D2+:10];
          d3_q       <= pass_word[CM_TPD_PS_D3+:10];
          d5_q       <= pass_word[CM_TPD_PS_D5+:7];
          leg_q      <= 3'd0;
          leg_addr_q <= {AW{1'b0}};
          bf_base_q  <= {AW{1'b0}};
          i0_q       <= {AW{1'b0}};
          blk_q      <= {AW{1'b0}};
          base_t2_q  <= 10'd0;
          base_t3_q  <= 10'd0;
          base_t5_q  <= 7'd0;
          leg_t2_q   <= 10'd0;
          leg_t3_q   <= 10'd0;
          leg_t5_q   <= 7'd0;
          st_q       <= eng_abort ? S_FINISH : S_PASS;
        end

        S_PASS: begin
          if (eng_abort) begin
            st_q <= S_FINISH;
          end else if (issue) begin
            if (!leg_end) begin
              leg_q      <= leg_q + 3'd1;
              leg_addr_q <= leg_addr_q + sub_q;
              leg_t2_q   <= leg_t2_q + base_t2_q;
              leg_t3_q   <= add_mod729(leg_t3_q, base_t3_q);
              leg_t5_q   <= add_mod125(leg_t5_q, base_t5_q);
            end else begin
              leg_q    <= 3'd0;
              leg_t2_q <= 10'd0;
              leg_t3_q <= 10'd0;
              leg_t5_q <= 7'd0;
              if (!i0_end) begin
                i0_q       <= i0_q + {{(AW - 1) {1'b0}}, 1'b1};
                bf_base_q  <= bf_base_q + {{(AW - 1) {1'b0}}, 1'b1};
                leg_addr_q <= bf_base_q + {{(AW - 1) {1'b0}}, 1'b1};
                base_t2_q  <= base_t2_q + d2_q;
                base_t3_q  <= add_mod729(base_t3_q, d3_q);
                base_t5_q  <= add_mod125(base_t5_q, d5_q);
              end else begin
                i0_q       <= {AW{1'b0}};
                blk_q      <= blk_next[AW-1:0];
                bf_base_q  <= blk_next[AW-1:0];
                leg_addr_q <= blk_next[AW-1:0];
                base_t2_q  <= 10'd0;
                base_t3_q  <= 10'd0;
                base_t5_q  <= 7'd0;
              end
              if (pass_end) begin
                st_q <= S_DRAIN;
              end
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
            ro_chk    <= chunk_head;
            ro_f      <= sc_f_q[sym_upd];
            ro_e      <= sc_e_q[sym_upd];
            ro_lane   <= j_q;
            t_q       <= {AW{1'b0}};
            ro_addr_q <= {AW{1'b0}};
            for (di = 0; di < CM_TPD_PASSES; di = di + 1) begin
              digit_q[di] <= 3'd0;
            end
            st_q <= S_RO_DATA;
          end
        end

        // a chunk once started is finished so the stream stays framed
        S_RO_DATA: begin
          if (ro_issue_data) begin
            ro_last    <= ro_end;
            ro_raddr_q <= ro_addr_q[RW-1:0] + off_row;
            t_q        <= t_q + {{(AW - 1) {1'b0}}, 1'b1};
            ro_addr_q  <= ro_next[AW-1:0];
            for (di = 0; di < CM_TPD_PASSES; di = di + 1) begin
              if (di < carry_pass) begin
                digit_q[di] <= 3'd0;
              end else if (di[2:0] == carry_pass) begin
                digit_q[di] <= digit_q[di] + 3'd1;
              end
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

  // LANE READ PORT
  assign rd_en   = iss_valid;
  assign rd_all  = ro_valid && !ro_head;
  assign rd_bank = iss_bank;
  assign rd_row  = iss_valid ? iss_row : ro_raddr_q;

  // BANK OWNERSHIP
  wire active = (st_q != S_IDLE);

  assign engine_held = (|pending_q) || active || !tokens_idle;
  assign engine_busy[0] = ((|pending_q) && !owner_bank) || (active && !eng_bank_q);
  assign engine_busy[1] = ((|pending_q) && owner_bank) || (active && eng_bank_q);

endmodule
