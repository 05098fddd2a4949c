// Sample stream emitter behind the two sample rings.
module cm_fetch_smp_out #(
    parameter integer ANTENNAS = 64,
    parameter integer CTX_W = 3,
    parameter integer HDR_W = 256
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // CONTEXT AT THE READER
    output wire [CTX_W-1:0] ptr,
    input  wire             sel_live,
    input  wire             sel_complete,
    input  wire [HDR_W-1:0] sel_hdr,
    output wire             freeze,
    output wire             done,

    // SAMPLE RINGS
    output wire                  ring_a_re,
    input  wire [8*ANTENNAS-1:0] ring_a_rdata,
    output wire                  ring_b_re,
    input  wire [8*ANTENNAS-1:0] ring_b_rdata,

    // STREAM
    output wire                  fet_smp_valid,
    input  wire                  fet_smp_ready,
    output wire [           1:0] fet_smp_kind,
    output wire [     HDR_W-1:0] fet_smp_hdr,
    output wire [8*ANTENNAS-1:0] fet_smp_data
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = 8 * ANTENNAS;
  localparam integer EXP_W = 4 * ANTENNAS;
  localparam integer COUNT_W = $clog2(CM_FET_OUT_DEPTH + 1);
  localparam integer LAST_BEAT = CM_FET_JOB_BEATS - 1;
  localparam ST_HEAD = 1'b0;
  localparam ST_BEAT = 1'b1;

  reg                state_q;
  reg  [  CTX_W-1:0] ptr_q;
  reg  [        3:0] sym_left_q;
  reg  [        5:0] beat_q;
  reg                tog_q;  // ring of the next PRB-symbol, 0 for A
  reg                erase_q;
  reg  [  HDR_W-1:0] hdr_q;
  wire [COUNT_W-1:0] fifo_count;

  // PIPELINE BEHIND THE RING READ
  reg                p_valid_q;
  reg                p_head_q;
  reg                p_exp_q;
  reg                p_ring_q;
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
    end else if (fet_smp_valid && fet_smp_ready && (fet_smp_kind == CM_KIND_HEAD)) begin
      head_held_q <= 1'b0;
    end
  end

  wire credit = (fifo_count + {{(COUNT_W - 1) {1'b0}}, p_valid_q}) < CM_FET_OUT_DEPTH[COUNT_W-1:0];

  // SYMBOL COUNT
  wire [13:0] sym_map = sel_hdr[CM_HDR_SYM_LO+:14];
  reg [3:0] sym_count;
  integer i;
  always @* begin
    sym_count = 4'd0;
    for (i = 0; i < 14; i = i + 1) begin
      sym_count = sym_count + {3'd0, sym_map[i]};
    end
  end

  wire head_go = (state_q == ST_HEAD) && sel_live && sel_complete && credit && !head_pending;
  wire beat_go = (state_q == ST_BEAT) && credit;
  wire sym_end = beat_go && (beat_q == LAST_BEAT[5:0]);
  wire prb_end = (head_go && (sym_count == 4'd0)) || (sym_end && (sym_left_q == 4'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_HEAD;
      ptr_q      <= {CTX_W{1'b0}};
      sym_left_q <= 4'd0;
      beat_q     <= 6'd0;
      tog_q      <= 1'b0;
      erase_q    <= 1'b0;
      hdr_q      <= {HDR_W{1'b0}};
    end else if (clear) begin
      state_q <= ST_HEAD;
      ptr_q   <= {CTX_W{1'b0}};
      tog_q   <= 1'b0;
    end else begin
      if (head_go) begin
        hdr_q      <= sel_hdr;
        erase_q    <= sel_hdr[CM_HDR_ERASE];
        sym_left_q <= sym_count;
        beat_q     <= 6'd0;
        state_q    <= (sym_count == 4'd0) ? ST_HEAD : ST_BEAT;
      end
      if (beat_go) begin
        beat_q <= sym_end ? 6'd0 : beat_q + 1'b1;
        if (sym_end) begin
          tog_q      <= !tog_q;
          sym_left_q <= sym_left_q - 1'b1;
          if (sym_left_q == 4'd1) begin
            state_q <= ST_HEAD;
          end
        end
      end
      if (prb_end) begin
        ptr_q <= ptr_q + 1'b1;
      end
    end
  end

  assign ptr = ptr_q;
  assign freeze = head_go;
  assign done = prb_end;
  assign ring_a_re = beat_go && !tog_q;
  assign ring_b_re = beat_go && tog_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
      p_head_q  <= 1'b0;
      p_exp_q   <= 1'b0;
      p_ring_q  <= 1'b0;
      p_zero_q  <= 1'b0;
    end else if (clear) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= head_go || beat_go;
      p_head_q  <= head_go;
      p_exp_q   <= beat_q == 6'd0;
      p_ring_q  <= tog_q;
      p_zero_q  <= erase_q;
    end
  end

  // ITEM ASSEMBLY
  wire [DW-1:0] ring_data = p_ring_q ? ring_b_rdata : ring_a_rdata;
  wire [DW-1:0] exp_mask = {{(DW - EXP_W) {1'b0}}, {EXP_W{1'b1}}};
  wire [DW-1:0] item_data = (p_head_q || p_zero_q) ? {DW{1'b0}} :
      p_exp_q ? (ring_data & exp_mask) : ring_data;
  wire [1:0] item_kind = p_head_q ? CM_KIND_HEAD : p_exp_q ? CM_KIND_EXP : CM_KIND_DATA;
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
      .out_valid(fet_smp_valid),
      .out_ready(fet_smp_ready),
      .out_data ({fet_smp_kind, fet_smp_data}),
      .count    (fifo_count)
  );

  // Only one head can be queued at a time, so the header register serves it.
  assign fet_smp_hdr = hdr_q;

endmodule
