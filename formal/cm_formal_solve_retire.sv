module cm_formal_solve_retire (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_tab,
    chol_l_valid,
    chol_l_kind,
    chol_l_info,
    chol_l_dexp,
    chol_l_load,
    chol_l_drop,
    comb_release,
    sol_rpt_ready
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_solve.vh"

  localparam integer NL = LAYERS;
  localparam [SV_PTR_W-1:0] SLOTS = SV_SLOTS;

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_solve.rst_n;  // the unit's staged reset
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire chol_l_valid;
  input wire [1:0] chol_l_kind;
  input wire [CM_INFO_IRC_W-1:0] chol_l_info;
  input wire [NL*CM_DEXP_W-1:0] chol_l_dexp;
  input wire [NL*CM_A_W-1:0] chol_l_load;
  input wire [NL-1:0] chol_l_drop;
  input wire comb_release;
  input wire sol_rpt_ready;

  // CONSUMER MODEL
  reg [15:0] release_q;
  wire [15:0] sol_commit_count;
  wire [15:0] in_use = sol_commit_count - release_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= 16'd0;
    else if (ctl_clear) release_q <= 16'd0;
    else if (comb_release) release_q <= release_q + 16'd1;
  end

  // UNIT UNDER PROOF
  wire sol_hset_free;
  wire sol_w_sc_we;

  cm_solve #(
      .LAYERS  (NL),
      .ANTENNAS(ANTENNAS)
  ) u_solve (
      .clk               (clk),
      .rst_in_n          (rst_in_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .chol_l_valid      (chol_l_valid),
      .chol_l_ready      (),
      .chol_l_kind       (chol_l_kind),
      .chol_l_info       (chol_l_info),
      .chol_l_dexp       (chol_l_dexp),
      .chol_l_load       (chol_l_load),
      .chol_l_drop       (chol_l_drop),
      .chol_l_data       ({(NL * 2 * CM_A_W) {1'b0}}),
      .sol_hrd_en        (),
      .sol_hrd_set       (),
      .sol_hrd_ant       (),
      .cond_hrd2_data    ({(NL * 32) {1'b0}}),
      .sol_hset_free     (sol_hset_free),
      .sol_hset_free_idx (),
      .sol_adv           (),
      .sol_w_we          (),
      .sol_w_set         (),
      .sol_w_ant         (),
      .sol_w_data        (),
      .sol_w_sc_we       (sol_w_sc_we),
      .sol_w_sc_set      (),
      .sol_w_sc_tag      (),
      .sol_w_sc_data     (),
      .sol_commit_count  (sol_commit_count),
      .comb_release_count(release_q),
      .sol_rpt_valid     (),
      .sol_rpt_ready     (sol_rpt_ready),
      .sol_rpt_info      (),
      .sol_rpt_sinr      (),
      .sol_rpt_mu        (),
      .sol_rpt_drop      (),
      .sol_rpt_vdrop     ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_in_n);
    else assume (rst_in_n);
    assume (!comb_release || in_use != 16'd0);
  end

  // FREES AND COMMITS
  // The commit of a factor retires its slot in the store.
  reg [SV_PTR_W-1:0] freed_q;
  reg [SV_PTR_W-1:0] committed_q;
  wire [SV_PTR_W-1:0] ahead = freed_q - committed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q     <= {SV_PTR_W{1'b0}};
      committed_q <= {SV_PTR_W{1'b0}};
    end else if (ctl_clear) begin
      freed_q     <= {SV_PTR_W{1'b0}};
      committed_q <= {SV_PTR_W{1'b0}};
    end else begin
      if (sol_hset_free) freed_q <= freed_q + 1'b1;
      if (sol_w_sc_we) committed_q <= committed_q + 1'b1;
    end
  end

  // LAST COLUMNS IN FLIGHT
  // Every tag register from the walk's output to the commit, oldest last.
  localparam integer STAGE_TAGS = 6;
  localparam integer TAGS = 2 + 2 * NL * STAGE_TAGS;
  wire [SV_T_W-1:0] tag[0:TAGS-1];

  assign tag[0] = u_solve.u_source.col_tag;
  assign tag[1+NL*STAGE_TAGS] = u_solve.mid_tag;

  genvar gk;
  generate
    for (gk = 0; gk < NL; gk = gk + 1) begin : g_stage
      assign tag[1+gk*STAGE_TAGS+0] = u_solve.g_fwd[gk].u_stage.c1_tag;
      assign tag[1+gk*STAGE_TAGS+1] = u_solve.g_fwd[gk].u_stage.c2_tag;
      assign tag[1+gk*STAGE_TAGS+2] = u_solve.g_fwd[gk].u_stage.c3_tag;
      assign tag[1+gk*STAGE_TAGS+3] = u_solve.g_fwd[gk].u_stage.c4_tag;
      assign tag[1+gk*STAGE_TAGS+4] = u_solve.g_fwd[gk].u_stage.c5_tag;
      assign tag[1+gk*STAGE_TAGS+5] = u_solve.g_fwd[gk].u_stage.c6_tag;
      assign tag[2+(NL+gk)*STAGE_TAGS+0] = u_solve.g_bwd[gk].u_stage.c1_tag;
      assign tag[2+(NL+gk)*STAGE_TAGS+1] = u_solve.g_bwd[gk].u_stage.c2_tag;
      assign tag[2+(NL+gk)*STAGE_TAGS+2] = u_solve.g_bwd[gk].u_stage.c3_tag;
      assign tag[2+(NL+gk)*STAGE_TAGS+3] = u_solve.g_bwd[gk].u_stage.c4_tag;
      assign tag[2+(NL+gk)*STAGE_TAGS+4] = u_solve.g_bwd[gk].u_stage.c5_tag;
      assign tag[2+(NL+gk)*STAGE_TAGS+5] = u_solve.g_bwd[gk].u_stage.c6_tag;
    end
  endgenerate

  reg [7:0] lasts;
  integer t;

  always @(*) begin
    lasts = {7'd0, u_solve.o1_last};
    for (t = 0; t < TAGS; t = t + 1) begin
      if (tag[t][SV_T_VALID] && tag[t][SV_T_LAST]) lasts = lasts + 8'd1;
    end
  end

  // HELPER INVARIANTS
  // The store's slots run from the retired ones through the walked ones to the filled
  // ones, and the walk has freed every slot it started but the one it walks and one
  // whose last column waits in its output register.
  wire [SV_PTR_W-1:0] fill = u_solve.u_store.fill_q;
  wire [SV_PTR_W-1:0] retired = u_solve.u_store.retire_q;
  wire [SV_PTR_W-1:0] start = u_solve.u_source.start_ptr;
  wire src_busy = u_solve.u_source.src_busy;
  wire [SV_T_W-1:0] d1_tag = u_solve.u_source.d1_tag;
  wire d1_last = d1_tag[SV_T_VALID] && d1_tag[SV_T_LAST];
  wire [SV_PTR_W-1:0] used = fill - retired;

  always @(*) begin
    if (!init_q && !ctl_clear) begin
      assert (committed_q == retired);
      assert (freed_q == start - {{(SV_PTR_W - 1) {1'b0}}, src_busy}
          - {{(SV_PTR_W - 1) {1'b0}}, d1_last});
      assert ({{(8 - SV_PTR_W) {1'b0}}, ahead} == lasts);
      assert (used <= SLOTS);
      assert (!u_solve.u_store.rx_busy || used < SLOTS);
      assert (fill - freed_q <= used);
      assert (fill - start <= fill - freed_q);
      assert (!u_solve.o1_last || u_solve.o1_valid);
      // The port copy of the advance equals the advance.
      assert (u_solve.port_o1_valid_q == u_solve.o1_valid);
      assert (u_solve.port_o1_last_q == u_solve.o1_last);
      assert (u_solve.port_set_free_q == u_solve.set_free_q);
      assert (u_solve.port_rpt_spare_q == u_solve.rpt_spare_valid_q);
      assert (u_solve.port_rpt_valid_q == u_solve.rpt_valid_q);
    end
  end

  // PROPERTIES
  // A factor commits only once the walk has freed its entry, so the commits never pass
  // the frees.
  always @(*) begin
    if (!init_q && !ctl_clear) begin
      assert (ahead <= SLOTS);
      if (sol_w_sc_we) assert (ahead != {SV_PTR_W{1'b0}});
    end
  end

`ifdef COVER
  // A commit with no other factor freed ahead of it
  always @(*) begin
    if (!init_q) cover (sol_w_sc_we && ahead == 1 && committed_q != 0);
  end
`endif

endmodule
