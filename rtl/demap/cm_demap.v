// Demapper of the combiner stream: holds one PRB-symbol, checks distances, emits LLRs.
module cm_demap #(
    parameter integer LAYERS = 16,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_tab,
    ctl_cfg_evm_thresh,
    comb_x_valid,
    comb_x_ready,
    comb_x_kind,
    comb_x_hdr,
    comb_x_sym,
    comb_x_lvalid,
    comb_x_data,
    comb_x_scal,
    comb_x_flags,
    dm_llr_valid,
    dm_llr_ready,
    dm_llr_kind,
    dm_llr_hdr,
    dm_llr_sym,
    dm_llr_lvalid,
    dm_llr_data,
    dm_llr_sat,
    dm_llr_zero,
    dm_llr_flags
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_demap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_in_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [15:0] ctl_cfg_evm_thresh;
  input wire comb_x_valid;
  output wire comb_x_ready;
  input wire [1:0] comb_x_kind;
  input wire [CM_HDR_W-1:0] comb_x_hdr;
  input wire [CM_SYM_W-1:0] comb_x_sym;
  input wire [LAYERS-1:0] comb_x_lvalid;
  input wire [LAYERS*32-1:0] comb_x_data;
  input wire [LAYERS*CM_SC_W-1:0] comb_x_scal;
  input wire [7:0] comb_x_flags;
  output wire dm_llr_valid;
  input wire dm_llr_ready;
  output wire [1:0] dm_llr_kind;
  output wire [CM_HDR_W-1:0] dm_llr_hdr;
  output wire [CM_SYM_W-1:0] dm_llr_sym;
  output wire [LAYERS-1:0] dm_llr_lvalid;
  output wire [LAYERS*64-1:0] dm_llr_data;
  output wire [LAYERS*8-1:0] dm_llr_sat;
  output wire [LAYERS*8-1:0] dm_llr_zero;
  output wire [7:0] dm_llr_flags;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  localparam integer RES = CM_SUBCARRIERS;
  localparam integer RE_W = 4;
  localparam integer BUF_W = LAYERS * CM_DM_REC_W;
  localparam integer JOB_DEPTH = 4;
  localparam integer CREDIT_W = 3;
  localparam integer HEAD_W = CM_HDR_W + 3 * LAYERS;
  localparam integer IN_LAST = CM_DM_GRID_LAT + 2;  // token index of the job push
  localparam integer OUT_LAST = CM_DM_LLR_LAT;  // token index of the output push
  localparam integer OUT_W = 2 + CM_HDR_W + CM_SYM_W + LAYERS + 64 * LAYERS + 16 * LAYERS + 8;
  localparam integer PROD_W = CM_DM_SUM_W + 16;
  localparam integer RHS_W = 20 + 32;

  integer k;
  integer a;
  integer s;

  // INPUT DECODE
  wire in_head = (comb_x_kind == CM_KIND_HEAD);
  wire in_side = (comb_x_kind == CM_KIND_EXP);
  wire in_data = (comb_x_kind == CM_KIND_DATA);
  wire accept = comb_x_valid && comb_x_ready;

  reg wr_half_q;
  reg [RE_W-1:0] re_count_q;
  reg [1:0] half_busy_q;
  reg [CREDIT_W-1:0] credit_q;
  reg [3*LAYERS-1:0] in_mod_q;

  wire job_room = (credit_q < JOB_DEPTH[CREDIT_W-1:0]);
  wire half_free = !((re_count_q == {RE_W{1'b0}}) && half_busy_q[wr_half_q]);

  // Ready stays low in reset and in the clear cycle, so no item is taken and then lost.
  reg alive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign comb_x_ready = alive_q && !ctl_clear
      && (in_data ? half_free : (in_head || in_side) ? job_room : 1'b1);

  // MODULATION OF EACH LAYER FROM THE TABLE BANK
  wire [CM_BANK_W-1:0] head_bank = comb_x_hdr[CM_HDR_BANK] ? ctl_tab[2*CM_BANK_W-1:CM_BANK_W] : ctl_tab[CM_BANK_W-1:0];
  reg [3*LAYERS-1:0] head_mod;
  reg [4:0] owner;

  always @(*) begin
    head_mod = {(3 * LAYERS) {1'b0}};
    for (k = 0; k < LAYERS; k = k + 1) begin
      owner = comb_x_hdr[CM_HDR_OWNER_LO+5*k+:5];
      for (a = 0; a < ALLOCS; a = a + 1) begin
        if (owner == a[4:0]) begin
          head_mod[3*k+:3] = head_bank[CM_SR_W+a*CM_AR_W+CM_AR_MOD_LO+:3];
        end
      end
    end
  end

  // PER-HALF SYMBOL STATE
  reg [CM_SYM_W-1:0] half_sym_q[0:1];
  reg [LAYERS-1:0] half_lvalid_q[0:1];
  reg [16*LAYERS-1:0] half_mult_q[0:1];
  reg [5*LAYERS-1:0] half_shift_q[0:1];
  reg [LAYERS-1:0] half_drop_q[0:1];
  reg [7:0] half_flags_q[0:1];
  reg [LAYERS-1:0] half_dist_q[0:1];

  reg out_side_done;
  reg out_side_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_half_q   <= 1'b0;
      re_count_q  <= {RE_W{1'b0}};
      half_busy_q <= 2'b00;
      in_mod_q    <= {(3 * LAYERS) {1'b0}};
    end else if (ctl_clear) begin
      wr_half_q   <= 1'b0;
      re_count_q  <= {RE_W{1'b0}};
      half_busy_q <= 2'b00;
      in_mod_q    <= {(3 * LAYERS) {1'b0}};
    end else begin
      if (accept && in_head) begin
        in_mod_q   <= head_mod;
        re_count_q <= {RE_W{1'b0}};
      end
      if (accept && in_data) begin
        re_count_q <= re_count_q + 1'b1;
      end
      if (accept && in_side) begin
        re_count_q <= {RE_W{1'b0}};
        wr_half_q  <= !wr_half_q;
      end
      if (out_side_done) begin
        half_busy_q[out_side_half] <= 1'b0;
      end
      if (accept && in_data && (re_count_q == {RE_W{1'b0}})) begin
        half_busy_q[wr_half_q] <= 1'b1;
      end
    end
  end

  // The distance product takes the multipliers from here rather than through the half
  // select; the next side item arrives at least 13 cycles later, after the product.
  reg [16*LAYERS-1:0] side_mult_q;

  always @(posedge clk) begin
    if (accept && in_side) begin
      for (k = 0; k < LAYERS; k = k + 1) begin
        side_mult_q[16*k+:16] <= comb_x_scal[CM_SC_W*k+CM_SC_LLRM+:16];
      end
    end
  end

  always @(posedge clk) begin
    if (accept && in_data && (re_count_q == {RE_W{1'b0}})) begin
      half_sym_q[wr_half_q]    <= comb_x_sym;
      half_lvalid_q[wr_half_q] <= comb_x_lvalid;
    end
    if (accept && in_side) begin
      half_flags_q[wr_half_q] <= comb_x_flags;
      for (k = 0; k < LAYERS; k = k + 1) begin
        half_mult_q[wr_half_q][16*k+:16] <= comb_x_scal[CM_SC_W*k+CM_SC_LLRM+:16];
        half_shift_q[wr_half_q][5*k+:5]  <= comb_x_scal[CM_SC_W*k+CM_SC_LLRS+:5];
        half_drop_q[wr_half_q][k]        <= comb_x_scal[CM_SC_W*k+CM_SC_DROP];
      end
    end
  end

  // GRID FRONT END
  wire [ CM_DM_REC_W-1:0] grid_rec [0:LAYERS-1];
  wire [CM_DM_DIST_W-1:0] grid_dist[0:LAYERS-1];

  genvar g;
  generate
    for (g = 0; g < LAYERS; g = g + 1) begin : g_grid
      wire [19:0] u_i;
      wire [19:0] u_q;
      wire [ 3:0] level_i;
      wire [ 3:0] level_q;
      wire [ 2:0] grid_mod;

      cm_demap_grid u_grid (
          .clk        (clk),
          .enable     (1'b1),
          .in_x       (comb_x_data[32*g+:32]),
          .in_mod     (in_mod_q[3*g+:3]),
          .in_rot_odd (re_count_q[0]),
          .out_u_i    (u_i),
          .out_u_q    (u_q),
          .out_level_i(level_i),
          .out_level_q(level_q),
          .out_dist   (grid_dist[g]),
          .out_mod    (grid_mod)
      );

      assign grid_rec[g] = {level_q, level_i, u_q, u_i};

      // The grid output keeps its modulation for alignment checks only.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2:0] unused_mod = grid_mod;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // INPUT TOKENS
  reg [IN_LAST:0] in_valid_q;
  reg [1:0] in_kind_q[0:IN_LAST];
  reg in_half_q[0:IN_LAST];
  reg [RE_W-1:0] in_re_q[0:IN_LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= {(IN_LAST + 1) {1'b0}};
    end else if (ctl_clear) begin
      in_valid_q <= {(IN_LAST + 1) {1'b0}};
    end else begin
      in_valid_q <= {in_valid_q[IN_LAST-1:0], accept && (in_head || in_side || in_data)};
    end
  end

  always @(posedge clk) begin
    in_kind_q[0] <= comb_x_kind;
    in_half_q[0] <= wr_half_q;
    in_re_q[0]   <= re_count_q;
    for (s = 1; s <= IN_LAST; s = s + 1) begin
      in_kind_q[s] <= in_kind_q[s-1];
      in_half_q[s] <= in_half_q[s-1];
      in_re_q[s]   <= in_re_q[s-1];
    end
  end

  localparam integer GRID_OUT = CM_DM_GRID_LAT - 1;

  wire grid_data = in_valid_q[GRID_OUT] && (in_kind_q[GRID_OUT] == CM_KIND_DATA);
  wire grid_side = in_valid_q[GRID_OUT] && (in_kind_q[GRID_OUT] == CM_KIND_EXP);
  wire grid_half = in_half_q[GRID_OUT];
  wire sum_side = in_valid_q[GRID_OUT+1] && (in_kind_q[GRID_OUT+1] == CM_KIND_EXP);
  wire check_side = in_valid_q[GRID_OUT+2] && (in_kind_q[GRID_OUT+2] == CM_KIND_EXP);
  wire check_half = in_half_q[GRID_OUT+2];

  // SYMBOL BUFFER, TWO HALVES OF 12 RES
  reg [BUF_W-1:0] buf_wdata;
  wire [BUF_W-1:0] buf_rdata;
  reg buf_re;
  reg [RE_W:0] buf_raddr;

  always @(*) begin
    for (k = 0; k < LAYERS; k = k + 1) begin
      buf_wdata[CM_DM_REC_W*k+:CM_DM_REC_W] = grid_rec[k];
    end
  end

  cm_ram_2p #(
      .WIDTH(BUF_W),
      .DEPTH(2 * 16)
  ) u_buffer (
      .clk  (clk),
      .we   (grid_data),
      .waddr({grid_half, in_re_q[GRID_OUT]}),
      .wdata(buf_wdata),
      .re   (buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata)
  );

  // DISTANCE SUMS AND CHECK
  reg [CM_DM_SUM_W-1:0] dist_sum_q[0:LAYERS-1];
  reg [PROD_W-1:0] dist_prod_q[0:LAYERS-1];

  // The threshold is scaled to the 12 REs of a PRB and registered on entry, so that the
  // shifts and compares below start from a register.
  reg [19:0] evm_res;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_res <= 20'd0;
    end else begin
      evm_res <= {ctl_cfg_evm_thresh, 3'b000} + {1'b0, ctl_cfg_evm_thresh, 2'b00};
    end
  end

  wire [LAYERS-1:0] check_lvalid = half_lvalid_q[check_half];
  wire [LAYERS-1:0] check_drop = half_drop_q[check_half];
  wire check_erased = half_flags_q[check_half][CM_FL_ERASED];
  wire [LAYERS-1:0] grid_lvalid = half_lvalid_q[grid_half];
  reg [LAYERS-1:0] dist_fire;
  reg [RHS_W-1:0] dist_rhs;

  always @(*) begin
    for (k = 0; k < LAYERS; k = k + 1) begin
      dist_rhs = {{(RHS_W - 20) {1'b0}}, evm_res} << ({1'b0, half_shift_q[check_half][5*k+:5]} + 6'd1);
      dist_fire[k] = check_lvalid[k] && !check_drop[k] && !check_erased
          && ({{(RHS_W - PROD_W) {1'b0}}, dist_prod_q[k]} > dist_rhs);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < LAYERS; k = k + 1) begin
        dist_sum_q[k] <= {CM_DM_SUM_W{1'b0}};
      end
    end else if (ctl_clear) begin
      for (k = 0; k < LAYERS; k = k + 1) begin
        dist_sum_q[k] <= {CM_DM_SUM_W{1'b0}};
      end
    end else begin
      for (k = 0; k < LAYERS; k = k + 1) begin
        if (grid_side) begin
          dist_sum_q[k] <= {CM_DM_SUM_W{1'b0}};
        end else if (grid_data && grid_lvalid[k]) begin
          dist_sum_q[k] <= dist_sum_q[k] + {{(CM_DM_SUM_W - CM_DM_DIST_W) {1'b0}}, grid_dist[k]};
        end
      end
    end
  end

  // The product is formed from the four nibbles of the multiplier and summed a stage
  // later, so that each partial product fits a cycle at full size.
  reg [CM_DM_SUM_W+3:0] dist_part_q[0:LAYERS-1][0:3];

  always @(posedge clk) begin
    for (k = 0; k < LAYERS; k = k + 1) begin
      if (grid_side) begin
        for (a = 0; a < 4; a = a + 1) begin
          dist_part_q[k][a] <= {4'd0, dist_sum_q[k]} *
              {{CM_DM_SUM_W{1'b0}}, side_mult_q[16*k+4*a+:4]};
        end
      end
      if (sum_side) begin
        dist_prod_q[k] <= {dist_part_q[k][3], 12'd0} + {4'd0, dist_part_q[k][2], 8'd0}
            + {8'd0, dist_part_q[k][1], 4'd0} + {12'd0, dist_part_q[k][0]};
      end
    end
    if (check_side) begin
      half_dist_q[check_half] <= dist_fire;
    end
  end

  // JOB AND HEAD QUEUES
  wire job_push = in_valid_q[IN_LAST] && (in_kind_q[IN_LAST] != CM_KIND_DATA);

  // Credits keep both queues from filling; the assertions check these.
  /* verilator lint_off UNUSEDSIGNAL */
  wire job_room_ok;
  wire head_room_ok;
  wire [CREDIT_W-1:0] job_count;
  wire [CREDIT_W-1:0] head_count;
  wire head_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire job_valid;
  reg job_pop;
  wire [1:0] job_entry;
  reg head_pop;
  wire [HEAD_W-1:0] head_entry;

  cm_fifo #(
      .WIDTH(2),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (job_push),
      .in_ready (job_room_ok),
      .in_data  ({in_kind_q[IN_LAST] == CM_KIND_HEAD, in_half_q[IN_LAST]}),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_entry),
      .count    (job_count)
  );

  cm_fifo #(
      .WIDTH(HEAD_W),
      .DEPTH(JOB_DEPTH)
  ) u_heads (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (accept && in_head),
      .in_ready (head_room_ok),
      .in_data  ({head_mod, comb_x_hdr}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_entry),
      .count    (head_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= {CREDIT_W{1'b0}};
    end else if (ctl_clear) begin
      credit_q <= {CREDIT_W{1'b0}};
    end else begin
      credit_q <= credit_q + {{(CREDIT_W - 1) {1'b0}}, accept && (in_head || in_side)}
          - {{(CREDIT_W - 1) {1'b0}}, job_pop};
    end
  end

  // OUTPUT SEQUENCER
  localparam [1:0] OUT_IDLE = 2'd0;
  localparam [1:0] OUT_HEAD = 2'd1;
  localparam [1:0] OUT_SYMBOL = 2'd2;

  wire advance;
  reg [1:0] out_state_q;
  reg out_half_q;
  reg [RE_W-1:0] out_re_q;
  reg [3*LAYERS-1:0] out_mod_q;
  reg [OUT_LAST:0] out_valid_q;
  reg [1:0] out_kind_q[0:OUT_LAST];
  reg out_tok_half_q[0:OUT_LAST];

  wire pipe_empty = (out_valid_q == {(OUT_LAST + 1) {1'b0}});
  wire head_emit = (out_state_q == OUT_HEAD) && pipe_empty && advance;
  wire issue = (out_state_q == OUT_SYMBOL) && advance;
  wire issue_side = (out_re_q == RES[RE_W-1:0]);

  always @(*) begin
    job_pop   = (out_state_q == OUT_IDLE) && job_valid;
    head_pop  = head_emit;
    buf_re    = issue && !issue_side;
    buf_raddr = {out_half_q, out_re_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= OUT_IDLE;
      out_half_q  <= 1'b0;
      out_re_q    <= {RE_W{1'b0}};
      out_mod_q   <= {(3 * LAYERS) {1'b0}};
    end else if (ctl_clear) begin
      out_state_q <= OUT_IDLE;
      out_half_q  <= 1'b0;
      out_re_q    <= {RE_W{1'b0}};
      out_mod_q   <= {(3 * LAYERS) {1'b0}};
    end else begin
      case (out_state_q)
        OUT_IDLE: begin
          if (job_valid) begin
            out_state_q <= job_entry[1] ? OUT_HEAD : OUT_SYMBOL;
            out_half_q  <= job_entry[0];
            out_re_q    <= {RE_W{1'b0}};
          end
        end
        OUT_HEAD: begin
          if (head_emit) begin
            out_mod_q   <= head_entry[CM_HDR_W+:3*LAYERS];
            out_state_q <= OUT_IDLE;
          end
        end
        default: begin
          if (issue) begin
            out_re_q <= out_re_q + 1'b1;
            if (issue_side) begin
              out_state_q <= OUT_IDLE;
            end
          end
        end
      endcase
    end
  end

  // OUTPUT TOKENS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= {(OUT_LAST + 1) {1'b0}};
    end else if (ctl_clear) begin
      out_valid_q <= {(OUT_LAST + 1) {1'b0}};
    end else if (advance) begin
      out_valid_q <= {out_valid_q[OUT_LAST-1:0], issue};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      out_kind_q[0]     <= issue_side ? CM_KIND_EXP : CM_KIND_DATA;
      out_tok_half_q[0] <= out_half_q;
      for (s = 1; s <= OUT_LAST; s = s + 1) begin
        out_kind_q[s]     <= out_kind_q[s-1];
        out_tok_half_q[s] <= out_tok_half_q[s-1];
      end
    end
  end

  // LLR CORES
  wire lead_half = out_tok_half_q[0];
  wire lead_data = out_valid_q[0] && (out_kind_q[0] == CM_KIND_DATA);
  wire [7:0] lead_flags = half_flags_q[lead_half];
  wire [63:0] core_llr[0:LAYERS-1];
  wire [3:0] core_sat[0:LAYERS-1];
  wire [3:0] core_zero[0:LAYERS-1];

  generate
    for (g = 0; g < LAYERS; g = g + 1) begin : g_core
      wire [CM_DM_REC_W-1:0] rec = buf_rdata[CM_DM_REC_W*g+:CM_DM_REC_W];

      cm_demap_llr u_llr (
          .clk           (clk),
          .enable        (advance),
          .in_u_i        (rec[19:0]),
          .in_u_q        (rec[39:20]),
          .in_level_i    (rec[43:40]),
          .in_level_q    (rec[47:44]),
          .in_mod        (out_mod_q[3*g+:3]),
          .in_mult       (half_mult_q[lead_half][16*g+:16]),
          .in_shift      (half_shift_q[lead_half][5*g+:5]),
          .in_deweight   (lead_flags[CM_FL_POWER_BURST] || half_dist_q[lead_half][g]),
          .in_zero       (lead_flags[CM_FL_ERASED] || half_drop_q[lead_half][g]),
          .in_live       (lead_data && half_lvalid_q[lead_half][g]),
          .out_llr       (core_llr[g]),
          .out_sat_count (core_sat[g]),
          .out_zero_count(core_zero[g])
      );
    end
  endgenerate

  // COUNTS AND OUTPUT
  reg [7:0] sat_q[0:LAYERS-1];
  reg [7:0] zero_q[0:LAYERS-1];

  wire end_valid = out_valid_q[OUT_LAST];
  wire end_side = (out_kind_q[OUT_LAST] == CM_KIND_EXP);
  wire end_half = out_tok_half_q[OUT_LAST];

  always @(*) begin
    out_side_done = advance && end_valid && end_side;
    out_side_half = end_half;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < LAYERS; k = k + 1) begin
        sat_q[k]  <= 8'd0;
        zero_q[k] <= 8'd0;
      end
    end else if (ctl_clear) begin
      for (k = 0; k < LAYERS; k = k + 1) begin
        sat_q[k]  <= 8'd0;
        zero_q[k] <= 8'd0;
      end
    end else if (advance && end_valid) begin
      for (k = 0; k < LAYERS; k = k + 1) begin
        if (end_side) begin
          sat_q[k]  <= 8'd0;
          zero_q[k] <= 8'd0;
        end else begin
          sat_q[k]  <= sat_q[k] + {4'd0, core_sat[k]};
          zero_q[k] <= zero_q[k] + {4'd0, core_zero[k]};
        end
      end
    end
  end

  reg out_push;
  reg [OUT_W-1:0] out_item;
  reg [64*LAYERS-1:0] item_llr;
  reg [8*LAYERS-1:0] item_sat;
  reg [8*LAYERS-1:0] item_zero;
  reg [7:0] item_flags;

  always @(*) begin
    for (k = 0; k < LAYERS; k = k + 1) begin
      item_llr[64*k+:64] = end_side ? 64'd0 : core_llr[k];
      item_sat[8*k+:8]   = end_side ? sat_q[k] : 8'd0;
      item_zero[8*k+:8]  = end_side ? zero_q[k] : 8'd0;
    end
    item_flags = 8'd0;
    if (end_side) begin
      item_flags = half_flags_q[end_half];
      item_flags[CM_FL_DIST_BURST] = |half_dist_q[end_half];
    end
    if (head_emit) begin
      out_push = 1'b1;
      out_item = {
        CM_KIND_HEAD,
        head_entry[CM_HDR_W-1:0],
        {CM_SYM_W{1'b0}},
        {LAYERS{1'b0}},
        {(64 * LAYERS) {1'b0}},
        {(16 * LAYERS) {1'b0}},
        8'd0
      };
    end else begin
      out_push = end_valid;
      out_item = {
        out_kind_q[OUT_LAST],
        {CM_HDR_W{1'b0}},
        half_sym_q[end_half],
        half_lvalid_q[end_half],
        item_llr,
        item_sat,
        item_zero,
        item_flags
      };
    end
  end

  wire [OUT_W-1:0] skid_item;

  cm_skid #(
      .WIDTH(OUT_W)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (out_push),
      .in_ready (advance),
      .in_data  (out_item),
      .out_valid(dm_llr_valid),
      .out_ready(dm_llr_ready),
      .out_data (skid_item)
  );

  assign {dm_llr_kind, dm_llr_hdr, dm_llr_sym, dm_llr_lvalid, dm_llr_data, dm_llr_sat, dm_llr_zero, dm_llr_flags} = skid_item;

endmodule
