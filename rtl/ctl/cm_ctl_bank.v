// Table bank lifecycle from fill through slot start, deadline abort and release.
module cm_ctl_bank #(
    parameter integer ENTRY_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire [63:0] cycle,

    // FILL
    input wire               fill_bank,
    input wire               fill_start,
    input wire               fill_start_bank,
    input wire               fill_done,
    input wire               fill_refuse,
    input wire [ENTRY_W-1:0] fill_entry,
    input wire [       63:0] fill_deadline,

    // SCHEDULER
    input wire live_bank,
    input wire go_live,
    input wire go_live_bank,
    input wire slot_sent,
    input wire cmd_issued,
    input wire sched_done,

    // WRITER AND DEPRECODING
    input wire               wr_prb_retire,
    input wire               wr_prb_retire_bank,
    input wire [        1:0] wr_abort_ack,
    input wire [        1:0] tpd_bank_busy,
    input wire               done_valid,
    input wire               done_fire,
    input wire [ENTRY_W-1:0] done_entry,

    output wire [        1:0] bank_free,
    output wire               ready_valid,
    output wire               ready_bank,
    output wire [        1:0] ctl_abort,
    output wire               abort_event,
    output wire [ENTRY_W-1:0] abort_entry,
    output wire [        5:0] bank_state
);

  // Most names of the shared constant files are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 10;

  genvar bank;

  wire [1:0] abort_want;
  wire [1:0] abort_now;
  wire [2:0] state[0:1];
  wire [ENTRY_W-1:0] entry[0:1];

  // Both banks can reach their deadlines in one cycle. The upper bank then aborts a cycle
  // later, so that one abort event is reported at a time.
  assign abort_now = {abort_want[1] && !abort_want[0], abort_want[0]};

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      reg [2:0] state_q;
      reg sent_q;
      reg ack_q;
      reg [COUNT_W-1:0] issued_q;
      reg [COUNT_W-1:0] retired_q;
      reg [63:0] deadline_q;
      reg [ENTRY_W-1:0] entry_q;
      reg high_after_q;
      reg high_equal_q;
      reg low_reached_q;

      wire filling = fill_bank == bank[0];
      wire live = live_bank == bank[0];
      wire running = (state_q == CM_BANK_LIVE) || (state_q == CM_BANK_DRAIN);
      wire done_match = running && (done_entry == entry_q);
      wire done_here = done_fire && done_match;
      wire deadline_on = (deadline_q != 64'd0);
      wire deadline_hit = high_after_q || (high_equal_q && low_reached_q);
      wire released = (state_q == CM_BANK_ABORT) && (ack_q || wr_abort_ack[bank]) &&
          (issued_q == retired_q) && !tpd_bank_busy[bank];

      // A slot whose wr_done is already presented has finished, so it is not aborted.
      assign abort_want[bank] = running && sent_q && deadline_on && deadline_hit &&
          !(done_valid && done_match);
      assign state[bank] = state_q;
      assign entry[bank] = entry_q;

      // DEADLINE COMPARE
      // The compare is split over two cycles. The counter only grows, so an old compare is safe.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          high_after_q  <= 1'b0;
          high_equal_q  <= 1'b0;
          low_reached_q <= 1'b0;
        end else begin
          high_after_q  <= cycle[63:32] > deadline_q[63:32];
          high_equal_q  <= cycle[63:32] == deadline_q[63:32];
          low_reached_q <= cycle[31:0] >= deadline_q[31:0];
        end
      end

      // LIFECYCLE
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q    <= CM_BANK_FREE;
          sent_q     <= 1'b0;
          ack_q      <= 1'b0;
          issued_q   <= {COUNT_W{1'b0}};
          retired_q  <= {COUNT_W{1'b0}};
          deadline_q <= 64'd0;
          entry_q    <= {ENTRY_W{1'b0}};
        end else if (clear) begin
          state_q    <= CM_BANK_FREE;
          sent_q     <= 1'b0;
          ack_q      <= 1'b0;
          issued_q   <= {COUNT_W{1'b0}};
          retired_q  <= {COUNT_W{1'b0}};
          deadline_q <= 64'd0;
        end else begin
          case (state_q)
            CM_BANK_FREE: begin
              if (fill_start && (fill_start_bank == bank[0])) begin
                state_q <= CM_BANK_FILL;
              end
            end
            CM_BANK_FILL: begin
              if (fill_refuse && filling) begin
                state_q <= CM_BANK_FREE;
              end else if (fill_done && filling) begin
                state_q    <= CM_BANK_READY;
                deadline_q <= fill_deadline;
                entry_q    <= fill_entry;
              end
            end
            CM_BANK_READY: begin
              if (go_live && (go_live_bank == bank[0])) begin
                state_q   <= CM_BANK_LIVE;
                sent_q    <= 1'b0;
                ack_q     <= 1'b0;
                issued_q  <= {COUNT_W{1'b0}};
                retired_q <= {COUNT_W{1'b0}};
              end
            end
            CM_BANK_LIVE, CM_BANK_DRAIN: begin
              if (done_here) begin
                state_q <= CM_BANK_FREE;
              end else if (abort_now[bank]) begin
                state_q <= CM_BANK_ABORT;
              end else if (sched_done && live) begin
                state_q <= CM_BANK_DRAIN;
              end
            end
            CM_BANK_ABORT: begin
              if (released) begin
                state_q <= CM_BANK_FREE;
              end
            end
            default: state_q <= CM_BANK_FREE;
          endcase

          if (slot_sent && live) begin
            sent_q <= 1'b1;
          end
          if ((state_q == CM_BANK_ABORT) && wr_abort_ack[bank]) begin
            ack_q <= 1'b1;
          end
          if (cmd_issued && live) begin
            issued_q <= issued_q + 1'b1;
          end
          if (wr_prb_retire && (wr_prb_retire_bank == bank[0])) begin
            retired_q <= retired_q + 1'b1;
          end
        end
      end

      assign bank_free[bank] = (state_q == CM_BANK_FREE);
      assign ctl_abort[bank] = (state_q == CM_BANK_ABORT);
    end
  endgenerate

  // READY BANK
  // Fills are sequential, so at most one bank waits for the scheduler at a time.
  assign ready_valid = (state[0] == CM_BANK_READY) || (state[1] == CM_BANK_READY);
  assign ready_bank  = (state[1] == CM_BANK_READY);

  // ABORT EVENT
  assign abort_event = |abort_now;
  assign abort_entry = abort_now[0] ? entry[0] : entry[1];
  assign bank_state  = {state[1], state[0]};

endmodule
