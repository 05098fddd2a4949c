module cm_comb_sva #(
    parameter integer LAYERS = 16,
    parameter integer X_W = 64,
    parameter integer T_W = 64
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,

    input wire         cond_smp_valid,
    input wire         cond_smp_ready,
    input wire [  1:0] cond_smp_kind,
    input wire [255:0] cond_smp_hdr,

    input wire           comb_x_valid,
    input wire           comb_x_ready,
    input wire [    1:0] comb_x_kind,
    input wire [X_W-1:0] x_out,
    input wire           comb_t_valid,
    input wire           comb_t_ready,
    input wire [    1:0] comb_t_kind,
    input wire [T_W-1:0] t_out,

    input wire [15:0] sol_commit_count,
    input wire [15:0] comb_release_count,
    input wire        exp_accept,
    input wire        data_accept,
    input wire [15:0] next_seq_q,
    input wire        tag_match,
    input wire        sol_w_we,
    input wire        sol_w_sc_we
);

  localparam [1:0] HEAD = 2'd0;
  localparam [1:0] SIDE = 2'd1;
  localparam [1:0] DATA = 2'd2;

  // Counters jump at a clear, so checks that look back skip the two cycles after it.
  reg [1:0] cleared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 2'b11;
    end else begin
      cleared_q <= {cleared_q[0], ctl_clear};
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || cleared_q != 2'b00);

  // HANDSHAKES
  x_stable :
  assert property (comb_x_valid && !comb_x_ready |=> comb_x_valid && $stable(x_out));
  t_stable :
  assert property (comb_t_valid && !comb_t_ready |=> comb_t_valid && $stable(t_out));
  smp_stable :
  assert property (cond_smp_valid && !cond_smp_ready |=> cond_smp_valid && $stable(cond_smp_kind));

  // NOTHING TAKEN IN RESET OR IN THE CLEAR CYCLE
  // A two-state random start can hold the synchronized reset asserted from time zero.
  // Its registers then see no reset edge and clear only at the first clock edge, so the
  // reset checks start at the second edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) after_first_edge <= 1'b1;

  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      after_first_edge && ((!rst_n && $past(!rst_n)) || ctl_clear) |-> !cond_smp_ready);
  valid_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) after_first_edge && !rst_n && $past(!rst_n)
      |-> !comb_x_valid && !comb_t_valid);

  // W COMMIT PROTOCOL
  reg [15:0] seq_q;
  reg seq_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q       <= 16'd0;
      seq_known_q <= 1'b0;
    end else if (ctl_clear) begin
      seq_known_q <= 1'b0;
    end else if (exp_accept) begin
      seq_q       <= next_seq_q;
      seq_known_q <= 1'b1;
    end
  end

  wire [15:0] commit_ahead = sol_commit_count - next_seq_q;
  wire [15:0] read_ahead = sol_commit_count - seq_q;
  wire [15:0] outstanding = sol_commit_count - comb_release_count;

  read_committed_start :
  assert property (exp_accept |-> commit_ahead != 16'd0 && !commit_ahead[15]);
  read_committed_beat :
  assert property (data_accept && seq_known_q |-> read_ahead != 16'd0 && !read_ahead[15]);
  tag_matches :
  assert property (exp_accept |-> tag_match);
  release_step :
  assert property (comb_release_count == $past(comb_release_count)
      || comb_release_count == $past(comb_release_count) + 16'd1);
  release_behind_commit :
  assert property (outstanding <= 16'd2);

  // One-expression forms for the proof.
  release_behind_commit_f :
  assert property (@(posedge clk) !rst_n || ctl_clear
      || (16'(sol_commit_count - comb_release_count) <= 16'd2));
  read_committed_f :
  assert property (@(posedge clk) !rst_n || ctl_clear || !exp_accept
      || (commit_ahead != 16'd0 && !commit_ahead[15]));

  // Every head's first sequence number follows the previous PRB's used updates.
  reg [15:0] next_base_q;
  reg base_known_q;

  wire head_in = cond_smp_valid && cond_smp_ready && cond_smp_kind == HEAD;
  wire [15:0] head_wseq = cond_smp_hdr[72+:16];
  wire [1:0] head_upd = cond_smp_hdr[6+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_base_q  <= 16'd0;
      base_known_q <= 1'b0;
    end else if (ctl_clear) begin
      base_known_q <= 1'b0;
    end else if (head_in) begin
      next_base_q  <= head_wseq + {15'd0, head_upd[0]} + {15'd0, head_upd[1]};
      base_known_q <= 1'b1;
    end
  end

  base_in_sequence :
  assert property (head_in && base_known_q |-> head_wseq == next_base_q);

  // COUNTS PER PRB-SYMBOL AND PRB
  reg [4:0] x_data_q;
  reg [3:0] x_syms_q;
  reg [3:0] x_expect_q;
  reg [4:0] t_data_q;

  wire x_fire = comb_x_valid && comb_x_ready;
  wire t_fire = comb_t_valid && comb_t_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_data_q   <= 5'd0;
      x_syms_q   <= 4'd0;
      x_expect_q <= 4'd0;
      t_data_q   <= 5'd0;
    end else if (ctl_clear) begin
      x_data_q   <= 5'd0;
      x_syms_q   <= 4'd0;
      x_expect_q <= 4'd0;
      t_data_q   <= 5'd0;
    end else begin
      if (x_fire && comb_x_kind == DATA) begin
        x_data_q <= x_data_q + 5'd1;
      end
      if (x_fire && comb_x_kind == SIDE) begin
        x_data_q <= 5'd0;
        x_syms_q <= x_syms_q + 4'd1;
      end
      if (x_fire && comb_x_kind == HEAD) begin
        x_syms_q   <= 4'd0;
        x_expect_q <= 4'($countones(x_out[X_W-3-:256] >> 17 & 256'h3fff));
      end
      if (t_fire && comb_t_kind == DATA) begin
        t_data_q <= t_data_q + 5'd1;
      end
      if (t_fire && comb_t_kind == SIDE) begin
        t_data_q <= 5'd0;
      end
    end
  end

  x_side_after_12 :
  assert property (x_fire && comb_x_kind == SIDE |-> x_data_q == 5'd12);
  x_data_at_most_12 :
  assert property (x_fire && comb_x_kind == DATA |-> x_data_q < 5'd12);
  x_head_closes_prb :
  assert property (x_fire && comb_x_kind == HEAD |-> x_data_q == 5'd0 && x_syms_q == x_expect_q);
  t_side_after_12 :
  assert property (t_fire && comb_t_kind == SIDE |-> t_data_q == 5'd12);
  t_head_between_symbols :
  assert property (t_fire && comb_t_kind == HEAD |-> t_data_q == 5'd0);

  // The consumer never rewrites a set it reads; the producer must hold the window.
  write_in_window :
  assert property (sol_w_we || sol_w_sc_we |-> outstanding < 16'd2);

endmodule

bind cm_comb cm_comb_sva #(
    .LAYERS(LAYERS),
    .X_W   (X_W),
    .T_W   (T_W)
) u_cm_comb_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_clear         (ctl_clear),
    .cond_smp_valid    (cond_smp_valid),
    .cond_smp_ready    (cond_smp_ready),
    .cond_smp_kind     (cond_smp_kind),
    .cond_smp_hdr      (cond_smp_hdr),
    .comb_x_valid      (comb_x_valid),
    .comb_x_ready      (comb_x_ready),
    .comb_x_kind       (comb_x_kind),
    .x_out             (x_out),
    .comb_t_valid      (comb_t_valid),
    .comb_t_ready      (comb_t_ready),
    .comb_t_kind       (comb_t_kind),
    .t_out             (t_out),
    .sol_commit_count  (sol_commit_count),
    .comb_release_count(comb_release_count),
    .exp_accept        (exp_accept),
    .data_accept       (data_accept),
    .next_seq_q        (next_seq_q),
    .tag_match         (tag_match),
    .sol_w_we          (sol_w_we),
    .sol_w_sc_we       (sol_w_sc_we)
);
