// Read planner that turns each accepted PRB into ring jobs.
module cm_fetch_plan #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ADDR_W = 40,
    parameter integer CTX_W = 3,
    parameter integer HDR_W = 256,
    parameter integer TAB_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [(1<<CTX_W)*HDR_W-1:0] ctx_hdr,
    input wire [             CTX_W:0] ctx_wr_ptr,
    input wire [           TAB_W-1:0] ctl_tab,

    // SAMPLE JOBS, EVEN PRB-SYMBOLS
    output wire              job_a_valid,
    input  wire              job_a_ready,
    output wire [ CTX_W-1:0] job_a_ctx,
    output wire [ADDR_W-1:0] job_a_exp_addr,
    output wire [ADDR_W-1:0] job_a_addr,

    // SAMPLE JOBS, ODD PRB-SYMBOLS
    output wire              job_b_valid,
    input  wire              job_b_ready,
    output wire [ CTX_W-1:0] job_b_ctx,
    output wire [ADDR_W-1:0] job_b_exp_addr,
    output wire [ADDR_W-1:0] job_b_addr,

    // ESTIMATE JOBS
    output wire              job_c_valid,
    input  wire              job_c_ready,
    output wire [ CTX_W-1:0] job_c_ctx,
    output wire [ADDR_W-1:0] job_c_addr,
    output wire [ADDR_W-1:0] job_c_res_addr,
    output wire [       5:0] job_c_res_beats
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SMP_BYTES = CM_BEATS_PER_PRB_SYMBOL * ANTENNAS;
  localparam integer EST_BYTES = (4 * LAYERS + LAYERS / 2 + 2) * ANTENNAS;
  localparam integer RES_BYTES = CM_RES_BEATS * ANTENNAS;
  localparam integer OFF_W = 24;  // offsets up to 3,821 x 3,072 bytes
  localparam [OFF_W-1:0] SMP_STRIDE = SMP_BYTES[OFF_W-1:0];
  localparam [OFF_W-1:0] EXP_STRIDE = ANTENNAS[OFF_W-1:0];
  localparam [OFF_W-1:0] EST_STRIDE = EST_BYTES[OFF_W-1:0];
  localparam [OFF_W-1:0] RES_STRIDE = RES_BYTES[OFF_W-1:0];
  localparam integer IDX_W = 12;  // l NP + p up to 13 x 273 + 272
  localparam integer JOB_W = CTX_W + 2 * ADDR_W;
  localparam integer EST_JOB_W = CTX_W + 2 * ADDR_W + 6;
  localparam integer DEPTH = 4;
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  // BASE PLUS OFFSET
  // Offsets stay below 2^OFF_W, so only the low bits are added. The high bits take the
  // base or its increment, which is formed one stage earlier.
  function [ADDR_W-1:0] add_offset;
    input [ADDR_W-1:0] base;
    input [ADDR_W-OFF_W-1:0] base_hi_inc;
    input [OFF_W-1:0] offset;
    reg [OFF_W:0] low;
    begin
      low = {1'b0, base[OFF_W-1:0]} + {1'b0, offset};
      add_offset = {low[OFF_W] ? base_hi_inc : base[ADDR_W-1:OFF_W], low[OFF_W-1:0]};
    end
  endfunction

  // SLOT BASES PER BANK
  wire [ADDR_W-1:0] smp_base[0:1];
  wire [ADDR_W-1:0] exp_base[0:1];
  wire [ADDR_W-1:0] est_base[0:1];
  wire [ADDR_W-1:0] res_base[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      assign smp_base[b] = ctl_tab[b*CM_BANK_W+CM_SR_SMPBASE_LO+:ADDR_W];
      assign exp_base[b] = ctl_tab[b*CM_BANK_W+CM_SR_EXPBASE_LO+:ADDR_W];
      assign est_base[b] = ctl_tab[b*CM_BANK_W+CM_SR_ESTBASE_LO+:ADDR_W];
      assign res_base[b] = ctl_tab[b*CM_BANK_W+CM_IR_LO+CM_IR_RESBASE_LO+:ADDR_W];
    end
  endgenerate

  // Only the slot bases are read from the tables.
  wire                  unused_tab = ^ctl_tab;

  wire    [COUNT_W-1:0] count_a;
  wire    [COUNT_W-1:0] count_b;
  wire    [COUNT_W-1:0] count_c;

  // SAMPLE WALKER
  reg     [    CTX_W:0] s_ptr_q;
  reg                   s_act_q;
  reg     [       13:0] s_mask_q;
  reg     [        8:0] s_prb_q;
  reg                   s_bank_q;
  reg                   tog_q;  // manager of the next PRB-symbol, 0 for A

  wire    [  HDR_W-1:0] s_hdr = ctx_hdr[s_ptr_q[CTX_W-1:0]*HDR_W+:HDR_W];
  wire    [       13:0] s_hdr_sym = s_hdr[CM_HDR_SYM_LO+:14];

  reg     [        3:0] s_sym;
  integer               i;
  always @* begin
    s_sym = 4'd0;
    for (i = 13; i >= 0; i = i - 1) begin
      if (s_mask_q[i]) begin
        s_sym = i[3:0];
      end
    end
  end

  reg s_v1_q;
  reg s_v2_q;
  reg s_v3_q;
  wire [1:0] s_inflight = {1'b0, s_v1_q} + {1'b0, s_v2_q} + {1'b0, s_v3_q};
  wire [COUNT_W-1:0] s_count = tog_q ? count_b : count_a;
  wire s_launch = s_act_q && (s_count + {{(COUNT_W - 2) {1'b0}}, s_inflight} < DEPTH[COUNT_W-1:0]);
  wire [13:0] s_mask_next = s_mask_q & (s_mask_q - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_ptr_q  <= {(CTX_W + 1) {1'b0}};
      s_act_q  <= 1'b0;
      s_mask_q <= 14'd0;
      s_prb_q  <= 9'd0;
      s_bank_q <= 1'b0;
      tog_q    <= 1'b0;
    end else if (clear) begin
      s_ptr_q <= {(CTX_W + 1) {1'b0}};
      s_act_q <= 1'b0;
      tog_q   <= 1'b0;
    end else if (!s_act_q) begin
      if (s_ptr_q != ctx_wr_ptr) begin
        s_mask_q <= s_hdr_sym;
        s_prb_q  <= s_hdr[CM_HDR_PRB_LO+:CM_PRB_W];
        s_bank_q <= s_hdr[CM_HDR_BANK];
        if (s_hdr_sym != 14'd0) begin
          s_act_q <= 1'b1;
        end else begin
          s_ptr_q <= s_ptr_q + 1'b1;
        end
      end
    end else if (s_launch) begin
      s_mask_q <= s_mask_next;
      tog_q    <= !tog_q;
      if (s_mask_next == 14'd0) begin
        s_act_q <= 1'b0;
        s_ptr_q <= s_ptr_q + 1'b1;
      end
    end
  end

  // SAMPLE ADDRESS PIPELINE
  reg                    s_mgr1_q;
  reg                    s_mgr2_q;
  reg                    s_mgr3_q;
  reg [       CTX_W-1:0] s_ctx1_q;
  reg [       CTX_W-1:0] s_ctx2_q;
  reg [       CTX_W-1:0] s_ctx3_q;
  reg [       IDX_W-1:0] s_idx1_q;
  reg                    s_bank1_q;
  reg [       OFF_W-1:0] s_off2_q;
  reg [       OFF_W-1:0] s_eoff2_q;
  reg [      ADDR_W-1:0] s_base2_q;
  reg [      ADDR_W-1:0] s_ebase2_q;
  reg [ADDR_W-OFF_W-1:0] s_bhi2_q;
  reg [ADDR_W-OFF_W-1:0] s_ebhi2_q;
  reg [      ADDR_W-1:0] s_addr3_q;
  reg [      ADDR_W-1:0] s_eaddr3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_v1_q <= 1'b0;
      s_v2_q <= 1'b0;
      s_v3_q <= 1'b0;
    end else if (clear) begin
      s_v1_q <= 1'b0;
      s_v2_q <= 1'b0;
      s_v3_q <= 1'b0;
    end else begin
      s_v1_q <= s_launch;
      s_v2_q <= s_v1_q;
      s_v3_q <= s_v2_q;
    end
  end

  always @(posedge clk) begin
    s_mgr1_q <= tog_q;
    s_ctx1_q <= s_ptr_q[CTX_W-1:0];
    s_idx1_q   <= {{(IDX_W - 4) {1'b0}}, s_sym} * PRBS[IDX_W-1:0] + {{(IDX_W - CM_PRB_W) {1'b0}}, s_prb_q};
    s_bank1_q <= s_bank_q;
    s_mgr2_q <= s_mgr1_q;
    s_ctx2_q <= s_ctx1_q;
    s_off2_q <= {{(OFF_W - IDX_W) {1'b0}}, s_idx1_q} * SMP_STRIDE;
    s_eoff2_q <= {{(OFF_W - IDX_W) {1'b0}}, s_idx1_q} * EXP_STRIDE;
    s_base2_q <= smp_base[s_bank1_q];
    s_ebase2_q <= exp_base[s_bank1_q];
    s_bhi2_q <= smp_base[s_bank1_q][ADDR_W-1:OFF_W] + 1'b1;
    s_ebhi2_q <= exp_base[s_bank1_q][ADDR_W-1:OFF_W] + 1'b1;
    s_mgr3_q <= s_mgr2_q;
    s_ctx3_q <= s_ctx2_q;
    s_addr3_q <= add_offset(s_base2_q, s_bhi2_q, s_off2_q);
    s_eaddr3_q <= add_offset(s_ebase2_q, s_ebhi2_q, s_eoff2_q);
  end

  // ESTIMATE WALKER
  reg [CTX_W:0] e_ptr_q;
  reg e_act_q;
  reg [1:0] e_mask_q;
  reg [8:0] e_prb_q;
  reg e_bank_q;
  reg e_res_q;  // a residual record follows each estimate record of the PRB

  wire [HDR_W-1:0] e_hdr = ctx_hdr[e_ptr_q[CTX_W-1:0]*HDR_W+:HDR_W];
  wire [1:0] e_hdr_upd = e_hdr[CM_HDR_UPD_LO+:2];

  reg e_v1_q;
  reg e_v2_q;
  reg e_v3_q;
  wire [1:0] e_inflight = {1'b0, e_v1_q} + {1'b0, e_v2_q} + {1'b0, e_v3_q};
  wire e_launch = e_act_q && (count_c + {{(COUNT_W - 2) {1'b0}}, e_inflight} < DEPTH[COUNT_W-1:0]);
  wire e_upd = !e_mask_q[0];
  wire [1:0] e_mask_next = e_mask_q[0] ? {e_mask_q[1], 1'b0} : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_ptr_q  <= {(CTX_W + 1) {1'b0}};
      e_act_q  <= 1'b0;
      e_mask_q <= 2'd0;
      e_prb_q  <= 9'd0;
      e_bank_q <= 1'b0;
      e_res_q  <= 1'b0;
    end else if (clear) begin
      e_ptr_q <= {(CTX_W + 1) {1'b0}};
      e_act_q <= 1'b0;
    end else if (!e_act_q) begin
      if (e_ptr_q != ctx_wr_ptr) begin
        e_mask_q <= e_hdr_upd;
        e_prb_q  <= e_hdr[CM_HDR_PRB_LO+:CM_PRB_W];
        e_bank_q <= e_hdr[CM_HDR_BANK];
        e_res_q  <= (e_hdr[CM_HDR_KP_LO+:CM_KP_W] != {CM_KP_W{1'b0}});
        if (e_hdr_upd != 2'd0) begin
          e_act_q <= 1'b1;
        end else begin
          e_ptr_q <= e_ptr_q + 1'b1;
        end
      end
    end else if (e_launch) begin
      e_mask_q <= e_mask_next;
      if (e_mask_next == 2'd0) begin
        e_act_q <= 1'b0;
        e_ptr_q <= e_ptr_q + 1'b1;
      end
    end
  end

  // ESTIMATE ADDRESS PIPELINE
  reg [       CTX_W-1:0] e_ctx1_q;
  reg [       CTX_W-1:0] e_ctx2_q;
  reg [       CTX_W-1:0] e_ctx3_q;
  reg [       IDX_W-1:0] e_idx1_q;
  reg                    e_bank1_q;
  reg [       OFF_W-1:0] e_off2_q;
  reg [      ADDR_W-1:0] e_base2_q;
  reg [      ADDR_W-1:0] e_addr3_q;
  reg [ADDR_W-OFF_W-1:0] e_bhi2_q;
  reg                    e_res1_q;
  reg                    e_res2_q;
  reg                    e_res3_q;
  reg [       OFF_W-1:0] e_roff2_q;
  reg [      ADDR_W-1:0] e_rbase2_q;
  reg [ADDR_W-OFF_W-1:0] e_rbhi2_q;
  reg [      ADDR_W-1:0] e_raddr3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_v1_q <= 1'b0;
      e_v2_q <= 1'b0;
      e_v3_q <= 1'b0;
    end else if (clear) begin
      e_v1_q <= 1'b0;
      e_v2_q <= 1'b0;
      e_v3_q <= 1'b0;
    end else begin
      e_v1_q <= e_launch;
      e_v2_q <= e_v1_q;
      e_v3_q <= e_v2_q;
    end
  end

  always @(posedge clk) begin
    e_ctx1_q <= e_ptr_q[CTX_W-1:0];
    e_idx1_q <= (e_upd ? PRBS[IDX_W-1:0] : {IDX_W{1'b0}}) + {{(IDX_W - CM_PRB_W) {1'b0}}, e_prb_q};
    e_bank1_q <= e_bank_q;
    e_ctx2_q <= e_ctx1_q;
    e_off2_q <= {{(OFF_W - IDX_W) {1'b0}}, e_idx1_q} * EST_STRIDE;
    e_base2_q <= est_base[e_bank1_q];
    e_bhi2_q <= est_base[e_bank1_q][ADDR_W-1:OFF_W] + 1'b1;
    e_ctx3_q <= e_ctx2_q;
    e_addr3_q <= add_offset(e_base2_q, e_bhi2_q, e_off2_q);

    e_res1_q <= e_res_q;
    e_res2_q <= e_res1_q;
    e_roff2_q <= {{(OFF_W - IDX_W) {1'b0}}, e_idx1_q} * RES_STRIDE;
    e_rbase2_q <= res_base[e_bank1_q];
    e_rbhi2_q <= res_base[e_bank1_q][ADDR_W-1:OFF_W] + 1'b1;
    e_res3_q <= e_res2_q;
    e_raddr3_q <= add_offset(e_rbase2_q, e_rbhi2_q, e_roff2_q);
  end

  // JOB QUEUES
  wire [JOB_W-1:0] s_job = {s_ctx3_q, s_eaddr3_q, s_addr3_q};
  wire [JOB_W-1:0] job_a;
  wire [JOB_W-1:0] job_b;
  wire [EST_JOB_W-1:0] job_c;
  wire [5:0] e_res_beats3 = e_res3_q ? CM_RES_BEATS[5:0] : 6'd0;
  wire unused_ready_a;
  wire unused_ready_b;
  wire unused_ready_c;

  cm_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(DEPTH)
  ) u_job_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (s_v3_q && !s_mgr3_q),
      .in_ready (unused_ready_a),
      .in_data  (s_job),
      .out_valid(job_a_valid),
      .out_ready(job_a_ready),
      .out_data (job_a),
      .count    (count_a)
  );

  cm_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(DEPTH)
  ) u_job_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (s_v3_q && s_mgr3_q),
      .in_ready (unused_ready_b),
      .in_data  (s_job),
      .out_valid(job_b_valid),
      .out_ready(job_b_ready),
      .out_data (job_b),
      .count    (count_b)
  );

  cm_fifo #(
      .WIDTH(EST_JOB_W),
      .DEPTH(DEPTH)
  ) u_job_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (e_v3_q),
      .in_ready (unused_ready_c),
      .in_data  ({e_ctx3_q, e_res_beats3, e_raddr3_q, e_addr3_q}),
      .out_valid(job_c_valid),
      .out_ready(job_c_ready),
      .out_data (job_c),
      .count    (count_c)
  );

  assign {job_a_ctx, job_a_exp_addr, job_a_addr} = job_a;
  assign {job_b_ctx, job_b_exp_addr, job_b_addr} = job_b;
  assign {job_c_ctx, job_c_res_beats, job_c_res_addr, job_c_addr} = job_c;

endmodule
