// Estimate receiver: stores each used update's record in a slot and whitens its noise codes.
module cm_cond_rx #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    ctl_tab,
    ctl_abort,
    floor_code,
    fet_est_valid,
    fet_est_ready,
    fet_est_kind,
    fet_est_hdr,
    fet_est_clip,
    fet_est_data,
    slot_free,
    alloc,
    alloc_slot,
    fill_now,
    fill_now_slot,
    fill_late,
    fill_late_slot,
    raw_we,
    raw_addr,
    raw_wdata,
    exp_we,
    exp_addr,
    exp_wdata,
    res_we,
    res_addr,
    res_wdata,
    meta_flat,
    irc_flat,
    res_in,
    factor_flat,
    shift_flat,
    nfloor_flat
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer H_BEATS = 4 * NL;
  localparam integer E_BEATS = NL / 2;
  localparam integer REC_BEATS = H_BEATS + E_BEATS + 2;
  localparam integer IRC_BEATS = REC_BEATS + CM_RES_BEATS;
  localparam integer BEAT_W = $clog2(IRC_BEATS);
  localparam integer RES_A_W = 2 + $clog2(CM_RES_RE_BEATS);
  localparam integer IRC_W = NA * 4 + 2 * CM_KP_W + 1 + CM_GM_W + CM_GEXP_W;
  localparam integer RAW_A_W = 2 + $clog2(H_BEATS);
  localparam integer EXP_A_W = 2 + ((E_BEATS > 1) ? $clog2(E_BEATS) : 1);
  localparam integer LANES = CM_COND_RSQ_LANES;
  localparam integer STEPS = NA / (2 * LANES);
  localparam integer STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam integer TAG_W = 2 + ANT_W + 1;
  localparam integer SLOTS = CM_COND_SLOTS;
  localparam integer SM_W = CM_COND_SM_W;
  localparam integer C_W = CM_COND_C_W;
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer HE_BEATS = H_BEATS + E_BEATS;
  localparam integer LAST_SLOT = SLOTS - 1;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [TAB_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [15:0] floor_code;

  // ESTIMATE STREAM
  input wire fet_est_valid;
  output wire fet_est_ready;
  input wire [1:0] fet_est_kind;
  input wire [CM_HDR_W-1:0] fet_est_hdr;
  input wire [63:0] fet_est_clip;
  input wire [DW-1:0] fet_est_data;

  // SLOT STATE
  input wire [SLOTS-1:0] slot_free;
  output wire alloc;
  output wire [1:0] alloc_slot;
  output wire fill_now;  // erased or empty slot, complete at once
  output wire [1:0] fill_now_slot;
  output wire fill_late;  // last whitening factor of the slot written
  output wire [1:0] fill_late_slot;

  // RECORD STORE
  output wire raw_we;
  output wire [RAW_A_W-1:0] raw_addr;
  output wire [DW-1:0] raw_wdata;
  output wire exp_we;
  output wire [EXP_A_W-1:0] exp_addr;
  output wire [DW-1:0] exp_wdata;
  output wire res_we;
  output wire [RES_A_W-1:0] res_addr;
  output wire [DW-1:0] res_wdata;

  // SLOT CONTENTS
  output wire [SLOTS*SM_W-1:0] meta_flat;
  output wire [SLOTS*IRC_W-1:0] irc_flat;  // MMSE-IRC record of each slot
  output wire [SLOTS-1:0] res_in;  // every residual beat of the slot stored
  output wire [SLOTS*NA*16-1:0] factor_flat;
  output wire [SLOTS*NA*C_W-1:0] shift_flat;
  output wire [SLOTS*NA-1:0] nfloor_flat;

  genvar g;
  integer i;

  // STATES
  localparam [1:0] ST_HEAD = 2'd0;
  localparam [1:0] ST_ALLOC = 2'd1;
  localparam [1:0] ST_BEATS = 2'd2;

  reg [1:0] state_q;
  reg [1:0] ptr_q;
  reg [BEAT_W-1:0] beat_q;
  reg [CM_HDR_W-1:0] hdr_q;
  reg [63:0] hc_q;
  reg [63:0] clip_q;
  reg erase_q;
  reg [1:0] umask_q;
  reg upd_q;
  reg uidx_q;
  reg [CM_KP_W-1:0] kp_q;
  reg fallback_q;
  reg [CM_GM_W+CM_GEXP_W-1:0] scale_q;

  // NOISE STEPPING
  reg step_busy_q;
  reg [STEP_W-1:0] step_q;
  reg step_half_q;
  reg [1:0] pend_q;  // noise beat held, lanes not started
  reg [1:0] noise_slot_q[0:1];
  reg [DW-1:0] noise_q[0:1];

  wire take = fet_est_valid && fet_est_ready;
  wire head_bank = fet_est_hdr[CM_HDR_BANK];
  wire [63:0] health = ctl_tab[head_bank*CM_BANK_W+CM_SR_HEALTH_LO+:64];
  wire [63:0] ant_valid = (NA >= 64) ? {64{1'b1}} : ((64'd1 << NA) - 64'd1);
  wire abort_now = ctl_abort[head_bank] && !fet_est_hdr[CM_HDR_ERASE];
  wire [1:0] head_umask = fet_est_hdr[CM_HDR_UPD_LO+:2];
  wire [CM_GM_W+CM_GEXP_W-1:0] head_scale = ctl_tab[head_bank*CM_BANK_W+CM_IR_LO+CM_IR_GM_LO+:CM_GM_W+CM_GEXP_W];

  wire [3:0] free4 = {1'b0, slot_free};
  wire slot_ok = free4[ptr_q];
  wire none_prb = umask_q == 2'b00;
  wire last_upd = none_prb || upd_q || !umask_q[1];
  // A PRB with interference columns brings its residual record after each estimate record
  wire with_res = kp_q != {CM_KP_W{1'b0}};
  wire last_beat = beat_q == (with_res ? IRC_BEATS[BEAT_W-1:0] : REC_BEATS[BEAT_W-1:0]) - 1'b1;
  wire in_h = beat_q < H_BEATS[BEAT_W-1:0];
  wire in_e = !in_h && (beat_q < HE_BEATS[BEAT_W-1:0]);
  wire in_n = !in_h && !in_e && (beat_q < REC_BEATS[BEAT_W-1:0]);
  wire in_rexp = beat_q == REC_BEATS[BEAT_W-1:0];
  wire in_r = beat_q > REC_BEATS[BEAT_W-1:0];
  wire do_alloc = (state_q == ST_ALLOC) && slot_ok;

  // A noise beat waits only while the register of its half still feeds the lanes
  wire beat_half = beat_q == REC_BEATS[BEAT_W-1:0] - 1'b1;
  wire half_held = pend_q[beat_half] || (step_busy_q && (step_half_q == beat_half));
  wire noise_stall = (state_q == ST_BEATS) && in_n && !erase_q && half_held;

  assign fet_est_ready = !noise_stall && ((state_q == ST_HEAD) || (state_q == ST_BEATS));

  // Erased and empty slots are complete without whitening
  assign fill_now = (do_alloc && none_prb) || (take && (state_q == ST_BEATS) && last_beat && erase_q);
  assign fill_now_slot = ptr_q;
  assign alloc = do_alloc;
  assign alloc_slot = ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_HEAD;
      ptr_q   <= 2'd0;
      beat_q  <= {BEAT_W{1'b0}};
    end else if (clear) begin
      state_q <= ST_HEAD;
      ptr_q   <= 2'd0;
      beat_q  <= {BEAT_W{1'b0}};
    end else begin
      case (state_q)
        ST_HEAD: begin
          if (take) begin
            state_q <= ST_ALLOC;
          end
        end
        ST_ALLOC: begin
          if (slot_ok) begin
            beat_q <= {BEAT_W{1'b0}};
            if (none_prb) begin
              state_q <= ST_HEAD;
              ptr_q   <= (ptr_q == LAST_SLOT[1:0]) ? 2'd0 : ptr_q + 2'd1;
            end else begin
              state_q <= ST_BEATS;
            end
          end
        end
        default: begin
          if (take) begin
            beat_q <= beat_q + 1'b1;
            if (last_beat) begin
              ptr_q   <= (ptr_q == LAST_SLOT[1:0]) ? 2'd0 : ptr_q + 2'd1;
              state_q <= (!upd_q && umask_q[1]) ? ST_ALLOC : ST_HEAD;
            end
          end
        end
      endcase
    end
  end

  // PRB CONTEXT
  always @(posedge clk) begin
    if (take && (state_q == ST_HEAD)) begin
      hdr_q <= fet_est_hdr;
      if (abort_now) begin
        hdr_q[CM_HDR_ERASE] <= 1'b1;
        hdr_q[CM_HDR_ABORT] <= 1'b1;
      end
      hc_q    <= (health | fet_est_clip) & ant_valid;
      clip_q  <= fet_est_clip & ant_valid;
      erase_q <= fet_est_hdr[CM_HDR_ERASE] || abort_now;
      umask_q <= head_umask;
      upd_q   <= !head_umask[0];
      uidx_q  <= 1'b0;
      kp_q <= fet_est_hdr[CM_HDR_KP_LO+:CM_KP_W];
      fallback_q <= fet_est_hdr[CM_HDR_FALLBACK];
      scale_q <= head_scale;
    end else if (take && (state_q == ST_BEATS) && last_beat) begin
      upd_q  <= 1'b1;
      uidx_q <= 1'b1;
    end
  end

  // SLOT RECORDS
  reg [SM_W-1:0] meta_q[0:SLOTS-1];

  always @(posedge clk) begin
    if (do_alloc) begin
      meta_q[ptr_q] <= {none_prb, last_upd, uidx_q, upd_q, erase_q, clip_q, hc_q, hdr_q};
    end
  end

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_meta
      assign meta_flat[g*SM_W+:SM_W] = meta_q[g];
    end
  endgenerate

  // MMSE-IRC SLOT RECORDS
  // An erased set and a fallen-back PRB use no virtual column
  wire [CM_KP_W-1:0] kv = (erase_q || fallback_q) ? {CM_KP_W{1'b0}} : kp_q;
  reg [IRC_W-NA*4-1:0] irc_q[0:SLOTS-1];
  reg [NA*4-1:0] rexp_q[0:SLOTS-1];
  reg [SLOTS-1:0] res_in_q;
  wire rexp_take = take && (state_q == ST_BEATS) && with_res && in_rexp;
  wire res_last = take && (state_q == ST_BEATS) && with_res && last_beat;

  always @(posedge clk) begin
    if (do_alloc) begin
      irc_q[ptr_q] <= {scale_q, fallback_q, kp_q, kv};
    end
    if (rexp_take) begin
      rexp_q[ptr_q] <= fet_est_data[NA*4-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_in_q <= {SLOTS{1'b0}};
    end else if (clear) begin
      res_in_q <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (do_alloc && (ptr_q == i[1:0])) begin
          res_in_q[i] <= 1'b0;
        end else if (res_last && (ptr_q == i[1:0])) begin
          res_in_q[i] <= 1'b1;
        end
      end
    end
  end

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_irc
      assign irc_flat[g*IRC_W+:IRC_W] = {irc_q[g], rexp_q[g]};
    end
  endgenerate

  assign res_in = res_in_q;

  // RECORD WRITES
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BEAT_W-1:0] e_beat = beat_q - H_BEATS[BEAT_W-1:0];  // below NL/2 here
  /* verilator lint_on UNUSEDSIGNAL */

  assign raw_we    = take && (state_q == ST_BEATS) && in_h && !erase_q;
  assign raw_addr  = {ptr_q, beat_q[RAW_A_W-3:0]};
  assign raw_wdata = fet_est_data;
  assign exp_we    = take && (state_q == ST_BEATS) && in_e && !erase_q;
  assign exp_addr  = {ptr_q, e_beat[EXP_A_W-3:0]};
  assign exp_wdata = fet_est_data;

  // Residual beat n of slot s sits at word 48 s + n
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ BEAT_W-1:0] r_beat = beat_q - REC_BEATS[BEAT_W-1:0] - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RES_A_W-1:0] res_base = {2'b00, ptr_q, 4'd0} + {1'b0, ptr_q, 5'd0};

  assign res_we    = take && (state_q == ST_BEATS) && with_res && in_r && (kv != {CM_KP_W{1'b0}});
  assign res_addr  = res_base + {{(RES_A_W - 6) {1'b0}}, r_beat[5:0]};
  assign res_wdata = fet_est_data;

  // NOISE BEATS
  // Both noise beats are kept, so the lanes run while the beats after them arrive
  wire noise_take = take && (state_q == ST_BEATS) && in_n && !erase_q;
  wire step_last = step_q == STEPS[STEP_W-1:0] - 1'b1;
  wire step_free = !step_busy_q || step_last;
  wire want_low = pend_q[0] || (noise_take && !beat_half);
  wire want_high = pend_q[1] || (noise_take && beat_half);
  wire step_start = step_free && (want_low || want_high);
  wire start_half = !want_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_busy_q <= 1'b0;
      step_q      <= {STEP_W{1'b0}};
      step_half_q <= 1'b0;
      pend_q      <= 2'b00;
    end else if (clear) begin
      step_busy_q <= 1'b0;
      step_q      <= {STEP_W{1'b0}};
      step_half_q <= 1'b0;
      pend_q      <= 2'b00;
    end else begin
      if (noise_take) begin
        pend_q[beat_half] <= 1'b1;
      end
      if (step_start) begin
        step_busy_q        <= 1'b1;
        step_q             <= {STEP_W{1'b0}};
        step_half_q        <= start_half;
        pend_q[start_half] <= 1'b0;
      end else if (step_busy_q) begin
        step_busy_q <= !step_last;
        step_q      <= step_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (noise_take) begin
      noise_q[beat_half]      <= fet_est_data;
      noise_slot_q[beat_half] <= ptr_q;
    end
  end

  // WHITENING FACTORS
  wire [LANES-1:0] lane_valid;
  wire [LANES*TAG_W-1:0] lane_tag;
  wire [LANES*16-1:0] lane_factor;
  wire [LANES*7-1:0] lane_shift;
  wire [LANES-1:0] lane_floor;
  wire [1:0] step_slot = noise_slot_q[step_half_q];

  // With one step per beat the step counter still reaches 1 after the step, where no lane
  // is valid. The codes are read across every counter value, as zero past the beat.
  localparam integer NOISE_SPAN = (1 << STEP_W) * LANES * 16;
  wire [NOISE_SPAN-1:0] noise_span;

  assign noise_span[DW-1:0] = noise_q[step_half_q];

  generate
    if (NOISE_SPAN > DW) begin : g_noise_spare
      assign noise_span[NOISE_SPAN-1:DW] = {(NOISE_SPAN - DW) {1'b0}};
    end

    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] lane_index = step_half_q * (NA / 2) + step_q * LANES + g;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ANT_W-1:0] lane_ant = lane_index[ANT_W-1:0];
      wire lane_last = step_half_q && step_last && (g == LANES - 1);

      cm_cond_rsqrt #(
          .TAG_W(TAG_W)
      ) u_rsqrt (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .in_valid  (step_busy_q),
          .in_code   (noise_span[(step_q*LANES+g)*16+:16]),
          .floor_code(floor_code),
          .in_tag    ({step_slot, lane_ant, lane_last}),
          .out_valid (lane_valid[g]),
          .out_tag   (lane_tag[g*TAG_W+:TAG_W]),
          .out_factor(lane_factor[g*16+:16]),
          .out_shift (lane_shift[g*7+:7]),
          .out_floor (lane_floor[g])
      );
    end
  endgenerate

  reg [15:0] factor_q[0:SLOTS*NA-1];
  reg [C_W-1:0] shift_q[0:SLOTS*NA-1];
  reg [SLOTS*NA-1:0] nfloor_q;
  wire [LANES*(ANT_W+2)-1:0] lane_entry;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_entry
      assign lane_entry[g*(ANT_W+2)+:ANT_W+2] = lane_tag[g*TAG_W+1+:ANT_W+2];
    end
  endgenerate

  // Slot s, antenna a sits at entry s NA + a, which is {s, a} because NA is a power of two
  always @(posedge clk) begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (lane_valid[i]) begin
        factor_q[lane_entry[i*(ANT_W+2)+:ANT_W+2]] <= lane_factor[i*16+:16];
        shift_q[lane_entry[i*(ANT_W+2)+:ANT_W+2]]  <= lane_shift[i*7+:7];
        nfloor_q[lane_entry[i*(ANT_W+2)+:ANT_W+2]] <= lane_floor[i];
      end
    end
  end

  assign fill_late = lane_valid[LANES-1] && lane_tag[(LANES-1)*TAG_W];
  assign fill_late_slot = lane_tag[(LANES-1)*TAG_W+1+ANT_W+:2];

  generate
    for (g = 0; g < SLOTS * NA; g = g + 1) begin : g_factor
      assign factor_flat[g*16+:16]  = factor_q[g];
      assign shift_flat[g*C_W+:C_W] = shift_q[g];
    end
  endgenerate

  assign nfloor_flat = nfloor_q;

  // Item kinds follow from the counts; the checker compares them
  wire unused_kind = &{1'b0, fet_est_kind};

endmodule
