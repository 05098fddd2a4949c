// One step of forward (L) or back (L^H) substitution on a column vector, one column per cycle.
module cm_solve_stage #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer K = 0,
    parameter integer BACK = 0,
    parameter integer SLOTS = 4,
    parameter integer TAG_W = 14
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       en,
    input  wire [          TAG_W-1:0] in_tag,
    input  wire [      LAYERS*64-1:0] in_vec,
    input  wire [       SLOTS*32-1:0] in_r,     // 1/l_KK of every slot
    input  wire [SLOTS*LAYERS*64-1:0] in_l,     // column K (forward) or row K (back) of every slot
    output wire [          TAG_W-1:0] out_tag,
    output wire [      LAYERS*64-1:0] out_vec
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_solve.vh"
  // verilator lint_on UNUSEDPARAM

  localparam signed [31:0] MAX32 = 32'sh7fffffff;
  localparam signed [31:0] MIN32 = 32'sh80000000;

  function automatic [31:0] sat32;
    input signed [63:0] value;
    begin
      if (value > $signed({{32{1'b0}}, MAX32})) sat32 = MAX32;
      else if (value < $signed({{32{1'b1}}, MIN32})) sat32 = MIN32;
      else sat32 = value[31:0];
    end
  endfunction

  function automatic signed [63:0] ext64;
    input signed [48:0] value;
    begin
      ext64 = {{15{value[48]}}, value};
    end
  endfunction

  // Entries updated by this step: below K going forward, above K going back
  function automatic updated;
    input integer index;
    begin
      updated = (BACK != 0) ? (index < K) : (index > K);
    end
  endfunction

  // SCALE THE PIVOT ENTRY
  wire [SV_SLOT_W-1:0] in_slot = in_tag[SV_T_SLOT_LO+:SV_SLOT_W];
  wire [31:0] r_use = in_r[32*in_slot+:32];
  wire [63:0] v_k = in_vec[64*K+:64];

  reg signed [48:0] c1_pp[0:3];
  reg [TAG_W-1:0] c1_tag;
  reg [LAYERS*64-1:0] c1_vec;

  always @(posedge clk) begin
    if (en) begin
      c1_pp[0] <= $signed(v_k[31:0]) * $signed({1'b0, r_use[15:0]});
      c1_pp[1] <= $signed(v_k[31:0]) * $signed({1'b0, r_use[31:16]});
      c1_pp[2] <= $signed(v_k[63:32]) * $signed({1'b0, r_use[15:0]});
      c1_pp[3] <= $signed(v_k[63:32]) * $signed({1'b0, r_use[31:16]});
      c1_vec   <= in_vec;
    end
  end

  wire signed [63:0] scaled_i = (ext64(c1_pp[1]) <<< 16) + ext64(c1_pp[0]) + 64'sd524288;
  wire signed [63:0] scaled_q = (ext64(c1_pp[3]) <<< 16) + ext64(c1_pp[2]) + 64'sd524288;

  reg [63:0] c2_y;
  reg [TAG_W-1:0] c2_tag;
  reg [LAYERS*64-1:0] c2_vec;

  always @(posedge clk) begin
    if (en) begin
      c2_y   <= {sat32(scaled_q >>> 20), sat32(scaled_i >>> 20)};
      c2_vec <= c1_vec;
    end
  end

  // UPDATE THE OTHER ENTRIES
  // The last step of each direction updates nothing, so its L operands and entry K stay unused.
  // verilator lint_off UNUSEDSIGNAL
  wire [SV_SLOT_W-1:0] c2_slot = c2_tag[SV_T_SLOT_LO+:SV_SLOT_W];
  wire [SLOTS*LAYERS*64-1:0] l_all = in_l;

  reg [63:0] c3_y;
  reg [TAG_W-1:0] c3_tag;
  reg [LAYERS*64-1:0] c3_vec;
  reg [63:0] c4_y;
  reg [TAG_W-1:0] c4_tag;
  reg [LAYERS*64-1:0] c4_vec;
  // verilator lint_on UNUSEDSIGNAL
  reg [LAYERS*64-1:0] c5_vec;

  wire [LAYERS*64-1:0] c4_new;

  genvar gi;
  generate
    for (gi = 0; gi < LAYERS; gi = gi + 1) begin : g_entry
      if (updated(gi)) begin : g_update
        wire [63:0] l_use = l_all[(c2_slot*LAYERS+gi)*64+:64];
        reg signed [48:0] c3_pp[0:7];
        reg signed [43:0] c4_sub_i;
        reg signed [43:0] c4_sub_q;

        // Partials of l y (forward) or conj(l) x (back), y split in 16-bit halves
        always @(posedge clk) begin
          if (en) begin
            c3_pp[0] <= $signed(l_use[31:0]) * $signed({1'b0, c2_y[15:0]});
            c3_pp[1] <= $signed(l_use[31:0]) * $signed(c2_y[31:16]);
            c3_pp[2] <= $signed(l_use[63:32]) * $signed({1'b0, c2_y[47:32]});
            c3_pp[3] <= $signed(l_use[63:32]) * $signed(c2_y[63:48]);
            c3_pp[4] <= $signed(l_use[31:0]) * $signed({1'b0, c2_y[47:32]});
            c3_pp[5] <= $signed(l_use[31:0]) * $signed(c2_y[63:48]);
            c3_pp[6] <= $signed(l_use[63:32]) * $signed({1'b0, c2_y[15:0]});
            c3_pp[7] <= $signed(l_use[63:32]) * $signed(c2_y[31:16]);
          end
        end

        // lI yI, lQ yQ, lI yQ, lQ yI
        wire signed [63:0] p_ii = (ext64(c3_pp[1]) <<< 16) + ext64(c3_pp[0]);
        wire signed [63:0] p_qq = (ext64(c3_pp[3]) <<< 16) + ext64(c3_pp[2]);
        wire signed [63:0] p_iq = (ext64(c3_pp[5]) <<< 16) + ext64(c3_pp[4]);
        wire signed [63:0] p_qi = (ext64(c3_pp[7]) <<< 16) + ext64(c3_pp[6]);
        wire signed [63:0] sum_i = ((BACK != 0) ? (p_ii + p_qq) : (p_ii - p_qq)) + 64'sd2097152;
        wire signed [63:0] sum_q = ((BACK != 0) ? (p_iq - p_qi) : (p_iq + p_qi)) + 64'sd2097152;
        // verilator lint_off UNUSEDSIGNAL
        wire signed [63:0] round_i = sum_i >>> 22;
        wire signed [63:0] round_q = sum_q >>> 22;
        // verilator lint_on UNUSEDSIGNAL

        always @(posedge clk) begin
          if (en) begin
            c4_sub_i <= round_i[43:0];
            c4_sub_q <= round_q[43:0];
          end
        end

        wire signed [63:0] diff_i = $signed(
            {{32{c4_vec[64*gi+31]}}, c4_vec[64*gi+:32]}
        ) - {{20{c4_sub_i[43]}}, c4_sub_i};
        wire signed [63:0] diff_q = $signed(
            {{32{c4_vec[64*gi+63]}}, c4_vec[64*gi+32+:32]}
        ) - {{20{c4_sub_q[43]}}, c4_sub_q};
        assign c4_new[64*gi+:64] = {sat32(diff_q), sat32(diff_i)};
      end else if (gi == K) begin : g_pivot
        assign c4_new[64*gi+:64] = c4_y;
      end else begin : g_keep
        assign c4_new[64*gi+:64] = c4_vec[64*gi+:64];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (en) begin
      c3_y   <= c2_y;
      c3_vec <= c2_vec;
      c4_y   <= c3_y;
      c4_vec <= c3_vec;
      c5_vec <= c4_new;
    end
  end

  // TAGS
  reg [TAG_W-1:0] c5_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_tag <= {TAG_W{1'b0}};
      c2_tag <= {TAG_W{1'b0}};
      c3_tag <= {TAG_W{1'b0}};
      c4_tag <= {TAG_W{1'b0}};
      c5_tag <= {TAG_W{1'b0}};
    end else if (clear) begin
      c1_tag <= {TAG_W{1'b0}};
      c2_tag <= {TAG_W{1'b0}};
      c3_tag <= {TAG_W{1'b0}};
      c4_tag <= {TAG_W{1'b0}};
      c5_tag <= {TAG_W{1'b0}};
    end else if (en) begin
      c1_tag <= in_tag;
      c2_tag <= c1_tag;
      c3_tag <= c2_tag;
      c4_tag <= c3_tag;
      c5_tag <= c4_tag;
    end
  end

  assign out_tag = c5_tag;
  assign out_vec = c5_vec;

endmodule
