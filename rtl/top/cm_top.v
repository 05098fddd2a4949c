// Cantaloupe-MIMO top level: ten units between one register port and four AXI4 managers.
module cm_top #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ALLOCS = 24
) (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE SUBORDINATE
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // READ MANAGER A
    output wire [           4:0] m_axi_a_arid,
    output wire [          39:0] m_axi_a_araddr,
    output wire [           7:0] m_axi_a_arlen,
    output wire [           2:0] m_axi_a_arsize,
    output wire [           1:0] m_axi_a_arburst,
    output wire                  m_axi_a_arvalid,
    input  wire                  m_axi_a_arready,
    input  wire [           4:0] m_axi_a_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_a_rdata,
    input  wire [           1:0] m_axi_a_rresp,
    input  wire                  m_axi_a_rlast,
    input  wire                  m_axi_a_rvalid,
    output wire                  m_axi_a_rready,

    // READ MANAGER B
    output wire [           4:0] m_axi_b_arid,
    output wire [          39:0] m_axi_b_araddr,
    output wire [           7:0] m_axi_b_arlen,
    output wire [           2:0] m_axi_b_arsize,
    output wire [           1:0] m_axi_b_arburst,
    output wire                  m_axi_b_arvalid,
    input  wire                  m_axi_b_arready,
    input  wire [           4:0] m_axi_b_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_b_rdata,
    input  wire [           1:0] m_axi_b_rresp,
    input  wire                  m_axi_b_rlast,
    input  wire                  m_axi_b_rvalid,
    output wire                  m_axi_b_rready,

    // READ MANAGER C
    output wire [           4:0] m_axi_c_arid,
    output wire [          39:0] m_axi_c_araddr,
    output wire [           7:0] m_axi_c_arlen,
    output wire [           2:0] m_axi_c_arsize,
    output wire [           1:0] m_axi_c_arburst,
    output wire                  m_axi_c_arvalid,
    input  wire                  m_axi_c_arready,
    input  wire [           4:0] m_axi_c_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_c_rdata,
    input  wire [           1:0] m_axi_c_rresp,
    input  wire                  m_axi_c_rlast,
    input  wire                  m_axi_c_rvalid,
    output wire                  m_axi_c_rready,

    // WRITE MANAGER
    output wire [           3:0] m_axi_w_awid,
    output wire [          39:0] m_axi_w_awaddr,
    output wire [           7:0] m_axi_w_awlen,
    output wire [           2:0] m_axi_w_awsize,
    output wire [           1:0] m_axi_w_awburst,
    output wire                  m_axi_w_awvalid,
    input  wire                  m_axi_w_awready,
    output wire [8*ANTENNAS-1:0] m_axi_w_wdata,
    output wire [  ANTENNAS-1:0] m_axi_w_wstrb,
    output wire                  m_axi_w_wlast,
    output wire                  m_axi_w_wvalid,
    input  wire                  m_axi_w_wready,
    input  wire [           3:0] m_axi_w_bid,
    input  wire [           1:0] m_axi_w_bresp,
    input  wire                  m_axi_w_bvalid,
    output wire                  m_axi_w_bready,

    output wire irq
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = 8 * ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer TAB_W = 2 * CM_BANK_W;

  // RESET
  wire rst_sync_n;

  cm_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // CONTROL
  wire                        ctl_clear;
  wire                        ctl_quiesce;
  wire                        fet_idle;
  wire                        wr_idle;
  wire                        ctl_drd_valid;
  wire                        ctl_drd_ready;
  wire [       CM_ADDR_W-1:0] ctl_drd_addr;
  wire [                10:0] ctl_drd_bytes;
  wire                        fet_drd_valid;
  wire [              DW-1:0] fet_drd_data;
  wire                        fet_drd_last;
  wire                        fet_drd_err;
  wire                        ctl_cmd_valid;
  wire                        ctl_cmd_ready;
  wire [        CM_HDR_W-1:0] ctl_cmd_hdr;
  wire [           TAB_W-1:0] ctl_tab;
  wire [                 1:0] ctl_abort;
  wire [                15:0] ctl_cfg_clip_thresh;
  wire [                31:0] ctl_cfg_dead_thresh;
  wire [                15:0] ctl_cfg_burst_thresh;
  wire [                15:0] ctl_cfg_noise_floor;
  wire [                15:0] ctl_cfg_rd_timeout;
  wire [                15:0] ctl_cfg_evm_thresh;
  wire                        ctl_slot_valid;
  wire                        ctl_slot_ready;
  wire                        ctl_slot_bank;
  wire                        ctl_slot_empty;
  wire                        wr_prb_retire;
  wire                        wr_prb_retire_bank;
  wire [                 1:0] wr_abort_ack;
  wire [                 1:0] tpd_bank_busy;
  wire                        wr_done_valid;
  wire                        wr_done_ready;
  wire [                 7:0] wr_done_slot;
  wire [                15:0] wr_done_wrerr;
  wire [                15:0] wr_done_erased;
  wire [                 7:0] wr_done_flags;
  wire                        ctl_cqe_valid;
  wire                        ctl_cqe_ready;
  wire [       CM_ADDR_W-1:0] ctl_cqe_addr;
  wire [               255:0] ctl_cqe_data;
  wire                        wr_cqe_done;
  wire                        wr_cqe_err;

  // FETCH TO CONDITIONING
  wire                        fet_smp_valid;
  wire                        fet_smp_ready;
  wire [                 1:0] fet_smp_kind;
  wire [        CM_HDR_W-1:0] fet_smp_hdr;
  wire [              DW-1:0] fet_smp_data;
  wire                        fet_est_valid;
  wire                        fet_est_ready;
  wire [                 1:0] fet_est_kind;
  wire [        CM_HDR_W-1:0] fet_est_hdr;
  wire [                63:0] fet_est_clip;
  wire [              DW-1:0] fet_est_data;

  // CONDITIONING OUTPUTS
  wire                        cond_smp_valid;
  wire                        cond_smp_ready;
  wire [                 1:0] cond_smp_kind;
  wire [        CM_HDR_W-1:0] cond_smp_hdr;
  wire [       CM_SEXP_W-1:0] cond_smp_sexp;
  wire [        CM_POW_W-1:0] cond_smp_epow;
  wire [              DW-1:0] cond_smp_data;
  wire                        cond_hset_valid;
  wire                        cond_hset_ready;
  wire [   CM_INFO_IRC_W-1:0] cond_hset_info;
  wire [LAYERS*CM_DEXP_W-1:0] cond_hset_dexp;
  wire                        gram_hrd_en;
  wire [                 2:0] gram_hrd_set;
  wire [           ANT_W-1:0] gram_hrd_ant;
  wire [       LAYERS*32-1:0] cond_hrd_data;
  wire                        sol_hrd_en;
  wire [                 2:0] sol_hrd_set;
  wire [           ANT_W-1:0] sol_hrd_ant;
  wire [       LAYERS*32-1:0] cond_hrd2_data;
  wire                        sol_hset_free;
  wire [                 2:0] sol_hset_free_idx;
  wire                        cond_rpt_valid;
  wire                        cond_rpt_ready;
  wire [        CM_HDR_W-1:0] cond_rpt_hdr;
  wire [                63:0] cond_rpt_clip;
  wire [                63:0] cond_rpt_dead;
  wire [                63:0] cond_rpt_nfloor;
  wire [                63:0] cond_rpt_pa;


  // GRAM TO CHOLESKY TO SOLVE
  wire                        sol_adv;
  wire                        gram_a_valid;
  wire                        gram_a_ready;
  wire [                 1:0] gram_a_kind;
  wire [   CM_INFO_IRC_W-1:0] gram_a_info;
  wire [LAYERS*CM_DEXP_W-1:0] gram_a_dexp;
  wire [   LAYERS*CM_A_W-1:0] gram_a_load;
  wire [ LAYERS*2*CM_A_W-1:0] gram_a_data;
  wire                        chol_l_valid;
  wire                        chol_l_ready;
  wire [                 1:0] chol_l_kind;
  wire [   CM_INFO_IRC_W-1:0] chol_l_info;
  wire [LAYERS*CM_DEXP_W-1:0] chol_l_dexp;
  wire [   LAYERS*CM_A_W-1:0] chol_l_load;
  wire [          LAYERS-1:0] chol_l_drop;
  wire [ LAYERS*2*CM_A_W-1:0] chol_l_data;

  // W SETS
  wire                        sol_w_we;
  wire                        sol_w_set;
  wire [           ANT_W-1:0] sol_w_ant;
  wire [       LAYERS*32-1:0] sol_w_data;
  wire                        sol_w_sc_we;
  wire                        sol_w_sc_set;
  wire [        CM_TAG_W-1:0] sol_w_sc_tag;
  wire [  LAYERS*CM_SC_W-1:0] sol_w_sc_data;
  wire [        CM_SEQ_W-1:0] sol_commit_count;
  wire [        CM_SEQ_W-1:0] comb_release_count;
  wire                        sol_rpt_valid;
  wire                        sol_rpt_ready;
  wire [   CM_INFO_IRC_W-1:0] sol_rpt_info;
  wire [      CM_VDROP_W-1:0] sol_rpt_vdrop;
  wire [LAYERS*CM_SINR_W-1:0] sol_rpt_sinr;
  wire [  LAYERS*CM_MU_W-1:0] sol_rpt_mu;
  wire [          LAYERS-1:0] sol_rpt_drop;

  // COMBINER OUTPUTS
  wire                        comb_x_valid;
  wire                        comb_x_ready;
  wire [                 1:0] comb_x_kind;
  wire [        CM_HDR_W-1:0] comb_x_hdr;
  wire [        CM_SYM_W-1:0] comb_x_sym;
  wire [          LAYERS-1:0] comb_x_lvalid;
  wire [       LAYERS*32-1:0] comb_x_data;
  wire [  LAYERS*CM_SC_W-1:0] comb_x_scal;
  wire [                 7:0] comb_x_flags;
  wire                        comb_t_valid;
  wire                        comb_t_ready;
  wire [                 1:0] comb_t_kind;
  wire [        CM_HDR_W-1:0] comb_t_hdr;
  wire [        CM_SYM_W-1:0] comb_t_sym;
  wire [          LAYERS-1:0] comb_t_lvalid;
  wire [       LAYERS*32-1:0] comb_t_data;
  wire [  LAYERS*CM_MU_W-1:0] comb_t_mu;
  wire [ LAYERS*CM_VAR_W-1:0] comb_t_var;
  wire [                 7:0] comb_t_flags;

  // DEPRECODING
  wire                        tpd_x_valid;
  wire                        tpd_x_ready;
  wire [                 1:0] tpd_x_kind;
  wire [        CM_CHK_W-1:0] tpd_x_chk;
  wire [  CM_TP_LANES*32-1:0] tpd_x_data;

  // LLR STREAMS
  wire                        dm_llr_valid;
  wire                        dm_llr_ready;
  wire [                 1:0] dm_llr_kind;
  wire [        CM_HDR_W-1:0] dm_llr_hdr;
  wire [        CM_SYM_W-1:0] dm_llr_sym;
  wire [          LAYERS-1:0] dm_llr_lvalid;
  wire [       LAYERS*64-1:0] dm_llr_data;
  wire [        LAYERS*8-1:0] dm_llr_sat;
  wire [        LAYERS*8-1:0] dm_llr_zero;
  wire [                 7:0] dm_llr_flags;
  wire                        dt_llr_valid;
  wire                        dt_llr_ready;
  wire [                 1:0] dt_llr_kind;
  wire [        CM_CHK_W-1:0] dt_llr_chk;
  wire [  CM_TP_LANES*64-1:0] dt_llr_data;
  wire [                15:0] dt_llr_sat;
  wire [                15:0] dt_llr_zero;
  wire [                 7:0] dt_llr_flags;

  // UNITS
  cm_ctl #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .ALLOCS  (ALLOCS)
  ) u_ctl (
      .clk                 (clk),
      .rst_in_n            (rst_sync_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .ctl_clear           (ctl_clear),
      .ctl_quiesce         (ctl_quiesce),
      .fet_idle            (fet_idle),
      .wr_idle             (wr_idle),
      .ctl_drd_valid       (ctl_drd_valid),
      .ctl_drd_ready       (ctl_drd_ready),
      .ctl_drd_addr        (ctl_drd_addr),
      .ctl_drd_bytes       (ctl_drd_bytes),
      .fet_drd_valid       (fet_drd_valid),
      .fet_drd_data        (fet_drd_data),
      .fet_drd_last        (fet_drd_last),
      .fet_drd_err         (fet_drd_err),
      .ctl_cmd_valid       (ctl_cmd_valid),
      .ctl_cmd_ready       (ctl_cmd_ready),
      .ctl_cmd_hdr         (ctl_cmd_hdr),
      .ctl_tab             (ctl_tab),
      .ctl_abort           (ctl_abort),
      .ctl_cfg_clip_thresh (ctl_cfg_clip_thresh),
      .ctl_cfg_dead_thresh (ctl_cfg_dead_thresh),
      .ctl_cfg_burst_thresh(ctl_cfg_burst_thresh),
      .ctl_cfg_noise_floor (ctl_cfg_noise_floor),
      .ctl_cfg_rd_timeout  (ctl_cfg_rd_timeout),
      .ctl_cfg_evm_thresh  (ctl_cfg_evm_thresh),
      .ctl_slot_valid      (ctl_slot_valid),
      .ctl_slot_ready      (ctl_slot_ready),
      .ctl_slot_bank       (ctl_slot_bank),
      .ctl_slot_empty      (ctl_slot_empty),
      .wr_prb_retire       (wr_prb_retire),
      .wr_prb_retire_bank  (wr_prb_retire_bank),
      .wr_abort_ack        (wr_abort_ack),
      .tpd_bank_busy       (tpd_bank_busy),
      .wr_done_valid       (wr_done_valid),
      .wr_done_ready       (wr_done_ready),
      .wr_done_slot        (wr_done_slot),
      .wr_done_wrerr       (wr_done_wrerr),
      .wr_done_erased      (wr_done_erased),
      .wr_done_flags       (wr_done_flags),
      .ctl_cqe_valid       (ctl_cqe_valid),
      .ctl_cqe_ready       (ctl_cqe_ready),
      .ctl_cqe_addr        (ctl_cqe_addr),
      .ctl_cqe_data        (ctl_cqe_data),
      .wr_cqe_done         (wr_cqe_done),
      .wr_cqe_err          (wr_cqe_err)
  );

  cm_fetch #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .TAB_W   (TAB_W)
  ) u_fetch (
      .clk                (clk),
      .rst_in_n           (rst_sync_n),
      .ctl_clear          (ctl_clear),
      .ctl_quiesce        (ctl_quiesce),
      .fet_idle           (fet_idle),
      .m_axi_a_arid       (m_axi_a_arid),
      .m_axi_a_araddr     (m_axi_a_araddr),
      .m_axi_a_arlen      (m_axi_a_arlen),
      .m_axi_a_arsize     (m_axi_a_arsize),
      .m_axi_a_arburst    (m_axi_a_arburst),
      .m_axi_a_arvalid    (m_axi_a_arvalid),
      .m_axi_a_arready    (m_axi_a_arready),
      .m_axi_a_rid        (m_axi_a_rid),
      .m_axi_a_rdata      (m_axi_a_rdata),
      .m_axi_a_rresp      (m_axi_a_rresp),
      .m_axi_a_rlast      (m_axi_a_rlast),
      .m_axi_a_rvalid     (m_axi_a_rvalid),
      .m_axi_a_rready     (m_axi_a_rready),
      .m_axi_b_arid       (m_axi_b_arid),
      .m_axi_b_araddr     (m_axi_b_araddr),
      .m_axi_b_arlen      (m_axi_b_arlen),
      .m_axi_b_arsize     (m_axi_b_arsize),
      .m_axi_b_arburst    (m_axi_b_arburst),
      .m_axi_b_arvalid    (m_axi_b_arvalid),
      .m_axi_b_arready    (m_axi_b_arready),
      .m_axi_b_rid        (m_axi_b_rid),
      .m_axi_b_rdata      (m_axi_b_rdata),
      .m_axi_b_rresp      (m_axi_b_rresp),
      .m_axi_b_rlast      (m_axi_b_rlast),
      .m_axi_b_rvalid     (m_axi_b_rvalid),
      .m_axi_b_rready     (m_axi_b_rready),
      .m_axi_c_arid       (m_axi_c_arid),
      .m_axi_c_araddr     (m_axi_c_araddr),
      .m_axi_c_arlen      (m_axi_c_arlen),
      .m_axi_c_arsize     (m_axi_c_arsize),
      .m_axi_c_arburst    (m_axi_c_arburst),
      .m_axi_c_arvalid    (m_axi_c_arvalid),
      .m_axi_c_arready    (m_axi_c_arready),
      .m_axi_c_rid        (m_axi_c_rid),
      .m_axi_c_rdata      (m_axi_c_rdata),
      .m_axi_c_rresp      (m_axi_c_rresp),
      .m_axi_c_rlast      (m_axi_c_rlast),
      .m_axi_c_rvalid     (m_axi_c_rvalid),
      .m_axi_c_rready     (m_axi_c_rready),
      .ctl_cmd_valid      (ctl_cmd_valid),
      .ctl_cmd_ready      (ctl_cmd_ready),
      .ctl_cmd_hdr        (ctl_cmd_hdr),
      .ctl_drd_valid      (ctl_drd_valid),
      .ctl_drd_ready      (ctl_drd_ready),
      .ctl_drd_addr       (ctl_drd_addr),
      .ctl_drd_bytes      (ctl_drd_bytes),
      .fet_drd_valid      (fet_drd_valid),
      .fet_drd_data       (fet_drd_data),
      .fet_drd_last       (fet_drd_last),
      .fet_drd_err        (fet_drd_err),
      .ctl_tab            (ctl_tab),
      .ctl_abort          (ctl_abort),
      .ctl_cfg_clip_thresh(ctl_cfg_clip_thresh),
      .ctl_cfg_rd_timeout (ctl_cfg_rd_timeout),
      .fet_smp_valid      (fet_smp_valid),
      .fet_smp_ready      (fet_smp_ready),
      .fet_smp_kind       (fet_smp_kind),
      .fet_smp_hdr        (fet_smp_hdr),
      .fet_smp_data       (fet_smp_data),
      .fet_est_valid      (fet_est_valid),
      .fet_est_ready      (fet_est_ready),
      .fet_est_kind       (fet_est_kind),
      .fet_est_hdr        (fet_est_hdr),
      .fet_est_clip       (fet_est_clip),
      .fet_est_data       (fet_est_data)
  );

  cm_cond #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_cond (
      .clk                (clk),
      .rst_in_n           (rst_sync_n),
      .ctl_clear          (ctl_clear),
      .ctl_tab            (ctl_tab),
      .ctl_abort          (ctl_abort),
      .ctl_cfg_dead_thresh(ctl_cfg_dead_thresh),
      .ctl_cfg_noise_floor(ctl_cfg_noise_floor),
      .fet_smp_valid      (fet_smp_valid),
      .fet_smp_ready      (fet_smp_ready),
      .fet_smp_kind       (fet_smp_kind),
      .fet_smp_hdr        (fet_smp_hdr),
      .fet_smp_data       (fet_smp_data),
      .fet_est_valid      (fet_est_valid),
      .fet_est_ready      (fet_est_ready),
      .fet_est_kind       (fet_est_kind),
      .fet_est_hdr        (fet_est_hdr),
      .fet_est_clip       (fet_est_clip),
      .fet_est_data       (fet_est_data),
      .cond_smp_valid     (cond_smp_valid),
      .cond_smp_ready     (cond_smp_ready),
      .cond_smp_kind      (cond_smp_kind),
      .cond_smp_hdr       (cond_smp_hdr),
      .cond_smp_sexp      (cond_smp_sexp),
      .cond_smp_epow      (cond_smp_epow),
      .cond_smp_data      (cond_smp_data),
      .cond_hset_valid    (cond_hset_valid),
      .cond_hset_ready    (cond_hset_ready),
      .cond_hset_info     (cond_hset_info),
      .cond_hset_dexp     (cond_hset_dexp),
      .gram_hrd_en        (gram_hrd_en),
      .gram_hrd_set       (gram_hrd_set),
      .gram_hrd_ant       (gram_hrd_ant),
      .cond_hrd_data      (cond_hrd_data),
      .sol_hrd_en         (sol_hrd_en),
      .sol_hrd_set        (sol_hrd_set),
      .sol_hrd_ant        (sol_hrd_ant),
      .cond_hrd2_data     (cond_hrd2_data),
      .sol_hset_free      (sol_hset_free),
      .sol_hset_free_idx  (sol_hset_free_idx),
      .cond_rpt_valid     (cond_rpt_valid),
      .cond_rpt_ready     (cond_rpt_ready),
      .cond_rpt_hdr       (cond_rpt_hdr),
      .cond_rpt_clip      (cond_rpt_clip),
      .cond_rpt_dead      (cond_rpt_dead),
      .cond_rpt_nfloor    (cond_rpt_nfloor),
      .cond_rpt_pa        (cond_rpt_pa)
  );

  cm_gram #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_gram (
      .clk            (clk),
      .rst_in_n       (rst_sync_n),
      .ctl_clear      (ctl_clear),
      .sol_adv        (sol_adv),
      .cond_hset_valid(cond_hset_valid),
      .cond_hset_ready(cond_hset_ready),
      .cond_hset_info (cond_hset_info),
      .cond_hset_dexp (cond_hset_dexp),
      .gram_hrd_en    (gram_hrd_en),
      .gram_hrd_set   (gram_hrd_set),
      .gram_hrd_ant   (gram_hrd_ant),
      .cond_hrd_data  (cond_hrd_data),
      .gram_a_valid   (gram_a_valid),
      .gram_a_ready   (gram_a_ready),
      .gram_a_kind    (gram_a_kind),
      .gram_a_info    (gram_a_info),
      .gram_a_dexp    (gram_a_dexp),
      .gram_a_load    (gram_a_load),
      .gram_a_data    (gram_a_data)
  );

  cm_chol #(
      .LAYERS(LAYERS)
  ) u_chol (
      .clk         (clk),
      .rst_in_n    (rst_sync_n),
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
      .chol_l_dexp (chol_l_dexp),
      .chol_l_load (chol_l_load),
      .chol_l_drop (chol_l_drop),
      .chol_l_data (chol_l_data)
  );

  cm_solve #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_solve (
      .clk               (clk),
      .rst_in_n          (rst_sync_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .chol_l_valid      (chol_l_valid),
      .chol_l_ready      (chol_l_ready),
      .chol_l_kind       (chol_l_kind),
      .chol_l_info       (chol_l_info),
      .chol_l_dexp       (chol_l_dexp),
      .chol_l_load       (chol_l_load),
      .chol_l_drop       (chol_l_drop),
      .chol_l_data       (chol_l_data),
      .sol_hrd_en        (sol_hrd_en),
      .sol_hrd_set       (sol_hrd_set),
      .sol_hrd_ant       (sol_hrd_ant),
      .cond_hrd2_data    (cond_hrd2_data),
      .sol_hset_free     (sol_hset_free),
      .sol_hset_free_idx (sol_hset_free_idx),
      .sol_adv           (sol_adv),
      .sol_w_we          (sol_w_we),
      .sol_w_set         (sol_w_set),
      .sol_w_ant         (sol_w_ant),
      .sol_w_data        (sol_w_data),
      .sol_w_sc_we       (sol_w_sc_we),
      .sol_w_sc_set      (sol_w_sc_set),
      .sol_w_sc_tag      (sol_w_sc_tag),
      .sol_w_sc_data     (sol_w_sc_data),
      .sol_commit_count  (sol_commit_count),
      .comb_release_count(comb_release_count),
      .sol_rpt_valid     (sol_rpt_valid),
      .sol_rpt_ready     (sol_rpt_ready),
      .sol_rpt_info      (sol_rpt_info),
      .sol_rpt_sinr      (sol_rpt_sinr),
      .sol_rpt_mu        (sol_rpt_mu),
      .sol_rpt_drop      (sol_rpt_drop),
      .sol_rpt_vdrop     (sol_rpt_vdrop)
  );

  cm_comb #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_comb (
      .clk                 (clk),
      .rst_in_n            (rst_sync_n),
      .ctl_clear           (ctl_clear),
      .ctl_tab             (ctl_tab),
      .ctl_abort           (ctl_abort),
      .ctl_cfg_burst_thresh(ctl_cfg_burst_thresh),
      .cond_smp_valid      (cond_smp_valid),
      .cond_smp_ready      (cond_smp_ready),
      .cond_smp_kind       (cond_smp_kind),
      .cond_smp_hdr        (cond_smp_hdr),
      .cond_smp_sexp       (cond_smp_sexp),
      .cond_smp_epow       (cond_smp_epow),
      .cond_smp_data       (cond_smp_data),
      .sol_w_we            (sol_w_we),
      .sol_w_set           (sol_w_set),
      .sol_w_ant           (sol_w_ant),
      .sol_w_data          (sol_w_data),
      .sol_w_sc_we         (sol_w_sc_we),
      .sol_w_sc_set        (sol_w_sc_set),
      .sol_w_sc_tag        (sol_w_sc_tag),
      .sol_w_sc_data       (sol_w_sc_data),
      .sol_commit_count    (sol_commit_count),
      .comb_release_count  (comb_release_count),
      .comb_x_valid        (comb_x_valid),
      .comb_x_ready        (comb_x_ready),
      .comb_x_kind         (comb_x_kind),
      .comb_x_hdr          (comb_x_hdr),
      .comb_x_sym          (comb_x_sym),
      .comb_x_lvalid       (comb_x_lvalid),
      .comb_x_data         (comb_x_data),
      .comb_x_scal         (comb_x_scal),
      .comb_x_flags        (comb_x_flags),
      .comb_t_valid        (comb_t_valid),
      .comb_t_ready        (comb_t_ready),
      .comb_t_kind         (comb_t_kind),
      .comb_t_hdr          (comb_t_hdr),
      .comb_t_sym          (comb_t_sym),
      .comb_t_lvalid       (comb_t_lvalid),
      .comb_t_data         (comb_t_data),
      .comb_t_mu           (comb_t_mu),
      .comb_t_var          (comb_t_var),
      .comb_t_flags        (comb_t_flags)
  );

  cm_tpd #(
      .LAYERS(LAYERS),
      .PRBS  (PRBS),
      .ALLOCS(ALLOCS)
  ) u_tpd (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .ctl_clear    (ctl_clear),
      .ctl_tab      (ctl_tab),
      .ctl_abort    (ctl_abort),
      .tpd_bank_busy(tpd_bank_busy),
      .comb_t_valid (comb_t_valid),
      .comb_t_ready (comb_t_ready),
      .comb_t_kind  (comb_t_kind),
      .comb_t_hdr   (comb_t_hdr),
      .comb_t_sym   (comb_t_sym),
      .comb_t_lvalid(comb_t_lvalid),
      .comb_t_data  (comb_t_data),
      .comb_t_mu    (comb_t_mu),
      .comb_t_var   (comb_t_var),
      .comb_t_flags (comb_t_flags),
      .tpd_x_valid  (tpd_x_valid),
      .tpd_x_ready  (tpd_x_ready),
      .tpd_x_kind   (tpd_x_kind),
      .tpd_x_chk    (tpd_x_chk),
      .tpd_x_data   (tpd_x_data)
  );

  cm_demap #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_demap (
      .clk               (clk),
      .rst_in_n          (rst_sync_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .ctl_cfg_evm_thresh(ctl_cfg_evm_thresh),
      .comb_x_valid      (comb_x_valid),
      .comb_x_ready      (comb_x_ready),
      .comb_x_kind       (comb_x_kind),
      .comb_x_hdr        (comb_x_hdr),
      .comb_x_sym        (comb_x_sym),
      .comb_x_lvalid     (comb_x_lvalid),
      .comb_x_data       (comb_x_data),
      .comb_x_scal       (comb_x_scal),
      .comb_x_flags      (comb_x_flags),
      .dm_llr_valid      (dm_llr_valid),
      .dm_llr_ready      (dm_llr_ready),
      .dm_llr_kind       (dm_llr_kind),
      .dm_llr_hdr        (dm_llr_hdr),
      .dm_llr_sym        (dm_llr_sym),
      .dm_llr_lvalid     (dm_llr_lvalid),
      .dm_llr_data       (dm_llr_data),
      .dm_llr_sat        (dm_llr_sat),
      .dm_llr_zero       (dm_llr_zero),
      .dm_llr_flags      (dm_llr_flags)
  );

  cm_demap_tp u_demap_tp (
      .clk               (clk),
      .rst_in_n          (rst_sync_n),
      .ctl_clear         (ctl_clear),
      .ctl_cfg_evm_thresh(ctl_cfg_evm_thresh),
      .tpd_x_valid       (tpd_x_valid),
      .tpd_x_ready       (tpd_x_ready),
      .tpd_x_kind        (tpd_x_kind),
      .tpd_x_chk         (tpd_x_chk),
      .tpd_x_data        (tpd_x_data),
      .dt_llr_valid      (dt_llr_valid),
      .dt_llr_ready      (dt_llr_ready),
      .dt_llr_kind       (dt_llr_kind),
      .dt_llr_chk        (dt_llr_chk),
      .dt_llr_data       (dt_llr_data),
      .dt_llr_sat        (dt_llr_sat),
      .dt_llr_zero       (dt_llr_zero),
      .dt_llr_flags      (dt_llr_flags)
  );

  cm_wr #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .ALLOCS  (ALLOCS)
  ) u_wr (
      .clk               (clk),
      .rst_in_n          (rst_sync_n),
      .ctl_clear         (ctl_clear),
      .ctl_quiesce       (ctl_quiesce),
      .wr_idle           (wr_idle),
      .m_axi_w_awid      (m_axi_w_awid),
      .m_axi_w_awaddr    (m_axi_w_awaddr),
      .m_axi_w_awlen     (m_axi_w_awlen),
      .m_axi_w_awsize    (m_axi_w_awsize),
      .m_axi_w_awburst   (m_axi_w_awburst),
      .m_axi_w_awvalid   (m_axi_w_awvalid),
      .m_axi_w_awready   (m_axi_w_awready),
      .m_axi_w_wdata     (m_axi_w_wdata),
      .m_axi_w_wstrb     (m_axi_w_wstrb),
      .m_axi_w_wlast     (m_axi_w_wlast),
      .m_axi_w_wvalid    (m_axi_w_wvalid),
      .m_axi_w_wready    (m_axi_w_wready),
      .m_axi_w_bid       (m_axi_w_bid),
      .m_axi_w_bresp     (m_axi_w_bresp),
      .m_axi_w_bvalid    (m_axi_w_bvalid),
      .m_axi_w_bready    (m_axi_w_bready),
      .ctl_tab           (ctl_tab),
      .ctl_abort         (ctl_abort),
      .ctl_slot_valid    (ctl_slot_valid),
      .ctl_slot_ready    (ctl_slot_ready),
      .ctl_slot_bank     (ctl_slot_bank),
      .ctl_slot_empty    (ctl_slot_empty),
      .wr_prb_retire     (wr_prb_retire),
      .wr_prb_retire_bank(wr_prb_retire_bank),
      .wr_abort_ack      (wr_abort_ack),
      .wr_done_valid     (wr_done_valid),
      .wr_done_ready     (wr_done_ready),
      .wr_done_slot      (wr_done_slot),
      .wr_done_wrerr     (wr_done_wrerr),
      .wr_done_erased    (wr_done_erased),
      .wr_done_flags     (wr_done_flags),
      .ctl_cqe_valid     (ctl_cqe_valid),
      .ctl_cqe_ready     (ctl_cqe_ready),
      .ctl_cqe_addr      (ctl_cqe_addr),
      .ctl_cqe_data      (ctl_cqe_data),
      .wr_cqe_done       (wr_cqe_done),
      .wr_cqe_err        (wr_cqe_err),
      .dm_llr_valid      (dm_llr_valid),
      .dm_llr_ready      (dm_llr_ready),
      .dm_llr_kind       (dm_llr_kind),
      .dm_llr_hdr        (dm_llr_hdr),
      .dm_llr_sym        (dm_llr_sym),
      .dm_llr_lvalid     (dm_llr_lvalid),
      .dm_llr_data       (dm_llr_data),
      .dm_llr_sat        (dm_llr_sat),
      .dm_llr_zero       (dm_llr_zero),
      .dm_llr_flags      (dm_llr_flags),
      .dt_llr_valid      (dt_llr_valid),
      .dt_llr_ready      (dt_llr_ready),
      .dt_llr_kind       (dt_llr_kind),
      .dt_llr_chk        (dt_llr_chk),
      .dt_llr_data       (dt_llr_data),
      .dt_llr_sat        (dt_llr_sat),
      .dt_llr_zero       (dt_llr_zero),
      .dt_llr_flags      (dt_llr_flags),
      .sol_rpt_valid     (sol_rpt_valid),
      .sol_rpt_ready     (sol_rpt_ready),
      .sol_rpt_info      (sol_rpt_info),
      .sol_rpt_sinr      (sol_rpt_sinr),
      .sol_rpt_mu        (sol_rpt_mu),
      .sol_rpt_drop      (sol_rpt_drop),
      .sol_rpt_vdrop     (sol_rpt_vdrop),
      .cond_rpt_valid    (cond_rpt_valid),
      .cond_rpt_ready    (cond_rpt_ready),
      .cond_rpt_hdr      (cond_rpt_hdr),
      .cond_rpt_clip     (cond_rpt_clip),
      .cond_rpt_dead     (cond_rpt_dead),
      .cond_rpt_nfloor   (cond_rpt_nfloor),
      .cond_rpt_pa       (cond_rpt_pa)
  );

endmodule
