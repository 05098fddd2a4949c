/* verilator lint_off SYNCASYNCNET */
module cm_chol_sva #(
    parameter integer LAYERS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire sol_adv,
    input wire gram_a_ready,
    input wire chol_l_valid,
    input wire chol_l_ready,
    input wire [1:0] chol_l_kind,
    input wire [LAYERS*64-1:0] chol_l_data,
    input wire [LAYERS*32-1:0] chol_l_load,
    input wire [LAYERS-1:0] chol_l_drop,
    input wire [15:0] chol_l_seq,
    input wire proven_fail,
    input wire rsqrt_load,
    input wire [31:0] rsqrt_x
);

  // A soft reset clears the unit whatever the freeze, and restarts the sequence.
  reg clear_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_late_q <= 1'b0;
    end else begin
      clear_late_q <= ctl_clear;
    end
  end

  wire in_clear = ctl_clear || clear_late_q;

  wire out_stall = chol_l_valid && !(chol_l_ready && sol_adv);
  wire out_head = chol_l_valid && chol_l_ready && sol_adv && (chol_l_kind == 2'd0);

  // OUTPUT HANDSHAKE
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || in_clear) out_stall |=> chol_l_valid && $stable(
      chol_l_kind
  ) && $stable(
      chol_l_data
  ) && $stable(
      chol_l_load
  ) && $stable(
      chol_l_drop
  ) && $stable(
      chol_l_seq
  ));

  // FREEZE
  a_no_input_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !(gram_a_ready && !sol_adv));

  a_frozen_outputs :
  assert property (@(posedge clk) disable iff (!rst_n || in_clear) !sol_adv |=> $stable(
      chol_l_valid
  ) && $stable(
      chol_l_kind
  ) && $stable(
      chol_l_data
  ));

  // SETS LEAVE IN SEQUENCE ORDER
  reg [15:0] last_seq;
  reg seen_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_head <= 1'b0;
      last_seq  <= 16'd0;
    end else if (ctl_clear) begin
      seen_head <= 1'b0;
    end else if (out_head) begin
      seen_head <= 1'b1;
      last_seq  <= chol_l_seq;
    end
  end

  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_head && seen_head |-> chol_l_seq == last_seq + 16'd1);

  // The loading of the third pass is proven to clear the floor for a Gram matrix plus loading.
  a_proven_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !proven_fail);

  // CELL INPUT RANGE
  a_rsqrt_range :
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_load |=> rsqrt_x >= 32'd4);

  // One-expression forms for the formal build
  a_freeze_input_formal :
  assert property (@(posedge clk) !rst_n || !gram_a_ready || sol_adv);

  c_rerun :
  cover property (@(posedge clk) disable iff (!rst_n) chol_l_valid && (chol_l_drop != 0));
  c_frozen_output :
  cover property (@(posedge clk) disable iff (!rst_n) chol_l_valid && !sol_adv);

endmodule

// Reciprocal of every pivot stage: its input is clamped to at least 4 whenever a pivot
// enters, and its mantissa lies in [2^22, 2^23], which holds for every 24-bit mantissa.
// The stage checker shares this file so that the unit keeps one checker file.
/* verilator lint_off DECLFILENAME */
module cm_chol_stage_sva (
    input wire clk,
    input wire rst_n,
    input wire en,
    input wire pivot,
    input wire [31:0] recip_x,
    input wire recip_ready,
    input wire [23:0] recip_y
);

  a_recip_range :
  assert property (@(posedge clk) disable iff (!rst_n) en && pivot |-> recip_x >= 32'd4);

  a_recip24_range :
  assert property (@(posedge clk) disable iff (!rst_n) recip_ready |->
      (recip_y >= 24'd4194304) && (recip_y <= 24'd8388608));

endmodule

// The two elements of a pair always fall in different banks of the entry store and the
// factor buffer, which is what lets each bank be a one-read, one-write RAM.
module cm_chol_bank_sva #(
    parameter integer IDX_W = 4
) (
    input wire clk,
    input wire en0,
    input wire en1,
    input wire [IDX_W-1:0] i0,
    input wire [IDX_W-1:0] j0,
    input wire [IDX_W-1:0] i1,
    input wire [IDX_W-1:0] j1
);

  a_pair_banks_differ :
  assert property (@(posedge clk) en0 && en1 |-> {j0, i0[0]} != {j1, i1[0]});

endmodule

bind cm_chol cm_chol_sva #(
    .LAYERS(LAYERS)
) u_chol_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_clear   (ctl_clear),
    .sol_adv     (sol_adv),
    .gram_a_ready(gram_a_ready),
    .chol_l_valid(chol_l_valid),
    .chol_l_ready(chol_l_ready),
    .chol_l_kind (chol_l_kind),
    .chol_l_data (chol_l_data),
    .chol_l_load (chol_l_load),
    .chol_l_drop (chol_l_drop),
    .chol_l_seq  (chol_l_info[CM_INFO_TAG_LO+:16]),
    .proven_fail (pipe_en && wr_last && (wr_pass == 2'd2) && !wr_erase && (fail_now != 0)),
    .rsqrt_load  (pipe_en && (u_collect.diag0 || u_collect.diag1)),
    .rsqrt_x     (u_collect.rsqrt_x_q)
);

bind cm_chol_stage cm_chol_stage_sva u_stage_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (en),
    .pivot      (pivot0 || pivot1),
    .recip_x    (clamped),
    .recip_ready(recip_valid_q[RECIP_CYCLES-1]),
    .recip_y    (recip_y)
);

bind cm_chol_entry cm_chol_bank_sva #(
    .IDX_W(CH_IDX_W)
) u_entry_sva (
    .clk(clk),
    .en0(rd_en),
    .en1(rd_en && rd_ev1),
    .i0 (rd_i0),
    .j0 (rd_j0),
    .i1 (rd_i1),
    .j1 (rd_j1)
);

bind cm_chol_factor cm_chol_bank_sva #(
    .IDX_W(CH_IDX_W)
) u_factor_sva (
    .clk(clk),
    .en0(wr_en0),
    .en1(wr_en1),
    .i0 (wr_i0),
    .j0 (wr_j0),
    .i1 (wr_i1),
    .j1 (wr_j1)
);
