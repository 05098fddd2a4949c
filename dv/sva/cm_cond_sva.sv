/* verilator lint_off SYNCASYNCNET */
module cm_cond_sva #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64,
    parameter integer INFO_W   = 135
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  ctl_clear,
    input wire                  fet_est_valid,
    input wire                  fet_est_ready,
    input wire [           1:0] fet_est_kind,
    input wire [         255:0] fet_est_hdr,
    input wire [8*ANTENNAS-1:0] fet_est_data,
    input wire                  fet_smp_valid,
    input wire                  fet_smp_ready,
    input wire [           1:0] fet_smp_kind,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         255:0] fet_smp_hdr,        // symbol map only
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [8*ANTENNAS-1:0] fet_smp_data,
    input wire                  cond_smp_valid,
    input wire                  cond_smp_ready,
    input wire [           1:0] cond_smp_kind,
    input wire [         255:0] cond_smp_hdr,
    input wire [           7:0] cond_smp_sexp,
    input wire [          37:0] cond_smp_epow,
    input wire [8*ANTENNAS-1:0] cond_smp_data,
    input wire                  cond_hset_valid,
    input wire                  cond_hset_ready,
    input wire [    INFO_W-1:0] cond_hset_info,
    input wire [  LAYERS*8-1:0] cond_hset_dexp,
    input wire                  sol_hset_free,
    input wire [           2:0] sol_hset_free_idx,
    input wire                  cond_rpt_valid,
    input wire                  cond_rpt_ready,
    input wire [         255:0] cond_rpt_hdr,
    input wire [          63:0] cond_rpt_dead,
    input wire [           7:0] hset_busy,
    input wire                  hset_alloc,
    input wire [           2:0] hset_alloc_idx,
    input wire                  hwr_en,
    input wire [           2:0] hwr_set
);

  localparam integer NL = LAYERS;
  localparam integer REC_BEATS = 4 * NL + NL / 2 + 2;
  localparam [1:0] KIND_HEAD = 2'd0;
  localparam [1:0] KIND_EXP = 2'd1;
  localparam [1:0] KIND_DATA = 2'd2;
  localparam integer HDR_UPD_LO = 6;
  localparam integer HDR_PRB_LO = 8;
  localparam integer HDR_SYM_LO = 17;
  localparam integer HDR_WSEQ_LO = 72;
  localparam integer HDR_KP_LO = 96;
  localparam integer TAG_LO = 3;
  localparam integer TAG_PRB_LO = TAG_LO + 16;
  localparam integer TAG_UPD = TAG_LO + 25;

  wire est_take = fet_est_valid && fet_est_ready;
  wire smp_in_take = fet_smp_valid && fet_smp_ready;
  wire smp_take = cond_smp_valid && cond_smp_ready;
  wire set_take = cond_hset_valid && cond_hset_ready;
  wire rpt_take = cond_rpt_valid && cond_rpt_ready;
  wire [2:0] set_idx = cond_hset_info[2:0];
  wire [15:0] set_seq = cond_hset_info[TAG_LO+:16];

  // CHECKER-SIDE STATE
  // Estimate beats still due on the current PRB, sample items still due, ownership of the
  // buffer entries, and the headers whose sets are not all out yet.
  reg [8:0] est_due_q;
  reg [1:0] in_kind_q;
  reg [5:0] in_beat_q;
  reg [13:0] in_remain_q;
  reg [1:0] out_kind_q;
  reg [5:0] out_beat_q;
  reg [13:0] out_remain_q;
  reg [7:0] handed_q;
  reg [15:0] heads_q;
  reg [15:0] rpts_q;
  reg [15:0] next_seq_q;
  reg seq_known_q;
  reg [255:0] pend_hdr_q[0:15];
  reg [3:0] pend_rd_q;
  reg [3:0] pend_wr_q;
  reg set_second_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [255:0] pend_hdr = pend_hdr_q[pend_rd_q];  // only a few fields are compared
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] pend_umask = pend_hdr[HDR_UPD_LO+:2];
  wire pend_two = pend_umask == 2'b11;
  wire exp_upd = set_second_q ? 1'b1 : !pend_umask[0];
  wire [15:0] exp_seq = pend_hdr[HDR_WSEQ_LO+:16] + {15'd0, set_second_q};
  wire [1:0] head_umask = fet_est_hdr[HDR_UPD_LO+:2];
  // A PRB with interference columns adds a residual record of 49 beats to each update
  wire with_res = fet_est_hdr[HDR_KP_LO+:4] != 4'd0;
  wire [8:0] rec_beats = REC_BEATS[8:0] + (with_res ? 9'd49 : 9'd0);
  wire [8:0] head_beats = (head_umask == 2'b11) ? {rec_beats[7:0], 1'b0} :
      ((head_umask == 2'b00) ? 9'd0 : rec_beats);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_due_q    <= 9'd0;
      in_kind_q    <= KIND_HEAD;
      out_kind_q   <= KIND_HEAD;
      handed_q     <= 8'd0;
      heads_q      <= 16'd0;
      rpts_q       <= 16'd0;
      seq_known_q  <= 1'b0;
      pend_rd_q    <= 4'd0;
      pend_wr_q    <= 4'd0;
      set_second_q <= 1'b0;
    end else if (ctl_clear) begin
      est_due_q    <= 9'd0;
      in_kind_q    <= KIND_HEAD;
      out_kind_q   <= KIND_HEAD;
      handed_q     <= 8'd0;
      heads_q      <= 16'd0;
      rpts_q       <= 16'd0;
      seq_known_q  <= 1'b0;
      pend_rd_q    <= 4'd0;
      pend_wr_q    <= 4'd0;
      set_second_q <= 1'b0;
    end else begin
      // estimate stream
      if (est_take) begin
        if (fet_est_kind == KIND_HEAD) begin
          est_due_q <= head_beats;
          heads_q <= heads_q + 16'd1;
          pend_hdr_q[pend_wr_q] <= fet_est_hdr;
          pend_wr_q <= pend_wr_q + 4'd1;
        end else begin
          est_due_q <= est_due_q - 9'd1;
        end
      end

      // PRBs without a used update yield no set
      if (!set_take && (pend_rd_q != pend_wr_q) && (pend_umask == 2'b00)) begin
        pend_rd_q <= pend_rd_q + 4'd1;
      end

      // sets
      if (set_take) begin
        next_seq_q  <= set_seq + 16'd1;
        seq_known_q <= 1'b1;
        if (pend_two && !set_second_q) begin
          set_second_q <= 1'b1;
        end else begin
          set_second_q <= 1'b0;
          pend_rd_q    <= pend_rd_q + 4'd1;
        end
      end
      if (set_take) begin
        handed_q[set_idx] <= 1'b1;
      end
      if (sol_hset_free) begin
        handed_q[sol_hset_free_idx] <= 1'b0;
      end

      if (rpt_take) begin
        rpts_q <= rpts_q + 16'd1;
      end

      // sample stream in
      if (smp_in_take) begin
        case (in_kind_q)
          KIND_HEAD: begin
            in_remain_q <= fet_smp_hdr[HDR_SYM_LO+:14];
            in_kind_q   <= (fet_smp_hdr[HDR_SYM_LO+:14] == 14'd0) ? KIND_HEAD : KIND_EXP;
          end
          KIND_EXP: begin
            in_remain_q <= in_remain_q & (in_remain_q - 14'd1);
            in_beat_q   <= 6'd0;
            in_kind_q   <= KIND_DATA;
          end
          default: begin
            in_beat_q <= in_beat_q + 6'd1;
            if (in_beat_q == 6'd47) begin
              in_kind_q <= (in_remain_q == 14'd0) ? KIND_HEAD : KIND_EXP;
            end
          end
        endcase
      end

      // sample stream out
      if (smp_take) begin
        case (out_kind_q)
          KIND_HEAD: begin
            out_remain_q <= cond_smp_hdr[HDR_SYM_LO+:14];
            out_kind_q   <= (cond_smp_hdr[HDR_SYM_LO+:14] == 14'd0) ? KIND_HEAD : KIND_EXP;
          end
          KIND_EXP: begin
            out_remain_q <= out_remain_q & (out_remain_q - 14'd1);
            out_beat_q   <= 6'd0;
            out_kind_q   <= KIND_DATA;
          end
          default: begin
            out_beat_q <= out_beat_q + 6'd1;
            if (out_beat_q == 6'd47) begin
              out_kind_q <= (out_remain_q == 14'd0) ? KIND_HEAD : KIND_EXP;
            end
          end
        endcase
      end
    end
  end

  // A clear ends every transfer in flight, so properties that span it are dropped.
  reg clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= ctl_clear;
    end
  end

  // HANDSHAKES
  // A two-state random start can hold the synchronized reset asserted from time zero.
  // Its registers then see no reset edge and clear only at the first clock edge, so the
  // reset checks start at the second edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) after_first_edge <= 1'b1;

  // Before the first edge in reset the registers are still unknown, so only a definite
  // one counts.
  a_quiet_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |->
      (fet_est_ready !== 1'b1) && (fet_smp_ready !== 1'b1) &&
      (cond_smp_valid !== 1'b1) && (cond_hset_valid !== 1'b1) && (cond_rpt_valid !== 1'b1));
  a_smp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      (cond_smp_valid && !cond_smp_ready) |=>
      (cond_smp_valid && $stable(
      cond_smp_kind
  ) && $stable(
      cond_smp_data
  ) && $stable(
      cond_smp_sexp
  ) && $stable(
      cond_smp_epow
  ) && $stable(
      cond_smp_hdr
  )));
  a_hset_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      (cond_hset_valid && !cond_hset_ready) |=>
      (cond_hset_valid && $stable(
      cond_hset_info
  ) && $stable(
      cond_hset_dexp
  )));
  a_rpt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      (cond_rpt_valid && !cond_rpt_ready) |=>
      (cond_rpt_valid && $stable(
      cond_rpt_hdr
  ) && $stable(
      cond_rpt_dead
  )));
  a_in_est_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      (fet_est_valid && !fet_est_ready) |=> (fet_est_valid && $stable(
      fet_est_data
  )));
  a_in_smp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      (fet_smp_valid && !fet_smp_ready) |=> (fet_smp_valid && $stable(
      fet_smp_data
  )));

  // COUNTS PER PRB
  a_est_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      fet_est_valid |-> (fet_est_kind == ((est_due_q == 9'd0) ? KIND_HEAD : KIND_DATA)));
  a_smp_out_kind :
  assert property (@(posedge clk) disable iff (!rst_n) cond_smp_valid |-> (cond_smp_kind == out_kind_q));
  a_smp_out_kind_f :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cond_smp_valid || (cond_smp_kind == out_kind_q));
  a_smp_in_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      fet_smp_valid |-> (fet_smp_kind == in_kind_q));
  a_rpt_per_prb :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_take |-> (rpts_q != heads_q));
  a_exp_sexp_zero_on_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cond_smp_valid && (cond_smp_kind != KIND_EXP)) |-> (cond_smp_sexp == 8'd0));

  // H~ BUFFER OWNERSHIP
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) hset_alloc |-> !hset_busy[hset_alloc_idx]);
  a_alloc_free_entry_f :
  assert property (@(posedge clk) disable iff (!rst_n) !hset_alloc || !hset_busy[hset_alloc_idx]);
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      hwr_en |-> (hset_busy[hwr_set] && !handed_q[hwr_set]));
  a_write_owned_f :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hwr_en || (hset_busy[hwr_set] && !handed_q[hwr_set]));
  a_handed_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cond_hset_valid |-> hset_busy[set_idx]);
  a_free_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sol_hset_free |-> (hset_busy[sol_hset_free_idx] && handed_q[sol_hset_free_idx]));

  // SET ORDER
  // One set per used update, in PRB order and then update order, numbered without gaps.
  a_set_seq :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      (set_take && seq_known_q) |-> (set_seq == next_seq_q));
  a_set_seq_f :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      !(set_take && seq_known_q) || (set_seq == next_seq_q));
  a_set_has_prb :
  assert property (@(posedge clk) disable iff (!rst_n) set_take |-> (pend_rd_q != pend_wr_q));
  a_set_matches_prb :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_take |-> ((set_seq == exp_seq) && (cond_hset_info[TAG_UPD] == exp_upd) &&
      (cond_hset_info[TAG_PRB_LO+:9] == pend_hdr[HDR_PRB_LO+:9])));

  c_two_updates :
  cover property (@(posedge clk) disable iff (!rst_n) set_take && set_second_q);
  c_erased_set :
  cover property (@(posedge clk) disable iff (!rst_n) set_take && cond_hset_info[TAG_LO+27]);

