module cm_formal_chol (
    clk,
    rst_in_n,
    ctl_clear,
    sol_adv,
    gram_a_valid,
    gram_a_kind,
    gram_a_info,
    gram_a_dexp,
    gram_a_load,
    gram_a_data,
    chol_l_ready,
    pick
);

  localparam integer LAYERS = 4;

  `include "cm_defs.vh"

  localparam [3:0] LAST_ITEM = LAYERS;

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_chol.rst_n;  // the unit's staged reset
  input wire ctl_clear;
  input wire sol_adv;
  input wire gram_a_valid;
  input wire [1:0] gram_a_kind;
  input wire [CM_INFO_IRC_W-1:0] gram_a_info;
  input wire [LAYERS*CM_DEXP_W-1:0] gram_a_dexp;
  input wire [LAYERS*CM_A_W-1:0] gram_a_load;
  input wire [LAYERS*2*CM_A_W-1:0] gram_a_data;
  input wire chol_l_ready;
  input wire pick;  // track the head taken in this cycle

  // UNIT UNDER PROOF
  wire gram_a_ready;
  wire chol_l_valid;
  wire [1:0] chol_l_kind;
  wire [CM_INFO_IRC_W-1:0] chol_l_info;

  cm_chol #(
      .LAYERS(LAYERS)
  ) u_chol (
      .clk         (clk),
      .rst_in_n    (rst_in_n),
      .ctl_clear   (ctl_clear),
      .sol_adv     (sol_adv),
      .gram_a_valid(gram_a_valid),
      .gram_a_ready(gram_a_ready),
      .gram_a_kind (gram_a_kind),
      .gram_a_info (gram_a_info),
      .gram_a_dexp (gram_a_dexp),
      .gram_a_load (gram_a_load),
      .gram_a_data (gram_a_data),
      .chol_l_valid(chol_l_valid),
      .chol_l_ready(chol_l_ready),
      .chol_l_kind (chol_l_kind),
      .chol_l_info (chol_l_info),
      .chol_l_dexp (),
      .chol_l_load (),
      .chol_l_drop (),
      .chol_l_data ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_in_n);
    else assume (rst_in_n);
  end

  // INPUT FRAMES
  // The Gram array sends a head and then one row per layer, as chol_frame proves.
  wire in_take = gram_a_valid && gram_a_ready && sol_adv;
  wire in_head = in_take && gram_a_kind == CM_KIND_HEAD;
  reg [3:0] in_item_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_item_q <= 4'd0;
    else if (ctl_clear) in_item_q <= 4'd0;
    else if (in_take) in_item_q <= (in_item_q == LAST_ITEM) ? 4'd0 : in_item_q + 4'd1;
  end

  always @(*) begin
    if (!init_q && gram_a_valid)
      assume (gram_a_kind == ((in_item_q == 4'd0) ? CM_KIND_HEAD : CM_KIND_DATA));
  end

  // OUTPUT FRAMES
  wire out_take = chol_l_valid && chol_l_ready && sol_adv;
  wire out_head = out_take && chol_l_kind == CM_KIND_HEAD;
  reg [3:0] out_item_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_item_q <= 4'd0;
    else if (ctl_clear) out_item_q <= 4'd0;
    else if (out_take) out_item_q <= (out_item_q == LAST_ITEM) ? 4'd0 : out_item_q + 4'd1;
  end

  // SETS IN FLIGHT
  // Heads taken and not yet sent, and one head chosen freely whose record must be the
  // one sent after all those taken before it.
  reg [3:0] held_q;
  reg track_q;
  reg [3:0] ahead_q;
  reg [CM_INFO_IRC_W-1:0] track_info_q;
  wire [3:0] held_before = held_q - {3'd0, out_head};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= 4'd0;
      track_q <= 1'b0;
      ahead_q <= 4'd0;
    end else if (ctl_clear) begin
      held_q  <= 4'd0;
      track_q <= 1'b0;
      ahead_q <= 4'd0;
    end else begin
      held_q <= held_q + {3'd0, in_head} - {3'd0, out_head};
      if (track_q && out_head) begin
        if (ahead_q == 4'd0) track_q <= 1'b0;
        ahead_q <= ahead_q - 4'd1;
      end else if (!track_q && in_head && pick) begin
        track_q      <= 1'b1;
        ahead_q      <= held_before;
        track_info_q <= gram_a_info;
      end
    end
  end

  // PAIRS IN FLIGHT
  // Every register of the pair pipeline from the guard back to the issuer, oldest first.
  // Only the control fields below the data are read.
  // At 4 layers stages 2, 1 and 0 hold 2, 2 and 1 alignment registers in front of their 8.
  localparam integer PRE2 = 2;
  localparam integer PRE1 = 2;
  localparam integer PRE0 = 1;
  localparam integer STAGE2_LO = 12;
  localparam integer STAGE1_LO = STAGE2_LO + 8 + PRE2;
  localparam integer STAGE0_LO = STAGE1_LO + 8 + PRE1;
  localparam integer PAIRS = STAGE0_LO + 8 + PRE0 + 1;
  localparam integer META_W = 16;
  localparam integer ENT_LO = 2;
  wire [META_W-1:0] pair[0:PAIRS-1];

  assign pair[0] = u_chol.u_collect.c11_pair[META_W-1:0];
  assign pair[1] = u_chol.u_collect.c10_meta[META_W-1:0];
  assign pair[2] = u_chol.u_collect.c9_meta[META_W-1:0];
  assign pair[PAIRS-1] = u_chol.iss_pair[META_W-1:0];

  genvar gd;
  generate
    for (gd = 0; gd < 9; gd = gd + 1) begin : g_delay
      assign pair[3+gd] = u_chol.u_collect.delay_q[8-gd][META_W-1:0];
    end
    for (gd = 0; gd < 8; gd = gd + 1) begin : g_stage_pairs
      assign pair[STAGE2_LO+gd] = u_chol.g_stage[2].u_stage.pair_q[8-gd][META_W-1:0];
      assign pair[STAGE1_LO+gd] = u_chol.g_stage[1].u_stage.pair_q[8-gd][META_W-1:0];
      assign pair[STAGE0_LO+gd] = u_chol.g_stage[0].u_stage.pair_q[8-gd][META_W-1:0];
    end
    for (gd = 0; gd < PRE2; gd = gd + 1) begin : g_pre2_pairs
      assign pair[STAGE2_LO+8+gd] = u_chol.g_stage[2].u_stage.g_pre.pre_q[PRE2-1-gd][META_W-1:0];
    end
    for (gd = 0; gd < PRE1; gd = gd + 1) begin : g_pre1_pairs
      assign pair[STAGE1_LO+8+gd] = u_chol.g_stage[1].u_stage.g_pre.pre_q[PRE1-1-gd][META_W-1:0];
    end
    for (gd = 0; gd < PRE0; gd = gd + 1) begin : g_pre0_pairs
      assign pair[STAGE0_LO+8+gd] = u_chol.g_stage[0].u_stage.g_pre.pre_q[PRE0-1-gd][META_W-1:0];
    end
  endgenerate

  // A pair of the current pass belongs to the entry after the ones whose last pairs are
  // older, and pairs of an abandoned pass are all older than those of the current one.
  wire cur_gen = u_chol.cur_gen;
  wire [2:0] wr_ptr = u_chol.wr_ptr;
  wire [2:0] issue_ptr = u_chol.issue_ptr;
  wire [2:0] retire_ptr = u_chol.retire_ptr;
  wire [2:0] used = wr_ptr - retire_ptr;
  wire emit_head = u_chol.emit_busy && u_chol.emit_idx == 0;
  reg [5:0] lasts;
  reg current_seen;
  reg pairs_ok;
  integer p;

  always @(*) begin
    lasts = 6'd0;
    current_seen = 1'b0;
    pairs_ok = 1'b1;
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (pair[p][0]) begin
        if (pair[p][1] == cur_gen) begin
          current_seen = 1'b1;
          if (pair[p][ENT_LO+:2] != retire_ptr[1:0] + lasts[1:0]) pairs_ok = 1'b0;
          if (pair[p][5]) lasts = lasts + 6'd1;
        end else if (current_seen) begin
          pairs_ok = 1'b0;
        end
      end
    end
  end

  // HELPER INVARIANTS
  wire [2:0] track_ent = retire_ptr + ahead_q[2:0] - {2'd0, emit_head};

  always @(*) begin
    if (!init_q && !ctl_clear) begin
      assert (used <= 3'd4);
      assert (!u_chol.rx_busy || used < 3'd4);
      assert ({3'd0, issue_ptr - retire_ptr} == lasts + {5'd0, u_chol.iss_busy});
      assert (issue_ptr - retire_ptr <= used);
      if (u_chol.iss_busy) assert (u_chol.iss_ent == issue_ptr[1:0] - 2'd1);
      assert (pairs_ok);
      assert (held_q == {1'b0, used} + {3'd0, u_chol.rx_busy} + {3'd0, emit_head});
      assert (in_item_q <= LAST_ITEM && out_item_q <= LAST_ITEM);
      assert (in_item_q == (u_chol.rx_busy ? {1'b0, u_chol.rx_row} + 4'd1 : 4'd0));
      assert (out_item_q == (u_chol.emit_busy ? {1'b0, u_chol.emit_idx} : 4'd0));
      assert (!u_chol.emit_busy || u_chol.emit_idx <= LAYERS);
      if (track_q) begin
        assert (ahead_q < held_q);
        if (emit_head && ahead_q == 4'd0) assert (u_chol.out_info == track_info_q);
        else assert (u_chol.ent_info[track_ent[1:0]] == track_info_q);
      end
    end
  end

  // PROPERTIES
  // Sets leave once each and in the order they came, with their records, and every set
  // leaves as a head and one row per layer.
  always @(*) begin
    if (!init_q && !ctl_clear) begin
      assert (held_q <= 4'd5);
      if (out_head) assert (held_q != 4'd0);
      if (out_head && track_q && ahead_q == 4'd0) assert (chol_l_info == track_info_q);
      if (chol_l_valid)
        assert (chol_l_kind == ((out_item_q == 4'd0) ? CM_KIND_HEAD : CM_KIND_DATA));
    end
  end

endmodule
