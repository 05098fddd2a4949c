// First pass over a slot: antenna energies, column norms and column exponents.
module cm_cond_p1 #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    slot_filled,
    done,
    done_slot,
    rdone,
    rdone_slot,
    meta_flat,
    factor_flat,
    shift_flat,
    dead_thresh,
    raw_re,
    raw_addr,
    raw_rdata,
    exp_re,
    exp_addr,
    exp_rdata,
    res_dexp_flat,
    res_live_flat,
    res_dead_flat,
    res_nq_flat,
    irc_flat,
    res_in,
    p2_done,
    p2_done_slot,
    rraw_re,
    rraw_addr,
    rraw_rdata,
    acc_start,
    acc_buf,
    acc_kv,
    acc_gm,
    acc_gexp,
    acc_factor,
    acc_shift,
    acc_exp,
    acc_live,
    acc_valid,
    acc_data,
    acc_vexp_flat,
    acc_vlive,
    pow_valid,
    pow_pres,
    pow_pa,
    res_vexp_flat,
    res_vlive,
    res_pres_flat,
    res_pa_flat,
    res_copy
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer Q = ANTENNAS / 4;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer LANE_W = ANT_W - 2;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer H_BEATS = 4 * NL;
  localparam integer J_W = $clog2(H_BEATS);
  localparam integer K_W = J_W - 2;
  localparam integer RAW_A_W = 2 + J_W;
  localparam integer EXP_A_W = 2 + ((NL / 2 > 1) ? $clog2(NL / 2) : 1);
  localparam integer SLOTS = CM_COND_SLOTS;
  localparam integer SM_W = CM_COND_SM_W;
  localparam integer C_W = CM_COND_C_W;
  localparam integer NQ_W = CM_COND_NQ_W;
  localparam integer PRES_W = CM_COND_PRES_W;
  localparam integer W2_W = CM_COND_W2_W;
  localparam integer E_W = 36;  // antenna energy, Q.16, terms clipped at 2^32 - 1
  localparam integer TREE = $clog2(Q);
  localparam integer PARTS = CM_COND_PARTS;
  localparam integer PART_W = (W2_W + PARTS - 1) / PARTS;
  localparam integer BP_W = PART_W + TREE;  // part of the norm of one beat
  localparam integer PIPE = 8 + TREE;  // stages from the read to the norm update
  localparam integer IRC_W = NA * 4 + 2 * CM_KP_W + 1 + CM_GM_W + CM_GEXP_W;
  localparam integer IRC_KV_LO = NA * 4;
  localparam integer IRC_GM_LO = NA * 4 + 2 * CM_KP_W + 1;
  localparam integer RES_A_W = 2 + $clog2(CM_RES_RE_BEATS);
  localparam integer GROUPS = CM_KP_MAX;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [SLOTS-1:0] slot_filled;
  output wire done;
  output wire [1:0] done_slot;
  output wire rdone;  // residual results of a slot with virtual columns are in
  output wire [1:0] rdone_slot;

  input wire [SLOTS*SM_W-1:0] meta_flat;
  input wire [SLOTS*NA*16-1:0] factor_flat;
  input wire [SLOTS*NA*C_W-1:0] shift_flat;
  input wire [31:0] dead_thresh;

  // RECORD STORE, FIRST COPY
  output wire raw_re;
  output wire [RAW_A_W-1:0] raw_addr;
  input wire [DW-1:0] raw_rdata;
  output wire exp_re;
  output wire [EXP_A_W-1:0] exp_addr;
  input wire [DW-1:0] exp_rdata;

  // RESULTS PER SLOT
  output wire [SLOTS*NL*8-1:0] res_dexp_flat;
  output wire [SLOTS*NA-1:0] res_live_flat;
  output wire [SLOTS*NA-1:0] res_dead_flat;
  output wire [SLOTS*NL*NQ_W-1:0] res_nq_flat;

  // RESIDUAL RECORDS
  input wire [SLOTS*IRC_W-1:0] irc_flat;
  input wire [SLOTS-1:0] res_in;
  input wire p2_done;
  input wire [1:0] p2_done_slot;
  output wire rraw_re;
  output wire [RES_A_W-1:0] rraw_addr;
  input wire [DW-1:0] rraw_rdata;

  // RESIDUAL PATH, INTAKE SIDE
  output wire acc_start;
  output wire acc_buf;
  output wire [CM_KP_W-1:0] acc_kv;
  output wire [CM_GM_W-1:0] acc_gm;
  output wire [CM_GEXP_W-1:0] acc_gexp;
  output wire [NA*16-1:0] acc_factor;
  output wire [NA*C_W-1:0] acc_shift;
  output wire [NA*4-1:0] acc_exp;
  output wire [NA-1:0] acc_live;
  output wire acc_valid;
  output wire [DW-1:0] acc_data;
  input wire [GROUPS*8-1:0] acc_vexp_flat;
  input wire acc_vlive;
  input wire pow_valid;
  input wire [PRES_W-1:0] pow_pres;
  input wire [31:0] pow_pa;
  output wire [SLOTS*GROUPS*8-1:0] res_vexp_flat;
  output wire [SLOTS-1:0] res_vlive;  // some virtual column of the slot is nonzero
  output wire [SLOTS*PRES_W-1:0] res_pres_flat;
  output wire [SLOTS*32-1:0] res_pa_flat;
  output wire [SLOTS-1:0] res_copy;  // group-sum copy of the slot

  genvar g;
  integer i;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_FIN = 3'd3;
  localparam [2:0] ST_RGAP = 3'd4;
  localparam [2:0] ST_RES = 3'd5;
  localparam [2:0] ST_RTAIL = 3'd6;

  reg [2:0] state_q;
  reg [1:0] ptr_q;
  reg [J_W-1:0] beat_q;
  reg [PIPE-1:0] pipe_v_q;
  reg [J_W-1:0] pipe_j_q[0:PIPE-1];

  // SLOT IN WORK
  reg [SM_W-1:0] meta;
  reg [NA*16-1:0] slot_factor;
  reg [NA*C_W-1:0] slot_shift;
  reg [IRC_W-1:0] irc;

  always @(*) begin
    case (ptr_q)
      2'd1: begin
        meta        = meta_flat[SM_W+:SM_W];
        slot_factor = factor_flat[NA*16+:NA*16];
        slot_shift  = shift_flat[NA*C_W+:NA*C_W];
        irc         = irc_flat[IRC_W+:IRC_W];
      end
      2'd2: begin
        meta        = meta_flat[2*SM_W+:SM_W];
        slot_factor = factor_flat[2*NA*16+:NA*16];
        slot_shift  = shift_flat[2*NA*C_W+:NA*C_W];
        irc         = irc_flat[2*IRC_W+:IRC_W];
      end
      default: begin
        meta        = meta_flat[0+:SM_W];
        slot_factor = factor_flat[0+:NA*16];
        slot_shift  = shift_flat[0+:NA*C_W];
        irc         = irc_flat[0+:IRC_W];
      end
    endcase
  end

  wire [3:0] filled = {1'b0, slot_filled};
  wire skip = meta[CM_COND_SM_ERASE] || meta[CM_COND_SM_NONE];
  wire [NL-1:0] act = meta[CM_HDR_LMASK_LO+:NL];
  wire [NA-1:0] hc = meta[CM_COND_SM_HC+:NA];
  wire issue = state_q == ST_RUN;
  wire fin = state_q == ST_FIN;
  wire last_issue = beat_q == H_BEATS[J_W-1:0] - 1'b1;
  wire [CM_KP_W-1:0] kv = irc[IRC_KV_LO+:CM_KP_W];
  wire with_res = kv != {CM_KP_W{1'b0}};

  // RESIDUAL SEQUENCE
  // The residual lanes apply the live mask four cycles after their read, by which time the
  // last H beat has updated the energies, so the reads start once that beat is two stages in.
  // The pass moves on to the next slot one cycle after the last residual read, while the
  // residual path drains, so the live mask and K of the slot are held for it. A group-sum
  // copy is written again only after the second pass has read the slot that filled it.
  reg [5:0] rbeat_q;
  reg rbusy_q;
  reg [1:0] rslot_q;
  reg [CM_KP_W-1:0] kv_q;
  reg [NA-1:0] live_hold_q;
  reg copy_q;
  reg [1:0] copy_held_q;
  reg [3:0] slot_copy_q;  // one entry past the slots, never set
  reg [3:0] slot_held_q;
  reg acc_valid_q;
  wire [3:0] res_in4 = {1'b0, res_in};
  wire rgap_ok = (pipe_v_q[1:0] == 2'b00) && res_in4[ptr_q] && !copy_held_q[copy_q] && !rbusy_q;
  wire rissue = state_q == ST_RES;
  wire rlast = rbeat_q == CM_RES_RE_BEATS[5:0] - 6'd1;

  // A slot with residuals stays filled until its residual power arrives, and two skipped
  // slots can bring the pointer back to it before that, so it is not started again meanwhile.
  wire res_due = rbusy_q && (rslot_q == ptr_q);
  wire start = (state_q == ST_IDLE) && filled[ptr_q] && !res_due;

  assign done = (start && skip) || (fin && !with_res);
  assign done_slot = ptr_q;
  assign rdone = pow_valid;
  assign rdone_slot = rslot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      ptr_q    <= 2'd0;
      beat_q   <= {J_W{1'b0}};
      pipe_v_q <= {PIPE{1'b0}};
    end else if (clear) begin
      state_q  <= ST_IDLE;
      ptr_q    <= 2'd0;
      beat_q   <= {J_W{1'b0}};
      pipe_v_q <= {PIPE{1'b0}};
    end else begin
      pipe_v_q <= {pipe_v_q[PIPE-2:0], issue};
      case (state_q)
        ST_IDLE: begin
          beat_q <= {J_W{1'b0}};
          if (start) begin
            if (skip) begin
              ptr_q <= (ptr_q == 2'd2) ? 2'd0 : ptr_q + 2'd1;
            end else begin
              state_q <= ST_RUN;
            end
          end
        end
        ST_RUN: begin
          beat_q <= beat_q + 1'b1;
          if (last_issue) begin
            state_q <= with_res ? ST_RGAP : ST_DRAIN;
          end
        end
        ST_RGAP: begin
          if (rgap_ok) begin
            state_q <= ST_RES;
          end
        end
        ST_RES: begin
          if (rlast) begin
            state_q <= ST_RTAIL;
          end
        end
        ST_RTAIL: begin
          state_q <= ST_FIN;
        end
        ST_DRAIN: begin
          if (pipe_v_q == {PIPE{1'b0}}) begin
            state_q <= ST_FIN;
          end
        end
        default: begin
          state_q <= ST_IDLE;
          ptr_q   <= (ptr_q == 2'd2) ? 2'd0 : ptr_q + 2'd1;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbeat_q     <= 6'd0;
      copy_q      <= 1'b0;
      copy_held_q <= 2'b00;
      slot_held_q <= 4'd0;
      acc_valid_q <= 1'b0;
      rbusy_q     <= 1'b0;
    end else if (clear) begin
      rbeat_q     <= 6'd0;
      copy_q      <= 1'b0;
      copy_held_q <= 2'b00;
      slot_held_q <= 4'd0;
      acc_valid_q <= 1'b0;
      rbusy_q     <= 1'b0;
    end else begin
      acc_valid_q <= rissue;
      if (acc_start) begin
        rbusy_q <= 1'b1;
      end else if (pow_valid) begin
        rbusy_q <= 1'b0;
      end
      if (rissue) begin
        rbeat_q <= rlast ? 6'd0 : rbeat_q + 6'd1;
      end
      if (pow_valid) begin
        copy_q               <= !copy_q;
        copy_held_q[copy_q]  <= 1'b1;
        slot_held_q[rslot_q] <= 1'b1;
      end
      if (p2_done && slot_held_q[p2_done_slot]) begin
        slot_held_q[p2_done_slot]              <= 1'b0;
        copy_held_q[slot_copy_q[p2_done_slot]] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pow_valid) begin
      slot_copy_q[rslot_q] <= copy_q;
    end
    if (acc_start) begin
      rslot_q <= ptr_q;
      kv_q    <= kv;
    end
  end

  wire [RES_A_W-1:0] res_base = {2'b00, ptr_q, 4'd0} + {1'b0, ptr_q, 5'd0};

  assign rraw_re   = rissue;
  assign rraw_addr = res_base + {{(RES_A_W - 6) {1'b0}}, rbeat_q};

  assign acc_start = (state_q == ST_RGAP) && rgap_ok;
  assign acc_buf   = copy_q;
  assign acc_kv    = (state_q == ST_RGAP) ? kv : kv_q;
  assign acc_gm    = irc[IRC_GM_LO+:CM_GM_W];
  assign acc_gexp  = irc[IRC_GM_LO+CM_GM_W+:CM_GEXP_W];
  assign acc_exp   = irc[0+:NA*4];
  assign acc_factor = slot_factor;
  assign acc_shift = slot_shift;
  assign acc_valid = acc_valid_q;
  assign acc_data  = rraw_rdata;

  always @(posedge clk) begin
    pipe_j_q[0] <= beat_q;
    for (i = 1; i < PIPE; i = i + 1) begin
      pipe_j_q[i] <= pipe_j_q[i-1];
    end
  end

  // READS
  assign raw_re   = issue;
  assign raw_addr = {ptr_q, beat_q};
  assign exp_re   = issue;
  // A row of eight beats or fewer has one exponent group
  generate
    if (J_W > 3) begin : g_exp_group
      assign exp_addr = {ptr_q, beat_q[J_W-1:3]};
    end else begin : g_exp_single
      assign exp_addr = {ptr_q, 1'b0};
    end
  endgenerate

  // Bits of a lane's sum of squares that land at 2^32 or above, and inside the energy, once
  // shifted by 2f
  function automatic [30:0] clip_bits(input [4:0] f);
    integer b;
    begin
      for (b = 0; b < 31; b = b + 1) begin
        clip_bits[b] = (b + 2 * f >= 32) && (b + 2 * f < W2_W);
      end
    end
  endfunction

  // LANES
  // pipe stage s holds the registers written at the end of cycle s after the read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [J_W-1:0] rd_j = pipe_j_q[0];
  wire [J_W-1:0] jn = pipe_j_q[6+TREE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] rd_qtr = rd_j[1:0];
  wire rd_odd = rd_j[2];

  wire [Q*32-1:0] lane_en;
  wire [Q*W2_W-1:0] lane_w2_live;
  wire [Q*8-1:0] lane_l;
  wire [Q-1:0] lane_elig;
  wire [Q-1:0] lane_live;

  generate
    for (g = 0; g < Q; g = g + 1) begin : g_lane
      // NA is a power of two, so antenna quarter Q + g is {quarter, g}
      wire [LANE_W-1:0] lane = g;
      wire [ANT_W-1:0] ant_index = {rd_qtr, lane};
      wire [3:0] e = exp_rdata[{rd_odd, ant_index}*4+:4];
      wire [15:0] factor = slot_factor[ant_index*16+:16];
      wire signed [7:0] c = {
        {(8 - C_W) {slot_shift[ant_index*C_W+C_W-1]}}, slot_shift[ant_index*C_W+:C_W]
      };
      wire signed [7:0] x = $signed({4'b0000, e}) + c;

      // STAGE 1: INPUTS
      reg [31:0] m_q;
      reg [15:0] r_q;
      reg [7:0] n_q;
      reg signed [7:0] x_q[1:4];
      reg live_q[1:6];

      always @(posedge clk) begin
        m_q       <= raw_rdata[32*g+:32];
        r_q       <= factor;
        n_q       <= 8'sd0 - (x + 8'sd8);
        x_q[1]    <= x;
        live_q[1] <= !hc[ant_index];
        for (i = 2; i <= 4; i = i + 1) begin
          x_q[i] <= x_q[i-1];
        end
        for (i = 2; i <= 6; i = i + 1) begin
          live_q[i] <= live_q[i-1];
        end
      end

      // STAGES 2 TO 4: ENERGY MANTISSAS, Q.8 WHERE THEY FIT
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] v;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [31:0] e_pair;
      wire [ 4:0] e_shift;
      wire [ 5:0] blen;

      cm_cond_scale #(
          .LEFT_MAX(CM_COND_V_SHIFT),
          .ENERGY  (1)
      ) u_scale (
          .clk     (clk),
          .adv     (1'b1),
          .in_m    (m_q),
          .in_r    (r_q),
          .in_n    (n_q),
          .in_keep (1'b1),
          .out_s   (v),
          .out_blen(blen),
          .out_e   (e_pair),
          .out_f   (e_shift)
      );

      // STAGE 5: SQUARES AND MAGNITUDE EXPONENT
      reg [29:0] sq_i_q;
      reg [29:0] sq_q_q;
      reg [4:0] f5_q;
      reg signed [7:0] l5_q;
      reg elig5_q;

      always @(posedge clk) begin
        sq_i_q  <= $signed(e_pair[15:0]) * $signed(e_pair[15:0]);
        sq_q_q  <= $signed(e_pair[31:16]) * $signed(e_pair[31:16]);
        f5_q    <= e_shift;
        l5_q    <= $signed({2'b00, blen}) + x_q[4];
        elig5_q <= live_q[4] && (blen != 6'd0);
      end

      // STAGE 6: ENERGY
      wire [30:0] sq_sum = {1'b0, sq_i_q} + {1'b0, sq_q_q};

      reg [W2_W-1:0] w2_q;
      reg clip6_q;
      reg signed [7:0] l6_q;
      reg elig6_q;

      always @(posedge clk) begin
        w2_q    <= {{(W2_W - 31) {1'b0}}, sq_sum} << {f5_q, 1'b0};
        clip6_q <= (sq_sum & clip_bits(f5_q)) != 31'd0;
        l6_q    <= l5_q;
        elig6_q <= elig5_q;
      end

      // The dead test compares with a 32-bit threshold, so a clipped term decides the same
      assign lane_en[g*32+:32] = clip6_q ? 32'hFFFF_FFFF : w2_q[31:0];
      assign lane_w2_live[g*W2_W+:W2_W] = live_q[6] ? w2_q : {W2_W{1'b0}};
      assign lane_l[g*8+:8] = l6_q;
      assign lane_elig[g] = elig6_q;
      assign lane_live[g] = live_q[6];
    end
  endgenerate

  // BEAT MAXIMUM OF THE MAGNITUDE EXPONENT
  reg signed [7:0] beat_max;
  reg beat_any;

  always @(*) begin
    beat_max = -8'sd128;
    beat_any = 1'b0;
    for (i = 0; i < Q; i = i + 1) begin
      if (lane_elig[i] && ($signed(lane_l[i*8+:8]) > beat_max)) begin
        beat_max = lane_l[i*8+:8];
      end
      beat_any = beat_any | lane_elig[i];
    end
  end

  // BEAT NORM OF LIVE-BY-MASK ANTENNAS
  wire [PARTS*BP_W-1:0] beat_norm;

  cm_cond_psum #(
      .COUNT(Q),
      .IN_W (W2_W),
      .PARTS(PARTS)
  ) u_norm (
      .clk     (clk),
      .adv     (1'b1),
      .in_terms(lane_w2_live),
      .out_sums(beat_norm)
  );

  // COLUMN EXPONENTS
  wire [K_W-1:0] k6 = pipe_j_q[6][J_W-1:2];
  wire [K_W-1:0] kn = jn[J_W-1:2];
  wire norm_add = pipe_v_q[6+TREE];

  reg signed [7:0] colmax_q[0:NL-1];
  reg [NL-1:0] colany_q;

  always @(posedge clk) begin
    if (start) begin
      for (i = 0; i < NL; i = i + 1) begin
        colmax_q[i] <= -8'sd128;
      end
      colany_q <= {NL{1'b0}};
    end else if (pipe_v_q[6]) begin
      if (beat_any && (beat_max > colmax_q[k6])) begin
        colmax_q[k6] <= beat_max;
      end
      colany_q[k6] <= colany_q[k6] | beat_any;
    end
  end

  // COLUMN NORMS
  wire [NL*NQ_W-1:0] norm_nq;

  cm_cond_norm #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_norm_acc (
      .clk      (clk),
      .start    (start),
      .add      (norm_add),
      .column   (kn),
      .beat_sums(beat_norm),
      .nq_flat  (norm_nq)
  );

  // ANTENNA ENERGIES
  // Each antenna adds its lane's term when the quarter enable, registered at stage 5, names
  // its quarter. The layer mask is taken a cycle early, which is safe because the slot does
  // not change while beats are in the pipeline.
  wire [J_W-1:0] j5 = pipe_j_q[5];
  reg [3:0] qtr_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qtr_en_q <= 4'd0;
    end else if (clear) begin
      qtr_en_q <= 4'd0;
    end else begin
      qtr_en_q <= (pipe_v_q[5] && act[j5[J_W-1:2]]) ? (4'd1 << j5[1:0]) : 4'd0;
    end
  end

  // RESULTS
  reg [NL*8-1:0] res_dexp_q[0:SLOTS-1];
  reg [NA-1:0] res_live_q[0:SLOTS-1];
  reg [NA-1:0] res_dead_q[0:SLOTS-1];
  reg [NL*NQ_W-1:0] res_nq_q[0:SLOTS-1];

  wire [NA-1:0] fin_dead;
  wire [NL*8-1:0] fin_dexp;
  wire [NL*NQ_W-1:0] fin_nq;
  wire signed [7:0] dexp_min = CM_COND_DEXP_MIN[7:0];

  generate
    for (g = 0; g < NA; g = g + 1) begin : g_ant
      reg [E_W-1:0] energy_q;

      always @(posedge clk) begin
        if (start) begin
          energy_q <= {E_W{1'b0}};
        end else if (qtr_en_q[g/Q]) begin
          energy_q <= energy_q + {{(E_W - 32) {1'b0}}, lane_en[(g%Q)*32+:32]};
        end
      end

      assign fin_dead[g] = !hc[g] && (energy_q < {{(E_W - 32) {1'b0}}, dead_thresh});
    end

    // The norms lag their last update by two cycles. ST_FIN comes three cycles or more
    // after it, because the drain waits for the pipeline to empty and the residual reads
    // take longer.
    for (g = 0; g < NL; g = g + 1) begin : g_col
      assign fin_dexp[g*8+:8] = !act[g] ? 8'sd0 :
          (!colany_q[g] || (colmax_q[g] < dexp_min)) ? dexp_min : colmax_q[g];
      assign fin_nq[g*NQ_W+:NQ_W] = act[g] ? norm_nq[g*NQ_W+:NQ_W] : {NQ_W{1'b0}};
    end
  endgenerate

  wire [NA-1:0] live_now = ~hc & ~fin_dead;
  wire on_slot = (state_q == ST_RGAP) || (state_q == ST_RES) || (state_q == ST_RTAIL) || fin;

  always @(posedge clk) begin
    if (fin && with_res) begin
      live_hold_q <= live_now;
    end
  end

  assign acc_live = on_slot ? live_now : live_hold_q;

  reg [GROUPS*8-1:0] res_vexp_q[0:SLOTS-1];
  reg [SLOTS-1:0] res_vlive_q;
  reg [PRES_W-1:0] res_pres_q[0:SLOTS-1];
  reg [31:0] res_pa_q[0:SLOTS-1];

  always @(posedge clk) begin
    if ((start && skip) || ((state_q == ST_DRAIN) && !with_res)) begin
      res_vexp_q[ptr_q]  <= {(GROUPS * 8) {1'b0}};
      res_vlive_q[ptr_q] <= 1'b0;
      res_pres_q[ptr_q]  <= {PRES_W{1'b0}};
      res_pa_q[ptr_q]    <= 32'd0;
    end
    if (pow_valid) begin
      res_vexp_q[rslot_q]  <= acc_vexp_flat;
      res_vlive_q[rslot_q] <= acc_vlive;
      res_pres_q[rslot_q]  <= pow_pres;
      res_pa_q[rslot_q]    <= pow_pa;
    end
  end

  assign res_vlive = res_vlive_q;

  always @(posedge clk) begin
    if (start && skip) begin
      res_dexp_q[ptr_q] <= {(NL * 8) {1'b0}};
      res_live_q[ptr_q] <= {NA{1'b0}};
      res_dead_q[ptr_q] <= {NA{1'b0}};
      res_nq_q[ptr_q]   <= {(NL * NQ_W) {1'b0}};
    end else if (fin) begin
      res_dexp_q[ptr_q] <= fin_dexp;
      res_live_q[ptr_q] <= ~hc & ~fin_dead;
      res_dead_q[ptr_q] <= fin_dead;
      res_nq_q[ptr_q]   <= fin_nq;
    end
  end

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_res
      assign res_dexp_flat[g*NL*8+:NL*8] = res_dexp_q[g];
      assign res_live_flat[g*NA+:NA] = res_live_q[g];
      assign res_dead_flat[g*NA+:NA] = res_dead_q[g];
      assign res_nq_flat[g*NL*NQ_W+:NL*NQ_W] = res_nq_q[g];
      assign res_vexp_flat[g*GROUPS*8+:GROUPS*8] = res_vexp_q[g];
      assign res_pres_flat[g*PRES_W+:PRES_W] = res_pres_q[g];
      assign res_pa_flat[g*32+:32] = res_pa_q[g];
    end
  endgenerate

  assign res_copy = slot_copy_q[SLOTS-1:0];

  wire unused = &{1'b0, lane_live, meta, irc};

endmodule
