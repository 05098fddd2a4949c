// One step of forward (L) or back (L^H) substitution on a column vector, one column per cycle.
module cm_solve_stage #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer K = 0,
    parameter integer BACK = 0,
    parameter integer SLOTS = 4,
    parameter integer SLOT_W = 2,
    parameter integer TAG_W = 14
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire en,
    input wire [TAG_W-1:0] in_tag,
    input wire [SLOT_W-1:0] in_next_slot,  // slot of the column arriving next cycle
    input wire [LAYERS*64-1:0] in_vec,
    input wire [SLOTS*32-1:0] in_r,  // 1/l_KK of every slot
    input wire [SLOTS*LAYERS*64-1:0] in_l,  // column K (forward) or row K (back) of every slot
    output wire [TAG_W-1:0] out_tag,
    output wire [SLOT_W-1:0] out_next_slot,
    output wire [LAYERS*64-1:0] out_vec
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_solve.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [31:0] MAX32 = 32'h7fffffff;
  localparam [31:0] MIN32 = 32'h80000000;
  localparam integer DIFF_W = 44;  // entry minus the rounded 43-bit product

  // The difference fits 44 bits, so bits 43 to 31 decide the saturation.
  function automatic [31:0] sat32;
    input [DIFF_W-1:0] value;
    begin
      if (value[DIFF_W-1:31] == {(DIFF_W - 31) {value[DIFF_W-1]}}) sat32 = value[31:0];
      else if (value[DIFF_W-1]) sat32 = MIN32;
      else sat32 = MAX32;
    end
  endfunction

  // Entries updated by this step: below K going forward, above K going back
  function automatic updated;
    input integer index;
    begin
      updated = (BACK != 0) ? (index < K) : (index > K);
    end
  endfunction

  // SCALE THE PIVOT ENTRY, y = sat32(rhu(v_K r_K, 20))
  // Operands are picked one cycle ahead, so the slot select never feeds a multiplier directly.
  reg [31:0] r_use;

  always @(posedge clk) begin
    if (en) r_use <= in_r[32*in_next_slot+:32];
  end

  wire [63:0] v_k = in_vec[64*K+:64];
  wire [31:0] c2_scaled_i;
  wire [31:0] c2_scaled_q;

  cm_chol_mul #(
      .A_W     (32),
      .B_W     (32),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .P_W     (32),
      .RND     (19),
      .SHIFT   (20),
      .SAT     (1)
  ) u_scale_i (
      .clk(clk),
      .en (en),
      .a  (v_k[31:0]),
      .b  (r_use),
      .p  (c2_scaled_i)
  );

  cm_chol_mul #(
      .A_W     (32),
      .B_W     (32),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .P_W     (32),
      .RND     (19),
      .SHIFT   (20),
      .SAT     (1)
  ) u_scale_q (
      .clk(clk),
      .en (en),
      .a  (v_k[63:32]),
      .b  (r_use),
      .p  (c2_scaled_q)
  );

  wire [63:0] c2_y = {c2_scaled_q, c2_scaled_i};

  reg [TAG_W-1:0] c1_tag;
  reg [LAYERS*64-1:0] c1_vec;
  reg [TAG_W-1:0] c2_tag;
  reg [LAYERS*64-1:0] c2_vec;
  reg [63:0] c3_y;
  reg [TAG_W-1:0] c3_tag;
  reg [LAYERS*64-1:0] c3_vec;
  reg [63:0] c4_y;
  reg [TAG_W-1:0] c4_tag;
  // The last step of each direction updates nothing, so its L operands and entry K stay unused.
  // verilator lint_off UNUSEDSIGNAL
  reg [LAYERS*64-1:0] c4_vec;
  wire [SV_SLOT_W-1:0] c1_slot = c1_tag[SV_T_SLOT_LO+:SV_SLOT_W];
  wire [SLOTS*LAYERS*64-1:0] l_all = in_l;
  // verilator lint_on UNUSEDSIGNAL
  reg [TAG_W-1:0] c5_tag;
  wire [LAYERS*64-1:0] c6_new;

  // UPDATE THE OTHER ENTRIES
  // The entry joins the sum of the products, and the saturation takes the next cycle.
  // The scaled pivot drives every multiplier of the stage, so the products take a in 8-bit
  // chunks, which keeps the multipliers behind that fan-out short, and the sum is split
  // over two cycles. Entries that are not updated wait beside them.
  genvar gi;
  generate
    for (gi = 0; gi < LAYERS; gi = gi + 1) begin : g_entry
      if (updated(gi)) begin : g_update
        reg [63:0] l_use;

        always @(posedge clk) begin
          if (en) l_use <= l_all[(c1_slot*LAYERS+gi)*64+:64];
        end

        // v - rhu(P, 22) = floor((v 2^22 + 2^21 - 1 - P) / 2^22) for the exact product P
        wire [64:0] acc_i = {{11{c2_vec[64*gi+31]}}, c2_vec[64*gi+:32], 22'h1fffff};
        wire [64:0] acc_q = {{11{c2_vec[64*gi+63]}}, c2_vec[64*gi+32+:32], 22'h1fffff};
        // Bits below 22 are the rounding, and the 43 above it the difference.
        // verilator lint_off UNUSEDSIGNAL
        wire [64:0] c5_d_i;
        wire [64:0] c5_d_q;
        // verilator lint_on UNUSEDSIGNAL

        // l y going forward, conj(l) x going back
        cm_chol_dot #(
            .W    (32),
            .SUB  ((BACK != 0) ? 0 : 1),
            .P_W  (65),
            .SPLIT(1),
            .A_CW (8),
            .ACC  (1)
        ) u_p_i (
            .clk(clk),
            .en (en),
            .a0 (l_use[31:0]),
            .b0 (c2_y[31:0]),
            .a1 (l_use[63:32]),
            .b1 (c2_y[63:32]),
            .acc(acc_i),
            .p  (c5_d_i)
        );

        cm_chol_dot #(
            .W    (32),
            .SUB  ((BACK != 0) ? 1 : 0),
            .P_W  (65),
            .SPLIT(1),
            .A_CW (8),
            .ACC  (1)
        ) u_p_q (
            .clk(clk),
            .en (en),
            .a0 (l_use[31:0]),
            .b0 (c2_y[63:32]),
            .a1 (l_use[63:32]),
            .b1 (c2_y[31:0]),
            .acc(acc_q),
            .p  (c5_d_q)
        );

        wire [DIFF_W-1:0] c5_diff_i = {c5_d_i[64], c5_d_i[64:22]};
        wire [DIFF_W-1:0] c5_diff_q = {c5_d_q[64], c5_d_q[64:22]};

        assign c6_new[64*gi+:64] = {sat32(c5_diff_q), sat32(c5_diff_i)};
      end else begin : g_pass
        reg [63:0] c5_entry;

        always @(posedge clk) begin
          if (en) c5_entry <= (gi == K) ? c4_y : c4_vec[64*gi+:64];
        end

        assign c6_new[64*gi+:64] = c5_entry;
      end
    end
  endgenerate

  reg [LAYERS*64-1:0] c6_vec;

  always @(posedge clk) begin
    if (en) begin
      c1_vec <= in_vec;
      c2_vec <= c1_vec;
      c3_y   <= c2_y;
      c3_vec <= c2_vec;
      c4_y   <= c3_y;
      c4_vec <= c3_vec;
      c6_vec <= c6_new;
    end
  end

  // TAGS
  reg [TAG_W-1:0] c6_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_tag <= {TAG_W{1'b0}};
      c2_tag <= {TAG_W{1'b0}};
      c3_tag <= {TAG_W{1'b0}};
      c4_tag <= {TAG_W{1'b0}};
      c5_tag <= {TAG_W{1'b0}};
      c6_tag <= {TAG_W{1'b0}};
    end else if (clear) begin
      c1_tag <= {TAG_W{1'b0}};
      c2_tag <= {TAG_W{1'b0}};
      c3_tag <= {TAG_W{1'b0}};
      c4_tag <= {TAG_W{1'b0}};
      c5_tag <= {TAG_W{1'b0}};
      c6_tag <= {TAG_W{1'b0}};
    end else if (en) begin
      c1_tag <= in_tag;
      c2_tag <= c1_tag;
      c3_tag <= c2_tag;
      c4_tag <= c3_tag;
      c5_tag <= c4_tag;
      c6_tag <= c5_tag;
    end
  end

  assign out_tag = c6_tag;
  assign out_next_slot = c5_tag[SV_T_SLOT_LO+:SV_SLOT_W];
  assign out_vec = c6_vec;

endmodule
