module cm_formal_ctl (
    clk,
    rst_n,
    clear,
    quiesce,
    tab,
    cycle,
    fill_bank,
    fill_start,
    fill_start_bank,
    fill_done,
    fill_refuse,
    fill_entry,
    fill_deadline,
    ctl_slot_ready,
    ctl_cmd_ready,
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

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire [2*CM_BANK_W-1:0] tab;
  input wire [63:0] cycle;
  input wire fill_bank;
  input wire fill_start;
  input wire fill_start_bank;
  input wire fill_done;
  input wire fill_refuse;
  input wire [1:0] fill_entry;
  input wire [63:0] fill_deadline;
  input wire ctl_slot_ready;
  input wire ctl_cmd_ready;
  input wire wr_prb_retire;
  input wire wr_prb_retire_bank;
  input wire [1:0] wr_abort_ack;
  input wire [1:0] tpd_bank_busy;
  input wire done_valid;
  input wire done_ready;
  input wire [1:0] done_entry;

  // UNITS UNDER PROOF
  wire ready_valid;
  wire ready_bank;
  wire [1:0] ctl_abort;
  wire go_live;
  wire live_bank;
  wire slot_sent;
  wire cmd_issued;
  wire sched_done;
  wire ctl_slot_valid;
  wire ctl_cmd_valid;
  wire [CM_HDR_W-1:0] ctl_cmd_hdr;
  wire [1:0] bank_free;
  wire [5:0] bank_state;

  cm_ctl_sched u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .quiesce       (quiesce),
      .tab           (tab),
      .ready_valid   (ready_valid),
      .ready_bank    (ready_bank),
      .abort         (ctl_abort),
      .go_live       (go_live),
      .live_bank     (live_bank),
      .wseq_we       (),
      .wseq_value    (),
      .ctl_slot_valid(ctl_slot_valid),
      .ctl_slot_ready(ctl_slot_ready),
      .ctl_slot_bank (),
      .ctl_slot_empty(),
      .slot_sent     (slot_sent),
      .ctl_cmd_valid (ctl_cmd_valid),
      .ctl_cmd_ready (ctl_cmd_ready),
      .ctl_cmd_hdr   (ctl_cmd_hdr),
      .cmd_issued    (cmd_issued),
      .sched_done    (sched_done)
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
      .fill_entry        (fill_entry),
      .fill_deadline     (fill_deadline),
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
      .ctl_abort         (ctl_abort),
      .abort_event       (),
      .abort_entry       (),
      .bank_state        (bank_state)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // The writer presents a slot's done only after its last PRB, so never for a live bank.
  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (done_valid && done_entry == u_bank.entry[0]) assume (bank_state[2:0] != CM_BANK_LIVE);
    if (done_valid && done_entry == u_bank.entry[1]) assume (bank_state[5:3] != CM_BANK_LIVE);
  end

  // PROPERTIES
  wire cmd_bank = ctl_cmd_hdr[CM_HDR_BANK];

  always @(*) begin
    if (rst_n && !init_q) begin
      if (ctl_cmd_valid) begin
        assert (!ctl_abort[cmd_bank]);  // no command of an aborted slot
        assert (bank_state[3*cmd_bank+:3] == CM_BANK_LIVE);
      end
    end
  end

endmodule
