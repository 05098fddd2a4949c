// Descriptor ring consumer that reads descriptors and health masks and fills a bank.
module cm_ctl_desc #(
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24,
    parameter integer BEAT_W   = 8
) (
    clk,
    rst_n,
    clear,
    quiesce,
    cfg_enable,
    cfg_ring_base,
    cfg_ring_size,
    ring_head,
    ring_tail,
    cycle,
    bank_free,
    entry_free,
    ctl_drd_valid,
    ctl_drd_ready,
    ctl_drd_addr,
    ctl_drd_bytes,
    fet_drd_valid,
    fet_drd_data,
    fet_drd_last,
    fet_drd_err,
    ring_take,
    slot_number,
    fill_bank,
    fill_start,
    fill_start_bank,
    fill_done,
    fill_refuse,
    cap_valid,
    cap_beat,
    cap_data,
    valid_start,
    valid_done,
    any_zfill,
    any_malformed,
    header_bad,
    alloc_count,
    slot_we,
    slot_data,
    irc_enable,
    deadline,
    info_take,
    info_start_cycle,
    info_ring_index,
    info_header,
    info_slot_id,
    info_alloc_count,
    info_status,
    info_flags
);

  // Most names of the shared constant files are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = 8 * ANTENNAS;
  localparam integer BEAT_BYTES = DW / 8;
  localparam integer WORDS_PER_BEAT = DW / 32;
  localparam integer OFFSET_W = $clog2(BEAT_BYTES);
  localparam integer HEADER_WORDS = 15;
  localparam [3:0] SCALE_WAIT = 4'd13;  // capture and latency of the gamma scale in cm_ctl_tab
  localparam integer DESC_BYTES = CM_DESC_HDR_BYTES + ALLOCS * CM_ALLOC_REC_BYTES;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;

  // RING
  input wire cfg_enable;
  input wire [39:0] cfg_ring_base;
  input wire [8:0] cfg_ring_size;
  input wire [15:0] ring_head;
  input wire [15:0] ring_tail;
  input wire [63:0] cycle;
  input wire [1:0] bank_free;
  input wire entry_free;

  // READS ON MANAGER C
  output wire ctl_drd_valid;
  input wire ctl_drd_ready;
  output wire [CM_ADDR_W-1:0] ctl_drd_addr;
  output wire [10:0] ctl_drd_bytes;
  input wire fet_drd_valid;
  input wire [DW-1:0] fet_drd_data;
  input wire fet_drd_last;
  input wire fet_drd_err;

  // BANK FILL
  output wire ring_take;
  output wire [7:0] slot_number;
  output wire fill_bank;
  output wire fill_start;
  output wire fill_start_bank;
  output wire fill_done;
  output wire fill_refuse;
  output wire cap_valid;
  output wire [BEAT_W-1:0] cap_beat;
  output wire [DW-1:0] cap_data;
  output wire valid_start;
  input wire valid_done;
  input wire any_zfill;
  input wire any_malformed;
  output wire header_bad;
  output wire [4:0] alloc_count;
  output wire slot_we;
  output wire [CM_SR_W-1:0] slot_data;
  output wire irc_enable;
  output wire [63:0] deadline;

  // SLOT BOOKKEEPING
  output wire info_take;
  output wire [31:0] info_start_cycle;
  output wire [15:0] info_ring_index;
  output wire info_header;
  output wire [15:0] info_slot_id;
  output wire [4:0] info_alloc_count;
  output wire [7:0] info_status;
  output wire [7:0] info_flags;

  // STATES
  localparam [3:0] D_IDLE = 4'd0;
  localparam [3:0] D_DESC_ADDR = 4'd1;
  localparam [3:0] D_DESC_DATA = 4'd2;
  localparam [3:0] D_CHECK = 4'd3;
  localparam [3:0] D_HEALTH_ADDR = 4'd4;
  localparam [3:0] D_HEALTH_DATA = 4'd5;
  localparam [3:0] D_VALIDATE = 4'd6;
  localparam [3:0] D_SUMMARY = 4'd7;
  localparam [3:0] D_FINAL = 4'd8;
  localparam [3:0] D_REFUSE = 4'd9;

  reg [3:0] state_q;
  reg [CM_ADDR_W-1:0] addr_q;
  reg [10:0] bytes_q;
  reg fill_bank_q;
  reg [BEAT_W-1:0] beat_q;
  reg read_err_q;
  reg health_err_q;
  reg health_first_q;
  reg [63:0] health_q;
  reg [15:0] ring_index_q;
  reg [7:0] slot_number_q;
  reg [7:0] status_q;
  reg [31:0] header_q[0:HEADER_WORDS-1];
  reg [3:0] scale_wait_q;

  // RING ENTRY ADDRESS
  wire [8:0] ring_slot = ring_tail[8:0] & (cfg_ring_size - 9'd1);
  wire [29:0] ring_entry = cfg_ring_base[39:10] + {21'd0, ring_slot};
  wire ring_nonempty = (ring_head != ring_tail);
  wire take = (state_q == D_IDLE) && cfg_enable && !quiesce && ring_nonempty && (bank_free != 2'b00)
      && entry_free;

  // HEADER FIELDS
  wire [15:0] slot_id = header_q[0][15:0];
  wire [7:0] count_field = header_q[0][23:16];
  wire [3:0] updates = header_q[0][27:24];
  wire [3:0] update_symbol0 = header_q[1][3:0];
  wire [3:0] update_symbol1 = header_q[1][11:8];
  wire [39:0] health_addr = {header_q[11][7:0], header_q[10]};
  wire [OFFSET_W-1:0] health_offset = health_addr[OFFSET_W-1:0];

  wire [5:0] residual_align = header_q[12][5:0];
  wire [3:0] k_max = header_q[CM_CTL_IRC_WORD][3:0];
  wire [15:0] gamma = header_q[CM_CTL_IRC_WORD][31:16];

  wire updates_bad = (updates != 4'd1) && (updates != 4'd2);
  wire symbols_bad = (update_symbol0 > 4'd13) ||
      ((updates == 4'd2) && ((update_symbol1 > 4'd13) || (update_symbol0 >= update_symbol1)));

  // The IRC fields are checked only when MMSE-IRC is on, so a stale residual_base passes.
  wire irc_on = (k_max != 4'd0) && (gamma != 16'd0);
  wire irc_bad = irc_on && ((k_max > CM_KP_MAX[3:0]) || (residual_align != 6'd0));
  wire header_bad_now = updates_bad || symbols_bad || irc_bad;

  // Ring entries are 1 KB aligned and slot start times are kept modulo 2^32. The table
  // captures the IRC fields itself.
  wire unused_bits = |{cfg_ring_base[9:0], cycle[63:32], health_offset[2:0], header_q[12][31:6],
      header_q[13], header_q[CM_CTL_IRC_WORD][15:4]};

  // CONTROL
  wire drd_fire = ctl_drd_valid && ctl_drd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= D_IDLE;
      addr_q         <= {CM_ADDR_W{1'b0}};
      bytes_q        <= 11'd0;
      fill_bank_q    <= 1'b0;
      beat_q         <= {BEAT_W{1'b0}};
      read_err_q     <= 1'b0;
      health_err_q   <= 1'b0;
      health_first_q <= 1'b0;
      ring_index_q   <= 16'd0;
      slot_number_q  <= 8'd0;
      status_q       <= CM_ST_OK;
    end else if (clear) begin
      state_q       <= D_IDLE;
      slot_number_q <= 8'd0;
      beat_q        <= {BEAT_W{1'b0}};
    end else begin
      case (state_q)
        D_IDLE: begin
          if (take) begin
            state_q      <= D_DESC_ADDR;
            fill_bank_q  <= fill_start_bank;
            addr_q       <= {ring_entry, 10'd0};
            bytes_q      <= DESC_BYTES[10:0];
            ring_index_q <= ring_tail;
          end
        end
        D_DESC_ADDR: begin
          if (drd_fire) begin
            state_q    <= D_DESC_DATA;
            beat_q     <= {BEAT_W{1'b0}};
            read_err_q <= 1'b0;
          end
        end
        D_DESC_DATA: begin
          if (fet_drd_valid) begin
            beat_q <= beat_q + 1'b1;
            if (fet_drd_last) begin
              read_err_q <= fet_drd_err;
              state_q    <= D_CHECK;
            end
          end
        end
        D_CHECK: begin
          if (read_err_q) begin
            status_q <= CM_ST_DESC_ERR;
            state_q  <= D_REFUSE;
          end else if (count_field > ALLOCS[7:0]) begin
            status_q <= CM_ST_TOO_MANY;
            state_q  <= D_REFUSE;
          end else begin
            status_q <= header_bad_now ? CM_ST_BAD_HEADER : CM_ST_OK;
            addr_q   <= health_addr;
            bytes_q  <= CM_CTL_HEALTH_BYTES[10:0];
            state_q  <= D_HEALTH_ADDR;
          end
        end
        D_HEALTH_ADDR: begin
          if (drd_fire) begin
            state_q        <= D_HEALTH_DATA;
            health_first_q <= 1'b1;
          end
        end
        D_HEALTH_DATA: begin
          if (fet_drd_valid) begin
            health_first_q <= 1'b0;
            if (fet_drd_last) begin
              health_err_q <= fet_drd_err;
              state_q      <= D_VALIDATE;
            end
          end
        end
        D_VALIDATE: begin
          if (valid_done) begin
            state_q <= D_SUMMARY;
          end
        end
        D_SUMMARY: begin
          if (scale_wait_q == 4'd0) begin
            state_q <= D_FINAL;
          end
        end
        D_FINAL: begin
          state_q       <= D_IDLE;
          slot_number_q <= slot_number_q + 8'd1;
        end
        D_REFUSE: begin
          state_q       <= D_IDLE;
          slot_number_q <= slot_number_q + 8'd1;
        end
        default: state_q <= D_IDLE;
      endcase
    end
  end

  // HEADER CAPTURE
  genvar word;

  generate
    for (word = 0; word < HEADER_WORDS; word = word + 1) begin : g_header
      localparam integer Beat = word / WORDS_PER_BEAT;
      localparam integer Lane = word % WORDS_PER_BEAT;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          header_q[word] <= 32'd0;
        end else if ((state_q == D_DESC_DATA) && fet_drd_valid && (beat_q == Beat[BEAT_W-1:0])) begin
          header_q[word] <= fet_drd_data[32*Lane+:32];
        end
      end
    end
  endgenerate

  // HEALTH MASK
  // The mask is 8-byte aligned, so with beats of 8 bytes or more it lies in the first beat.
  wire [63:0] health_word;

  generate
    if (BEAT_BYTES > 8) begin : g_health_select
      wire [OFFSET_W-4:0] health_lane = health_offset[OFFSET_W-1:3];
      assign health_word = fet_drd_data[64*health_lane+:64];
    end else begin : g_health_whole
      assign health_word = fet_drd_data[63:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_q <= 64'd0;
    end else if ((state_q == D_HEALTH_DATA) && fet_drd_valid) begin
      if (health_first_q) begin
        health_q <= health_word;
      end
      if (fet_drd_last && fet_drd_err) begin
        health_q <= 64'd0;
      end
    end
  end

  // GAMMA SCALE WAIT
  // The table forms gm and gexp from its own copy of word 14, which holds still from the
  // last descriptor beat. The slot record waits in D_SUMMARY until that result is final.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_wait_q <= 4'd0;
    end else if (clear) begin
      scale_wait_q <= 4'd0;
    end else if (state_q == D_CHECK) begin
      scale_wait_q <= SCALE_WAIT;
    end else if (scale_wait_q != 4'd0) begin
      scale_wait_q <= scale_wait_q - 4'd1;
    end
  end

  // SLOT RECORD
  reg [CM_SR_W-1:0] slot_record;

  always @(*) begin
    slot_record = {CM_SR_W{1'b0}};
    slot_record[CM_SR_VALID] = 1'b1;
    slot_record[CM_SR_ID_LO+:16] = slot_id;
    slot_record[CM_SR_NALLOC_LO+:5] = count_field[4:0];
    slot_record[CM_SR_NUPD_LO+:2] = updates[1:0];
    slot_record[CM_SR_USYM0_LO+:4] = update_symbol0;
    slot_record[CM_SR_USYM1_LO+:4] = update_symbol1;
    slot_record[CM_SR_STATUS_LO+:8] = status_q;
    slot_record[CM_SR_SLOTNUM_LO+:8] = slot_number_q;
    slot_record[CM_SR_SMPBASE_LO+:40] = {header_q[5][7:0], header_q[4]};
    slot_record[CM_SR_EXPBASE_LO+:40] = {header_q[7][7:0], header_q[6]};
    slot_record[CM_SR_ESTBASE_LO+:40] = {header_q[9][7:0], header_q[8]};
    slot_record[CM_SR_HEALTH_LO+:64] = health_q;
    slot_record[CM_SR_RING_IDX_LO+:16] = ring_index_q;
  end

  // COMPLETION FLAGS KNOWN HERE
  reg [7:0] flags;

  always @(*) begin
    flags = 8'd0;
    if (state_q == D_FINAL) begin
      flags[CM_CF_ERASED] = health_err_q;
      flags[CM_CF_ZFILL] = any_zfill;
      flags[CM_CF_MALFORMED] = any_malformed;
    end
  end

  // OUTPUTS
  assign ctl_drd_valid = (state_q == D_DESC_ADDR) || (state_q == D_HEALTH_ADDR);
  assign ctl_drd_addr = addr_q;
  assign ctl_drd_bytes = bytes_q;
  assign ring_take = (state_q == D_DESC_DATA) && fet_drd_valid && fet_drd_last;
  assign slot_number = slot_number_q;
  assign fill_bank = fill_bank_q;
  assign fill_start = take;
  assign fill_start_bank = !bank_free[0];
  assign fill_done = (state_q == D_FINAL);
  assign fill_refuse = (state_q == D_REFUSE);
  assign cap_valid = (state_q == D_DESC_DATA) && fet_drd_valid;
  assign cap_beat = beat_q;
  assign cap_data = fet_drd_data;
  assign valid_start = (state_q == D_HEALTH_DATA) && fet_drd_valid && fet_drd_last;
  assign header_bad = (status_q == CM_ST_BAD_HEADER);
  assign alloc_count = count_field[4:0];
  assign slot_we = (state_q == D_FINAL);
  assign slot_data = slot_record;
  assign irc_enable = irc_on && !irc_bad;
  assign deadline = {header_q[3], header_q[2]};
  assign info_take = (state_q == D_DESC_ADDR) && drd_fire;
  assign info_start_cycle = cycle[31:0];
  assign info_ring_index = ring_index_q;
  assign info_header = (state_q == D_FINAL) || (state_q == D_REFUSE);
  assign info_slot_id = slot_id;
  assign info_alloc_count = count_field[4:0];
  assign info_status = status_q;
  assign info_flags = flags;

endmodule
