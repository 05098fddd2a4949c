// Job splitter that cuts ring jobs into page-bounded bursts.
module cm_fetch_split #(
    parameter integer ANTENNAS = 64,
    parameter integer RING_DEPTH = 1280,
    parameter [1:0] MAIN_KIND = 2'd1,
    parameter [1:0] TAIL_KIND = 2'd0,
    parameter integer ADDR_W = 40,
    parameter integer CTX_W = 3,
    parameter integer RING_W = 11,
    parameter integer FREE_W = $clog2(RING_DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // JOBS
    input  wire              job_valid,
    output wire              job_ready,
    input  wire [ CTX_W-1:0] job_ctx,
    input  wire              job_has_exp,
    input  wire [ADDR_W-1:0] job_exp_addr,
    input  wire [ADDR_W-1:0] job_addr,
    input  wire [       8:0] job_beats,
    input  wire [ADDR_W-1:0] job_tail_addr,
    input  wire [       5:0] job_tail_beats, // second range after the main one, 0 for none

    input wire [(1<<CTX_W)-1:0] ctx_skip,

    // RING SPACE
    input  wire [FREE_W-1:0] ring_free,
    input  wire [RING_W-1:0] ring_base,
    output wire              resv_valid,
    output wire [       8:0] resv_beats,

    // BURSTS
    output wire              req_valid,
    input  wire              req_ready,
    output wire [ADDR_W-1:0] req_addr,
    output wire [       7:0] req_len,
    output wire [       1:0] req_kind,
    output wire [ CTX_W-1:0] req_ctx,
    output wire [RING_W-1:0] req_ptr,
    output wire [       1:0] req_group,

    // JOB FINISHED OR SKIPPED
    output wire             done_valid,
    output wire [CTX_W-1:0] done_ctx
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_SHIFT = $clog2(ANTENNAS);
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CALC = 2'd1;
  localparam [1:0] ST_ISSUE = 2'd2;

  reg  [       1:0] state_q;
  reg  [ CTX_W-1:0] ctx_q;
  reg               exp_phase_q;
  reg               tail_phase_q;
  reg  [ADDR_W-1:0] tail_addr_q;
  reg  [       5:0] tail_beats_q;
  reg  [ADDR_W-1:0] addr_q;
  reg  [ADDR_W-1:0] main_addr_q;
  reg  [       8:0] left_q;
  reg  [       8:0] main_beats_q;
  reg  [RING_W-1:0] ptr_q;
  reg  [       1:0] group_q;
  reg  [       8:0] burst_q;
  reg               done_q;

  // JOB INTAKE
  wire [       8:0] job_need = job_beats + {8'd0, job_has_exp} + {3'd0, job_tail_beats};
  wire              job_fits = ring_free >= {{(FREE_W - 9) {1'b0}}, job_need};
  wire              job_take = (state_q == ST_IDLE) && job_valid && job_fits;

  assign job_ready  = job_take;
  assign resv_valid = job_take;
  assign resv_beats = job_need;

  // NEXT ADDRESS
  // A burst never crosses a page, so only the page offset is added. The page number
  // plus one is formed in the length cycle, ahead of a burst that ends on the boundary.
  reg [ADDR_W-13:0] page_next_q;
  wire [12:0] page_sum = {1'b0, addr_q[11:0]} + ({4'd0, burst_q} << BEAT_SHIFT);
  wire [ADDR_W-1:0] addr_after = {page_sum[12] ? page_next_q : addr_q[ADDR_W-1:12], page_sum[11:0]};

  // BURST LENGTH
  wire [12:0] page_bytes = 13'd4096 - {1'b0, addr_q[11:0]};
  wire [12:0] page_beats = page_bytes >> BEAT_SHIFT;
  wire [8:0] cap_beats = (page_beats > 13'd256) ? 9'd256 : page_beats[8:0];
  wire [8:0] burst_beats = (left_q < cap_beats) ? left_q : cap_beats;

  // RING POINTER AFTER THE BURST
  wire [RING_W:0] ptr_sum = {1'b0, ptr_q} + {{(RING_W - 8) {1'b0}}, burst_q};
  wire [RING_W-1:0] ptr_next = (ptr_sum >= RING_DEPTH[RING_W:0]) ?
      ptr_sum[RING_W-1:0] - RING_DEPTH[RING_W-1:0] : ptr_sum[RING_W-1:0];

  // A burst still waiting for an ID is dropped when its PRB is aborted.
  wire skip_now = ctx_skip[ctx_q];
  wire req_fire = (state_q == ST_ISSUE) && !skip_now && req_ready;
  wire seg_end = (left_q == burst_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      ctx_q        <= {CTX_W{1'b0}};
      exp_phase_q  <= 1'b0;
      tail_phase_q <= 1'b0;
      tail_addr_q  <= {ADDR_W{1'b0}};
      tail_beats_q <= 6'd0;
      addr_q       <= {ADDR_W{1'b0}};
      main_addr_q  <= {ADDR_W{1'b0}};
      left_q       <= 9'd0;
      main_beats_q <= 9'd0;
      ptr_q        <= {RING_W{1'b0}};
      group_q      <= 2'd0;
      burst_q      <= 9'd0;
      page_next_q  <= {(ADDR_W - 12) {1'b0}};
      done_q       <= 1'b0;
    end else if (clear) begin
      state_q <= ST_IDLE;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (job_take) begin
            state_q      <= ST_CALC;
            ctx_q        <= job_ctx;
            exp_phase_q  <= job_has_exp;
            tail_phase_q <= 1'b0;
            tail_addr_q  <= job_tail_addr;
            tail_beats_q <= job_tail_beats;
            addr_q       <= job_has_exp ? job_exp_addr : job_addr;
            left_q       <= job_has_exp ? 9'd1 : job_beats;
            main_addr_q  <= job_addr;
            main_beats_q <= job_beats;
            ptr_q        <= ring_base;
            group_q      <= 2'd0;
          end
        end
        ST_CALC: begin
          // A skipped job keeps its reservation, so the reader stays in step.
          if (skip_now || (left_q == 9'd0)) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end else begin
            state_q     <= ST_ISSUE;
            burst_q     <= burst_beats;
            page_next_q <= addr_q[ADDR_W-1:12] + 1'b1;
          end
        end
        ST_ISSUE: begin
          if (skip_now) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end else if (req_fire) begin
            addr_q  <= addr_after;
            left_q  <= left_q - burst_q;
            ptr_q   <= ptr_next;
            group_q <= group_q + burst_q[1:0];
            if (seg_end && exp_phase_q) begin
              state_q     <= ST_CALC;
              exp_phase_q <= 1'b0;
              addr_q      <= main_addr_q;
              left_q      <= main_beats_q;
              group_q     <= 2'd0;
            end else if (seg_end && !tail_phase_q && (tail_beats_q != 6'd0)) begin
              state_q      <= ST_CALC;
              tail_phase_q <= 1'b1;
              addr_q       <= tail_addr_q;
              left_q       <= {3'd0, tail_beats_q};
              group_q      <= 2'd0;
            end else if (seg_end) begin
              state_q <= ST_IDLE;
              done_q  <= 1'b1;
            end else begin
              state_q <= ST_CALC;
            end
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign req_valid = (state_q == ST_ISSUE) && !skip_now;
  assign req_addr = addr_q;
  assign req_len = burst_q[7:0] - 8'd1;
  assign req_kind = exp_phase_q ? CM_FET_K_EXP : (tail_phase_q ? TAIL_KIND : MAIN_KIND);
  assign req_ctx = ctx_q;
  assign req_ptr = ptr_q;
  assign req_group = group_q;
  assign done_valid = done_q;
  assign done_ctx = ctx_q;

endmodule
