// PRB scheduler that walks the live slot's covered PRBs in ascending order.
module cm_ctl_sched #(
    parameter integer LAYERS = 16,
    parameter integer ALLOCS = 24
) (
    clk,
    rst_n,
    clear,
    quiesce,
    tab,
    ready_valid,
    ready_bank,
    abort,
    go_live,
    live_bank,
    wseq_we,
    wseq_value,
    ctl_slot_valid,
    ctl_slot_ready,
    ctl_slot_bank,
    ctl_slot_empty,
    slot_sent,
    ctl_cmd_valid,
    ctl_cmd_ready,
    ctl_cmd_hdr,
    cmd_issued,
    sched_done
);

  // Most names of the shared constant files are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NA = ALLOCS;
  localparam integer GROUPS = (NA + 3) / 4;
  localparam [9:0] NONE = 10'h3FF;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire [2*CM_BANK_W-1:0] tab;

  // BANK HANDOFF
  input wire ready_valid;
  input wire ready_bank;
  input wire [1:0] abort;
  output wire go_live;
  output wire live_bank;
  output wire wseq_we;
  output wire [15:0] wseq_value;

  // SLOT START
  output wire ctl_slot_valid;
  input wire ctl_slot_ready;
  output wire ctl_slot_bank;
  output wire ctl_slot_empty;
  output wire slot_sent;

  // PRB COMMANDS
  output wire ctl_cmd_valid;
  input wire ctl_cmd_ready;
  output wire [CM_HDR_W-1:0] ctl_cmd_hdr;
  output wire cmd_issued;
  output wire sched_done;

  // STATES
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_LOAD = 3'd1;
  localparam [2:0] S_SLOT = 3'd2;
  localparam [2:0] S_FIRST = 3'd3;
  localparam [2:0] S_BUILD = 3'd4;
  localparam [2:0] S_ISSUE = 3'd5;

  reg [2:0] state_q;
  reg [1:0] wait_q;  // pipeline latency counter
  reg live_bank_q;
  reg [15:0] wseq_q;
  reg first_q;
  reg [8:0] prb_q;
  reg [9:0] from_q;
  reg [CM_HDR_W-1:0] hdr_q;

  wire live_abort = abort[live_bank_q];
  wire cmd_fire = ctl_cmd_valid && ctl_cmd_ready;
  wire slot_fire = ctl_slot_valid && ctl_slot_ready;

  // LIVE BANK FIELDS
  wire [CM_BANK_W-1:0] live_tab = live_bank_q ? tab[CM_BANK_W+:CM_BANK_W] : tab[0+:CM_BANK_W];
  wire [3:0] symbol0 = live_tab[CM_SR_USYM0_LO+:4];
  wire [3:0] symbol1 = live_tab[CM_SR_USYM1_LO+:4];
  wire two_updates = (live_tab[CM_SR_NUPD_LO+:2] == 2'd2);
  wire [4:0] symbol_sum = {1'b0, symbol0} + {1'b0, symbol1};

  reg [NA-1:0] active_q;
  reg [8:0] first_prb_q[0:NA-1];
  reg [9:0] end_prb_q[0:NA-1];
  reg [15:0] mask_q[0:NA-1];
  reg [13:0] bitmap_q[0:NA-1];
  reg [13:0] second_update_q;  // symbols that select update 1
  reg [7:0] slot_number_q;
  reg [3:0] k_max_q;  // zero with MMSE-IRC off

  integer alloc;
  integer position;
  integer symbol;

  // Admitted allocations are reset, so that ctl_slot_empty is known from reset on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= {NA{1'b0}};
    end else if (state_q == S_LOAD) begin
      for (alloc = 0; alloc < NA; alloc = alloc + 1) begin
        active_q[alloc] <= live_tab[CM_SR_W+alloc*CM_AR_W+CM_AR_ACTIVE];
      end
    end
  end

  always @(posedge clk) begin
    if (state_q == S_LOAD) begin
      for (alloc = 0; alloc < NA; alloc = alloc + 1) begin
        first_prb_q[alloc] <= live_tab[CM_SR_W+alloc*CM_AR_W+CM_AR_PRB0_LO+:9];
        end_prb_q[alloc] <= {1'b0, live_tab[CM_SR_W+alloc*CM_AR_W+CM_AR_PRB0_LO+:9]} +
            {1'b0, live_tab[CM_SR_W+alloc*CM_AR_W+CM_AR_NPRB_LO+:9]};
        bitmap_q[alloc] <= live_tab[CM_SR_W+alloc*CM_AR_W+CM_AR_BITMAP_LO+:14];
        mask_q[alloc] <= 16'd0;
        for (position = 0; position < CM_MAX_ALLOC_LAYERS; position = position + 1) begin
          if (position < live_tab[CM_SR_W+alloc*CM_AR_W+CM_AR_NLAY_LO+:3]) begin
            mask_q[alloc][live_tab[CM_SR_W+alloc*CM_AR_W+CM_AR_LAYERS_LO+4*position+:4]] <= 1'b1;
          end
        end
      end
      for (symbol = 0; symbol < CM_SYMBOLS; symbol = symbol + 1) begin
        second_update_q[symbol] <= two_updates && ({symbol[3:0], 1'b0} > symbol_sum);
      end
      slot_number_q <= live_tab[CM_SR_SLOTNUM_LO+:8];
      k_max_q <= live_tab[CM_IR_LO+CM_IR_KMAX_LO+:4];
    end
  end

  // NEXT COVERED PRB AT OR ABOVE from_q
  // Three stages: candidates, a 4:1 minimum, then the minimum over the groups (6:1 at 24).
  reg [9:0] candidate_q[0:NA-1];
  reg [9:0] group_min_q[0:GROUPS-1];
  reg [9:0] next_q;
  reg [10*GROUPS-1:0] group_min;
  reg [9:0] overall_min;
  integer group;
  integer member;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_min[10*group+:10] = NONE;
      for (member = 0; member < 4; member = member + 1) begin
        if (4 * group + member < NA) begin
          if (candidate_q[4*group+member] < group_min[10*group+:10]) begin
            group_min[10*group+:10] = candidate_q[4*group+member];
          end
        end
      end
    end
    overall_min = NONE;
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (group_min_q[group] < overall_min) begin
        overall_min = group_min_q[group];
      end
    end
  end

  always @(posedge clk) begin
    for (alloc = 0; alloc < NA; alloc = alloc + 1) begin
      if (active_q[alloc] && (end_prb_q[alloc] > from_q)) begin
        candidate_q[alloc] <= ({1'b0, first_prb_q[alloc]} > from_q) ?
            {1'b0, first_prb_q[alloc]} : from_q;
      end else begin
        candidate_q[alloc] <= NONE;
      end
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_min_q[group] <= group_min[10*group+:10];
    end
    next_q <= overall_min;
  end

  // HEADER OF PRB prb_q
  // Three stages: range compares, unions and owners, then the used-update mask.
  reg [NA-1:0] covered_q;
  reg [13:0] symbols_q;
  reg [15:0] layers_q;
  reg [79:0] owner_q;
  reg [13:0] symbols_next;
  reg [15:0] layers_next;
  reg [79:0] owner_next;
  integer layer;

  always @(*) begin
    symbols_next = 14'd0;
    layers_next  = 16'd0;
    owner_next   = 80'd0;
    for (alloc = 0; alloc < NA; alloc = alloc + 1) begin
      if (covered_q[alloc]) begin
        symbols_next = symbols_next | bitmap_q[alloc];
        layers_next  = layers_next | mask_q[alloc];
      end
      for (layer = 0; layer < CM_MAX_LAYERS; layer = layer + 1) begin
        if (covered_q[alloc] && mask_q[alloc][layer]) begin
          owner_next[5*layer+:5] = owner_next[5*layer+:5] | alloc[4:0];
        end
      end
    end
  end

  reg [1:0] updates_q;

  always @(posedge clk) begin
    for (alloc = 0; alloc < NA; alloc = alloc + 1) begin
      covered_q[alloc] <= active_q[alloc] && (first_prb_q[alloc] <= prb_q) &&
          ({1'b0, prb_q} < end_prb_q[alloc]);
    end
    symbols_q <= symbols_next;
    layers_q  <= layers_next;
    owner_q   <= owner_next;
    updates_q <= {|(symbols_next & second_update_q), |(symbols_next & ~second_update_q)};
  end

  // INTERFERENCE COLUMNS
  // K_p = min(K_max, NL - L_p, 12), registered from layers_q one cycle before the header.
  reg [4:0] layer_count;
  reg [4:0] room;
  reg [3:0] kp_next;
  reg [3:0] kp_q;

  always @(*) begin
    layer_count = 5'd0;
    for (layer = 0; layer < CM_MAX_LAYERS; layer = layer + 1) begin
      layer_count = layer_count + {4'd0, layers_q[layer]};
    end
    room = LAYERS[4:0] - layer_count;
    kp_next = k_max_q;
    if ({1'b0, kp_next} > room) kp_next = room[3:0];
    if (kp_next > CM_KP_MAX[3:0]) kp_next = CM_KP_MAX[3:0];
  end

  always @(posedge clk) begin
    kp_q <= kp_next;
  end

  // HEADER ASSEMBLY
  reg [CM_HDR_W-1:0] hdr_next;

  always @(*) begin
    hdr_next = {CM_HDR_W{1'b0}};
    hdr_next[CM_HDR_BANK] = live_bank_q;
    hdr_next[CM_HDR_FIRST] = first_q;
    hdr_next[CM_HDR_LAST] = (next_q == NONE);
    hdr_next[CM_HDR_UPD_LO+:2] = updates_q;
    hdr_next[CM_HDR_PRB_LO+:9] = prb_q;
    hdr_next[CM_HDR_SYM_LO+:14] = symbols_q;
    hdr_next[CM_HDR_LMASK_LO+:16] = layers_q;
    hdr_next[CM_HDR_AMAP_LO+:NA] = covered_q;
    hdr_next[CM_HDR_WSEQ_LO+:16] = wseq_q;
    hdr_next[CM_HDR_SLOT_LO+:8] = slot_number_q;
    hdr_next[CM_HDR_KP_LO+:CM_KP_W] = kp_q;
    hdr_next[CM_HDR_OWNER_LO+:80] = owner_q;
  end

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      wait_q      <= 2'd0;
      live_bank_q <= 1'b0;
      wseq_q      <= 16'd0;
      first_q     <= 1'b0;
      prb_q       <= 9'd0;
      from_q      <= 10'd0;
      hdr_q       <= {CM_HDR_W{1'b0}};
    end else if (clear) begin
      state_q <= S_IDLE;
      wseq_q  <= 16'd0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (ready_valid && !quiesce) begin
            state_q     <= S_LOAD;
            live_bank_q <= ready_bank;
          end
        end
        S_LOAD: begin
          state_q <= S_SLOT;
          from_q  <= 10'd0;
        end
        S_SLOT: begin
          if (slot_fire) begin
            first_q <= 1'b1;
            wait_q  <= 2'd0;
            state_q <= ctl_slot_empty ? S_IDLE : S_FIRST;
          end
        end
        S_FIRST: begin
          wait_q <= wait_q + 2'd1;
          if (live_abort) begin
            state_q <= S_IDLE;
          end else if (wait_q == 2'd3) begin
            prb_q   <= next_q[8:0];
            from_q  <= next_q + 10'd1;
            wait_q  <= 2'd0;
            state_q <= S_BUILD;
          end
        end
        S_BUILD: begin
          if (wait_q != 2'd3) begin
            wait_q <= wait_q + 2'd1;
          end
          if (live_abort) begin
            state_q <= S_IDLE;
          end else if ((wait_q == 2'd3) && !quiesce) begin
            hdr_q   <= hdr_next;
            state_q <= S_ISSUE;
          end
        end
        S_ISSUE: begin
          if (live_abort) begin
            state_q <= S_IDLE;
          end else if (cmd_fire) begin
            wseq_q  <= wseq_q + {15'd0, hdr_q[CM_HDR_UPD_LO]} + {15'd0, hdr_q[CM_HDR_UPD_LO+1]};
            first_q <= 1'b0;
            wait_q  <= 2'd0;
            if (hdr_q[CM_HDR_LAST]) begin
              state_q <= S_IDLE;
            end else begin
              prb_q   <= next_q[8:0];
              from_q  <= next_q + 10'd1;
              state_q <= S_BUILD;
            end
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // OUTPUTS
  assign go_live = (state_q == S_IDLE) && ready_valid && !quiesce;
  assign live_bank = live_bank_q;
  assign wseq_we = go_live;
  assign wseq_value = wseq_q;
  assign ctl_slot_valid = (state_q == S_SLOT);
  assign ctl_slot_bank = live_bank_q;
  assign ctl_slot_empty = ~|active_q;
  assign slot_sent = slot_fire;
  assign ctl_cmd_valid = (state_q == S_ISSUE) && !live_abort;
  assign ctl_cmd_hdr = hdr_q;
  assign cmd_issued = cmd_fire;
  assign sched_done = (slot_fire && ctl_slot_empty) || (cmd_fire && hdr_q[CM_HDR_LAST]);

endmodule
