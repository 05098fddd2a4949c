// Conditioning: masks, noise whitening, exponent alignment and column equilibration.
module cm_cond #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    ctl_cfg_dead_thresh,
    ctl_cfg_noise_floor,
    fet_smp_valid,
    fet_smp_ready,
    fet_smp_kind,
    fet_smp_hdr,
    fet_smp_data,
    fet_est_valid,
    fet_est_ready,
    fet_est_kind,
    fet_est_hdr,
    fet_est_clip,
    fet_est_data,
    cond_smp_valid,
    cond_smp_ready,
    cond_smp_kind,
    cond_smp_hdr,
    cond_smp_sexp,
    cond_smp_epow,
    cond_smp_data,
    cond_hset_valid,
    cond_hset_ready,
    cond_hset_info,
    cond_hset_dexp,
    gram_hrd_en,
    gram_hrd_set,
    gram_hrd_ant,
    cond_hrd_data,
    sol_hrd_en,
    sol_hrd_set,
    sol_hrd_ant,
    cond_hrd2_data,
    sol_hset_free,
    sol_hset_free_idx,
    cond_rpt_valid,
    cond_rpt_ready,
    cond_rpt_hdr,
    cond_rpt_clip,
    cond_rpt_dead,
    cond_rpt_nfloor,
    cond_rpt_pa
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer SET_W = NL * CM_DEXP_W + CM_INFO_W;
  localparam integer PE_W = CM_COND_PE_W;
  localparam integer RP_W = CM_COND_RP_W;
  localparam integer PF_DEPTH = CM_COND_PFIFO_DEPTH;
  localparam integer PF_CNT_W = $clog2(PF_DEPTH + 1);
  localparam integer SET_IRC_W = SET_W + CM_INFO_IRC_W - CM_INFO_W;
  localparam integer PE_IRC_W = PE_W + 2 * CM_COND_PRES_W;
  localparam integer RP_IRC_W = RP_W + 64;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [TAB_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [31:0] ctl_cfg_dead_thresh;
  input wire [15:0] ctl_cfg_noise_floor;

  // FROM FETCH
  input wire fet_smp_valid;
  output wire fet_smp_ready;
  input wire [1:0] fet_smp_kind;
  input wire [CM_HDR_W-1:0] fet_smp_hdr;
  input wire [DW-1:0] fet_smp_data;
  input wire fet_est_valid;
  output wire fet_est_ready;
  input wire [1:0] fet_est_kind;
  input wire [CM_HDR_W-1:0] fet_est_hdr;
  input wire [63:0] fet_est_clip;
  input wire [DW-1:0] fet_est_data;

  // SAMPLES TO THE COMBINER
  output wire cond_smp_valid;
  input wire cond_smp_ready;
  output wire [1:0] cond_smp_kind;
  output wire [CM_HDR_W-1:0] cond_smp_hdr;
  output wire [CM_SEXP_W-1:0] cond_smp_sexp;
  output wire [CM_POW_W-1:0] cond_smp_epow;
  output wire [DW-1:0] cond_smp_data;

  // H~ SETS
  output wire cond_hset_valid;
  input wire cond_hset_ready;
  output wire [CM_INFO_IRC_W-1:0] cond_hset_info;
  output wire [NL*CM_DEXP_W-1:0] cond_hset_dexp;
  input wire gram_hrd_en;
  input wire [2:0] gram_hrd_set;
  input wire [ANT_W-1:0] gram_hrd_ant;
  output wire [NL*32-1:0] cond_hrd_data;
  input wire sol_hrd_en;
  input wire [2:0] sol_hrd_set;
  input wire [ANT_W-1:0] sol_hrd_ant;
  output wire [NL*32-1:0] cond_hrd2_data;
  input wire sol_hset_free;
  input wire [2:0] sol_hset_free_idx;

  // ANTENNA FLAGS PER PRB
  output wire cond_rpt_valid;
  input wire cond_rpt_ready;
  output wire [CM_HDR_W-1:0] cond_rpt_hdr;
  output wire [63:0] cond_rpt_clip;
  output wire [63:0] cond_rpt_dead;
  output wire [63:0] cond_rpt_nfloor;
  output wire [63:0] cond_rpt_pa;  // residual power of updates 1 and 0

  // No stream is taken while the unit is in reset
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  wire est_valid = fet_est_valid && run_q;
  wire est_ready;
  wire smp_valid = fet_smp_valid && run_q;
  wire smp_ready;

  assign fet_est_ready = est_ready && run_q;
  assign fet_smp_ready = smp_ready && run_q;

  // REGISTER SETTINGS
  // Both thresholds are copied into registers here, so that the estimate path starts from
  // flops and not from the ports.
  reg [31:0] dead_thresh_q;
  reg [15:0] noise_floor_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_thresh_q <= 32'd0;
      noise_floor_q <= 16'd0;
    end else begin
      dead_thresh_q <= ctl_cfg_dead_thresh;
      noise_floor_q <= ctl_cfg_noise_floor;
    end
  end

  // ESTIMATE PATH
  wire [7:0] hset_busy;
  wire hset_alloc;
  wire [2:0] hset_alloc_idx;
  wire hset_alloc_erased;
  wire hwr_en;
  wire [2:0] hwr_set;
  wire [$clog2(LAYERS)-1:0] hwr_layer;
  wire [1:0] hwr_qtr;
  wire [DW-1:0] hwr_data;
  wire set_push;
  wire set_space;
  wire [SET_IRC_W-1:0] set_push_data;
  wire par_push;
  wire par_space;
  wire [PE_IRC_W-1:0] par_push_data;
  wire rpt_push;
  wire rpt_space;
  wire [RP_IRC_W-1:0] rpt_push_data;

  cm_cond_est #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_est (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (ctl_clear),
      .ctl_tab          (ctl_tab),
      .ctl_abort        (ctl_abort),
      .floor_code       (noise_floor_q),
      .dead_thresh      (dead_thresh_q),
      .est_valid        (est_valid),
      .est_ready        (est_ready),
      .est_kind         (fet_est_kind),
      .est_hdr          (fet_est_hdr),
      .est_clip         (fet_est_clip),
      .est_data         (fet_est_data),
      .hset_busy        (hset_busy),
      .hset_alloc       (hset_alloc),
      .hset_alloc_idx   (hset_alloc_idx),
      .hset_alloc_erased(hset_alloc_erased),
      .hwr_en           (hwr_en),
      .hwr_set          (hwr_set),
      .hwr_layer        (hwr_layer),
      .hwr_qtr          (hwr_qtr),
      .hwr_data         (hwr_data),
      .set_push         (set_push),
      .set_space        (set_space),
      .set_push_data    (set_push_data),
      .par_push         (par_push),
      .par_space        (par_space),
      .par_push_data    (par_push_data),
      .rpt_push         (rpt_push),
      .rpt_space        (rpt_space),
      .rpt_push_data    (rpt_push_data)
  );

  // H~ BUFFER
  cm_cond_hbuf #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_hbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_clear),
      .alloc       (hset_alloc),
      .alloc_idx   (hset_alloc_idx),
      .alloc_erased(hset_alloc_erased),
      .free        (sol_hset_free),
      .free_idx    (sol_hset_free_idx),
      .busy        (hset_busy),
      .wr_en       (hwr_en),
      .wr_set      (hwr_set),
      .wr_layer    (hwr_layer),
      .wr_qtr      (hwr_qtr),
      .wr_data     (hwr_data),
      .rd1_en      (gram_hrd_en),
      .rd1_set     (gram_hrd_set),
      .rd1_ant     (gram_hrd_ant),
      .rd1_data    (cond_hrd_data),
      .rd2_en      (sol_hrd_en),
      .rd2_set     (sol_hrd_set),
      .rd2_ant     (sol_hrd_ant),
      .rd2_data    (cond_hrd2_data)
  );

  // SET RECORDS TO THE GRAM ARRAY
  wire [SET_IRC_W-1:0] set_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] set_count;  // for the checker
  wire [1:0] rpt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cm_fifo #(
      .WIDTH(SET_IRC_W),
      .DEPTH(2)
  ) u_set_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (set_push),
      .in_ready (set_space),
      .in_data  (set_push_data),
      .out_valid(cond_hset_valid),
      .out_ready(cond_hset_ready),
      .out_data (set_out),
      .count    (set_count)
  );

  assign cond_hset_info = {set_out[SET_W+:CM_INFO_IRC_W-CM_INFO_W], set_out[0+:CM_INFO_W]};
  assign cond_hset_dexp = set_out[CM_INFO_W+:NL*CM_DEXP_W];

  // PRB PARAMETER SETS
  wire par_valid;
  wire par_pop;
  wire [PF_CNT_W-1:0] par_count;
  wire [PE_IRC_W-1:0] par_data;

  cm_cond_pfifo #(
      .WIDTH(PE_IRC_W),
      .DEPTH(PF_DEPTH)
  ) u_par_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (par_push),
      .in_ready (par_space),
      .in_data  (par_push_data),
      .out_valid(par_valid),
      .out_ready(par_pop),
      .out_data (par_data),
      .count    (par_count)
  );

  // ANTENNA FLAG REPORTS
  wire rpt_fifo_valid;
  wire rpt_fifo_ready;
  wire [RP_IRC_W-1:0] rpt_fifo_data;
  wire [RP_IRC_W-1:0] rpt_out;

  cm_fifo #(
      .WIDTH(RP_IRC_W),
      .DEPTH(2)
  ) u_rpt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (rpt_push),
      .in_ready (rpt_space),
      .in_data  (rpt_push_data),
      .out_valid(rpt_fifo_valid),
      .out_ready(rpt_fifo_ready),
      .out_data (rpt_fifo_data),
      .count    (rpt_count)
  );

  // The reports leave through a skid register, so that the writer takes them from flops
  // and not from the FIFO's read multiplexer.
  cm_skid #(
      .WIDTH(RP_IRC_W)
  ) u_rpt_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (rpt_fifo_valid),
      .in_ready (rpt_fifo_ready),
      .in_data  (rpt_fifo_data),
      .out_valid(cond_rpt_valid),
      .out_ready(cond_rpt_ready),
      .out_data (rpt_out)
  );

  assign cond_rpt_hdr    = rpt_out[0+:CM_HDR_W];
  assign cond_rpt_clip   = rpt_out[CM_COND_RP_CLIP+:64];
  assign cond_rpt_dead   = rpt_out[CM_COND_RP_DEAD+:64];
  assign cond_rpt_nfloor = rpt_out[CM_COND_RP_NFLOOR+:64];
  assign cond_rpt_pa     = rpt_out[RP_W+:64];

  // SAMPLE PATH
  cm_cond_smp #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_smp (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_clear),
      .ctl_tab       (ctl_tab),
      .fet_smp_valid (smp_valid),
      .fet_smp_ready (smp_ready),
      .fet_smp_kind  (fet_smp_kind),
      .fet_smp_hdr   (fet_smp_hdr),
      .fet_smp_data  (fet_smp_data),
      .par_valid     (par_valid),
      .par_pop       (par_pop),
      .par_count     (par_count),
      .par_data      (par_data),
      .cond_smp_valid(cond_smp_valid),
      .cond_smp_ready(cond_smp_ready),
      .cond_smp_kind (cond_smp_kind),
      .cond_smp_hdr  (cond_smp_hdr),
      .cond_smp_sexp (cond_smp_sexp),
      .cond_smp_epow (cond_smp_epow),
      .cond_smp_data (cond_smp_data)
  );

endmodule
