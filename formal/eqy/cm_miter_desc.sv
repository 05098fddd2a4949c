module cm_miter_desc (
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
    ctl_drd_ready,
    fet_drd_valid,
    fet_drd_data,
    fet_drd_last,
    fet_drd_err,
    valid_done,
    any_zfill,
    any_malformed
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"

  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer DESC_BEATS = CM_DESC_READ_BYTES * 8 / DW;
  localparam integer BEAT_W = $clog2(DESC_BEATS + 1);

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire cfg_enable;
  input wire [39:0] cfg_ring_base;
  input wire [8:0] cfg_ring_size;
  input wire [15:0] ring_head;
  input wire [15:0] ring_tail;
  input wire [63:0] cycle;
  input wire [1:0] bank_free;
  input wire entry_free;
  input wire ctl_drd_ready;
  input wire fet_drd_valid;
  input wire [DW-1:0] fet_drd_data;
  input wire fet_drd_last;
  input wire fet_drd_err;
  input wire valid_done;
  input wire any_zfill;
  input wire any_malformed;

  // OUTPUTS OF BOTH COPIES
  // Every output is gathered into one vector, with the read address kept apart.
  localparam integer OUT_W = 11 + 1 + 8 + 1 + 1 + 1 + 1 + 1 + 1 + BEAT_W + DW + 1 + 1 + 5 + 1
      + CM_SR_W + 64 + 1 + 32 + 16 + 1 + 16 + 5 + 8 + 8 + 1;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;
  wire [CM_ADDR_W-1:0] gold_addr;
  wire [CM_ADDR_W-1:0] gate_addr;
  wire gold_valid;
  wire gate_valid;

  cm_ctl_desc #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS),
      .BEAT_W  (BEAT_W)
  ) u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .quiesce         (quiesce),
      .cfg_enable      (cfg_enable),
      .cfg_ring_base   (cfg_ring_base),
      .cfg_ring_size   (cfg_ring_size),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .cycle           (cycle),
      .bank_free       (bank_free),
      .entry_free      (entry_free),
      .ctl_drd_valid   (gold_valid),
      .ctl_drd_ready   (ctl_drd_ready),
      .ctl_drd_addr    (gold_addr),
      .ctl_drd_bytes   (gold_out[0+:11]),
      .fet_drd_valid   (fet_drd_valid),
      .fet_drd_data    (fet_drd_data),
      .fet_drd_last    (fet_drd_last),
      .fet_drd_err     (fet_drd_err),
      .ring_take       (gold_out[11]),
      .slot_number     (gold_out[12+:8]),
      .fill_bank       (gold_out[20]),
      .fill_start      (gold_out[21]),
      .fill_start_bank (gold_out[22]),
      .fill_done       (gold_out[23]),
      .fill_refuse     (gold_out[24]),
      .cap_valid       (gold_out[25]),
      .cap_beat        (gold_out[26+:BEAT_W]),
      .cap_data        (gold_out[26+BEAT_W+:DW]),
      .valid_start     (gold_out[26+BEAT_W+DW]),
      .valid_done      (valid_done),
      .any_zfill       (any_zfill),
      .any_malformed   (any_malformed),
      .header_bad      (gold_out[27+BEAT_W+DW]),
      .alloc_count     (gold_out[28+BEAT_W+DW+:5]),
      .slot_we         (gold_out[33+BEAT_W+DW]),
      .slot_data       (gold_out[34+BEAT_W+DW+:CM_SR_W]),
      .irc_enable      (gold_out[185+BEAT_W+DW+CM_SR_W]),
      .deadline        (gold_out[34+BEAT_W+DW+CM_SR_W+:64]),
      .info_take       (gold_out[98+BEAT_W+DW+CM_SR_W]),
      .info_start_cycle(gold_out[99+BEAT_W+DW+CM_SR_W+:32]),
      .info_ring_index (gold_out[131+BEAT_W+DW+CM_SR_W+:16]),
      .info_header     (gold_out[147+BEAT_W+DW+CM_SR_W]),
      .info_slot_id    (gold_out[148+BEAT_W+DW+CM_SR_W+:16]),
      .info_alloc_count(gold_out[164+BEAT_W+DW+CM_SR_W+:5]),
      .info_status     (gold_out[169+BEAT_W+DW+CM_SR_W+:8]),
      .info_flags      (gold_out[177+BEAT_W+DW+CM_SR_W+:8])
  );

  cm_ctl_desc_mutant #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS),
      .BEAT_W  (BEAT_W)
  ) u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .quiesce         (quiesce),
      .cfg_enable      (cfg_enable),
      .cfg_ring_base   (cfg_ring_base),
      .cfg_ring_size   (cfg_ring_size),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .cycle           (cycle),
      .bank_free       (bank_free),
      .entry_free      (entry_free),
      .ctl_drd_valid   (gate_valid),
      .ctl_drd_ready   (ctl_drd_ready),
      .ctl_drd_addr    (gate_addr),
      .ctl_drd_bytes   (gate_out[0+:11]),
      .fet_drd_valid   (fet_drd_valid),
      .fet_drd_data    (fet_drd_data),
      .fet_drd_last    (fet_drd_last),
      .fet_drd_err     (fet_drd_err),
      .ring_take       (gate_out[11]),
      .slot_number     (gate_out[12+:8]),
      .fill_bank       (gate_out[20]),
      .fill_start      (gate_out[21]),
      .fill_start_bank (gate_out[22]),
      .fill_done       (gate_out[23]),
      .fill_refuse     (gate_out[24]),
      .cap_valid       (gate_out[25]),
      .cap_beat        (gate_out[26+:BEAT_W]),
      .cap_data        (gate_out[26+BEAT_W+:DW]),
      .valid_start     (gate_out[26+BEAT_W+DW]),
      .valid_done      (valid_done),
      .any_zfill       (any_zfill),
      .any_malformed   (any_malformed),
      .header_bad      (gate_out[27+BEAT_W+DW]),
      .alloc_count     (gate_out[28+BEAT_W+DW+:5]),
      .slot_we         (gate_out[33+BEAT_W+DW]),
      .slot_data       (gate_out[34+BEAT_W+DW+:CM_SR_W]),
      .irc_enable      (gate_out[185+BEAT_W+DW+CM_SR_W]),
      .deadline        (gate_out[34+BEAT_W+DW+CM_SR_W+:64]),
      .info_take       (gate_out[98+BEAT_W+DW+CM_SR_W]),
      .info_start_cycle(gate_out[99+BEAT_W+DW+CM_SR_W+:32]),
      .info_ring_index (gate_out[131+BEAT_W+DW+CM_SR_W+:16]),
      .info_header     (gate_out[147+BEAT_W+DW+CM_SR_W]),
      .info_slot_id    (gate_out[148+BEAT_W+DW+CM_SR_W+:16]),
      .info_alloc_count(gate_out[164+BEAT_W+DW+CM_SR_W+:5]),
      .info_status     (gate_out[169+BEAT_W+DW+CM_SR_W+:8]),
      .info_flags      (gate_out[177+BEAT_W+DW+CM_SR_W+:8])
  );

  // RESET IN THE FIRST CYCLE
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // EQUAL OUTPUTS
  // The read address is sampled by the fetch unit only with its valid.
  always @(*) begin
    if (!init_q) begin
      assert (gold_out == gate_out);
      assert (gold_valid == gate_valid);
      if (gold_valid) assert (gold_addr == gate_addr);
    end
  end

endmodule
