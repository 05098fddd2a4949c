module cm_miter_tpd_in (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    comb_t_valid,
    comb_t_kind,
    comb_t_hdr,
    comb_t_sym,
    comb_t_lvalid,
    comb_t_data,
    comb_t_mu,
    comb_t_var,
    comb_t_flags,
    engine_held,
    engine_busy,
    store_busy,
    re_ready
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_tpd.vh"

  localparam integer LAYERS = 4;
  localparam integer ALLOCS = 24;
  localparam integer FLAGS = ALLOCS * CM_TPD_LANES;

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_gold.rst_n;  // the unit's staged reset
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire comb_t_valid;
  input wire [1:0] comb_t_kind;
  input wire [CM_HDR_W-1:0] comb_t_hdr;
  input wire [CM_SYM_W-1:0] comb_t_sym;
  input wire [LAYERS-1:0] comb_t_lvalid;
  input wire [LAYERS*32-1:0] comb_t_data;
  input wire [LAYERS*CM_MU_W-1:0] comb_t_mu;
  input wire [LAYERS*CM_VAR_W-1:0] comb_t_var;
  input wire [7:0] comb_t_flags;
  input wire engine_held;
  input wire [1:0] engine_busy;
  input wire [1:0] store_busy;
  input wire re_ready;

  // BOTH COPIES
  /* verilator lint_off UNUSEDSIGNAL */
  wire gold_ready;
  wire gate_ready;
  wire gold_re_valid;
  wire gate_re_valid;
  wire gold_re_tab;
  wire gate_re_tab;
  wire [CM_TPD_J_W-1:0] gold_re_lane;
  wire [CM_TPD_J_W-1:0] gate_re_lane;
  wire [CM_TPD_ADDR_W-1:0] gold_re_addr;
  wire [CM_TPD_ADDR_W-1:0] gate_re_addr;
  wire [CM_PRB_W-1:0] gold_re_nprb;
  wire [CM_PRB_W-1:0] gate_re_nprb;
  wire [CM_TPD_ADDR_W-1:0] gold_re_off;
  wire [CM_TPD_ADDR_W-1:0] gate_re_off;
  wire [2*CM_TPD_Z_W-1:0] gold_re_data;
  wire [2*CM_TPD_Z_W-1:0] gate_re_data;
  wire gold_done_valid;
  wire gate_done_valid;
  wire [CM_ALLOC_IDX_W-1:0] gold_done_alloc;
  wire [CM_ALLOC_IDX_W-1:0] gate_done_alloc;
  wire gold_owner;
  wire gate_owner;
  wire [1:0] gold_busy;
  wire [1:0] gate_busy;
  wire [ALLOCS*2*CM_TPD_SM_W-1:0] gold_sum_mu;
  wire [ALLOCS*2*CM_TPD_SM_W-1:0] gate_sum_mu;
  wire [ALLOCS*2*CM_TPD_SQ_W-1:0] gold_sum_sq;
  wire [ALLOCS*2*CM_TPD_SQ_W-1:0] gate_sum_sq;
  wire [FLAGS-1:0] gold_burst;
  wire [FLAGS-1:0] gate_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FLAGS-1:0] gold_erased;
  wire [FLAGS-1:0] gate_erased;

  cm_tpd_in #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_gold (
      .clk          (clk),
      .rst_in_n     (rst_in_n),
      .ctl_clear    (ctl_clear),
      .ctl_tab      (ctl_tab),
      .ctl_abort    (ctl_abort),
      .comb_t_valid (comb_t_valid),
      .comb_t_ready (gold_ready),
      .comb_t_kind  (comb_t_kind),
      .comb_t_hdr   (comb_t_hdr),
      .comb_t_sym   (comb_t_sym),
      .comb_t_lvalid(comb_t_lvalid),
      .comb_t_data  (comb_t_data),
      .comb_t_mu    (comb_t_mu),
      .comb_t_var   (comb_t_var),
      .comb_t_flags (comb_t_flags),
      .engine_held  (engine_held),
      .store_busy   (store_busy),
      .re_valid     (gold_re_valid),
      .re_ready     (re_ready),
      .re_tab       (gold_re_tab),
      .re_lane      (gold_re_lane),
      .re_addr      (gold_re_addr),
      .re_nprb      (gold_re_nprb),
      .re_off       (gold_re_off),
      .re_data      (gold_re_data),
      .done_valid   (gold_done_valid),
      .done_alloc   (gold_done_alloc),
      .owner_bank   (gold_owner),
      .engine_busy  (engine_busy),
      .tpd_bank_busy(gold_busy),
      .sum_mu       (gold_sum_mu),
      .sum_sq       (gold_sum_sq),
      .sym_burst    (gold_burst),
      .sym_erased   (gold_erased)
  );

  cm_tpd_in_mutant #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_gate (
      .clk          (clk),
      .rst_in_n     (rst_in_n),
      .ctl_clear    (ctl_clear),
      .ctl_tab      (ctl_tab),
      .ctl_abort    (ctl_abort),
      .comb_t_valid (comb_t_valid),
      .comb_t_ready (gate_ready),
      .comb_t_kind  (comb_t_kind),
      .comb_t_hdr   (comb_t_hdr),
      .comb_t_sym   (comb_t_sym),
      .comb_t_lvalid(comb_t_lvalid),
      .comb_t_data  (comb_t_data),
      .comb_t_mu    (comb_t_mu),
      .comb_t_var   (comb_t_var),
      .comb_t_flags (comb_t_flags),
      .engine_held  (engine_held),
      .store_busy   (store_busy),
      .re_valid     (gate_re_valid),
      .re_ready     (re_ready),
      .re_tab       (gate_re_tab),
      .re_lane      (gate_re_lane),
      .re_addr      (gate_re_addr),
      .re_nprb      (gate_re_nprb),
      .re_off       (gate_re_off),
      .re_data      (gate_re_data),
      .done_valid   (gate_done_valid),
      .done_alloc   (gate_done_alloc),
      .owner_bank   (gate_owner),
      .engine_busy  (engine_busy),
      .tpd_bank_busy(gate_busy),
      .sum_mu       (gate_sum_mu),
      .sum_sq       (gate_sum_sq),
      .sym_burst    (gate_burst),
      .sym_erased   (gate_erased)
  );

  // RESET IN THE FIRST CYCLE
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_in_n);
  end

  // FLAGS STARTED SINCE RESET
  // A flag is started by the side item of its symbol on the allocation's first PRB, which
  // writes it without reading it. No flag is written in the clear cycle.
  reg [FLAGS-1:0] started_q;
  wire start = u_gold.s2_valid && u_gold.s2_init && !ctl_clear;
  wire [8:0] start_index = u_gold.flag_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= {FLAGS{1'b0}};
    end else if (start && (start_index < FLAGS)) begin
      started_q[start_index] <= 1'b1;
    end
  end

  // EQUAL STATE
  // The registers that reach the flag writes are asserted equal too, in every cycle. They
  // are reset or loaded by the same logic from the same inputs, and with them the property
  // is inductive.
  always @(*) begin
    assert (u_gold.alive_q == u_gate.alive_q);
    assert (u_gold.cur_bank_q == u_gate.cur_bank_q);
    assert (u_gold.cur_prb_q == u_gate.cur_prb_q);
    assert (u_gold.cur_owner_q == u_gate.cur_owner_q);
    assert (u_gold.it_valid_q == u_gate.it_valid_q);
    assert (u_gold.it_side_q == u_gate.it_side_q);
    assert (u_gold.it_sym_q == u_gate.it_sym_q);
    assert (u_gold.it_mask_q == u_gate.it_mask_q);
    assert (u_gold.it_flags_q == u_gate.it_flags_q);
    assert (gold_re_valid == gate_re_valid);
    assert (gold_owner == gate_owner);
    assert (u_gold.open_q == u_gate.open_q);
    assert (gold_done_valid == gate_done_valid);
    assert (u_gold.s1_valid == u_gate.s1_valid);
    assert (u_gold.s1_alloc == u_gate.s1_alloc);
    assert (u_gold.s1_j == u_gate.s1_j);
    assert (u_gold.s1_init == u_gate.s1_init);
    assert (u_gold.s1_last == u_gate.s1_last);
    assert (u_gold.s1_erased == u_gate.s1_erased);
    assert (u_gold.s2_valid == u_gate.s2_valid);
    assert (u_gold.s2_alloc == u_gate.s2_alloc);
    assert (u_gold.s2_j == u_gate.s2_j);
    assert (u_gold.s2_init == u_gate.s2_init);
    assert (u_gold.s2_last == u_gate.s2_last);
    assert (u_gold.s2_erased == u_gate.s2_erased);
  end

  // EQUAL FLAGS
  // No other output has a path from the erased flags.
  // The sequencer reads the flags only after the last PRB of an allocation.
  integer k;

  always @(*) begin
    if (!init_q) begin
      for (k = 0; k < FLAGS; k = k + 1) begin
        if (started_q[k]) assert (gold_erased[k] == gate_erased[k]);
      end
    end
  end

endmodule
