// Deprecoder readout: store rows and bank order of every output item of a chunk.
module cm_tpd_rdout (
    clk,
    rst_n,
    ctl_clear,
    head_go,
    data_go,
    head_chk,
    head_f,
    head_e,
    head_lane,
    codes,
    used,
    flip,
    wrap,
    last_u,
    row_lo,
    row_hi,
    nprb_three,
    chunk_end,
    ro_valid,
    ro_head,
    ro_half,
    ro_lane,
    ro_swap,
    ro_rot,
    ro_f,
    ro_e,
    ro_chk,
    ro_rows
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RW = CM_TPD_ROW_W;
  localparam integer UW = CM_TPD_U_IDX_W;
  localparam integer NB = CM_TPD_BANKS;
  localparam integer NP = CM_TPD_PASSES;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire head_go;
  input wire data_go;
  input wire [CM_CHK_W-1:0] head_chk;
  input wire [16:0] head_f;
  input wire [3:0] head_e;
  input wire [CM_TPD_J_W-1:0] head_lane;
  input wire [2*NP-1:0] codes;
  input wire [NP-1:0] used;
  input wire flip;
  input wire wrap;
  input wire [UW-1:0] last_u;
  input wire [RW-1:0] row_lo;
  input wire [RW-1:0] row_hi;
  input wire [10:0] nprb_three;
  output wire chunk_end;
  output reg ro_valid;
  output reg ro_head;
  output reg ro_half;
  output reg [CM_TPD_J_W-1:0] ro_lane;
  output reg ro_swap;
  output reg [3:0] ro_rot;
  output reg [16:0] ro_f;
  output reg [3:0] ro_e;
  output reg [CM_CHK_W-1:0] ro_chk;
  output reg [NB*RW-1:0] ro_rows;

  function automatic [2:0] radix_of;
    input [1:0] radix_code;
    begin
      radix_of = {1'b0, radix_code} + 3'd2;
    end
  endfunction

  // READOUT ORDER
  // Each output item is the group t / 8 = g: u = 2 g and 2 g + 1, four t each. Their B differ,
  // so bank half B(2 g) holds u = 2 g, rotated by L(2 g), and the other half u = 2 g + 1.
  reg [9:0] grp_q;
  reg [2:0] dig0_q[1:NP-1];
  reg [2:0] dig1_q[1:NP-1];
  reg [2:0] next0[1:NP-1];
  reg [2:0] next1[1:NP-1];
  reg [1:0] low0;
  reg [1:0] low1;
  reg high0;
  reg carry0;
  reg carry1;
  integer ci;
  integer bi;

  // add two to u: digit 1 is the lowest digit of u
  always @* begin
    carry0 = 1'b0;
    carry1 = 1'b0;
    for (ci = 1; ci < NP; ci = ci + 1) begin
      if (ci == 1) begin
        next0[ci] = dig0_q[ci] + 3'd2;
        next1[ci] = dig1_q[ci] + 3'd2;
      end else begin
        next0[ci] = dig0_q[ci] + {2'b00, carry0};
        next1[ci] = dig1_q[ci] + {2'b00, carry1};
      end
      carry0 = used[ci] && (next0[ci] >= radix_of(codes[2*ci+:2]));
      carry1 = used[ci] && (next1[ci] >= radix_of(codes[2*ci+:2]));
      if (carry0) begin
        next0[ci] = next0[ci] - radix_of(codes[2*ci+:2]);
      end
      if (carry1) begin
        next1[ci] = next1[ci] - radix_of(codes[2*ci+:2]);
      end
    end
    low0  = 2'd0;
    low1  = 2'd0;
    high0 = flip;
    for (ci = 1; ci < NP; ci = ci + 1) begin
      low0  = low0 + dig0_q[ci][2:1];
      low1  = low1 + dig1_q[ci][2:1];
      high0 = high0 ^ dig0_q[ci][0];
    end
  end

  wire [UW-1:0] grp_u0 = {grp_q[UW-2:0], 1'b0};
  wire [UW-1:0] grp_u1 = {grp_q[UW-2:0], 1'b1};
  wire [RW-1:0] grp_row = row_hi + grp_q[RW-1:0];
  wire [RW-1:0] row0 = (wrap && (grp_u0 == last_u)) ? row_lo : grp_row;
  wire [RW-1:0] row1 = (wrap && (grp_u1 == last_u)) ? row_lo : grp_row;
  wire [  10:0] grp_next2 = {grp_q, 1'b0} + 11'd2;

  assign chunk_end = (grp_next2 >= nprb_three);

  // ITEM REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_valid <= 1'b0;
      ro_head  <= 1'b0;
      ro_half  <= 1'b0;
      ro_lane  <= {CM_TPD_J_W{1'b0}};
      ro_swap  <= 1'b0;
      ro_rot   <= 4'd0;
      ro_f     <= 17'd0;
      ro_e     <= 4'd0;
      ro_chk   <= {CM_CHK_W{1'b0}};
      ro_rows  <= {(NB * RW) {1'b0}};
      grp_q    <= 10'd0;
      for (ci = 1; ci < NP; ci = ci + 1) begin
        dig0_q[ci] <= 3'd0;
        dig1_q[ci] <= 3'd0;
      end
    end else if (ctl_clear) begin
      ro_valid <= 1'b0;
    end else begin
      ro_valid <= head_go || data_go;
      ro_head  <= head_go;
      if (head_go) begin
        ro_chk  <= head_chk;
        ro_f    <= head_f;
        ro_e    <= head_e;
        ro_lane <= head_lane;
        grp_q   <= 10'd0;
        for (ci = 1; ci < NP; ci = ci + 1) begin
          dig0_q[ci] <= 3'd0;
          dig1_q[ci] <= (ci == 1) ? 3'd1 : 3'd0;
        end
      end else if (data_go) begin
        ro_half <= (grp_u1 == nprb_three[UW-1:0]);
        ro_swap <= high0;
        ro_rot  <= {low1, low0};
        for (bi = 0; bi < NB; bi = bi + 1) begin
          ro_rows[bi*RW+:RW] <= ((bi >= NB / 2) == high0) ? row0 : row1;
        end
        grp_q <= grp_q + 10'd1;
        for (ci = 1; ci < NP; ci = ci + 1) begin
          dig0_q[ci] <= next0[ci];
          dig1_q[ci] <= next1[ci];
        end
      end
    end
  end

endmodule
