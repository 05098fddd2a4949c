// Column source of cm_solve: the unit columns, the idle gap and the H~ antenna columns of each factor.
module cm_solve_source #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    adv,
    port_adv,
    fill_ptr,
    slot_info,
    slot_erase,
    slot_shift,
    sol_hrd_en,
    sol_hrd_set,
    sol_hrd_ant,
    cond_hrd2_data,
    sol_hset_free,
    sol_hset_free_idx,
    col_tag,
    col_next_slot,
    col_vec
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  `include "cm_solve.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer S = SV_SLOTS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam [31:0] NL32 = NL;
  localparam [31:0] GAP32 = SV_GAP;
  localparam [31:0] NA32 = NA;
  localparam [SV_COL_W-1:0] FIRST_ANT = NL32[SV_COL_W-1:0] + GAP32[SV_COL_W-1:0];
  localparam [SV_COL_W-1:0] LAST_COL = FIRST_ANT + NA32[SV_COL_W-1:0] - 1'b1;
  localparam [SV_COL_W-1:0] LAST_UNIT = NL32[SV_COL_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire adv;
  input wire port_adv;  // equal to adv, for the ports
  input wire [SV_PTR_W-1:0] fill_ptr;
  // Only the H~ entry index of each record is read here.
  // verilator lint_off UNUSEDSIGNAL
  input wire [S*CM_INFO_IRC_W-1:0] slot_info;
  // verilator lint_on UNUSEDSIGNAL
  input wire [S-1:0] slot_erase;
  input wire [S*NL*SV_SHIFT_W-1:0] slot_shift;
  output wire sol_hrd_en;
  output wire [2:0] sol_hrd_set;
  output wire [ANT_W-1:0] sol_hrd_ant;
  input wire [NL*32-1:0] cond_hrd2_data;
  output wire sol_hset_free;
  output wire [2:0] sol_hset_free_idx;
  output reg [SV_T_W-1:0] col_tag;
  output wire [SV_SLOT_W-1:0] col_next_slot;  // slot of the column that col_tag takes next
  output reg [NL*SV_L_W-1:0] col_vec;

  // Records as arrays, so that every slot select is a plain multiplexer
  wire [2:0] record_hidx[0:S-1];
  wire [NL*SV_SHIFT_W-1:0] record_shift[0:S-1];

  genvar gs;
  generate
    for (gs = 0; gs < S; gs = gs + 1) begin : g_record
      assign record_hidx[gs]  = slot_info[gs*CM_INFO_IRC_W+CM_INFO_IDX_LO+:3];
      assign record_shift[gs] = slot_shift[gs*NL*SV_SHIFT_W+:NL*SV_SHIFT_W];
    end
  endgenerate

  // COLUMN WALK
  reg src_busy;
  reg [SV_SLOT_W-1:0] src_slot;
  reg [SV_COL_W-1:0] src_col;
  reg [SV_PTR_W-1:0] start_ptr;
  reg [SV_T_W-1:0] d1_tag;

  wire src_erase = slot_erase[src_slot];
  wire src_start = !src_busy && (start_ptr != fill_ptr);
  wire src_is_ant = (src_col >= FIRST_ANT) && !src_erase;
  wire src_is_gap = (src_col > LAST_UNIT) && (src_col < FIRST_ANT) && !src_erase;
  wire src_last = src_erase || (src_col == LAST_COL);
  wire [SV_COL_W-1:0] src_ant = src_col - FIRST_ANT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_busy  <= 1'b0;
      src_slot  <= {SV_SLOT_W{1'b0}};
      src_col   <= {SV_COL_W{1'b0}};
      start_ptr <= {SV_PTR_W{1'b0}};
      d1_tag    <= {SV_T_W{1'b0}};
    end else if (clear) begin
      src_busy  <= 1'b0;
      src_slot  <= {SV_SLOT_W{1'b0}};
      src_col   <= {SV_COL_W{1'b0}};
      start_ptr <= {SV_PTR_W{1'b0}};
      d1_tag    <= {SV_T_W{1'b0}};
    end else if (adv) begin
      d1_tag <= {SV_T_W{1'b0}};
      if (src_start) begin
        src_busy  <= 1'b1;
        src_slot  <= start_ptr[SV_SLOT_W-1:0];
        src_col   <= {SV_COL_W{1'b0}};
        start_ptr <= start_ptr + 1'b1;
      end else if (src_busy) begin
        d1_tag[SV_T_VALID] <= !src_is_gap;
        d1_tag[SV_T_LAST] <= src_last;
        d1_tag[SV_T_ERASE] <= src_erase;
        d1_tag[SV_T_UNIT] <= (src_col <= LAST_UNIT) && !src_erase;
        d1_tag[SV_T_SLOT_LO+:SV_SLOT_W] <= src_slot;
        d1_tag[SV_T_COL_LO+:SV_COL_W] <= src_is_ant ? src_ant : src_col;
        src_col <= src_col + 1'b1;
        if (src_last) src_busy <= 1'b0;
      end
    end
  end

  // H~ rows: the address of a cycle belongs to the column that d1 holds in the next cycle.
  wire d1_valid = d1_tag[SV_T_VALID];
  wire [SV_SLOT_W-1:0] d1_slot = d1_tag[SV_T_SLOT_LO+:SV_SLOT_W];
  wire d1_is_ant = d1_valid && !d1_tag[SV_T_UNIT] && !d1_tag[SV_T_ERASE];
  wire [SV_COL_W-1:0] d1_col = d1_tag[SV_T_COL_LO+:SV_COL_W];
  wire [2:0] src_hidx = record_hidx[src_slot];
  wire [2:0] d1_hidx = record_hidx[d1_slot];

  assign sol_hrd_en = port_adv ? (src_busy && src_is_ant) : d1_is_ant;
  assign sol_hrd_set = port_adv ? src_hidx : d1_hidx;
  assign sol_hrd_ant = port_adv ? src_ant[ANT_W-1:0] : d1_col[ANT_W-1:0];
  assign sol_hset_free = port_adv && d1_valid && d1_tag[SV_T_LAST];
  assign sol_hset_free_idx = d1_hidx;
  assign col_next_slot = d1_slot;

  // Unit column j holds 2^-c_j in F20; antenna column a holds conj(m_a) in F20
  wire [NL*SV_SHIFT_W-1:0] d1_shift = record_shift[d1_slot];
  reg [NL*SV_L_W-1:0] d1_vec;
  integer k;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      if (d1_tag[SV_T_ERASE]) begin
        d1_vec[64*k+:64] = 64'd0;
      end else if (d1_tag[SV_T_UNIT]) begin
        d1_vec[64*k+:64] = (d1_col == k[SV_COL_W-1:0]) ? {32'd0, 32'd1 << (5'd20 - {1'b0, d1_shift[4*k+:4]})} :
            64'd0;
      end else begin
        d1_vec[64*k+:64] = {
          -({{11{cond_hrd2_data[32*k+31]}}, cond_hrd2_data[32*k+16+:16], 5'd0}),
          {{11{cond_hrd2_data[32*k+15]}}, cond_hrd2_data[32*k+:16], 5'd0}
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_tag <= {SV_T_W{1'b0}};
    end else if (clear) begin
      col_tag <= {SV_T_W{1'b0}};
    end else if (adv) begin
      col_tag <= d1_tag;
    end
  end

  always @(posedge clk) begin
    if (adv) col_vec <= d1_vec;
  end

endmodule
