module cm_formal_solve (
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

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_solve.rst_n;  // the unit's staged reset
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire chol_l_valid;
  input wire [1:0] chol_l_kind;
  input wire [CM_INFO_IRC_W-1:0] chol_l_info;
  input wire [LAYERS*CM_DEXP_W-1:0] chol_l_dexp;
  input wire [LAYERS*CM_A_W-1:0] chol_l_load;
  input wire [LAYERS-1:0] chol_l_drop;
  input wire comb_release;
  input wire sol_rpt_ready;

  // CONSUMER MODEL
  // Releases one set at a time and only a set that has been committed.
  reg [15:0] release_q;
  wire [15:0] sol_commit_count;
  wire [15:0] in_use = sol_commit_count - release_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 16'd0;
    end else if (ctl_clear) begin
      release_q <= 16'd0;
    end else if (comb_release) begin
      release_q <= release_q + 16'd1;
    end
  end

  // UNIT UNDER PROOF
  wire sol_w_we;
  wire sol_w_set;
  wire [2:0] sol_w_ant;
  wire sol_w_sc_we;
  wire sol_w_sc_set;
  wire [CM_TAG_W-1:0] sol_w_sc_tag;

  cm_solve #(
      .LAYERS  (LAYERS),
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
      .chol_l_data       ({(LAYERS * 2 * CM_A_W) {1'b0}}),
      .sol_hrd_en        (),
      .sol_hrd_set       (),
      .sol_hrd_ant       (),
      .cond_hrd2_data    ({(LAYERS * 32) {1'b0}}),
      .sol_hset_free     (),
      .sol_hset_free_idx (),
      .sol_adv           (),
      .sol_w_we          (sol_w_we),
      .sol_w_set         (sol_w_set),
      .sol_w_ant         (sol_w_ant),
      .sol_w_data        (),
      .sol_w_sc_we       (sol_w_sc_we),
      .sol_w_sc_set      (sol_w_sc_set),
      .sol_w_sc_tag      (sol_w_sc_tag),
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

  // COLUMNS WRITTEN SINCE THE LAST COMMIT
  reg [ANTENNAS-1:0] written_q;
  reg [15:0] commit_seen_q;
  reg known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {ANTENNAS{1'b0}};
      known_q   <= 1'b0;
    end else if (ctl_clear) begin
      written_q <= {ANTENNAS{1'b0}};
      known_q   <= 1'b0;
    end else begin
      known_q       <= 1'b1;
      commit_seen_q <= sol_commit_count;
      if (sol_w_sc_we) begin
        written_q <= {ANTENNAS{1'b0}};
      end else if (sol_w_we) begin
        written_q <= written_q | ({{(ANTENNAS - 1) {1'b0}}, 1'b1} << sol_w_ant);
      end
    end
  end

  // HELPER INVARIANTS
  always @(*) begin
    if (rst_n && !init_q) begin
      assert (!u_solve.o1_last || u_solve.o1_valid);
      assert (!u_solve.o1_w || u_solve.o1_valid);
      // The port copy of the advance equals the advance, and the registered free-set test
      // holds with the release count, which has only grown since it was taken.
      assert (u_solve.port_o1_valid_q == u_solve.o1_valid);
      assert (u_solve.port_o1_last_q == u_solve.o1_last);
      assert (u_solve.port_set_free_q == u_solve.set_free_q);
      assert (u_solve.port_rpt_spare_q == u_solve.rpt_spare_valid_q);
      assert (u_solve.port_rpt_valid_q == u_solve.rpt_valid_q);
      if (!ctl_clear) assert (!u_solve.set_free_q || in_use < 16'd2);
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q && !ctl_clear) begin
      if (sol_w_we || sol_w_sc_we) begin
        assert (in_use < 16'd2);  // only the free set
        assert (sol_w_set == sol_commit_count[0] && sol_w_sc_set == sol_commit_count[0]);
      end
`ifdef COLUMN_CHECK
      if (sol_w_sc_we && !sol_w_sc_tag[CM_TAG_ERASE]) begin
        assert ((written_q | (sol_w_we ? 8'd1 << sol_w_ant : 8'd0)) == {ANTENNAS{1'b1}});  // every column before the commit
      end
`endif
      assert (in_use <= 16'd2);
      if (known_q) begin
        assert (sol_commit_count == commit_seen_q || sol_commit_count == commit_seen_q + 16'd1);
      end
    end
  end

endmodule
