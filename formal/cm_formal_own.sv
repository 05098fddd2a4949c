module cm_formal_own (
    clk,
    rst_n,
    clear,
    quiesce,
    cfg_enable,
    cfg_ring_base,
    cfg_ring_size,
    ring_head,
    ring_tail,
    cycle,
    entry_free,
    ctl_drd_ready,
    fet_drd_valid,
    fet_drd_data,
    fet_drd_last,
    fet_drd_err,
    tab,
    live_bank,
    go_live,
    slot_sent,
    cmd_issued,
    sched_done,
    wr_prb_retire,
    wr_prb_retire_bank,
    wr_abort_ack,
    tpd_bank_busy,
    done_valid,
    done_ready,
    done_entry
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"

  localparam integer ANTENNAS = 8;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer BEAT_W = 7;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire cfg_enable;
  input wire [39:0] cfg_ring_base;
  input wire [8:0] cfg_ring_size;
  input wire [15:0] ring_head;
  input wire [15:0] ring_tail;
  input wire [63:0] cycle;
  input wire entry_free;
  input wire ctl_drd_ready;
  input wire fet_drd_valid;
  input wire [DW-1:0] fet_drd_data;
  input wire fet_drd_last;
  input wire fet_drd_err;
  input wire [2*CM_BANK_W-1:0] tab;
  input wire live_bank;
  input wire go_live;
  input wire slot_sent;
  input wire cmd_issued;
  input wire sched_done;
  input wire wr_prb_retire;
  input wire wr_prb_retire_bank;
  input wire [1:0] wr_abort_ack;
  input wire [1:0] tpd_bank_busy;
  input wire done_valid;
  input wire done_ready;
  input wire [1:0] done_entry;

  // UNITS UNDER PROOF
  wire [1:0] bank_free;
  wire [7:0] slot_number;
  wire fill_bank;
  wire fill_start;
  wire fill_start_bank;
  wire fill_done;
  wire fill_refuse;
  wire cap_valid;
  wire valid_start;
  wire valid_done;
  wire any_zfill;
  wire any_malformed;
  wire header_bad;
  wire [4:0] alloc_count;
  wire slot_we;
  wire [63:0] deadline;
  wire rec_we;
  wire ready_valid;
  wire ready_bank;
  wire [5:0] bank_state;

  cm_ctl_desc #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (24),
      .BEAT_W  (BEAT_W)
  ) u_desc (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .quiesce         (quiesce),
      .cfg_enable      (cfg_enable),
      .cfg_ring_base   (cfg_ring_base),
      .cfg_ring_size   (cfg_ring_size),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .cycle           (cycle),
      .bank_free       (bank_free),
      .entry_free      (entry_free),
      .ctl_drd_valid   (),
      .ctl_drd_ready   (ctl_drd_ready),
      .ctl_drd_addr    (),
      .ctl_drd_bytes   (),
      .fet_drd_valid   (fet_drd_valid),
      .fet_drd_data    (fet_drd_data),
      .fet_drd_last    (fet_drd_last),
      .fet_drd_err     (fet_drd_err),
      .ring_take       (),
      .slot_number     (slot_number),
      .fill_bank       (fill_bank),
      .fill_start      (fill_start),
      .fill_start_bank (fill_start_bank),
      .fill_done       (fill_done),
      .fill_refuse     (fill_refuse),
      .cap_valid       (cap_valid),
      .cap_beat        (),
      .cap_data        (),
      .valid_start     (valid_start),
      .valid_done      (valid_done),
      .any_zfill       (any_zfill),
      .any_malformed   (any_malformed),
      .header_bad      (header_bad),
      .alloc_count     (alloc_count),
      .slot_we         (slot_we),
      .slot_data       (),
      .deadline        (deadline),
      .info_take       (),
      .info_start_cycle(),
      .info_ring_index (),
      .info_header     (),
      .info_slot_id    (),
      .info_alloc_count(),
      .info_status     (),
      .info_flags      ()
  );

  cm_ctl_valid #(
      .LAYERS(4),
      .PRBS  (6)
  ) u_valid (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (valid_start),
      .fill_bank    (fill_bank),
      .header_bad   (header_bad),
      .alloc_count  (alloc_count),
      .tab          (tab),
      .rec_we       (rec_we),
      .rec_index    (),
      .rec_data     (),
      .done         (valid_done),
      .any_zfill    (any_zfill),
      .any_malformed(any_malformed)
  );

  cm_ctl_bank #(
      .ENTRY_W(2)
  ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .cycle             (cycle),
      .fill_bank         (fill_bank),
      .fill_start        (fill_start),
      .fill_start_bank   (fill_start_bank),
      .fill_done         (fill_done),
      .fill_refuse       (fill_refuse),
      .fill_entry        (slot_number[1:0]),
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
      .done_valid        (done_valid),
      .done_fire         (done_valid && done_ready),
      .done_entry        (done_entry),
      .bank_free         (bank_free),
      .ready_valid       (ready_valid),
      .ready_bank        (ready_bank),
      .ctl_abort         (),
      .abort_event       (),
      .abort_entry       (),
      .bank_state        (bank_state)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // PROPERTIES
  wire tab_write = cap_valid || rec_we || slot_we;

  always @(*) begin
    if (rst_n && !init_q && !clear) begin
      if (tab_write) assert (bank_state[3*fill_bank+:3] == CM_BANK_FILL);  // never a live bank
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (cap_valid);
  end
`endif

endmodule
