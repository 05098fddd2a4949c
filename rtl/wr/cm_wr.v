// Write unit: LLR chunks in codeword order, zero-fill, reports and completion entries on one AXI4 manager.
module cm_wr #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS     = 273,
    parameter integer ALLOCS   = 24
) (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_quiesce,
    wr_idle,
    m_axi_w_awid,
    m_axi_w_awaddr,
    m_axi_w_awlen,
    m_axi_w_awsize,
    m_axi_w_awburst,
    m_axi_w_awvalid,
    m_axi_w_awready,
    m_axi_w_wdata,
    m_axi_w_wstrb,
    m_axi_w_wlast,
    m_axi_w_wvalid,
    m_axi_w_wready,
    m_axi_w_bid,
    m_axi_w_bresp,
    m_axi_w_bvalid,
    m_axi_w_bready,
    ctl_tab,
    ctl_abort,
    ctl_slot_valid,
    ctl_slot_ready,
    ctl_slot_bank,
    ctl_slot_empty,
    wr_prb_retire,
    wr_prb_retire_bank,
    wr_abort_ack,
    wr_done_valid,
    wr_done_ready,
    wr_done_slot,
    wr_done_wrerr,
    wr_done_erased,
    wr_done_flags,
    ctl_cqe_valid,
    ctl_cqe_ready,
    ctl_cqe_addr,
    ctl_cqe_data,
    wr_cqe_done,
    wr_cqe_err,
    dm_llr_valid,
    dm_llr_ready,
    dm_llr_kind,
    dm_llr_hdr,
    dm_llr_sym,
    dm_llr_lvalid,
    dm_llr_data,
    dm_llr_sat,
    dm_llr_zero,
    dm_llr_flags,
    dt_llr_valid,
    dt_llr_ready,
    dt_llr_kind,
    dt_llr_chk,
    dt_llr_data,
    dt_llr_sat,
    dt_llr_zero,
    dt_llr_flags,
    sol_rpt_valid,
    sol_rpt_ready,
    sol_rpt_info,
    sol_rpt_sinr,
    sol_rpt_mu,
    sol_rpt_drop,
    sol_rpt_vdrop,
    cond_rpt_valid,
    cond_rpt_ready,
    cond_rpt_hdr,
    cond_rpt_clip,
    cond_rpt_dead,
    cond_rpt_nfloor,
    cond_rpt_pa
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_in_n;
  input wire ctl_clear;
  input wire ctl_quiesce;
  output wire wr_idle;

  // AXI4 WRITE MANAGER
  output wire [3:0] m_axi_w_awid;
  output wire [39:0] m_axi_w_awaddr;
  output wire [7:0] m_axi_w_awlen;
  output wire [2:0] m_axi_w_awsize;
  output wire [1:0] m_axi_w_awburst;
  output wire m_axi_w_awvalid;
  input wire m_axi_w_awready;
  output wire [8*ANTENNAS-1:0] m_axi_w_wdata;
  output wire [ANTENNAS-1:0] m_axi_w_wstrb;
  output wire m_axi_w_wlast;
  output wire m_axi_w_wvalid;
  input wire m_axi_w_wready;
  input wire [3:0] m_axi_w_bid;
  input wire [1:0] m_axi_w_bresp;
  input wire m_axi_w_bvalid;
  output wire m_axi_w_bready;

  // TABLES AND SLOT CONTROL
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire ctl_slot_valid;
  output wire ctl_slot_ready;
  input wire ctl_slot_bank;
  input wire ctl_slot_empty;
  output wire wr_prb_retire;
  output wire wr_prb_retire_bank;
  output wire [1:0] wr_abort_ack;
  output wire wr_done_valid;
  input wire wr_done_ready;
  output wire [7:0] wr_done_slot;
  output wire [15:0] wr_done_wrerr;
  output wire [15:0] wr_done_erased;
  output wire [7:0] wr_done_flags;
  input wire ctl_cqe_valid;
  output wire ctl_cqe_ready;
  input wire [CM_ADDR_W-1:0] ctl_cqe_addr;
  input wire [255:0] ctl_cqe_data;
  output wire wr_cqe_done;
  output wire wr_cqe_err;

  // LLR STREAMS
  input wire dm_llr_valid;
  output wire dm_llr_ready;
  input wire [1:0] dm_llr_kind;
  input wire [CM_HDR_W-1:0] dm_llr_hdr;
  input wire [CM_SYM_W-1:0] dm_llr_sym;
  input wire [LAYERS-1:0] dm_llr_lvalid;
  input wire [LAYERS*64-1:0] dm_llr_data;
  input wire [LAYERS*8-1:0] dm_llr_sat;
  input wire [LAYERS*8-1:0] dm_llr_zero;
  input wire [7:0] dm_llr_flags;
  input wire dt_llr_valid;
  output wire dt_llr_ready;
  input wire [1:0] dt_llr_kind;
  input wire [CM_CHK_W-1:0] dt_llr_chk;
  input wire [CM_TP_LANES*64-1:0] dt_llr_data;
  input wire [15:0] dt_llr_sat;
  input wire [15:0] dt_llr_zero;
  input wire [7:0] dt_llr_flags;

  // REPORT STREAMS
  input wire sol_rpt_valid;
  output wire sol_rpt_ready;
  input wire [CM_INFO_IRC_W-1:0] sol_rpt_info;
  input wire [LAYERS*CM_SINR_W-1:0] sol_rpt_sinr;
  input wire [LAYERS*CM_MU_W-1:0] sol_rpt_mu;
  input wire [LAYERS-1:0] sol_rpt_drop;
  input wire [CM_VDROP_W-1:0] sol_rpt_vdrop;
  input wire cond_rpt_valid;
  output wire cond_rpt_ready;
  input wire [CM_HDR_W-1:0] cond_rpt_hdr;
  input wire [63:0] cond_rpt_clip;
  input wire [63:0] cond_rpt_dead;
  input wire [63:0] cond_rpt_nfloor;
  input wire [63:0] cond_rpt_pa;  // residual power of updates 1 and 0

  localparam integer BEAT = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  // STAGING
  wire                    rd_buf;
  wire                    rd_release;
  wire                    rd_full;
  wire [12*LAYERS*64-1:0] rd_data;
  wire [58+16*LAYERS-1:0] rd_job;

  cm_wr_stage #(
      .LAYERS(LAYERS)
  ) u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl_clear   (ctl_clear),
      .dm_llr_valid(dm_llr_valid),
      .dm_llr_ready(dm_llr_ready),
      .dm_llr_kind (dm_llr_kind),
      .dm_llr_hdr  (dm_llr_hdr),
      .dm_llr_sym  (dm_llr_sym),
      .dm_llr_data (dm_llr_data),
      .dm_llr_sat  (dm_llr_sat),
      .dm_llr_zero (dm_llr_zero),
      .dm_llr_flags(dm_llr_flags),
      .rd_buf      (rd_buf),
      .rd_release  (rd_release),
      .rd_full     (rd_full),
      .rd_data     (rd_data),
      .rd_job      (rd_job)
  );

  // CONTEXT WIRES
  wire [                       1:0] bank_ctx_valid;
  wire [            2*WR_CTX_W-1:0] bank_ctx;
  wire [ WR_CTX*ALLOCS*CM_AR_W-1:0] ctx_ar;
  wire [        WR_CTX*CM_SR_W-1:0] ctx_sr;
  wire [                WR_CTX-1:0] ctx_aborted;
  wire [       WR_CTX*ALLOCS*9-1:0] ctx_ndone;
  wire [       WR_CTX*ALLOCS*4-1:0] ctx_jdone;
  wire [      WR_CTX*ALLOCS*13-1:0] ctx_tpmask;
  wire [         WR_CTX*ALLOCS-1:0] ctx_zf_pend;
  wire [         WR_CTX*ALLOCS-1:0] ctx_rpt_ready;
  wire [         WR_CTX*WR_CTX-1:0] ctx_older;
  wire [WR_CTX*ALLOCS*WR_ACC_W-1:0] ctx_acc;
  wire                              ctx_busy;
  wire                              sum_req;
  wire                              sum_grant;
  wire [              WR_SUM_W-1:0] sum_data;

  wire                              ev_chunk_valid;
  wire [              WR_CTX_W-1:0] ev_chunk_ctx;
  wire [                       4:0] ev_chunk_alloc;
  wire [                       3:0] ev_chunk_j;
  wire                              ev_chunk_erase;
  wire [                       7:0] ev_chunk_flags;
  wire [                      31:0] ev_chunk_sat;
  wire [                      31:0] ev_chunk_zero;
  wire                              ev_tp_prb_valid;
  wire                              ev_prb_valid;
  wire [              WR_CTX_W-1:0] ev_prb_ctx;
  wire                              ev_last_valid;
  wire [              WR_CTX_W-1:0] ev_last_ctx;
  wire                              ev_tph_valid;
  wire [              WR_CTX_W-1:0] ev_tph_ctx;
  wire [                       4:0] ev_tph_alloc;
  wire [                       3:0] ev_tph_j;
  wire                              ev_tps_valid;
  wire [              WR_CTX_W-1:0] ev_tps_ctx;
  wire [                       4:0] ev_tps_alloc;
  wire [                       3:0] ev_tps_j;
  wire [                      15:0] ev_tps_sat;
  wire [                      15:0] ev_tps_zero;
  wire [                       7:0] ev_tps_flags;
  wire                              ev_zfa_valid;
  wire [              WR_CTX_W-1:0] ev_zfa_ctx;
  wire [                       4:0] ev_zfa_alloc;
  wire [            WR_BYTES_W-1:0] ev_zfa_bytes;
  wire [              WR_CNT_W-1:0] ev_zfa_layer;
  wire                              ev_zfd_valid;
  wire [              WR_CTX_W-1:0] ev_zfd_ctx;
  wire [                       4:0] ev_zfd_alloc;
  wire                              ev_rpd_valid;
  wire [              WR_CTX_W-1:0] ev_rpd_ctx;
  wire [                       4:0] ev_rpd_alloc;
  wire                              grant_valid;
  wire [              WR_TAG_W-1:0] grant_tag;
  wire                              grant_last;
  wire                              resp_valid;
  wire [              WR_TAG_W-1:0] resp_tag;
  wire                              resp_err;

  // WRITE SOURCES
  wire [               WR_SRCS-1:0] src_req_valid;
  wire [            WR_SRCS*40-1:0] src_req_addr;
  wire [             WR_SRCS*9-1:0] src_req_len;
  wire [      WR_SRCS*WR_TAG_W-1:0] src_req_tag;
  wire [               WR_SRCS-1:0] src_grant;
  wire [               WR_SRCS-1:0] src_take;
  wire [            WR_SRCS*DW-1:0] src_beat_data;
  wire [          WR_SRCS*BEAT-1:0] src_beat_strb;
  wire                              zf_pending;
  wire                              chunk_busy;
  wire                              tp_busy;

  cm_wr_chunk #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_chunk (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .ctl_abort         (ctl_abort),
      .bank_ctx_valid    (bank_ctx_valid),
      .bank_ctx          (bank_ctx),
      .rd_buf            (rd_buf),
      .rd_release        (rd_release),
      .rd_full           (rd_full),
      .rd_data           (rd_data),
      .rd_job            (rd_job),
      .wr_prb_retire     (wr_prb_retire),
      .wr_prb_retire_bank(wr_prb_retire_bank),
      .ev_chunk_valid    (ev_chunk_valid),
      .ev_chunk_ctx      (ev_chunk_ctx),
      .ev_chunk_alloc    (ev_chunk_alloc),
      .ev_chunk_j        (ev_chunk_j),
      .ev_chunk_erase    (ev_chunk_erase),
      .ev_chunk_flags    (ev_chunk_flags),
      .ev_chunk_sat      (ev_chunk_sat),
      .ev_chunk_zero     (ev_chunk_zero),
      .ev_tp_prb_valid   (ev_tp_prb_valid),
      .ev_prb_valid      (ev_prb_valid),
      .ev_prb_ctx        (ev_prb_ctx),
      .ev_last_valid     (ev_last_valid),
      .ev_last_ctx       (ev_last_ctx),
      .req_valid         (src_req_valid[WR_SRC_CP]),
      .req_addr          (src_req_addr[WR_SRC_CP*40+:40]),
      .req_len           (src_req_len[WR_SRC_CP*9+:9]),
      .req_tag           (src_req_tag[WR_SRC_CP*WR_TAG_W+:WR_TAG_W]),
      .grant             (src_grant[WR_SRC_CP]),
      .take              (src_take[WR_SRC_CP]),
      .beat_data         (src_beat_data[WR_SRC_CP*DW+:DW]),
      .beat_strb         (src_beat_strb[WR_SRC_CP*BEAT+:BEAT]),
      .busy              (chunk_busy)
  );

  // DFT-S-OFDM INPUT SLICE
  // The stream from the deprecoding demapper lands in flops, and its ready is a flop that
  // follows the slice's count, so neither side of that border has logic in front of the
  // other. Two entries keep one item a cycle.
  localparam integer DT_W = 2 + CM_CHK_W + CM_TP_LANES * 64 + 16 + 16 + 8;

  wire dt_valid;
  wire dt_ready;
  wire [1:0] dt_kind;
  wire [CM_CHK_W-1:0] dt_chk;
  wire [CM_TP_LANES*64-1:0] dt_data;
  wire [15:0] dt_sat;
  wire [15:0] dt_zero;
  wire [7:0] dt_flags;
  wire [1:0] dt_count;
  wire dt_slice_ready;
  reg dt_ready_q;  // the slice has room

  wire dt_push = dt_llr_valid && dt_llr_ready;
  wire dt_pop = dt_valid && dt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_ready_q <= 1'b1;
    end else if (ctl_clear) begin
      dt_ready_q <= 1'b1;
    end else begin
      dt_ready_q <= !(((dt_count == 2'd2) || ((dt_count == 2'd1) && dt_push)) && !dt_pop);
    end
  end

  assign dt_llr_ready = dt_ready_q;

  cm_fifo #(
      .WIDTH(DT_W),
      .DEPTH(2)
  ) u_dt_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (dt_llr_valid),
      .in_ready (dt_slice_ready),
      .in_data  ({dt_llr_kind, dt_llr_chk, dt_llr_data, dt_llr_sat, dt_llr_zero, dt_llr_flags}),
      .out_valid(dt_valid),
      .out_ready(dt_ready),
      .out_data ({dt_kind, dt_chk, dt_data, dt_sat, dt_zero, dt_flags}),
      .count    (dt_count)
  );

  cm_wr_tp #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_tp (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
      .ctl_tab       (ctl_tab),
      .ctl_abort     (ctl_abort),
      .bank_ctx_valid(bank_ctx_valid),
      .bank_ctx      (bank_ctx),
      .dt_llr_valid  (dt_valid),
      .dt_llr_ready  (dt_ready),
      .dt_llr_kind   (dt_kind),
      .dt_llr_chk    (dt_chk),
      .dt_llr_data   (dt_data),
      .dt_llr_sat    (dt_sat),
      .dt_llr_zero   (dt_zero),
      .dt_llr_flags  (dt_flags),
      .ev_head_valid (ev_tph_valid),
      .ev_head_ctx   (ev_tph_ctx),
      .ev_head_alloc (ev_tph_alloc),
      .ev_head_j     (ev_tph_j),
      .ev_side_valid (ev_tps_valid),
      .ev_side_ctx   (ev_tps_ctx),
      .ev_side_alloc (ev_tps_alloc),
      .ev_side_j     (ev_tps_j),
      .ev_side_sat   (ev_tps_sat),
      .ev_side_zero  (ev_tps_zero),
      .ev_side_flags (ev_tps_flags),
      .req_valid     (src_req_valid[WR_SRC_TP]),
      .req_addr      (src_req_addr[WR_SRC_TP*40+:40]),
      .req_len       (src_req_len[WR_SRC_TP*9+:9]),
      .req_tag       (src_req_tag[WR_SRC_TP*WR_TAG_W+:WR_TAG_W]),
      .grant         (src_grant[WR_SRC_TP]),
      .take          (src_take[WR_SRC_TP]),
      .beat_data     (src_beat_data[WR_SRC_TP*DW+:DW]),
      .beat_strb     (src_beat_strb[WR_SRC_TP*BEAT+:BEAT]),
      .busy          (tp_busy)
  );

  cm_wr_zf #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_zf (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .ctx_ar       (ctx_ar),
      .ctx_ndone    (ctx_ndone),
      .ctx_jdone    (ctx_jdone),
      .ctx_tpmask   (ctx_tpmask),
      .ctx_zf_pend  (ctx_zf_pend),
      .ev_add_valid (ev_zfa_valid),
      .ev_add_ctx   (ev_zfa_ctx),
      .ev_add_alloc (ev_zfa_alloc),
      .ev_add_bytes (ev_zfa_bytes),
      .ev_add_layer (ev_zfa_layer),
      .ev_done_valid(ev_zfd_valid),
      .ev_done_ctx  (ev_zfd_ctx),
      .ev_done_alloc(ev_zfd_alloc),
      .pending      (zf_pending),
      .req_valid    (src_req_valid[WR_SRC_ZF]),
      .req_addr     (src_req_addr[WR_SRC_ZF*40+:40]),
      .req_len      (src_req_len[WR_SRC_ZF*9+:9]),
      .req_tag      (src_req_tag[WR_SRC_ZF*WR_TAG_W+:WR_TAG_W]),
      .grant        (src_grant[WR_SRC_ZF]),
      .take         (src_take[WR_SRC_ZF]),
      .beat_data    (src_beat_data[WR_SRC_ZF*DW+:DW]),
      .beat_strb    (src_beat_strb[WR_SRC_ZF*BEAT+:BEAT])
  );

  cm_wr_rpt #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_rpt (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
      .ctx_ar        (ctx_ar),
      .ctx_acc       (ctx_acc),
      .ctx_sr        (ctx_sr),
      .ctx_aborted   (ctx_aborted),
      .ctx_rpt_ready (ctx_rpt_ready),
      .ctx_older     (ctx_older),
      .grant_valid   (grant_valid),
      .grant_tag     (grant_tag),
      .ev_chunk_valid(ev_chunk_valid),
      .ev_chunk_ctx  (ev_chunk_ctx),
      .ev_tph_valid  (ev_tph_valid),
      .ev_tph_ctx    (ev_tph_ctx),
      .sum_req       (sum_req),
      .sum_grant     (sum_grant),
      .sum_data      (sum_data),
      .ev_done_valid (ev_rpd_valid),
      .ev_done_ctx   (ev_rpd_ctx),
      .ev_done_alloc (ev_rpd_alloc),
      .req_valid     (src_req_valid[WR_SRC_RPT]),
      .req_addr      (src_req_addr[WR_SRC_RPT*40+:40]),
      .req_len       (src_req_len[WR_SRC_RPT*9+:9]),
      .req_tag       (src_req_tag[WR_SRC_RPT*WR_TAG_W+:WR_TAG_W]),
      .grant         (src_grant[WR_SRC_RPT]),
      .take          (src_take[WR_SRC_RPT]),
      .beat_data     (src_beat_data[WR_SRC_RPT*DW+:DW]),
      .beat_strb     (src_beat_strb[WR_SRC_RPT*BEAT+:BEAT])
  );

  // COMPLETION ENTRY SOURCE
  cm_wr_cqe #(
      .ANTENNAS(ANTENNAS)
  ) u_cqe (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .ctl_cqe_valid(ctl_cqe_valid),
      .ctl_cqe_ready(ctl_cqe_ready),
      .ctl_cqe_addr (ctl_cqe_addr),
      .ctl_cqe_data (ctl_cqe_data),
      .wr_cqe_done  (wr_cqe_done),
      .wr_cqe_err   (wr_cqe_err),
      .resp_valid   (resp_valid),
      .resp_tag     (resp_tag),
      .resp_err     (resp_err),
      .req_valid    (src_req_valid[WR_SRC_CQE]),
      .req_addr     (src_req_addr[WR_SRC_CQE*40+:40]),
      .req_len      (src_req_len[WR_SRC_CQE*9+:9]),
      .req_tag      (src_req_tag[WR_SRC_CQE*WR_TAG_W+:WR_TAG_W]),
      .grant        (src_grant[WR_SRC_CQE]),
      .take         (src_take[WR_SRC_CQE]),
      .beat_data    (src_beat_data[WR_SRC_CQE*DW+:DW]),
      .beat_strb    (src_beat_strb[WR_SRC_CQE*BEAT+:BEAT])
  );

  // SLOT CONTEXTS
  localparam integer CTX_TAB_W = CM_SR_W + ALLOCS * CM_AR_W;

  cm_wr_ctx #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .tab_recs       ({ctl_tab[CM_BANK_W+:CTX_TAB_W], ctl_tab[0+:CTX_TAB_W]}),
      .ctl_abort      (ctl_abort),
      .ctl_slot_valid (ctl_slot_valid),
      .ctl_slot_ready (ctl_slot_ready),
      .ctl_slot_bank  (ctl_slot_bank),
      .ctl_slot_empty (ctl_slot_empty),
      .wr_abort_ack   (wr_abort_ack),
      .bank_ctx_valid (bank_ctx_valid),
      .bank_ctx       (bank_ctx),
      .ev_chunk_valid (ev_chunk_valid),
      .ev_chunk_ctx   (ev_chunk_ctx),
      .ev_chunk_alloc (ev_chunk_alloc),
      .ev_chunk_j     (ev_chunk_j),
      .ev_chunk_erase (ev_chunk_erase),
      .ev_chunk_flags (ev_chunk_flags),
      .ev_chunk_sat   (ev_chunk_sat),
      .ev_chunk_zero  (ev_chunk_zero),
      .ev_tp_prb_valid(ev_tp_prb_valid),
      .ev_prb_valid   (ev_prb_valid),
      .ev_prb_ctx     (ev_prb_ctx),
      .ev_last_valid  (ev_last_valid),
      .ev_last_ctx    (ev_last_ctx),
      .ev_tph_valid   (ev_tph_valid),
      .ev_tph_ctx     (ev_tph_ctx),
      .ev_tph_alloc   (ev_tph_alloc),
      .ev_tph_j       (ev_tph_j),
      .ev_tps_valid   (ev_tps_valid),
      .ev_tps_ctx     (ev_tps_ctx),
      .ev_tps_alloc   (ev_tps_alloc),
      .ev_tps_j       (ev_tps_j),
      .ev_tps_sat     (ev_tps_sat),
      .ev_tps_zero    (ev_tps_zero),
      .ev_tps_flags   (ev_tps_flags),
      .grant_valid    (grant_valid),
      .grant_tag      (grant_tag),
      .resp_valid     (resp_valid),
      .resp_tag       (resp_tag),
      .resp_err       (resp_err),
      .ev_zfa_valid   (ev_zfa_valid),
      .ev_zfa_ctx     (ev_zfa_ctx),
      .ev_zfa_alloc   (ev_zfa_alloc),
      .ev_zfa_bytes   (ev_zfa_bytes),
      .ev_zfa_layer   (ev_zfa_layer),
      .ev_zfd_valid   (ev_zfd_valid),
      .ev_zfd_ctx     (ev_zfd_ctx),
      .ev_zfd_alloc   (ev_zfd_alloc),
      .ev_rpd_valid   (ev_rpd_valid),
      .ev_rpd_ctx     (ev_rpd_ctx),
      .ev_rpd_alloc   (ev_rpd_alloc),
      .sol_rpt_valid  (sol_rpt_valid),
      .sol_rpt_ready  (sol_rpt_ready),
      .sol_rpt_info   (sol_rpt_info),
      .sol_rpt_sinr   (sol_rpt_sinr),
      .sol_rpt_mu     (sol_rpt_mu),
      .sol_rpt_drop   (sol_rpt_drop),
      .sol_rpt_vdrop  (sol_rpt_vdrop),
      .cond_rpt_valid (cond_rpt_valid),
      .cond_rpt_ready (cond_rpt_ready),
      .cond_rpt_hdr   (cond_rpt_hdr),
      .cond_rpt_clip  (cond_rpt_clip),
      .cond_rpt_dead  (cond_rpt_dead),
      .cond_rpt_nfloor(cond_rpt_nfloor),
      .cond_rpt_pa    (cond_rpt_pa),
      .sum_req        (sum_req),
      .sum_grant      (sum_grant),
      .sum_data       (sum_data),
      .ctx_ar         (ctx_ar),
      .ctx_sr         (ctx_sr),
      .ctx_aborted    (ctx_aborted),
      .ctx_ndone      (ctx_ndone),
      .ctx_jdone      (ctx_jdone),
      .ctx_tpmask     (ctx_tpmask),
      .ctx_zf_pend    (ctx_zf_pend),
      .ctx_rpt_ready  (ctx_rpt_ready),
      .ctx_older      (ctx_older),
      .ctx_acc        (ctx_acc),
      .ctx_busy       (ctx_busy),
      .wr_done_valid  (wr_done_valid),
      .wr_done_ready  (wr_done_ready),
      .wr_done_slot   (wr_done_slot),
      .wr_done_wrerr  (wr_done_wrerr),
      .wr_done_erased (wr_done_erased),
      .wr_done_flags  (wr_done_flags)
  );

  // WRITE MANAGER
  wire axi_idle;

  cm_wr_axi #(
      .ANTENNAS(ANTENNAS)
  ) u_axi (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .ctl_quiesce    (ctl_quiesce),
      .src_req_valid  (src_req_valid),
      .src_req_addr   (src_req_addr),
      .src_req_len    (src_req_len),
      .src_req_tag    (src_req_tag),
      .zf_pending     (zf_pending),
      .src_grant      (src_grant),
      .src_take       (src_take),
      .src_beat_data  (src_beat_data),
      .src_beat_strb  (src_beat_strb),
      .grant_valid    (grant_valid),
      .grant_tag      (grant_tag),
      .grant_last     (grant_last),
      .resp_valid     (resp_valid),
      .resp_tag       (resp_tag),
      .resp_err       (resp_err),
      .idle           (axi_idle),
      .m_axi_w_awid   (m_axi_w_awid),
      .m_axi_w_awaddr (m_axi_w_awaddr),
      .m_axi_w_awlen  (m_axi_w_awlen),
      .m_axi_w_awsize (m_axi_w_awsize),
      .m_axi_w_awburst(m_axi_w_awburst),
      .m_axi_w_awvalid(m_axi_w_awvalid),
      .m_axi_w_awready(m_axi_w_awready),
      .m_axi_w_wdata  (m_axi_w_wdata),
      .m_axi_w_wstrb  (m_axi_w_wstrb),
      .m_axi_w_wlast  (m_axi_w_wlast),
      .m_axi_w_wvalid (m_axi_w_wvalid),
      .m_axi_w_wready (m_axi_w_wready),
      .m_axi_w_bid    (m_axi_w_bid),
      .m_axi_w_bresp  (m_axi_w_bresp),
      .m_axi_w_bvalid (m_axi_w_bvalid),
      .m_axi_w_bready (m_axi_w_bready)
  );

  assign wr_idle = axi_idle;

  // The layer-valid mask and the PRB count follow from the table bank.
  wire unused = ^{dm_llr_lvalid, grant_last, ctx_busy, chunk_busy, tp_busy, dt_slice_ready, PRBS[0]};

endmodule