endmodule

bind cm_cond cm_cond_sva #(
    .LAYERS  (LAYERS),
    .ANTENNAS(ANTENNAS)
) u_cm_cond_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_clear        (ctl_clear),
    .fet_est_valid    (fet_est_valid),
    .fet_est_ready    (fet_est_ready),
    .fet_est_kind     (fet_est_kind),
    .fet_est_hdr      (fet_est_hdr),
    .fet_est_data     (fet_est_data),
    .fet_smp_valid    (fet_smp_valid),
    .fet_smp_ready    (fet_smp_ready),
    .fet_smp_kind     (fet_smp_kind),
    .fet_smp_hdr      (fet_smp_hdr),
    .fet_smp_data     (fet_smp_data),
    .cond_smp_valid   (cond_smp_valid),
    .cond_smp_ready   (cond_smp_ready),
    .cond_smp_kind    (cond_smp_kind),
    .cond_smp_hdr     (cond_smp_hdr),
    .cond_smp_sexp    (cond_smp_sexp),
    .cond_smp_epow    (cond_smp_epow),
    .cond_smp_data    (cond_smp_data),
    .cond_hset_valid  (cond_hset_valid),
    .cond_hset_ready  (cond_hset_ready),
    .cond_hset_info   (cond_hset_info),
    .cond_hset_dexp   (cond_hset_dexp),
    .sol_hset_free    (sol_hset_free),
    .sol_hset_free_idx(sol_hset_free_idx),
    .cond_rpt_valid   (cond_rpt_valid),
    .cond_rpt_ready   (cond_rpt_ready),
    .cond_rpt_hdr     (cond_rpt_hdr),
    .cond_rpt_dead    (cond_rpt_dead),
    .hset_busy        (hset_busy),
    .hset_alloc       (hset_alloc),
    .hset_alloc_idx   (hset_alloc_idx),
    .hwr_en           (hwr_en),
    .hwr_set          (hwr_set)
);

