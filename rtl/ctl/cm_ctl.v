// Control unit with registers, descriptor ring, validation, table banks, scheduler and completions.
module cm_ctl #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_in_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    ctl_clear,
    ctl_quiesce,
    fet_idle,
    wr_idle,
    ctl_drd_valid,
    ctl_drd_ready,
    ctl_drd_addr,
    ctl_drd_bytes,
    fet_drd_valid,
    fet_drd_data,
    fet_drd_last,
    fet_drd_err,
    ctl_cmd_valid,
    ctl_cmd_ready,
    ctl_cmd_hdr,
    ctl_tab,
    ctl_abort,
    ctl_cfg_clip_thresh,
    ctl_cfg_dead_thresh,
    ctl_cfg_burst_thresh,
    ctl_cfg_noise_floor,
    ctl_cfg_rd_timeout,
    ctl_cfg_evm_thresh,
    ctl_slot_valid,
    ctl_slot_ready,
    ctl_slot_bank,
    ctl_slot_empty,
    wr_prb_retire,
    wr_prb_retire_bank,
    wr_abort_ack,
    tpd_bank_busy,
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
    wr_cqe_err
);

  // Most names of the shared constant files are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = 8 * ANTENNAS;
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer DESC_BYTES = CM_DESC_HDR_BYTES + ALLOCS * CM_ALLOC_REC_BYTES;
  localparam integer DESC_BEATS = DESC_BYTES * 8 / DW;
  localparam integer BEAT_W = $clog2(DESC_BEATS + 1);

  input wire clk;
  input wire rst_in_n;

  // AXI4-LITE SUBORDINATE
  input wire [11:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  // SOFT RESET
  output wire ctl_clear;
  output wire ctl_quiesce;
  input wire fet_idle;
  input wire wr_idle;

  // DESCRIPTOR READS
  output wire ctl_drd_valid;
  input wire ctl_drd_ready;
  output wire [CM_ADDR_W-1:0] ctl_drd_addr;
  output wire [10:0] ctl_drd_bytes;
  input wire fet_drd_valid;
  input wire [DW-1:0] fet_drd_data;
  input wire fet_drd_last;
  input wire fet_drd_err;

  // PRB COMMANDS AND TABLES
  output wire ctl_cmd_valid;
  input wire ctl_cmd_ready;
  output wire [CM_HDR_W-1:0] ctl_cmd_hdr;
  output wire [TAB_W-1:0] ctl_tab;
  output wire [1:0] ctl_abort;

  // CONFIGURATION
  output wire [15:0] ctl_cfg_clip_thresh;
  output wire [31:0] ctl_cfg_dead_thresh;
  output wire [15:0] ctl_cfg_burst_thresh;
  output wire [15:0] ctl_cfg_noise_floor;
  output wire [15:0] ctl_cfg_rd_timeout;
  output wire [15:0] ctl_cfg_evm_thresh;

  // SLOT LIFECYCLE
  output wire ctl_slot_valid;
  input wire ctl_slot_ready;
  output wire ctl_slot_bank;
  output wire ctl_slot_empty;
  input wire wr_prb_retire;
  input wire wr_prb_retire_bank;
  input wire [1:0] wr_abort_ack;
  input wire [1:0] tpd_bank_busy;
  input wire wr_done_valid;
  output wire wr_done_ready;
  input wire [7:0] wr_done_slot;
  input wire [15:0] wr_done_wrerr;
  input wire [15:0] wr_done_erased;
  input wire [7:0] wr_done_flags;

  // COMPLETION ENTRIES
  output wire ctl_cqe_valid;
  input wire ctl_cqe_ready;
  output wire [CM_ADDR_W-1:0] ctl_cqe_addr;
  output wire [255:0] ctl_cqe_data;
  input wire wr_cqe_done;
  input wire wr_cqe_err;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  // REGISTERS
  wire cfg_enable;
  wire [39:0] cfg_ring_base;
  wire [8:0] cfg_ring_size;
  wire [15:0] ring_head;
  wire [15:0] ring_tail;
  wire [39:0] cfg_cq_base;
  wire [8:0] cfg_cq_size;
  wire [15:0] cq_head;
  wire [15:0] cq_tail;
  wire [63:0] cycle;
  wire ring_take;
  wire cq_post;
  wire [31:0] cq_duration;
  wire abort_event;
  wire slot_busy;
  wire zfill_busy;
  wire cq_wait;

  // Protection types are ignored, so every access is treated alike.
  wire unused_prot = |{s_axil_awprot, s_axil_arprot};

  cm_ctl_regs #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .ALLOCS  (ALLOCS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .cfg_enable      (cfg_enable),
      .cfg_ring_base   (cfg_ring_base),
      .cfg_ring_size   (cfg_ring_size),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .cfg_cq_base     (cfg_cq_base),
      .cfg_cq_size     (cfg_cq_size),
      .cq_head         (cq_head),
      .cq_tail         (cq_tail),
      .cycle           (cycle),
      .cfg_clip_thresh (ctl_cfg_clip_thresh),
      .cfg_dead_thresh (ctl_cfg_dead_thresh),
      .cfg_burst_thresh(ctl_cfg_burst_thresh),
      .cfg_noise_floor (ctl_cfg_noise_floor),
      .cfg_rd_timeout  (ctl_cfg_rd_timeout),
      .cfg_evm_thresh  (ctl_cfg_evm_thresh),
      .ctl_quiesce     (ctl_quiesce),
      .ctl_clear       (ctl_clear),
      .fet_idle        (fet_idle),
      .wr_idle         (wr_idle),
      .ring_take       (ring_take),
      .cq_post         (cq_post),
      .cq_duration     (cq_duration),
      .slot_abort      (abort_event),
      .status_busy     (slot_busy),
      .status_zfill    (zfill_busy),
      .status_cq_wait  (cq_wait)
  );

  // DESCRIPTOR FETCH
  wire [1:0] bank_free;
  wire entry_free;
  wire [7:0] slot_number;
  wire fill_bank;
  wire fill_start;
  wire fill_start_bank;
  wire fill_done;
  wire fill_refuse;
  wire cap_valid;
  wire [BEAT_W-1:0] cap_beat;
  wire [DW-1:0] cap_data;
  wire valid_start;
  wire valid_done;
  wire any_zfill;
  wire any_malformed;
  wire header_bad;
  wire [4:0] alloc_count;
  wire slot_we;
  wire [CM_SR_W-1:0] slot_data;
  wire irc_enable;
  wire [63:0] deadline;
  wire info_take;
  wire [31:0] info_start_cycle;
  wire [15:0] info_ring_index;
  wire info_header;
  wire [15:0] info_slot_id;
  wire [4:0] info_alloc_count;
  wire [7:0] info_status;
  wire [7:0] info_flags;

  cm_ctl_desc #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS),
      .BEAT_W  (BEAT_W)
  ) u_desc (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (ctl_clear),
      .quiesce         (ctl_quiesce),
      .cfg_enable      (cfg_enable),
      .cfg_ring_base   (cfg_ring_base),
      .cfg_ring_size   (cfg_ring_size),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .cycle           (cycle),
      .bank_free       (bank_free),
      .entry_free      (entry_free),
      .ctl_drd_valid   (ctl_drd_valid),
      .ctl_drd_ready   (ctl_drd_ready),
      .ctl_drd_addr    (ctl_drd_addr),
      .ctl_drd_bytes   (ctl_drd_bytes),
      .fet_drd_valid   (fet_drd_valid),
      .fet_drd_data    (fet_drd_data),
      .fet_drd_last    (fet_drd_last),
      .fet_drd_err     (fet_drd_err),
      .ring_take       (ring_take),
      .slot_number     (slot_number),
      .fill_bank       (fill_bank),
      .fill_start      (fill_start),
      .fill_start_bank (fill_start_bank),
      .fill_done       (fill_done),
      .fill_refuse     (fill_refuse),
      .cap_valid       (cap_valid),
      .cap_beat        (cap_beat),
      .cap_data        (cap_data),
      .valid_start     (valid_start),
      .valid_done      (valid_done),
      .any_zfill       (any_zfill),
      .any_malformed   (any_malformed),
      .header_bad      (header_bad),
      .alloc_count     (alloc_count),
      .slot_we         (slot_we),
      .slot_data       (slot_data),
      .irc_enable      (irc_enable),
      .deadline        (deadline),
      .info_take       (info_take),
      .info_start_cycle(info_start_cycle),
      .info_ring_index (info_ring_index),
      .info_header     (info_header),
      .info_slot_id    (info_slot_id),
      .info_alloc_count(info_alloc_count),
      .info_status     (info_status),
      .info_flags      (info_flags)
  );

  // VALIDATION
  wire rec_we;
  wire [4:0] rec_index;
  wire [CM_AR_W-1:0] rec_data;

  cm_ctl_valid #(
      .LAYERS(LAYERS),
      .PRBS  (PRBS),
      .ALLOCS(ALLOCS)
  ) u_valid (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_clear),
      .start        (valid_start),
      .fill_bank    (fill_bank),
      .header_bad   (header_bad),
      .alloc_count  (alloc_count),
      .tab          (ctl_tab),
      .rec_we       (rec_we),
      .rec_index    (rec_index),
      .rec_data     (rec_data),
      .done         (valid_done),
      .any_zfill    (any_zfill),
      .any_malformed(any_malformed)
  );

  // TABLE BANKS
  wire ready_valid;
  wire ready_bank;
  wire wseq_we;
  wire [15:0] wseq_value;
  wire live_bank;

  cm_ctl_tab #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS),
      .BEAT_W  (BEAT_W)
  ) u_tab (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill_bank (fill_bank),
      .cap_valid (cap_valid),
      .cap_beat  (cap_beat),
      .cap_data  (cap_data),
      .rec_we    (rec_we),
      .rec_index (rec_index),
      .rec_data  (rec_data),
      .slot_we   (slot_we),
      .slot_data (slot_data),
      .irc_enable(irc_enable),
      .wseq_we   (wseq_we),
      .wseq_bank (ready_bank),
      .wseq_value(wseq_value),
      .tab       (ctl_tab)
  );

  // SCHEDULER
  wire go_live;
  wire slot_sent;
  wire cmd_issued;
  wire sched_done;

  cm_ctl_sched #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_clear),
      .quiesce       (ctl_quiesce),
      .tab           (ctl_tab),
      .ready_valid   (ready_valid),
      .ready_bank    (ready_bank),
      .abort         (ctl_abort),
      .go_live       (go_live),
      .live_bank     (live_bank),
      .wseq_we       (wseq_we),
      .wseq_value    (wseq_value),
      .ctl_slot_valid(ctl_slot_valid),
      .ctl_slot_ready(ctl_slot_ready),
      .ctl_slot_bank (ctl_slot_bank),
      .ctl_slot_empty(ctl_slot_empty),
      .slot_sent     (slot_sent),
      .ctl_cmd_valid (ctl_cmd_valid),
      .ctl_cmd_ready (ctl_cmd_ready),
      .ctl_cmd_hdr   (ctl_cmd_hdr),
      .cmd_issued    (cmd_issued),
      .sched_done    (sched_done)
  );

  // BANK LIFECYCLE
  wire [CM_CTL_ENTRY_W-1:0] abort_entry;
  wire [5:0] bank_state;  // observed by the bound checker
  wire tab_write = cap_valid || rec_we || slot_we;  // observed by the bound checker
  wire unused_observed = |{bank_state, tab_write};
  wire done_fire = wr_done_valid && wr_done_ready;

  // Slot entries are selected by the low bits of the slot number alone.
  wire unused_slot_bits = |{wr_done_slot[7:CM_CTL_ENTRY_W], slot_number[7:CM_CTL_ENTRY_W],
      cfg_cq_base[4:0]};

  cm_ctl_bank #(
      .ENTRY_W(CM_CTL_ENTRY_W)
  ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (ctl_clear),
      .cycle             (cycle),
      .fill_bank         (fill_bank),
      .fill_start        (fill_start),
      .fill_start_bank   (fill_start_bank),
      .fill_done         (fill_done),
      .fill_refuse       (fill_refuse),
      .fill_entry        (slot_number[CM_CTL_ENTRY_W-1:0]),
      .fill_deadline     (deadline),
      .live_bank         (live_bank),
      .go_live           (go_live),
      .go_live_bank      (ready_bank),
      .slot_sent         (slot_sent),
      .cmd_issued        (cmd_issued),
      .sched_done        (sched_done),
      .wr_prb_retire     (wr_prb_retire),
      .wr_prb_retire_bank(wr_prb_retire_bank),
      .wr_abort_ack      (wr_abort_ack),
      .tpd_bank_busy     (tpd_bank_busy),
      .done_valid        (wr_done_valid),
      .done_fire         (done_fire),
      .done_entry        (wr_done_slot[CM_CTL_ENTRY_W-1:0]),
      .bank_free         (bank_free),
      .ready_valid       (ready_valid),
      .ready_bank        (ready_bank),
      .ctl_abort         (ctl_abort),
      .abort_event       (abort_event),
      .abort_entry       (abort_entry),
      .bank_state        (bank_state)
  );

  // COMPLETIONS
  cm_ctl_cq #(
      .ENTRY_W(CM_CTL_ENTRY_W)
  ) u_cq (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (ctl_clear),
      .cycle             (cycle[31:0]),
      .cfg_cq_base       (cfg_cq_base[39:5]),
      .cfg_cq_size       (cfg_cq_size),
      .cq_head           (cq_head),
      .cq_tail           (cq_tail),
      .take              (info_take),
      .take_entry        (slot_number[CM_CTL_ENTRY_W-1:0]),
      .take_cycle        (info_start_cycle),
      .take_ring_index   (info_ring_index),
      .entry_free        (entry_free),
      .header            (info_header),
      .refuse            (fill_refuse),
      .header_entry      (slot_number[CM_CTL_ENTRY_W-1:0]),
      .header_slot_id    (info_slot_id),
      .header_alloc_count(info_alloc_count),
      .header_status     (info_status),
      .header_flags      (info_flags),
      .abort             (abort_event),
      .abort_entry       (abort_entry),
      .wr_done_valid     (wr_done_valid),
      .wr_done_ready     (wr_done_ready),
      .wr_done_slot      (wr_done_slot[CM_CTL_ENTRY_W-1:0]),
      .wr_done_wrerr     (wr_done_wrerr),
      .wr_done_erased    (wr_done_erased),
      .wr_done_flags     (wr_done_flags),
      .ctl_cqe_valid     (ctl_cqe_valid),
      .ctl_cqe_ready     (ctl_cqe_ready),
      .ctl_cqe_addr      (ctl_cqe_addr),
      .ctl_cqe_data      (ctl_cqe_data),
      .wr_cqe_done       (wr_cqe_done),
      .wr_cqe_err        (wr_cqe_err),
      .cq_post           (cq_post),
      .cq_duration       (cq_duration),
      .slot_busy         (slot_busy),
      .zfill_busy        (zfill_busy),
      .cq_wait           (cq_wait)
  );

endmodule
