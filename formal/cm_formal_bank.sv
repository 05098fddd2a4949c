module cm_formal_bank (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire [63:0] cycle,
    input wire        fill_bank,
    input wire        fill_start,
    input wire        fill_start_bank,
    input wire        fill_done,
    input wire        fill_refuse,
    input wire [ 1:0] fill_entry,
    input wire [63:0] fill_deadline,
    input wire        live_bank,
    input wire        go_live,
    input wire        slot_sent,
    input wire        cmd_issued,
    input wire        sched_done,
    input wire        wr_prb_retire,
    input wire        wr_prb_retire_bank,
    input wire [ 1:0] wr_abort_ack,
    input wire [ 1:0] tpd_bank_busy,
    input wire        done_valid,
    input wire        done_ready,
    input wire [ 1:0] done_entry
);

  `include "cm_ctl.vh"

  // Cycles that the writer and deprecoding side may take, after the abort rises, to
  // acknowledge it, retire every issued PRB and drop the bank.
  localparam [4:0] SETTLE = 5'd8;

  // UNIT UNDER PROOF
  wire [1:0] bank_free;
  wire ready_valid;
  wire ready_bank;
  wire [1:0] ctl_abort;
  wire [5:0] bank_state;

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

  // WRITER SIDE MODEL
  // PRBs issued and not yet retired, and the cycles since each bank's abort rose.
  reg [9:0] open_q[0:1];
  reg [4:0] age_q[0:1];
  reg [1:0] acked_q;
  wire [2:0] state[0:1];
  integer b;

  assign state[0] = bank_state[2:0];
  assign state[1] = bank_state[5:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q[0] <= 10'd0;
      open_q[1] <= 10'd0;
      age_q[0]  <= 5'd0;
      age_q[1]  <= 5'd0;
      acked_q   <= 2'b00;
    end else if (clear) begin
      open_q[0] <= 10'd0;
      open_q[1] <= 10'd0;
      age_q[0]  <= 5'd0;
      age_q[1]  <= 5'd0;
      acked_q   <= 2'b00;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        open_q[b] <= open_q[b] + {9'd0, cmd_issued && live_bank == b[0]}
            - {9'd0, wr_prb_retire && wr_prb_retire_bank == b[0]};
        if (!ctl_abort[b]) begin
          age_q[b]   <= 5'd0;
          acked_q[b] <= 1'b0;
        end else begin
          if (age_q[b] != 5'd31) age_q[b] <= age_q[b] + 5'd1;
          if (wr_abort_ack[b]) acked_q[b] <= 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  // The scheduler issues only for its live bank and starts a slot only on the ready bank.
  // The writer retires only issued PRBs, presents a slot's done only when all of them are
  // retired, acknowledges only an abort, and settles within SETTLE cycles of the abort.
  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (rst_n && !init_q) begin
      assume (!cmd_issued || state[live_bank] == CM_BANK_LIVE);
      assume (!slot_sent || state[live_bank] == CM_BANK_LIVE);
      assume (!go_live || ready_valid);
      assume (!wr_prb_retire || open_q[wr_prb_retire_bank] != 10'd0);
      for (b = 0; b < 2; b = b + 1) begin
        if (done_valid && done_entry == u_bank.entry[b] && state[b] != CM_BANK_FREE) begin
          assume (open_q[b] == 10'd0);
        end
        if (ctl_abort[b] && age_q[b] >= SETTLE) begin
          assume (acked_q[b] && open_q[b] == 10'd0 && !tpd_bank_busy[b]);
          assume (!(wr_prb_retire && wr_prb_retire_bank == b[0]));
        end
        assume (!wr_abort_ack[b] || ctl_abort[b]);
        assume (!(go_live && ready_bank == b[0]) || open_q[b] == 10'd0);
      end
    end
  end

  // HELPER INVARIANTS
  always @(*) begin
    if (rst_n && !init_q && !clear) begin
      if (state[0] == CM_BANK_LIVE || state[0] == CM_BANK_DRAIN || state[0] == CM_BANK_ABORT) begin
        assert (u_bank.g_bank[0].issued_q - u_bank.g_bank[0].retired_q == open_q[0]);
      end
      if (state[1] == CM_BANK_LIVE || state[1] == CM_BANK_DRAIN || state[1] == CM_BANK_ABORT) begin
        assert (u_bank.g_bank[1].issued_q - u_bank.g_bank[1].retired_q == open_q[1]);
      end
      assert (u_bank.g_bank[0].ack_q == acked_q[0] || state[0] != CM_BANK_ABORT);
      assert (u_bank.g_bank[1].ack_q == acked_q[1] || state[1] != CM_BANK_ABORT);
      assert (!u_bank.g_bank[0].ack_q || (state[0] != CM_BANK_LIVE && state[0] != CM_BANK_DRAIN));
      assert (!u_bank.g_bank[1].ack_q || (state[1] != CM_BANK_LIVE && state[1] != CM_BANK_DRAIN));
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q && !clear) begin
      assert (!ctl_abort[0] || age_q[0] <= SETTLE);  // released within SETTLE + 1 cycles
      assert (!ctl_abort[1] || age_q[1] <= SETTLE);
    end
  end

`ifdef DEADLINE
  // DEADLINE TO ABORT
  // The cycle counter steps by one. A running bank whose slot has been sent, whose
  // deadline is set and has been reached, and whose done is not presented is late, and
  // it aborts after at most three late cycles (the split compare, and a cycle more when
  // both banks reach their deadlines together).
  reg [63:0] prev_cycle_q;
  reg [2:0] late_q[0:1];
  wire [1:0] late;

  always @(posedge clk) begin
    prev_cycle_q <= cycle;
  end

  always @(*) begin
    if (rst_n && !init_q) assume (cycle == prev_cycle_q + 64'd1);
  end

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_late
      wire running = state[g] == CM_BANK_LIVE || state[g] == CM_BANK_DRAIN;
      wire [63:0] deadline = u_bank.g_bank[g].deadline_q;
      wire done_shown = done_valid && done_entry == u_bank.entry[g];
      assign late[g] = running && u_bank.g_bank[g].sent_q && deadline != 64'd0
          && cycle >= deadline && !done_shown;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) late_q[g] <= 3'd0;
        else if (clear || !late[g]) late_q[g] <= 3'd0;
        else if (late_q[g] != 3'd7) late_q[g] <= late_q[g] + 3'd1;
      end

      always @(*) begin
        if (rst_n && !init_q && !clear) begin
          if (state[g] == CM_BANK_LIVE || state[g] == CM_BANK_DRAIN) begin
            assert (u_bank.g_bank[g].high_after_q == (prev_cycle_q[63:32] > deadline[63:32]));
            assert (u_bank.g_bank[g].high_equal_q == (prev_cycle_q[63:32] == deadline[63:32]));
            assert (u_bank.g_bank[g].low_reached_q == (prev_cycle_q[31:0] >= deadline[31:0]));
          end
          assert (late_q[g] <= 3'd3);
        end
      end
    end
  endgenerate
`endif

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (ctl_abort[1] && age_q[1] == SETTLE && open_q[1] == 10'd0 && u_bank.g_bank[1].issued_q == 10'd2);
  end
`endif

endmodule
