module cm_formal_comb (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    cond_smp_valid,
    cond_smp_kind,
    cond_smp_hdr,
    cond_smp_sexp,
    cond_smp_epow,
    sol_w_we,
    sol_w_ant,
    sol_commit,
    sol_w_sc_tag_rest,
    comb_x_ready,
    comb_t_ready
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_comb.rst_n;  // the unit's staged reset
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire cond_smp_valid;
  input wire [1:0] cond_smp_kind;
  input wire [255:0] cond_smp_hdr;
  input wire [7:0] cond_smp_sexp;
  input wire [CM_POW_W-1:0] cond_smp_epow;
  input wire sol_w_we;
  input wire [2:0] sol_w_ant;
  input wire sol_commit;
  input wire [31:0] sol_w_sc_tag_rest;
  input wire comb_x_ready;
  input wire comb_t_ready;

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  // PRODUCER MODEL
  // Commits in sequence and writes only the free set, as the commit protocol allows.
  reg [15:0] commit_q;
  wire [15:0] comb_release_count;
  wire [15:0] in_use = commit_q - comb_release_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 16'd0;
    end else if (ctl_clear) begin
      commit_q <= 16'd0;
    end else if (sol_commit) begin
      commit_q <= commit_q + 16'd1;
    end
  end

  wire [CM_TAG_W-1:0] sc_tag = {sol_w_sc_tag_rest[CM_TAG_W-17:0], commit_q};

  // Shadow of each set: the sequence number it holds and whether it is intact.
  reg [15:0] shadow_seq_q[0:1];
  reg shadow_ok_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_ok_q[0] <= 1'b0;
      shadow_ok_q[1] <= 1'b0;
    end else if (ctl_clear) begin
      shadow_ok_q[0] <= 1'b0;
      shadow_ok_q[1] <= 1'b0;
    end else if (sol_commit) begin
      shadow_ok_q[commit_q[0]]  <= 1'b1;
      shadow_seq_q[commit_q[0]] <= commit_q;
    end else if (sol_w_we) begin
      shadow_ok_q[commit_q[0]] <= 1'b0;
    end
  end

  // UNIT UNDER PROOF
  wire cond_smp_ready;

  cm_comb #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_comb (
      .clk                 (clk),
      .rst_in_n            (rst_in_n),
      .ctl_clear           (ctl_clear),
      .ctl_tab             (ctl_tab),
      .ctl_abort           (ctl_abort),
      .ctl_cfg_burst_thresh(16'd0),
      .cond_smp_valid      (cond_smp_valid),
      .cond_smp_ready      (cond_smp_ready),
      .cond_smp_kind       (cond_smp_kind),
      .cond_smp_hdr        (cond_smp_hdr),
      .cond_smp_sexp       (cond_smp_sexp),
      .cond_smp_epow       (cond_smp_epow),
      .cond_smp_data       ({(8 * ANTENNAS) {1'b0}}),
      .sol_w_we            (sol_w_we),
      .sol_w_set           (commit_q[0]),
      .sol_w_ant           (sol_w_ant),
      .sol_w_data          ({(LAYERS * 32) {1'b0}}),
      .sol_w_sc_we         (sol_commit),
      .sol_w_sc_set        (commit_q[0]),
      .sol_w_sc_tag        (sc_tag),
      .sol_w_sc_data       ({(LAYERS * CM_SC_W) {1'b0}}),
      .sol_commit_count    (commit_q),
      .comb_release_count  (comb_release_count),
      .comb_x_valid        (),
      .comb_x_ready        (comb_x_ready),
      .comb_x_kind         (),
      .comb_x_hdr          (),
      .comb_x_sym          (),
      .comb_x_lvalid       (),
      .comb_x_data         (),
      .comb_x_scal         (),
      .comb_x_flags        (),
      .comb_t_valid        (),
      .comb_t_ready        (comb_t_ready),
      .comb_t_kind         (),
      .comb_t_hdr          (),
      .comb_t_sym          (),
      .comb_t_lvalid       (),
      .comb_t_data         (),
      .comb_t_mu           (),
      .comb_t_var          (),
      .comb_t_flags        ()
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

  // FRAMING OF THE SAMPLE STREAM
  wire accept = cond_smp_valid && cond_smp_ready;
  wire [CM_BANK_W-1:0] head_bank = cond_smp_hdr[CM_HDR_BANK] ? ctl_tab[2*CM_BANK_W-1:CM_BANK_W] : ctl_tab[CM_BANK_W-1:0];
  wire [13:0] head_map = cond_smp_hdr[CM_HDR_SYM_LO+:14];
  wire [1:0] head_nupd = head_bank[CM_SR_NUPD_LO+:2];
  wire [4:0] head_usum = {1'b0, head_bank[CM_SR_USYM0_LO+:4]} + {1'b0, head_bank[CM_SR_USYM1_LO+:4]};

  reg use0;
  reg use1;
  integer s;

  always @(*) begin
    use0 = 1'b0;
    use1 = 1'b0;
    for (s = 0; s < 14; s = s + 1) begin
      if (head_map[s]) begin
        if (head_nupd == 2'd2 && 2 * s > head_usum) use1 = 1'b1;
        else use0 = 1'b1;
      end
    end
  end

  reg in_prb_q;  // a head has been taken
  reg in_sym_q;  // exponent item taken, beats follow
  reg [5:0] beats_q;
  reg [13:0] left_q;
  reg [15:0] base_q;
  reg [15:0] next_base_q;
  reg [1:0] mask_q;
  reg [1:0] nupd_q;
  reg [4:0] usum_q;
  reg [15:0] sym_seq_q;
  reg cur_rel_q;  // current symbol is the last user of its set
  reg prev_rel_q;
  reg started_q;  // a symbol of this PRB has started
  reg [15:0] fin_q;  // sets whose last symbol has started
  reg [13:0] map_q;
  reg [3:0] cur_sym_q;

  reg [3:0] low_sym;
  always @(*) begin
    low_sym = 4'd0;
    for (s = 13; s >= 0; s = s - 1) begin
      if (left_q[s]) low_sym = s[3:0];
    end
  end

  wire low_upd = (nupd_q == 2'd2) && ({low_sym, 1'b0} > usum_q);

  // Last symbol of its set: no remaining symbol selects the same update
  reg low_rel;
  always @(*) begin
    low_rel = 1'b1;
    for (s = 0; s < 14; s = s + 1) begin
      if (left_q[s] && s[3:0] != low_sym
          && (((nupd_q == 2'd2) && (2 * s > usum_q)) == low_upd)) low_rel = 1'b0;
    end
  end
  wire [15:0] low_seq = base_q + {15'd0, low_upd && mask_q[0]};
  wire [1:0] want_kind = !in_prb_q || (left_q == 14'd0 && !in_sym_q) ? CM_KIND_HEAD :
      in_sym_q ? CM_KIND_DATA : CM_KIND_EXP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_prb_q    <= 1'b0;
      in_sym_q    <= 1'b0;
      beats_q     <= 6'd0;
      left_q      <= 14'd0;
      next_base_q <= 16'd0;
      fin_q       <= 16'd0;
      started_q   <= 1'b0;
      cur_rel_q   <= 1'b0;
      prev_rel_q  <= 1'b0;
    end else if (ctl_clear) begin
      in_prb_q    <= 1'b0;
      in_sym_q    <= 1'b0;
      beats_q     <= 6'd0;
      left_q      <= 14'd0;
      next_base_q <= 16'd0;
      fin_q       <= 16'd0;
      started_q   <= 1'b0;
      cur_rel_q   <= 1'b0;
      prev_rel_q  <= 1'b0;
    end else if (accept) begin
      if (cond_smp_kind == CM_KIND_HEAD) begin
        in_prb_q    <= 1'b1;
        left_q      <= head_map;
        base_q      <= cond_smp_hdr[CM_HDR_WSEQ_LO+:16];
        next_base_q <= cond_smp_hdr[CM_HDR_WSEQ_LO+:16] + {15'd0, use0} + {15'd0, use1};
        mask_q      <= cond_smp_hdr[CM_HDR_UPD_LO+:2];
        nupd_q      <= head_nupd;
        usum_q      <= head_usum;
        map_q       <= head_map;
        started_q   <= 1'b0;
      end
      if (cond_smp_kind == CM_KIND_EXP) begin
        in_sym_q  <= 1'b1;
        beats_q   <= 6'd0;
        left_q    <= left_q & ~(14'd1 << low_sym);
        sym_seq_q <= low_seq;
        started_q <= 1'b1;
        cur_sym_q <= low_sym;
        cur_rel_q <= low_rel;
        prev_rel_q <= cur_rel_q;
        fin_q     <= fin_q + {15'd0, low_rel};
      end
      if (cond_smp_kind == CM_KIND_DATA) begin
        beats_q <= beats_q + 6'd1;
        if (beats_q == 6'd47) in_sym_q <= 1'b0;
      end
    end
  end

  // Stable while stalled
  reg stall_q;
  reg [1:0] stall_kind_q;
  reg [255:0] stall_hdr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q      <= cond_smp_valid && !cond_smp_ready && !ctl_clear;
      stall_kind_q <= cond_smp_kind;
      stall_hdr_q  <= cond_smp_hdr;
    end
  end

  always @(*) begin
    if (rst_n && !init_q) begin
      if (stall_q) begin
        assume (cond_smp_valid);
        assume (cond_smp_kind == stall_kind_q);
        assume (cond_smp_hdr == stall_hdr_q);
      end
      if (cond_smp_valid) begin
        assume (cond_smp_kind == want_kind);
      end
      if (cond_smp_valid && cond_smp_kind == CM_KIND_HEAD) begin
        assume (head_nupd == 2'd1 || head_nupd == 2'd2);
        assume (cond_smp_hdr[CM_HDR_UPD_LO+:2] == {use1, use0});
        assume (cond_smp_hdr[CM_HDR_WSEQ_LO+:16] == next_base_q);
      end
      assume (!sol_commit || in_use < 16'd2);
      assume (!sol_w_we || in_use < 16'd2);
    end
  end

  // HELPER INVARIANTS
  // They tie the combiner's sequencer, token pipeline and release flags to the model.
  localparam integer END_IDX = 7;
  reg [15:0] commit_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_prev_q <= 16'd0;
    else commit_prev_q <= commit_q;
  end

  reg map_use0;
  reg map_use1;
  reg side_cur;
  reg side_prev;
  reg [3:0] side_count;
  reg side_late;
  integer t;

  always @(*) begin
    map_use0 = 1'b0;
    map_use1 = 1'b0;
    for (s = 0; s < 14; s = s + 1) begin
      if (map_q[s]) begin
        if (nupd_q == 2'd2 && 2 * s > usum_q) map_use1 = 1'b1;
        else map_use0 = 1'b1;
      end
    end
    side_cur   = 1'b0;
    side_prev  = 1'b0;
    side_count = 4'd0;
    side_late  = 1'b0;
    for (t = 0; t <= END_IDX; t = t + 1) begin
      if (u_comb.tok_valid_q[t] && u_comb.tok_kind_q[t] == CM_KIND_EXP) begin
        side_count = side_count + 4'd1;
        if (u_comb.tok_par_q[t] == u_comb.cur_par_q) side_cur = 1'b1;
        else side_prev = 1'b1;
        if (in_sym_q && beats_q > t[5:0]) side_late = 1'b1;
      end
    end
  end

  wire sym_open = in_sym_q || u_comb.side_owed_q || side_cur;
  wire [15:0] pending = {15'd0, sym_open && cur_rel_q} + {15'd0, side_prev && prev_rel_q};
  wire [15:0] commit_lead = commit_q - fin_q;

  always @(*) begin
    if (rst_n && !init_q && !ctl_clear) begin
      assert (u_comb.commit_q == commit_prev_q);
      assert (u_comb.in_symbol_q == in_sym_q);
      assert (!in_sym_q || (u_comb.beat_q == beats_q && beats_q <= 6'd47));
      assert (u_comb.sym_left_q == left_q);
      assert (!u_comb.side_owed_q || !in_sym_q);
      assert (in_prb_q || (left_q == 14'd0 && !in_sym_q && !started_q && fin_q == next_base_q));
      assert (side_count <= 4'd1 && !side_late);
      assert (!u_comb.side_owed_q || side_count == 4'd0);
      assert (!side_cur || (!in_sym_q && !u_comb.side_owed_q));
      assert (!side_prev || in_sym_q);
      assert (!u_comb.prep_ok_q || u_comb.next_any_q == (left_q != 14'd0));
      assert (comb_release_count + pending == fin_q);
      assert (commit_lead <= 16'd2);
      assert (in_use <= 16'd2);
      if (in_use >= 16'd1) assert (shadow_ok_q[~commit_q[0]] && shadow_seq_q[~commit_q[0]] == commit_q - 16'd1);
      if (in_use == 16'd2) assert (shadow_ok_q[commit_q[0]] && shadow_seq_q[commit_q[0]] == commit_q - 16'd2);
      if (in_prb_q) begin
        assert (u_comb.hdr_q[CM_HDR_WSEQ_LO+:16] == base_q);
        assert (u_comb.hdr_q[CM_HDR_UPD_LO+:2] == mask_q && mask_q == {map_use1, map_use0});
        assert (u_comb.nupd_q == nupd_q && u_comb.usym_sum_q == usum_q);
        assert (nupd_q == 2'd1 || nupd_q == 2'd2);
        assert ((left_q & ~map_q) == 14'd0);
        assert (next_base_q == base_q + {15'd0, map_use0} + {15'd0, map_use1});
        assert (fin_q == (started_q ? sym_seq_q + {15'd0, cur_rel_q} : base_q));
        if (started_q) begin
          assert (map_q[cur_sym_q] && !left_q[cur_sym_q] && cur_sym_q <= 4'd13);
          assert ((left_q & ((14'd2 << cur_sym_q) - 14'd1)) == 14'd0);
          assert (((map_q & ~left_q) >> cur_sym_q) == 14'd1);
          assert (sym_seq_q == base_q + {15'd0, mask_q[0] && (nupd_q == 2'd2)
              && ({cur_sym_q, 1'b0} > usum_q)});
          assert (cur_rel_q == (left_q == 14'd0 || low_upd != ((nupd_q == 2'd2)
              && ({cur_sym_q, 1'b0} > usum_q))));
        end
        if (!started_q) assert (left_q == map_q);
        if (left_q == 14'd0) assert (fin_q == next_base_q);
        if (left_q != 14'd0) assert (low_seq == fin_q);
        if (u_comb.prep_ok_q && left_q != 14'd0) begin
          assert (u_comb.next_seq_q == low_seq && u_comb.next_sym_q == low_sym);
          assert (u_comb.next_upd_q == low_upd && u_comb.next_release_q == low_rel);
        end
      end
      if (in_sym_q || u_comb.side_owed_q) begin
        assert (in_prb_q && started_q);
        assert (commit_q - sym_seq_q == 16'd1 || commit_q - sym_seq_q == 16'd2);
        assert (sym_seq_q - comb_release_count <= 16'd1);
      end
      if (in_sym_q || u_comb.side_owed_q) begin
        assert (u_comb.set_q[u_comb.cur_par_q] == sym_seq_q[0]);
      end
      if (sym_open) assert (u_comb.release_q[u_comb.cur_par_q] == cur_rel_q);
      if (side_prev) assert (u_comb.release_q[~u_comb.cur_par_q] == prev_rel_q);
    end
  end

  // PROPERTIES
  reg [15:0] release_q;
  reg release_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_known_q <= 1'b0;
    end else begin
      release_known_q <= !ctl_clear;
      release_q       <= comb_release_count;
    end
  end

  wire exp_in = accept && cond_smp_kind == CM_KIND_EXP;
  wire data_in = accept && cond_smp_kind == CM_KIND_DATA;
  wire [15:0] read_seq = exp_in ? low_seq : sym_seq_q;
  wire [15:0] read_ahead = commit_q - read_seq;
  wire [15:0] read_held = read_seq - comb_release_count;

  always @(*) begin
    if (rst_n && !init_q && !ctl_clear) begin
      if (exp_in || data_in) begin
        assert (read_ahead != 16'd0 && !read_ahead[15]);  // committed
        assert (read_held < 16'd2);  // not yet released
        assert (shadow_ok_q[read_seq[0]] && shadow_seq_q[read_seq[0]] == read_seq);  // intact, own set
      end
      assert (in_use <= 16'd2);
      if (release_known_q) begin
        assert (comb_release_count == release_q || comb_release_count == release_q + 16'd1);
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (data_in && commit_q == 16'd2 && in_use == 16'd2);
  end
`endif

endmodule
