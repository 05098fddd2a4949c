/* verilator lint_off SYNCASYNCNET */
module cm_solve_sva #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer INFO_W = 135,
    parameter integer TAG_W = 36
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire sol_adv,
    input wire chol_l_ready,
    input wire sol_w_we,
    input wire sol_w_set,
    input wire [$clog2(ANTENNAS)-1:0] sol_w_ant,
    input wire sol_w_sc_we,
    input wire sol_w_sc_set,
    input wire [TAG_W-1:0] sol_w_sc_tag,
    input wire [15:0] sol_commit_count,
    input wire [15:0] comb_release_count,
    input wire sol_rpt_valid,
    input wire sol_rpt_ready,
    input wire [INFO_W-1:0] sol_rpt_info,
    input wire [LAYERS*32-1:0] sol_rpt_sinr,
    input wire [LAYERS*16-1:0] sol_rpt_mu,
    input wire [LAYERS-1:0] sol_rpt_drop,
    input wire [3:0] sol_rpt_vdrop,
    input wire [3:0] rpt_kv,
    input wire inverse_we,
    input wire inverse_read,
    input wire recip_valid,
    input wire [47:0] recip_den,
    input wire [31:0] recip_lambda,
    input wire [15:0] recip_mu,
    input wire scal_en,
    input wire scal_valid,
    input wire [2:0] scal_mod_q26,
    input wire [15:0] scal_llrm,
    input wire [4:0] scal_llrs,
    input wire scal_drop
);

  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer ERASE_BIT = 27;  // erase bit of the tag
  localparam [31:0] NA32 = ANTENNAS;
  localparam [ANT_W:0] NA_COUNT = NA32[ANT_W:0];

  wire [15:0] in_use = sol_commit_count - comb_release_count;

  // COMMIT PROTOCOL
  // A soft reset clears the unit whatever the freeze; allow the cycle after it too.
  reg clear_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_late_q <= 1'b0;
    end else begin
      clear_late_q <= ctl_clear;
    end
  end

  wire in_clear = ctl_clear || clear_late_q;

  a_in_use :
  assert property (@(posedge clk) !rst_n || (in_use <= 16'd2));
  a_write_free :
  assert property (@(posedge clk) !rst_n || !(sol_w_we || sol_w_sc_we) || (in_use < 16'd2));
  a_write_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    sol_w_we || sol_w_sc_we |-> sol_w_set == sol_commit_count[0] &&
                                sol_w_sc_set == sol_commit_count[0]);
  a_commit_step :
  assert property (@(posedge clk) disable iff (!rst_n || in_clear) ##1 sol_commit_count == $past(
      sol_commit_count
  ) + {15'd0, $past(
      sol_w_sc_we
  )});

  // WRITE ORDER: antennas 0 to NA-1, then the scalars; an erased set only the scalars
  reg [ANT_W:0] next_ant;
  reg [15:0] last_seq;
  reg seen_commit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ant    <= {(ANT_W + 1) {1'b0}};
      last_seq    <= 16'd0;
      seen_commit <= 1'b0;
    end else if (ctl_clear) begin
      next_ant    <= {(ANT_W + 1) {1'b0}};
      seen_commit <= 1'b0;
    end else begin
      if (sol_w_sc_we) begin
        next_ant    <= {(ANT_W + 1) {1'b0}};
        last_seq    <= sol_w_sc_tag[15:0];
        seen_commit <= 1'b1;
      end else if (sol_w_we) begin
        next_ant <= next_ant + 1'b1;
      end
    end
  end

  a_ant_order :
  assert property (@(posedge clk) disable iff (!rst_n) sol_w_we |-> {1'b0, sol_w_ant} == next_ant);
  a_full_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    sol_w_sc_we && !sol_w_sc_tag[ERASE_BIT] |-> (next_ant + {{ANT_W{1'b0}}, sol_w_we}) == NA_COUNT);
  a_erased_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    sol_w_sc_we && sol_w_sc_tag[ERASE_BIT] |-> next_ant == 0 && !sol_w_we);
  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sol_w_sc_we && seen_commit |-> sol_w_sc_tag[15:0] == last_seq + 16'd1);

  // FREEZE
  a_frozen_writes :
  assert property (@(posedge clk) !rst_n || sol_adv || !(sol_w_we || sol_w_sc_we || chol_l_ready));
  a_frozen_count :
  assert property (@(posedge clk) disable iff (!rst_n || in_clear) !sol_adv |=> $stable(
      sol_commit_count
  ));

  // REPORT HANDSHAKE
  a_rpt_stable :
  assert property (@(posedge clk) disable iff (!rst_n || in_clear)
    sol_rpt_valid && !sol_rpt_ready |=> sol_rpt_valid && $stable(
      sol_rpt_info
  ) && $stable(
      sol_rpt_sinr
  ) && $stable(
      sol_rpt_mu
  ) && $stable(
      sol_rpt_drop
  ) && $stable(
      sol_rpt_vdrop
  ));

  // Only the virtual positions of a set can add to its dropped virtual count.
  a_rpt_vdrop :
  assert property (@(posedge clk) disable iff (!rst_n) sol_rpt_valid |-> sol_rpt_vdrop <= rpt_kv);

  // INVERSE ROWS
  // The scalar pipeline reads M a row per cycle after the last unit column, and the next
  // set's unit columns come after its antenna columns, so a write never meets a read.
  a_inverse_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(inverse_we && inverse_read));

  // CELL INPUT RANGES
  a_recip_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    recip_valid |-> recip_den != 0 && recip_lambda != 0 && recip_mu != 0);

  // LLR-SCALE DROP
  // The RTL tests a bound on the SINR code. Here the flag is checked against the product
  // form of the numerics, with the modulation carried from Q26 to the output at Q30.
  reg [2:0] mod_q27, mod_q28, mod_q29, mod_q30;

  always @(posedge clk) begin
    if (scal_en) begin
      mod_q27 <= scal_mod_q26;
      mod_q28 <= mod_q27;
      mod_q29 <= mod_q28;
      mod_q30 <= mod_q29;
    end
  end

  function automatic [23:0] demap_dmax(input [2:0] modulation);
    case (modulation)
      3'd0: demap_dmax = 24'd370720;
      3'd2: demap_dmax = 24'd812592;
      3'd3: demap_dmax = 24'd3299456;
      3'd4: demap_dmax = 24'd13212992;
      default: demap_dmax = 24'd185360;
    endcase
  endfunction

  wire [39:0] llr_reach = scal_llrm * demap_dmax(mod_q30);
  wire llr_silent = (scal_llrs == 5'd0) ? (scal_llrm == 16'd0) :
      (llr_reach < (40'd1 << (scal_llrs - 5'd1)));

  a_llr_drop :
  assert property (@(posedge clk) disable iff (!rst_n) scal_valid |-> scal_drop == llr_silent);

  c_no_free_set :
  cover property (@(posedge clk) disable iff (!rst_n) !sol_adv);
  c_erased_commit :
  cover property (@(posedge clk) disable iff (!rst_n) sol_w_sc_we && sol_w_sc_tag[ERASE_BIT]);

endmodule

bind cm_solve cm_solve_sva #(
    .LAYERS  (LAYERS),
    .ANTENNAS(ANTENNAS),
    .INFO_W  (CM_INFO_IRC_W)
) u_solve_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_clear         (ctl_clear),
    .sol_adv           (sol_adv),
    .chol_l_ready      (chol_l_ready),
    .sol_w_we          (sol_w_we),
    .sol_w_set         (sol_w_set),
    .sol_w_ant         (sol_w_ant),
    .sol_w_sc_we       (sol_w_sc_we),
    .sol_w_sc_set      (sol_w_sc_set),
    .sol_w_sc_tag      (sol_w_sc_tag),
    .sol_commit_count  (sol_commit_count),
    .comb_release_count(comb_release_count),
    .sol_rpt_valid     (sol_rpt_valid),
    .sol_rpt_ready     (sol_rpt_ready),
    .sol_rpt_info      (sol_rpt_info),
    .sol_rpt_sinr      (sol_rpt_sinr),
    .sol_rpt_mu        (sol_rpt_mu),
    .sol_rpt_drop      (sol_rpt_drop),
    .sol_rpt_vdrop     (sol_rpt_vdrop),
    .rpt_kv            (sol_rpt_info[CM_INFO_KV_LO+:4]),
    .inverse_we        (u_inverse.unit_we),
    .inverse_read      (scal_run),
    .recip_valid       (u_scalar.valid_q[17]),
    .recip_den         (u_scalar.u_ratio.q17_den_x),
    .recip_lambda      (u_scalar.u_ratio.q17_lambda_x),
    .recip_mu          (u_scalar.u_ratio.q17_mu_x),
    .scal_en           (sol_adv),
    .scal_valid        (u_scalar.out_valid),
    .scal_mod_q26      (u_scalar.mod_q[26]),
    .scal_llrm         (u_scalar.out_llrm),
    .scal_llrs         (u_scalar.out_llrs),
    .scal_drop         (u_scalar.out_drop)
);