module cm_cond_res_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire       acc_start,
    input wire       acc_buf,
    input wire [3:0] acc_kv,
    input wire       acc_valid,
    input wire       acc_done,
    input wire       acc_re,
    input wire [5:0] acc_raddr,
    input wire       acc_we,
    input wire [5:0] acc_waddr,
    input wire       vc_buf,
    input wire       vc_re
);

  // INTAKE WINDOW
  reg busy_q;
  reg [5:0] beats_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      beats_q <= 6'd0;
    end else if (clear) begin
      busy_q  <= 1'b0;
      beats_q <= 6'd0;
    end else if (acc_start) begin
      busy_q  <= 1'b1;
      beats_q <= 6'd0;
    end else begin
      if (acc_valid) beats_q <= beats_q + 6'd1;
      if (acc_done) busy_q <= 1'b0;
    end
  end

  // The group sums come with a residual record only when the set has virtual columns
  a_kv_range :
  assert property (@(posedge clk) disable iff (!rst_n) acc_start |-> (acc_kv >= 4'd1 && acc_kv <= 4'd12));
  a_kv_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (busy_q && !acc_start) |-> ($stable(acc_kv) && $stable(acc_buf)));
  a_beats_only_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || clear) acc_valid |-> busy_q);
  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear) acc_valid |-> (beats_q < 6'd48));
  a_done_after_record :
  assert property (@(posedge clk) disable iff (!rst_n || clear) acc_done |-> (beats_q == 6'd48));

  // GROUP SUM STORE
  // A read must never meet a write still in flight to the same word.
  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (acc_re && acc_we) |-> (acc_raddr != acc_waddr));
  a_no_stale_read_early :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (acc_re && $past(acc_re)) |-> (acc_raddr != $past(acc_raddr)));
  a_one_reader_per_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_re && vc_re && (acc_buf == vc_buf)));

  c_twelve_groups :
  cover property (@(posedge clk) disable iff (!rst_n) acc_start && (acc_kv == 4'd12));
  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) acc_re && vc_re);

