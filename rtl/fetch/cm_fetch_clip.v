// Full-scale mantissa counters per PRB context and antenna.
module cm_fetch_clip #(
    parameter integer ANTENNAS = 64,
    parameter integer CTX_W = 3,
    parameter integer CLIP_W = 9
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // CONTEXT START
    input wire             start_valid,
    input wire [CTX_W-1:0] start_ctx,

    // SAMPLE BEATS OF MANAGER A
    input wire                  a_valid,
    input wire [     CTX_W-1:0] a_ctx,
    input wire [           1:0] a_group,
    input wire [8*ANTENNAS-1:0] a_data,

    // SAMPLE BEATS OF MANAGER B
    input wire                  b_valid,
    input wire [     CTX_W-1:0] b_ctx,
    input wire [           1:0] b_group,
    input wire [8*ANTENNAS-1:0] b_data,

    // FLAGS OF ONE CONTEXT, ONE CYCLE LATE
    input  wire [   CTX_W-1:0] sel_ctx,
    input  wire [        15:0] thresh,
    output wire [ANTENNAS-1:0] sel_flags
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CTX = 1 << CTX_W;
  localparam integer PER_BEAT = ANTENNAS / 4;  // antennas in one beat

  // FULL-SCALE DETECT
  function automatic [1:0] clips;
    input [31:0] sample;
    reg hit_i;
    reg hit_q;
    begin
      hit_i = (sample[15:0] == CM_FET_CLIP_HI) || (sample[15:0] == CM_FET_CLIP_LO);
      hit_q = (sample[31:16] == CM_FET_CLIP_HI) || (sample[31:16] == CM_FET_CLIP_LO);
      clips = {1'b0, hit_i} + {1'b0, hit_q};
    end
  endfunction

  reg                      a_v_q;
  reg     [     CTX_W-1:0] a_ctx_q;
  reg     [           1:0] a_group_q;
  reg     [2*PER_BEAT-1:0] a_inc_q;
  reg                      b_v_q;
  reg     [     CTX_W-1:0] b_ctx_q;
  reg     [           1:0] b_group_q;
  reg     [2*PER_BEAT-1:0] b_inc_q;
  integer                  j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_v_q <= 1'b0;
      b_v_q <= 1'b0;
    end else if (clear) begin
      a_v_q <= 1'b0;
      b_v_q <= 1'b0;
    end else begin
      a_v_q <= a_valid;
      b_v_q <= b_valid;
    end
  end

  always @(posedge clk) begin
    a_ctx_q   <= a_ctx;
    a_group_q <= a_group;
    b_ctx_q   <= b_ctx;
    b_group_q <= b_group;
    for (j = 0; j < PER_BEAT; j = j + 1) begin
      a_inc_q[2*j+:2] <= clips(a_data[32*j+:32]);
      b_inc_q[2*j+:2] <= clips(b_data[32*j+:32]);
    end
  end

  // COUNTERS
  wire [CTX*ANTENNAS*CLIP_W-1:0] count_flat;

  genvar c, a;
  generate
    for (c = 0; c < CTX; c = c + 1) begin : g_ctx
      for (a = 0; a < ANTENNAS; a = a + 1) begin : g_ant
        localparam integer GROUP_I = a / PER_BEAT;
        localparam [1:0] GROUP = GROUP_I[1:0];
        localparam integer LANE = a % PER_BEAT;
        wire hit_a = a_v_q && (a_ctx_q == c) && (a_group_q == GROUP);
        wire hit_b = b_v_q && (b_ctx_q == c) && (b_group_q == GROUP);
        wire [CLIP_W-1:0] add_a = hit_a ? {{(CLIP_W - 2) {1'b0}}, a_inc_q[2*LANE+:2]} : {CLIP_W{1'b0}};
        reg [CLIP_W-1:0] count_q;
        wire [CLIP_W-1:0] add_b = hit_b ? {{(CLIP_W - 2) {1'b0}}, b_inc_q[2*LANE+:2]} : {CLIP_W{1'b0}};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {CLIP_W{1'b0}};
          end else if (clear || (start_valid && (start_ctx == c))) begin
            count_q <= {CLIP_W{1'b0}};
          end else begin
            count_q <= count_q + add_a + add_b;
          end
        end

        assign count_flat[(c*ANTENNAS+a)*CLIP_W+:CLIP_W] = count_q;
      end
    end
  endgenerate

  // THRESHOLD
  reg [ANTENNAS-1:0] flags_q;
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= {ANTENNAS{1'b0}};
    end else begin
      for (k = 0; k < ANTENNAS; k = k + 1) begin
        flags_q[k] <= {{(16 - CLIP_W) {1'b0}}, count_flat[({{(32 - CTX_W) {1'b0}}, sel_ctx}*ANTENNAS+k)*CLIP_W+:CLIP_W]} >= thresh;
      end
    end
  end

  assign sel_flags = flags_q;

endmodule
