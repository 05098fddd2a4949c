// Cholesky factor of the loaded Gram matrix with the pivot guard and in-order output.
module cm_chol #(
    parameter integer LAYERS = 16
) (
    clk,
    rst_n,
    ctl_clear,
    sol_adv,
    gram_a_valid,
    gram_a_ready,
    gram_a_kind,
    gram_a_info,
    gram_a_dexp,
    gram_a_load,
    gram_a_data,
    chol_l_valid,
    chol_l_ready,
    chol_l_kind,
    chol_l_info,
    chol_l_dexp,
    chol_l_load,
    chol_l_drop,
    chol_l_data
);

  // Shared constants; not every one is used here.
  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  `include "cm_chol.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire sol_adv;
  input wire gram_a_valid;
  output wire gram_a_ready;
  input wire [1:0] gram_a_kind;
  input wire [CM_INFO_IRC_W-1:0] gram_a_info;
  input wire [LAYERS*CM_DEXP_W-1:0] gram_a_dexp;
  input wire [LAYERS*CM_A_W-1:0] gram_a_load;
  input wire [LAYERS*2*CM_A_W-1:0] gram_a_data;
  output wire chol_l_valid;
  input wire chol_l_ready;
  output wire [1:0] chol_l_kind;
  output wire [CM_INFO_IRC_W-1:0] chol_l_info;
  output wire [LAYERS*CM_DEXP_W-1:0] chol_l_dexp;
  output wire [LAYERS*CM_A_W-1:0] chol_l_load;
  output wire [LAYERS-1:0] chol_l_drop;
  output wire [LAYERS*2*CM_A_W-1:0] chol_l_data;

  localparam integer NL = LAYERS;
  localparam integer PTR_W = CH_ENT_W + 1;
  localparam integer ROW_W = $clog2(NL + 1);
  localparam integer TRACE_W = 40;
  localparam [1:0] PASS_FIRST = 2'd0;
  localparam [1:0] PASS_RAISED = 2'd1;
  localparam [1:0] PASS_PROVEN = 2'd2;
  localparam [31:0] ENTRY_COUNT32 = CH_ENTRIES;
  localparam [CH_ENT_W:0] ENTRY_COUNT = ENTRY_COUNT32[CH_ENT_W:0];
  localparam [31:0] LAST_PAIR32 = CH_PAIRS - 1;
  localparam [CH_PAIR_CNT_W-1:0] LAST_PAIR = LAST_PAIR32[CH_PAIR_CNT_W-1:0];
  localparam [31:0] LAST_INDEX32 = NL - 1;
  localparam [CH_IDX_W-1:0] LAST_INDEX = LAST_INDEX32[CH_IDX_W-1:0];
  localparam [31:0] NL32 = NL;
  localparam [ROW_W-1:0] NL_ROW = NL32[ROW_W-1:0];
  localparam ODD_ELEMS = (CH_ELEMS % 2) == 1;
  localparam integer LOAD_SLOTS = CH_ENTRIES << CH_IDX_W;  // loads by {entry, layer}

  // ENABLES
  wire adv = sol_adv;
  wire pipe_stall;
  wire pipe_en = adv && !pipe_stall;
  wire clear = ctl_clear;

  // ENTRY STORE
  reg [CM_INFO_IRC_W-1:0] ent_info[0:CH_ENTRIES-1];
  reg [NL*CM_DEXP_W-1:0] ent_dexp[0:CH_ENTRIES-1];
  reg [31:0] ent_load0[0:LOAD_SLOTS-1];
  reg [31:0] ent_load[0:LOAD_SLOTS-1];
  reg [TRACE_W-1:0] ent_trace[0:CH_ENTRIES-1];
  reg [1:0] ent_pass[0:CH_ENTRIES-1];
  reg [NL-1:0] ent_drop[0:CH_ENTRIES-1];
  reg [CH_ENTRIES-1:0] ent_erase;
  reg [CH_ENTRIES-1:0] ent_wide;

  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] issue_ptr;
  reg [PTR_W-1:0] retire_ptr;
  reg rx_busy;
  reg [ROW_W-1:0] rx_row;

  wire [PTR_W-1:0] used = wr_ptr - retire_ptr;
  wire entry_free = used < ENTRY_COUNT;
  wire [CH_ENT_W-1:0] rx_ent = wr_ptr[CH_ENT_W-1:0];

  // No transfer is taken while the unit is in reset or in its first cycle after it.
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign gram_a_ready = live_q && adv && (rx_busy || entry_free);

  wire rx_fire = gram_a_valid && gram_a_ready;
  wire rx_head = rx_fire && !rx_busy && (gram_a_kind == CM_KIND_HEAD);
  wire rx_row_fire = rx_fire && rx_busy;
  wire rx_last_row = rx_row_fire && (rx_row == NL_ROW - 1'b1);

  // RECEIVE
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= {PTR_W{1'b0}};
      rx_busy <= 1'b0;
      rx_row  <= {ROW_W{1'b0}};
    end else if (clear) begin
      wr_ptr  <= {PTR_W{1'b0}};
      rx_busy <= 1'b0;
      rx_row  <= {ROW_W{1'b0}};
    end else begin
      if (rx_head) begin
        rx_busy <= 1'b1;
        rx_row  <= {ROW_W{1'b0}};
      end else if (rx_row_fire) begin
        rx_row <= rx_row + 1'b1;
        if (rx_last_row) begin
          rx_busy <= 1'b0;
          wr_ptr  <= wr_ptr + 1'b1;
        end
      end
    end
  end

  wire signed [31:0] rx_diag = gram_a_data[{rx_row[CH_IDX_W-1:0], 6'd0}+:32];

  always @(posedge clk) begin
    if (rx_head) begin
      ent_info[rx_ent]  <= gram_a_info;
      ent_dexp[rx_ent]  <= gram_a_dexp;
      ent_erase[rx_ent] <= gram_a_info[CM_INFO_TAG_LO+CM_TAG_ERASE];
      ent_wide[rx_ent]  <= gram_a_info[CM_INFO_KV_LO+:4] != 4'd0;
      ent_trace[rx_ent] <= {TRACE_W{1'b0}};
      for (k = 0; k < NL; k = k + 1) begin
        ent_load0[{rx_ent, k[CH_IDX_W-1:0]}] <= gram_a_load[32*k+:32];
      end
    end
    if (rx_row_fire) begin
      ent_trace[rx_ent] <= ent_trace[rx_ent] + {{(TRACE_W - 32) {rx_diag[31]}}, rx_diag};
    end
  end

  // ISSUE
  reg iss_busy;
  reg [CH_PAIR_CNT_W-1:0] iss_cnt;
  reg [CH_ENT_W-1:0] iss_ent;
  reg [CH_IDX_W-1:0] iss_i;
  reg [CH_IDX_W-1:0] iss_j;
  reg cur_gen;
  reg [CH_P_W-1:0] iss_pair;

  wire [CH_ENT_W-1:0] start_ent = issue_ptr[CH_ENT_W-1:0];
  wire iss_start = pipe_en && !iss_busy && (issue_ptr != wr_ptr);
  wire rerun;

  function automatic [2*CH_IDX_W-1:0] next_element;
    input [CH_IDX_W-1:0] row;
    input [CH_IDX_W-1:0] col;
    begin
      if (row == LAST_INDEX) next_element = {col + 1'b1, col + 1'b1};
      else next_element = {col, row + 1'b1};
    end
  endfunction

  wire [2*CH_IDX_W-1:0] slot1_ij = next_element(iss_i, iss_j);
  wire [2*CH_IDX_W-1:0] next_ij = next_element(
      slot1_ij[CH_IDX_W-1:0], slot1_ij[2*CH_IDX_W-1:CH_IDX_W]
  );
  wire iss_last = (iss_cnt == LAST_PAIR);

  // The store is read one pair ahead of the pair being issued, so that a pair leaves the
  // issuer in the same cycle as it would from a preloaded shift register.
  wire rd_fire = pipe_en && !rerun && (iss_start || (iss_busy && !iss_last));
  wire [CH_ENT_W-1:0] rd_ent = iss_start ? start_ent : iss_ent;
  wire [2*CH_IDX_W-1:0] rd_ij0 = iss_start ? {2 * CH_IDX_W{1'b0}} : next_ij;
  wire [2*CH_IDX_W-1:0] rd_ij1 = next_element(rd_ij0[CH_IDX_W-1:0], rd_ij0[2*CH_IDX_W-1:CH_IDX_W]);
  wire [CH_PAIR_CNT_W-1:0] rd_cnt = iss_start ? {CH_PAIR_CNT_W{1'b0}} : iss_cnt + 1'b1;
  wire rd_ev1 = !((rd_cnt == LAST_PAIR) && ODD_ELEMS);
  wire [CH_ENT_W+CH_IDX_W-1:0] rd_slot0 = {rd_ent, rd_ij0[CH_IDX_W-1:0]};
  wire [CH_ENT_W+CH_IDX_W-1:0] rd_slot1 = {rd_ent, rd_ij1[CH_IDX_W-1:0]};
  wire signed [32:0] rd_delta0 = $signed(
      {1'b0, ent_load[rd_slot0]}
  ) - $signed(
      {1'b0, ent_load0[rd_slot0]}
  );
  wire signed [32:0] rd_delta1 = $signed(
      {1'b0, ent_load[rd_slot1]}
  ) - $signed(
      {1'b0, ent_load0[rd_slot1]}
  );
  wire [127:0] iss_data;

  cm_chol_entry #(
      .LAYERS(NL)
  ) u_entry (
      .clk      (clk),
      .wr_en    (rx_row_fire),
      .wr_ent   (rx_ent),
      .wr_row   (rx_row[CH_IDX_W-1:0]),
      .wr_data  (gram_a_data),
      .rd_en    (rd_fire),
      .rd_ent   (rd_ent),
      .rd_i0    (rd_ij0[CH_IDX_W-1:0]),
      .rd_j0    (rd_ij0[2*CH_IDX_W-1:CH_IDX_W]),
      .rd_i1    (rd_ij1[CH_IDX_W-1:0]),
      .rd_j1    (rd_ij1[2*CH_IDX_W-1:CH_IDX_W]),
      .rd_ev1   (rd_ev1),
      .rd_erase (ent_erase[rd_ent]),
      .rd_delta0(rd_delta0),
      .rd_delta1(rd_delta1),
      .out_data (iss_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_busy  <= 1'b0;
      iss_cnt   <= {CH_PAIR_CNT_W{1'b0}};
      iss_ent   <= {CH_ENT_W{1'b0}};
      iss_i     <= {CH_IDX_W{1'b0}};
      iss_j     <= {CH_IDX_W{1'b0}};
      issue_ptr <= {PTR_W{1'b0}};
      iss_pair  <= {CH_P_W{1'b0}};
    end else if (clear) begin
      iss_busy  <= 1'b0;
      iss_cnt   <= {CH_PAIR_CNT_W{1'b0}};
      iss_ent   <= {CH_ENT_W{1'b0}};
      iss_i     <= {CH_IDX_W{1'b0}};
      iss_j     <= {CH_IDX_W{1'b0}};
      issue_ptr <= {PTR_W{1'b0}};
      iss_pair  <= {CH_P_W{1'b0}};
    end else if (pipe_en) begin
      iss_pair[CH_P_VALID] <= 1'b0;
      if (rerun) begin
        iss_busy  <= 1'b0;
        issue_ptr <= retire_ptr;
      end else if (iss_start) begin
        iss_busy  <= 1'b1;
        iss_cnt   <= {CH_PAIR_CNT_W{1'b0}};
        iss_ent   <= start_ent;
        iss_i     <= {CH_IDX_W{1'b0}};
        iss_j     <= {CH_IDX_W{1'b0}};
        issue_ptr <= issue_ptr + 1'b1;
      end else if (iss_busy) begin
        iss_pair[CH_P_VALID] <= 1'b1;
        iss_pair[CH_P_GEN] <= cur_gen;
        iss_pair[CH_P_ENT_LO+:CH_ENT_W] <= iss_ent;
        iss_pair[CH_P_FIRST] <= (iss_cnt == {CH_PAIR_CNT_W{1'b0}});
        iss_pair[CH_P_LAST] <= iss_last;
        iss_pair[CH_P_EV0] <= 1'b1;
        iss_pair[CH_P_EV1] <= !(iss_last && ODD_ELEMS);
        iss_pair[CH_P_WIDE] <= ent_wide[iss_ent];
        iss_pair[CH_P_I0_LO+:CH_IDX_W] <= iss_i;
        iss_pair[CH_P_J0_LO+:CH_IDX_W] <= iss_j;
        iss_pair[CH_P_I1_LO+:CH_IDX_W] <= slot1_ij[CH_IDX_W-1:0];
        iss_pair[CH_P_J1_LO+:CH_IDX_W] <= slot1_ij[2*CH_IDX_W-1:CH_IDX_W];
        iss_pair[CH_P_DATA_LO+:128] <= iss_data;
        iss_cnt <= iss_cnt + 1'b1;
        iss_i <= next_ij[CH_IDX_W-1:0];
        iss_j <= next_ij[2*CH_IDX_W-1:CH_IDX_W];
        if (iss_last) begin
          iss_busy <= 1'b0;
        end
      end
    end
  end

  // PIVOT STAGES
  wire [CH_P_W-1:0] stage_pair[0:NL-1];

  assign stage_pair[0] = iss_pair;

  genvar gk;
  generate
    for (gk = 0; gk < NL - 1; gk = gk + 1) begin : g_stage
      cm_chol_stage #(
          .LAYERS(NL),
          .K     (gk),
          .PAIR_W(CH_P_W)
      ) u_stage (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (clear),
          .en      (pipe_en),
          .in_pair (stage_pair[gk]),
          .out_pair(stage_pair[gk+1])
      );
    end
  endgenerate

  // COLUMN SCALING
  wire [CH_P_W-1:0] wr_pair;
  wire [31:0] wr_pivot0;
  wire [31:0] wr_pivot1;

  cm_chol_collect #(
      .LAYERS(NL),
      .PAIR_W(CH_P_W)
  ) u_collect (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .en        (pipe_en),
      .in_pair   (stage_pair[NL-1]),
      .out_pair  (wr_pair),
      .out_pivot0(wr_pivot0),
      .out_pivot1(wr_pivot1)
  );

  // GUARD
  wire wr_valid = wr_pair[CH_P_VALID] && (wr_pair[CH_P_GEN] == cur_gen);
  wire [CH_ENT_W-1:0] wr_ent = wr_pair[CH_P_ENT_LO+:CH_ENT_W];
  wire [CH_IDX_W-1:0] wr_i0 = wr_pair[CH_P_I0_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] wr_j0 = wr_pair[CH_P_J0_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] wr_i1 = wr_pair[CH_P_I1_LO+:CH_IDX_W];
  wire [CH_IDX_W-1:0] wr_j1 = wr_pair[CH_P_J1_LO+:CH_IDX_W];
  wire [CH_ENT_W+CH_IDX_W-1:0] wr_slot0 = {wr_ent, wr_i0};
  wire [CH_ENT_W+CH_IDX_W-1:0] wr_slot1 = {wr_ent, wr_i1};
  wire wr_ev0 = wr_valid && wr_pair[CH_P_EV0];
  wire wr_ev1 = wr_valid && wr_pair[CH_P_EV1];
  wire wr_last = wr_valid && wr_pair[CH_P_LAST];

  function automatic pivot_fails;
    input [31:0] pivot;
    input [31:0] load;
    reg [31:0] floor_value;
    begin
      floor_value = load >> 1;
      if (floor_value < CH_PIVOT_MIN) floor_value = CH_PIVOT_MIN;
      pivot_fails = pivot[31] || (pivot < floor_value);
    end
  endfunction

  reg [NL-1:0] fail_q;
  reg [NL-1:0] fail_now;

  always @(*) begin
    fail_now = wr_pair[CH_P_FIRST] ? {NL{1'b0}} : fail_q;
    if (wr_ev0 && (wr_i0 == wr_j0) && pivot_fails(wr_pivot0, ent_load[wr_slot0])) begin
      fail_now[wr_i0] = 1'b1;
    end
    if (wr_ev1 && (wr_i1 == wr_j1) && pivot_fails(wr_pivot1, ent_load[wr_slot1])) begin
      fail_now[wr_i1] = 1'b1;
    end
  end

  wire [1:0] wr_pass = ent_pass[wr_ent];
  wire wr_erase = ent_erase[wr_ent];
  wire accept = wr_last && (wr_erase || (fail_now == {NL{1'b0}}) || (wr_pass == PASS_PROVEN));
  assign rerun = pipe_en && wr_last && !accept;

  // Raised loadings from the trace of the received diagonal
  wire [TRACE_W-1:0] wr_trace = ent_trace[wr_ent][TRACE_W-1] ? {TRACE_W{1'b0}} : ent_trace[wr_ent];
  reg [5:0] trace_bits;
  integer b;

  always @(*) begin
    trace_bits = 6'd0;
    for (b = 0; b < TRACE_W; b = b + 1) begin
      if (wr_trace[b]) trace_bits = b[5:0] + 6'd1;
    end
  end

  wire [31:0] lam3 = ((trace_bits > 6'd13) ? (32'd1 << (trace_bits - 6'd13)) : 32'd1) + 32'd4096;
  wire [31:0] lam2 = lam3 >> 4;

  function automatic [31:0] add_sat;
    input [31:0] a;
    input [31:0] c;
    reg [32:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, c};
      add_sat = sum[32] ? 32'hffffffff : sum[31:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q     <= {NL{1'b0}};
      cur_gen    <= 1'b0;
      retire_ptr <= {PTR_W{1'b0}};
    end else if (clear) begin
      fail_q     <= {NL{1'b0}};
      cur_gen    <= 1'b0;
      retire_ptr <= {PTR_W{1'b0}};
    end else if (pipe_en) begin
      if (wr_valid) begin
        fail_q <= fail_now;
      end
      if (rerun) begin
        cur_gen <= !cur_gen;
      end else if (wr_last) begin
        retire_ptr <= retire_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rx_head) begin
      ent_pass[rx_ent] <= PASS_FIRST;
      ent_drop[rx_ent] <= {NL{1'b0}};
      for (k = 0; k < NL; k = k + 1) begin
        ent_load[{rx_ent, k[CH_IDX_W-1:0]}] <= gram_a_load[32*k+:32];
      end
    end
    if (rerun) begin
      if (wr_pass == PASS_FIRST) begin
        ent_pass[wr_ent] <= PASS_RAISED;
        for (k = 0; k < NL; k = k + 1) begin
          if (fail_now[k])
            ent_load[{
              wr_ent, k[CH_IDX_W-1:0]
            }] <= add_sat(
                ent_load[{wr_ent, k[CH_IDX_W-1:0]}], lam2
            );
        end
      end else begin
        ent_pass[wr_ent] <= PASS_PROVEN;
        ent_drop[wr_ent] <= fail_now;
        for (k = 0; k < NL; k = k + 1) begin
          if (ent_load[{wr_ent, k[CH_IDX_W-1:0]}] < lam3)
            ent_load[{wr_ent, k[CH_IDX_W-1:0]}] <= lam3;
        end
      end
    end
  end

  // EMISSION
  reg emit_busy;
  reg [ROW_W-1:0] emit_idx;
  reg [CM_INFO_IRC_W-1:0] out_info;
  reg [NL*CM_DEXP_W-1:0] out_dexp;
  reg [NL*32-1:0] out_load;
  reg [NL-1:0] out_drop;
  reg out_erase;

  wire out_fire = adv && emit_busy && chol_l_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_busy <= 1'b0;
      emit_idx  <= {ROW_W{1'b0}};
    end else if (clear) begin
      emit_busy <= 1'b0;
      emit_idx  <= {ROW_W{1'b0}};
    end else begin
      if (pipe_en && wr_last && accept) begin
        emit_busy <= 1'b1;
        emit_idx  <= {ROW_W{1'b0}};
      end else if (out_fire) begin
        if (emit_idx == NL_ROW) emit_busy <= 1'b0;
        emit_idx <= emit_idx + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_en && wr_last && accept) begin
      out_info <= ent_info[wr_ent];
      out_dexp <= ent_dexp[wr_ent];
      out_erase <= wr_erase;
      out_drop  <= (!wr_erase && (wr_pass == PASS_PROVEN)) ? (ent_drop[wr_ent] | fail_now) :
          ent_drop[wr_ent];
      for (k = 0; k < NL; k = k + 1) begin
        out_load[32*k+:32] <= ent_load[{wr_ent, k[CH_IDX_W-1:0]}];
      end
    end
  end

  // A row of the factor must be sent before the next pass overwrites it.
  wire [ROW_W-1:0] wr_row0 = {{(ROW_W - CH_IDX_W) {1'b0}}, wr_i0};
  wire [ROW_W-1:0] wr_row1 = {{(ROW_W - CH_IDX_W) {1'b0}}, wr_i1};
  assign pipe_stall = emit_busy && ((wr_ev0 && (wr_row0 + 1'b1 >= emit_idx)) ||
                                    (wr_ev1 && (wr_row1 + 1'b1 >= emit_idx)) || wr_last);

  // FACTOR BUFFER
  // The row shown on the output is read when the item before it is taken, so the
  // buffer's read register holds it for as long as the output waits.
  wire [NL*64-1:0] row_data;

  cm_chol_factor #(
      .LAYERS(NL)
  ) u_factor (
      .clk     (clk),
      .wr_en0  (pipe_en && wr_ev0),
      .wr_i0   (wr_i0),
      .wr_j0   (wr_j0),
      .wr_data0(wr_pair[CH_P_DATA_LO+:64]),
      .wr_en1  (pipe_en && wr_ev1),
      .wr_i1   (wr_i1),
      .wr_j1   (wr_j1),
      .wr_data1(wr_pair[CH_P_DATA_LO+64+:64]),
      .rd_en   (out_fire && (emit_idx != NL_ROW)),
      .rd_row  (emit_idx[CH_IDX_W-1:0]),
      .out_row (row_data)
  );

  assign chol_l_valid = emit_busy;
  assign chol_l_kind  = (emit_idx == {ROW_W{1'b0}}) ? CM_KIND_HEAD : CM_KIND_DATA;
  assign chol_l_info  = out_info;
  assign chol_l_dexp  = out_dexp;
  assign chol_l_load  = out_load;
  assign chol_l_drop  = out_drop;

  // Zero select of the output row, (emit_idx == 0) || out_erase, held in a register with a
  // copy for each layer's entries, so that the gating after the buffer's read register
  // needs no buffer tree.
  (* dont_touch = "true" *)
  reg [NL-1:0] out_zero_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_zero_q <= {NL{1'b1}};
    end else if (clear) begin
      out_zero_q <= {NL{1'b1}};
    end else if (pipe_en && wr_last && accept) begin
      out_zero_q <= {NL{1'b1}};
    end else if (out_fire) begin
      out_zero_q <= {NL{out_erase}};
    end
  end

  genvar layer;
  generate
    for (layer = 0; layer < NL; layer = layer + 1) begin : g_out_zero
      assign chol_l_data[layer*64+:64] = out_zero_q[layer] ? 64'd0 : row_data[layer*64+:64];
    end
  endgenerate

endmodule