endmodule

bind cm_cond_res cm_cond_res_sva u_cm_cond_res_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .acc_start(acc_start),
    .acc_buf  (acc_buf),
    .acc_kv   (acc_kv),
    .acc_valid(acc_valid),
    .acc_done (acc_done),
    .acc_re   (acc_re),
    .acc_raddr(acc_raddr),
    .acc_we   (acc_we),
    .acc_waddr(acc_waddr),
    .vc_buf   (vc_buf),
    .vc_re    (vc_re)
);

module cm_cond_irc_sva #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      set_start,
    input wire                      set_valid,
    input wire                      virt_on,
    input wire [               4:0] layer_count,
    input wire [               3:0] kv,
    input wire                      vc_valid,
    input wire                      hwr_en,
    input wire [$clog2(LAYERS)-1:0] hwr_layer,
    input wire [    8*ANTENNAS-1:0] hwr_data,
    input wire                      acc_start,
    input wire                      copy,
    input wire [               1:0] copy_held,
    input wire                      res_busy,
    input wire                      pow_valid,
    input wire [               2:0] slot_filled,
    input wire                      p1_done,
    input wire [               1:0] p1_done_slot,
    input wire                      p1_rdone,
    input wire [               1:0] p1_rdone_slot,
    input wire                      p1_norm_add,
    input wire                      p1_fin
);

  // The intake predicts from the group sums that some virtual entry will be nonzero, and the
  // second pass must then write at least one nonzero virtual quarter.
  wire [4:0] write_position = {{(5 - $clog2(LAYERS)) {1'b0}}, hwr_layer};
  wire virt_write = hwr_en && virt_on && (write_position >= layer_count) &&
      (write_position < layer_count + {1'b0, kv});
  reg virt_nonzero_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      virt_nonzero_q <= 1'b0;
    end else if (set_start) begin
      virt_nonzero_q <= 1'b0;
    end else if (virt_write && (hwr_data != {(8 * ANTENNAS) {1'b0}})) begin
      virt_nonzero_q <= 1'b1;
    end
  end

  a_virtual_set_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) (set_valid && virt_on) |-> virt_nonzero_q);

  // POSITIONS
  a_positions_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (set_valid && virt_on) |-> ((layer_count + {1'b0, kv}) <= LAYERS[4:0]));
  a_virtual_needs_kv :
  assert property (@(posedge clk) disable iff (!rst_n) vc_valid |-> (virt_on && (kv != 4'd0)));

  // GROUP SUM COPIES
  a_copy_free_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) acc_start |-> (!copy_held[copy] && !res_busy));
  // SLOT ORDER
  // The first pass finishes a slot once, by its own end or by its residual power, and never
  // starts a slot again while that power is due.
  wire [3:0] filled = {1'b0, slot_filled};

  a_done_on_filled_slot :
  assert property (@(posedge clk) disable iff (!rst_n) p1_done |-> filled[p1_done_slot]);
  a_power_on_filled_slot :
  assert property (@(posedge clk) disable iff (!rst_n) p1_rdone |-> filled[p1_rdone_slot]);
  a_power_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) pow_valid |-> res_busy);

  // NORM RESULTS
  // ST_FIN takes the rounded norms two registers behind the norm accumulators, so it must
  // come three cycles or more after the last norm update.
  a_norm_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_fin |-> !p1_norm_add && !$past(p1_norm_add) && !$past(p1_norm_add, 2));

  c_norm_tight :
  cover property (@(posedge clk) disable iff (!rst_n) p1_fin && $past(p1_norm_add, 3));

  c_virtual_set :
  cover property (@(posedge clk) disable iff (!rst_n) set_valid && virt_on && (kv == 4'd12));

endmodule

bind cm_cond_est cm_cond_irc_sva #(
    .LAYERS  (LAYERS),
    .ANTENNAS(ANTENNAS)
) u_cm_cond_irc_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .set_start    (u_p2.start),
    .set_valid    (u_p2.set_valid),
    .virt_on      (u_p2.virt_on_q),
    .layer_count  (u_p2.lp_q),
    .kv           (u_p2.kv_q),
    .vc_valid     (u_p2.vc_valid),
    .hwr_en       (hwr_en),
    .hwr_layer    (hwr_layer),
    .hwr_data     (hwr_data),
    .acc_start    (u_p1.acc_start),
    .copy         (u_p1.copy_q),
    .copy_held    (u_p1.copy_held_q),
    .res_busy     (u_p1.rbusy_q),
    .pow_valid    (u_p1.pow_valid),
    .slot_filled  (slot_filled),
    .p1_done      (p1_done),
    .p1_done_slot (p1_done_slot),
    .p1_rdone     (p1_rdone),
    .p1_rdone_slot(p1_rdone_slot),
    .p1_norm_add  (u_p1.norm_add),
    .p1_fin       (u_p1.fin)
);
