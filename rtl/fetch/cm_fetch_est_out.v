// Estimate stream emitter behind the estimate ring.
module cm_fetch_est_out #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer CTX_W = 3,
    parameter integer HDR_W = 256
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // CONTEXT AT THE READER
    output wire [   CTX_W-1:0] ptr,
    input  wire                sel_live,
    input  wire                sel_complete,
    input  wire [   HDR_W-1:0] sel_hdr,
    input  wire [ANTENNAS-1:0] sel_clip,
    output wire                freeze,
    output wire                done,

    // ESTIMATE RING
    output wire                  ring_re,
    input  wire [8*ANTENNAS-1:0] ring_rdata,

    // STREAM
    output wire                  fet_est_valid,
    input  wire                  fet_est_ready,
    output wire [           1:0] fet_est_kind,
    output wire [     HDR_W-1:0] fet_est_hdr,
    output wire [          63:0] fet_est_clip,
    output wire [8*ANTENNAS-1:0] fet_est_data
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = 8 * ANTENNAS;
  localparam integer REC_BEATS = 4 * LAYERS + LAYERS / 2 + 2;
  localparam integer COUNT_W = $clog2(CM_FET_OUT_DEPTH + 1);
  localparam [1:0] ST_HEAD = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_PUSH = 2'd2;
  localparam [1:0] ST_BEAT = 2'd3;

  reg  [        1:0] state_q;
  reg  [  CTX_W-1:0] ptr_q;
  reg  [        1:0] wait_q;
  reg  [        8:0] left_q;
  reg  [        6:0] rec_left_q;  // beats left in the record pair of one update
  reg  [        6:0] job_beats_q;
  reg                erase_q;
  reg                fallback_q;
  reg  [  HDR_W-1:0] hdr_q;
  reg  [       63:0] clip_q;
  wire [COUNT_W-1:0] fifo_count;

  reg                p_valid_q;
  reg                p_head_q;
  reg                p_zero_q;

  // HEAD IN FLIGHT
  reg                head_held_q;
  wire               head_pending = head_held_q || (p_valid_q && p_head_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_held_q <= 1'b0;
    end else if (clear) begin
      head_held_q <= 1'b0;
    end else if (p_valid_q && p_head_q) begin
      head_held_q <= 1'b1;
    end else if (fet_est_valid && fet_est_ready && (fet_est_kind == CM_KIND_HEAD)) begin
      head_held_q <= 1'b0;
    end
  end

  wire credit = (fifo_count + {{(COUNT_W - 1) {1'b0}}, p_valid_q}) < CM_FET_OUT_DEPTH[COUNT_W-1:0];

  // RECORD BEATS OF THE PRB
  // With kp nonzero each update brings its estimate record and then its residual record.
  wire [1:0] upd_mask = sel_hdr[CM_HDR_UPD_LO+:2];
  wire has_residual = (sel_hdr[CM_HDR_KP_LO+:CM_KP_W] != {CM_KP_W{1'b0}});
  wire [6:0] job_beats = REC_BEATS[6:0] + (has_residual ? CM_RES_BEATS[6:0] : 7'd0);
  wire [8:0] prb_beats = (upd_mask[0] ? {2'd0, job_beats} : 9'd0) +
      (upd_mask[1] ? {2'd0, job_beats} : 9'd0);
  wire residual_beat = (rec_left_q <= CM_RES_BEATS[6:0]) && (job_beats_q != REC_BEATS[6:0]);

  // The clip counts trail the last landed beat by a few cycles, so the head waits
  // CM_FET_CLIP_WAIT cycles after the context completes.
  wire head_go = (state_q == ST_PUSH) && credit && !head_pending;
  wire beat_go = (state_q == ST_BEAT) && credit;
  wire prb_end = (head_go && (prb_beats == 9'd0)) || (beat_go && (left_q == 9'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_HEAD;
      ptr_q <= {CTX_W{1'b0}};
      wait_q <= 2'd0;
      left_q <= 9'd0;
      rec_left_q <= 7'd0;
      job_beats_q <= 7'd0;
      erase_q <= 1'b0;
      fallback_q <= 1'b0;
      hdr_q <= {HDR_W{1'b0}};
      clip_q <= 64'd0;
    end else if (clear) begin
      state_q <= ST_HEAD;
      ptr_q   <= {CTX_W{1'b0}};
    end else begin
      case (state_q)
        ST_HEAD: begin
          if (sel_live && sel_complete) begin
            state_q <= ST_WAIT;
            wait_q  <= CM_FET_CLIP_WAIT[1:0];
          end
        end
        ST_WAIT: begin
          wait_q <= wait_q - 1'b1;
          if (wait_q == 2'd1) begin
            state_q <= ST_PUSH;
          end
        end
        ST_PUSH: begin
          if (head_go) begin
            hdr_q <= sel_hdr;
            erase_q <= sel_hdr[CM_HDR_ERASE];
            fallback_q <= sel_hdr[CM_HDR_FALLBACK];
            rec_left_q <= job_beats;
            job_beats_q <= job_beats;
            clip_q <= sel_hdr[CM_HDR_ERASE] ? 64'd0 : {{(64 - ANTENNAS) {1'b0}}, sel_clip};
            left_q <= prb_beats;
            state_q <= (prb_beats == 9'd0) ? ST_HEAD : ST_BEAT;
          end
        end
        ST_BEAT: begin
          if (beat_go) begin
            left_q <= left_q - 1'b1;
            rec_left_q <= (rec_left_q == 7'd1) ? job_beats_q : rec_left_q - 7'd1;
            if (left_q == 9'd1) begin
              state_q <= ST_HEAD;
            end
          end
        end
        default: state_q <= ST_HEAD;
      endcase
      if (prb_end) begin
        ptr_q <= ptr_q + 1'b1;
      end
    end
  end

  assign ptr = ptr_q;
  assign freeze = head_go;
  assign done = prb_end;
  assign ring_re = beat_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
      p_head_q  <= 1'b0;
      p_zero_q  <= 1'b0;
    end else if (clear) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= head_go || beat_go;
      p_head_q  <= head_go;
      p_zero_q  <= erase_q || (fallback_q && residual_beat);
    end
  end

  // ITEM ASSEMBLY
  wire [DW-1:0] item_data = (p_head_q || p_zero_q) ? {DW{1'b0}} : ring_rdata;
  wire [1:0] item_kind = p_head_q ? CM_KIND_HEAD : CM_KIND_DATA;
  wire unused_in_ready;

  cm_fifo #(
      .WIDTH(2 + DW),
      .DEPTH(CM_FET_OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (p_valid_q),
      .in_ready (unused_in_ready),
      .in_data  ({item_kind, item_data}),
      .out_valid(fet_est_valid),
      .out_ready(fet_est_ready),
      .out_data ({fet_est_kind, fet_est_data}),
      .count    (fifo_count)
  );

  // Only one head can be queued at a time, so the header registers serve it.
  assign fet_est_hdr  = hdr_q;
  assign fet_est_clip = clip_q;

endmodule
