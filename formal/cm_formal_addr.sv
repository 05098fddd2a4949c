module cm_formal_addr (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    bank_ctx_valid,
    rd_full,
    rd_job,
    img_full
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  localparam integer JOB_W = 58 + 16 * LAYERS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [1:0] bank_ctx_valid;
  input wire rd_full;
  input wire [JOB_W-1:0] rd_job;
  input wire img_full;

  // UNIT UNDER PROOF
  wire rd_release;
  wire img_valid;
  wire [39:0] img_addr;
  wire [14:0] img_bytes;
  wire [4:0] img_alloc;

  cm_wr_sched #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .ctl_abort         (ctl_abort),
      .bank_ctx_valid    (bank_ctx_valid),
      .bank_ctx          ({(2 * WR_CTX_W) {1'b0}}),
      .rd_buf            (),
      .rd_release        (rd_release),
      .rd_full           (rd_full),
      .rd_data           ({(12 * LAYERS * 64) {1'b0}}),
      .rd_job            (rd_job),
      .wr_prb_retire     (),
      .wr_prb_retire_bank(),
      .ev_chunk_valid    (),
      .ev_chunk_ctx      (),
      .ev_chunk_alloc    (),
      .ev_chunk_j        (),
      .ev_chunk_erase    (),
      .ev_chunk_flags    (),
      .ev_chunk_sat      (),
      .ev_chunk_zero     (),
      .ev_tp_prb_valid   (),
      .ev_prb_valid      (),
      .ev_prb_ctx        (),
      .ev_last_valid     (),
      .ev_last_ctx       (),
      .img_valid         (img_valid),
      .img_full          (img_full),
      .img_addr          (img_addr),
      .img_bytes         (img_bytes),
      .img_ctx           (),
      .img_alloc         (img_alloc),
      .img_data          (),
      .busy              ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // EXPECTED CHUNK AT ISSUE
  // The record is picked by a compare chain of its own rather than the unit's indexed
  // part select.
  wire job_bank = rd_job[WR_JOB_BANK];
  wire [8:0] job_prb = rd_job[WR_JOB_PRB_LO+:9];
  wire [23:0] job_amap = rd_job[WR_JOB_AMAP_LO+:24];
  wire [3:0] job_sym = rd_job[WR_JOB_SYM_LO+:4];
  wire [13:0] sym_below = (14'd1 << job_sym) - 14'd1;
  wire [CM_BANK_W-1:0] bank_tab = job_bank ? ctl_tab[CM_BANK_W+:CM_BANK_W] : ctl_tab[0+:CM_BANK_W];
  wire issue = u_sched.issue && !u_sched.p_tp;
  wire [4:0] pick = u_sched.pick;
  wire adv = !u_sched.stall;

  reg [CM_AR_W-1:0] rec;
  reg [3:0] exp_j;
  reg [3:0] exp_syms;
  integer a;
  integer t;

  always @(*) begin
    rec = {CM_AR_W{1'b0}};
    for (a = 0; a < ALLOCS; a = a + 1) begin
      if (pick == a[4:0]) begin
        rec = bank_tab[CM_SR_W+a*CM_AR_W+:CM_AR_W];
      end
    end
    exp_j = 4'd0;
    exp_syms = 4'd0;
    for (t = 0; t < 14; t = t + 1) begin
      exp_j = exp_j + {3'd0, rec[CM_AR_BITMAP_LO+t] & sym_below[t]};
      exp_syms = exp_syms + {3'd0, rec[CM_AR_BITMAP_LO+t]};
    end
  end

  wire [8:0] exp_n = job_prb - rec[CM_AR_PRB0_LO+:9];
  wire [8:0] exp_nprb = rec[CM_AR_NPRB_LO+:9];
  wire [14:0] exp_chunk = rec[CM_AR_CHUNK_LO+:15];
  wire [39:0] exp_base = rec[CM_AR_LLRBASE_LO+:40];

  // REFERENCE PIPELINE
  // The reference loads in every cycle that the unit's stages advance, valid or not, and
  // starts equal to them, so every stage is equal to it in every cycle. Unconditional
  // equalities let the solver substitute one for the other, which keeps the products
  // from being compared bit by bit.
  reg [4:0] ref1_alloc, ref2_alloc, ref3_alloc, ref4_alloc;
  reg [3:0] ref1_j;
  reg [8:0] ref1_n, ref1_nprb;
  reg [12:0] ref2_idx;
  reg [27:0] ref3_off;
  reg [39:0] ref4_addr;
  reg [14:0] ref1_chunk, ref2_chunk, ref3_chunk, ref4_chunk;
  reg [39:0] ref1_base, ref2_base, ref3_base;

  always @(posedge clk) begin
    if (adv) begin
      ref1_alloc <= pick;
      ref1_j <= exp_j;
      ref1_n <= exp_n;
      ref1_nprb <= exp_nprb;
      ref1_chunk <= exp_chunk;
      ref1_base <= exp_base;

      ref2_alloc <= ref1_alloc;
      ref2_idx <= {9'd0, ref1_j} * {4'd0, ref1_nprb} + {4'd0, ref1_n};
      ref2_chunk <= ref1_chunk;
      ref2_base <= ref1_base;

      ref3_alloc <= ref2_alloc;
      ref3_off <= {15'd0, ref2_idx} * {13'd0, ref2_chunk};
      ref3_chunk <= ref2_chunk;
      ref3_base <= ref2_base;

      ref4_alloc <= ref3_alloc;
      ref4_addr <= ref3_base + {12'd0, ref3_off};
      ref4_chunk <= ref3_chunk;
    end
  end

  wire ref_equal = u_sched.s1_alloc_q == ref1_alloc && u_sched.s1_j_q == ref1_j
      && u_sched.s1_diff_q == ref1_n && u_sched.s1_n_q == ref1_nprb
      && u_sched.s1_chunk_q == ref1_chunk && u_sched.s1_base_q == ref1_base
      && u_sched.s2_alloc_q == ref2_alloc && u_sched.s2_idx_q == ref2_idx
      && u_sched.s2_chunk_q == ref2_chunk && u_sched.s2_base_q == ref2_base
      && u_sched.s3_alloc_q == ref3_alloc && u_sched.s3_off_q == ref3_off
      && u_sched.s3_chunk_q == ref3_chunk && u_sched.s3_base_q == ref3_base
      && u_sched.s4_alloc_q == ref4_alloc && u_sched.s4_addr_q == ref4_addr
      && u_sched.s4_chunk_q == ref4_chunk;

  // ENVIRONMENT
  // The job's allocation map holds only allocations whose PRB range contains the staged
  // PRB, and the staged symbol is below 14. A chunk is issued only for an admitted
  // allocation of the map with data on the staged symbol, which wr_chunk proves. The
  // table may change in any cycle, because the expected chunk is taken in the cycle of
  // its issue.
  reg [ALLOCS-1:0] on_symbol;
  reg [13:0] bitmap;

  always @(*) begin
    for (a = 0; a < ALLOCS; a = a + 1) begin
      bitmap = bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_BITMAP_LO+:14];
      on_symbol[a] = job_amap[a] && bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_ACTIVE] && bitmap[job_sym];
    end
  end

  always @(*) begin
    if (init_q) assume (!rst_n && ref_equal);
    else assume (rst_n);
    if (issue) assume (on_symbol[pick]);
    if (rd_full || issue) begin
      assume (job_sym < 4'd14);
      for (a = 0; a < ALLOCS; a = a + 1) begin
        if (job_amap[a] && bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_ACTIVE]) begin
          assume (job_prb >= bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_PRB0_LO+:9]);
          assume (job_prb - bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_PRB0_LO+:9]
              < bank_tab[CM_SR_W+a*CM_AR_W+CM_AR_NPRB_LO+:9]);
        end
      end
    end
  end

  // HELPER INVARIANTS
  // Every stage register equals its reference in every cycle.
  always @(*) begin
    assert (ref_equal);
  end

  // PROPERTIES
  // Every chunk leaves with the address and size of the record it was issued for, and its
  // index is inside the allocation's N S chunks.
  always @(*) begin
    if (rst_n && !init_q && !ctl_clear) begin
      if (issue) assert (exp_n < exp_nprb && exp_j < exp_syms);
      if (img_valid) begin
        assert (img_alloc == ref4_alloc);
        assert (img_addr == ref4_addr && img_bytes == ref4_chunk);
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) begin
      cover (u_sched.s2_v_q && u_sched.s2_alloc_q == 5'd7 && u_sched.s2_idx_q == 13'd9);
      cover (img_valid && img_alloc == 5'd7 && img_bytes == 15'd96 && !img_full);
    end
  end
`endif

endmodule
