module cm_formal_solve_hbuf (
    clk,
    rst_n,
    clear,
    adv,
    ctl_tab,
    chol_l_valid,
    chol_l_kind,
    chol_l_info,
    chol_l_dexp,
    chol_l_load,
    chol_l_drop,
    chol_l_data,
    retire,
    cond_hrd2_data
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_solve.vh"

  localparam integer NL = LAYERS;
  localparam integer S = SV_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire adv;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire chol_l_valid;
  input wire [1:0] chol_l_kind;
  input wire [CM_INFO_IRC_W-1:0] chol_l_info;
  input wire [NL*CM_DEXP_W-1:0] chol_l_dexp;
  input wire [NL*CM_A_W-1:0] chol_l_load;
  input wire [NL-1:0] chol_l_drop;
  input wire [NL*2*CM_A_W-1:0] chol_l_data;
  input wire retire;
  input wire [NL*32-1:0] cond_hrd2_data;

  // FACTOR STORE AND COLUMN SOURCE, WIRED AS IN CM_SOLVE
  wire chol_l_ready;
  wire [SV_PTR_W-1:0] fill_ptr;
  wire [S*CM_INFO_IRC_W-1:0] slot_info;
  wire [S-1:0] slot_erase;
  wire [S*NL*SV_SHIFT_W-1:0] slot_shift;
  wire sol_hrd_en;
  wire [2:0] sol_hrd_set;
  wire sol_hset_free;
  wire [2:0] sol_hset_free_idx;

  cm_solve_store #(
      .LAYERS  (NL),
      .ANTENNAS(ANTENNAS)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .adv         (adv),
      .ctl_tab     (ctl_tab),
      .chol_l_valid(chol_l_valid),
      .chol_l_ready(chol_l_ready),
      .chol_l_kind (chol_l_kind),
      .chol_l_info (chol_l_info),
      .chol_l_dexp (chol_l_dexp),
      .chol_l_load (chol_l_load),
      .chol_l_drop (chol_l_drop),
      .chol_l_data (chol_l_data),
      .retire      (retire),
      .fill_ptr    (fill_ptr),
      .slot_info   (slot_info),
      .slot_dexp   (),
      .slot_drop   (),
      .slot_erase  (slot_erase),
      .slot_shift  (slot_shift),
      .slot_kappa  (),
      .slot_lambda (),
      .slot_omega  (),
      .slot_mod    (),
      .stage_r     (),
      .fwd_l       (),
      .bwd_l       ()
  );

  cm_solve_source #(
      .LAYERS  (NL),
      .ANTENNAS(ANTENNAS)
  ) u_source (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .adv              (adv),
      .port_adv         (adv),
      .fill_ptr         (fill_ptr),
      .slot_info        (slot_info),
      .slot_erase       (slot_erase),
      .slot_shift       (slot_shift),
      .sol_hrd_en       (sol_hrd_en),
      .sol_hrd_set      (sol_hrd_set),
      .sol_hrd_ant      (),
      .cond_hrd2_data   (cond_hrd2_data),
      .sol_hset_free    (sol_hset_free),
      .sol_hset_free_idx(sol_hset_free_idx),
      .col_tag          (),
      .col_next_slot    (),
      .col_vec          ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // FACTORS WALKED
  // A factor's columns are walked once, and its H~ entry is freed with the last one. The
  // commit pipeline retires a factor only after its walk has ended, because its commit
  // follows the columns that the walk issues.
  wire head = chol_l_valid && chol_l_ready && !u_store.rx_busy && chol_l_kind == CM_KIND_HEAD;
  wire [2:0] head_idx = chol_l_info[CM_INFO_IDX_LO+:3];
  reg [SV_PTR_W-1:0] walked_q;  // factors whose entry has been freed

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walked_q <= {SV_PTR_W{1'b0}};
    else if (clear) walked_q <= {SV_PTR_W{1'b0}};
    else if (sol_hset_free) walked_q <= walked_q + 1'b1;
  end

  always @(*) begin
    if (!init_q && !clear && retire) assume (u_store.retire_q != walked_q);
  end

  // ENTRIES HELD BY THE SOLVER
  // An entry is held from the head record that brings it until the solver frees it. The
  // Cholesky side passes on only entries that the Gram array handed down, each once.
  reg [7:0] held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 8'd0;
    end else if (clear) begin
      held_q <= 8'd0;
    end else begin
      held_q <= (held_q | (head ? 8'd1 << head_idx : 8'd0))
          & ~(sol_hset_free ? 8'd1 << sol_hset_free_idx : 8'd0);
    end
  end

  always @(*) begin
    if (!init_q && head) assume (!held_q[head_idx]);
  end

  // HELPER INVARIANTS
  // Factors from the oldest unfreed one up to the fill pointer, and the one being received,
  // hold distinct entries, which are exactly the held ones. The walk has started every
  // factor below its start pointer and freed all but the one it walks and one whose last
  // column waits in its output register, and no factor is retired before its free.
  wire [SV_PTR_W-1:0] fill = u_store.fill_q;
  wire [SV_PTR_W-1:0] start = u_source.start_ptr;
  wire src_busy = u_source.src_busy;
  wire [SV_T_W-1:0] d1_tag = u_source.d1_tag;
  wire d1_valid = d1_tag[SV_T_VALID];
  wire d1_last = d1_valid && d1_tag[SV_T_LAST];
  wire [SV_SLOT_W-1:0] d1_slot = d1_tag[SV_T_SLOT_LO+:SV_SLOT_W];
  wire [SV_PTR_W-1:0] live_count = fill - walked_q;
  wire [SV_PTR_W-1:0] used = fill - u_store.retire_q;
  wire [SV_PTR_W-1:0] unstarted = fill - start;
  wire [SV_PTR_W-1:0] slots = S;
  reg [7:0] live_bits;
  reg [S-1:0] live;
  reg distinct;
  integer k, m;

  always @(*) begin
    live_bits = 8'd0;
    distinct = 1'b1;
    for (k = 0; k < S; k = k + 1) begin
      live[k] = {1'b0, k[SV_SLOT_W-1:0] - walked_q[SV_SLOT_W-1:0]} < live_count
          || (u_store.rx_busy && k[SV_SLOT_W-1:0] == fill[SV_SLOT_W-1:0]);
    end
    for (k = 0; k < S; k = k + 1) begin
      if (live[k]) live_bits = live_bits | (8'd1 << slot_info[k*CM_INFO_IRC_W+CM_INFO_IDX_LO+:3]);
      for (m = 0; m < S; m = m + 1) begin
        if (k != m && live[k] && live[m]
            && slot_info[k*CM_INFO_IRC_W+CM_INFO_IDX_LO+:3] == slot_info[m*CM_INFO_IRC_W+CM_INFO_IDX_LO+:3])
          distinct = 1'b0;
      end
    end
  end

  always @(*) begin
    if (!init_q && !clear) begin
      assert (used <= slots);
      assert (live_count <= used);
      assert (!u_store.rx_busy || used < slots);
      assert (walked_q == start - {{(SV_PTR_W - 1) {1'b0}}, src_busy}
          - {{(SV_PTR_W - 1) {1'b0}}, d1_last});
      assert (unstarted <= live_count);
      if (src_busy) assert (u_source.src_slot == start[SV_SLOT_W-1:0] - 1'b1);
      if (d1_last) assert (d1_slot == walked_q[SV_SLOT_W-1:0]);
      if (d1_valid && !d1_last) assert (src_busy && d1_slot == u_source.src_slot);
      assert (held_q == live_bits);
      assert (distinct);
    end
  end

  // PROPERTIES
  // The solver reads and frees only an entry that it holds, so it frees each entry once.
  always @(*) begin
    if (!init_q && !clear) begin
      if (sol_hrd_en) assert (held_q[sol_hrd_set]);
      if (sol_hset_free) assert (held_q[sol_hset_free_idx]);
    end
  end

`ifdef COVER
  reg freed_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) freed_q <= 1'b0;
    else if (sol_hset_free) freed_q <= 1'b1;
  end
  always @(*) begin
    if (!init_q) cover (freed_q && sol_hrd_en && retire);
  end
`endif

endmodule
