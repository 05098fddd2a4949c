// LLR staging: two PRB-symbol buffers in flops, written from the demapper stream.
module cm_wr_stage #(
    parameter integer LAYERS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,

    input  wire                 dm_llr_valid,
    output wire                 dm_llr_ready,
    input  wire [          1:0] dm_llr_kind,
    input  wire [        255:0] dm_llr_hdr,
    input  wire [          3:0] dm_llr_sym,
    input  wire [LAYERS*64-1:0] dm_llr_data,
    input  wire [ LAYERS*8-1:0] dm_llr_sat,
    input  wire [ LAYERS*8-1:0] dm_llr_zero,
    input  wire [          7:0] dm_llr_flags,

    // READER SIDE
    input  wire                    rd_buf,
    input  wire                    rd_release,
    output wire                    rd_full,
    output wire [12*LAYERS*64-1:0] rd_data,
    output wire [58+16*LAYERS-1:0] rd_job
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ITEM_W = LAYERS * 64;
  localparam integer JOB_W = 58 + 16 * LAYERS;

  // Staging is kept in flops as one vector: all 12 subcarriers of a buffer are read at once.
  reg  [24*ITEM_W-1:0] stg_q;
  reg  [    JOB_W-1:0] job_q                                        [0:1];
  reg  [          1:0] full_q;
  reg                  wr_buf_q;
  reg  [          3:0] item_q;
  reg                  first_q;
  reg                  hdr_bank_q;
  reg  [          8:0] hdr_prb_q;
  reg  [         23:0] hdr_amap_q;
  reg  [         13:0] hdr_syms_q;
  reg                  hdr_erase_q;
  reg                  hdr_last_q;
  reg  [          7:0] hdr_slot_q;
  reg                  ready_q;  // the buffer to be written is free

  wire                 is_head = (dm_llr_kind == CM_KIND_HEAD);
  wire                 is_data = (dm_llr_kind == CM_KIND_DATA);
  wire                 is_side = (dm_llr_kind == CM_KIND_EXP);

  // The ready is a flop of its own, loaded from the next buffer state, so that the port is
  // driven by a flop alone. A head waits for a free buffer like any other item.
  assign dm_llr_ready = ready_q;

  wire take = dm_llr_valid && dm_llr_ready;
  wire take_data = take && is_data;
  wire take_side = take && is_side;

  wire wr_buf_next = wr_buf_q ^ take_side;
  wire [1:0] full_next = (full_q | ({1'b0, take_side} << wr_buf_q))
      & ~({1'b0, rd_release} << rd_buf);

  // LAST SYMBOL OF THE PRB
  wire [13:0] above_mask = ~((14'd2 << dm_llr_sym) - 14'd1);
  wire last_sym = ((hdr_syms_q & above_mask) == 14'd0);

  wire [JOB_W-1:0] job_next = {
    dm_llr_zero,
    dm_llr_sat,
    dm_llr_flags,
    dm_llr_sym,
    hdr_slot_q,
    first_q,
    last_sym,
    hdr_last_q,
    hdr_erase_q,
    hdr_amap_q,
    hdr_prb_q,
    hdr_bank_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      full_q <= 2'b00;
      wr_buf_q <= 1'b0;
      item_q <= 4'd0;
      first_q <= 1'b0;
      hdr_bank_q <= 1'b0;
      hdr_prb_q <= 9'd0;
      hdr_amap_q <= 24'd0;
      hdr_syms_q <= 14'd0;
      hdr_erase_q <= 1'b0;
      hdr_last_q <= 1'b0;
      hdr_slot_q <= 8'd0;
    end else if (ctl_clear) begin
      ready_q <= 1'b1;
      full_q <= 2'b00;
      wr_buf_q <= 1'b0;
      item_q <= 4'd0;
      first_q <= 1'b0;
      hdr_bank_q <= 1'b0;
      hdr_prb_q <= 9'd0;
      hdr_amap_q <= 24'd0;
      hdr_syms_q <= 14'd0;
      hdr_erase_q <= 1'b0;
      hdr_last_q <= 1'b0;
      hdr_slot_q <= 8'd0;
    end else begin
      ready_q <= !full_next[wr_buf_next];
      if (take && is_head) begin
        hdr_bank_q <= dm_llr_hdr[CM_HDR_BANK];
        hdr_prb_q <= dm_llr_hdr[CM_HDR_PRB_LO+:9];
        hdr_amap_q <= dm_llr_hdr[CM_HDR_AMAP_LO+:24];
        hdr_syms_q <= dm_llr_hdr[CM_HDR_SYM_LO+:14];
        hdr_erase_q <= dm_llr_hdr[CM_HDR_ERASE];
        hdr_last_q <= dm_llr_hdr[CM_HDR_LAST];
        hdr_slot_q <= dm_llr_hdr[CM_HDR_SLOT_LO+:CM_HDR_SLOT_W];
        first_q <= 1'b1;
        item_q <= 4'd0;
      end
      if (take_data) begin
        item_q <= item_q + 4'd1;
      end
      if (take_side) begin
        item_q   <= 4'd0;
        first_q  <= 1'b0;
        wr_buf_q <= !wr_buf_q;
      end
      if (take_side) begin
        full_q[wr_buf_q] <= 1'b1;
      end
      if (rd_release) begin
        full_q[rd_buf] <= 1'b0;
      end
    end
  end

  // STORAGE
  wire [4:0] wr_index = {1'b0, item_q} + (wr_buf_q ? 5'd12 : 5'd0);

  always @(posedge clk) begin
    if (take_data) begin
      stg_q[wr_index*ITEM_W+:ITEM_W] <= dm_llr_data;
    end
    if (take_side) begin
      job_q[wr_buf_q] <= job_next;
    end
  end

  genvar sc;
  generate
    for (sc = 0; sc < 12; sc = sc + 1) begin : g_rd
      assign rd_data[sc*ITEM_W+:ITEM_W] = rd_buf ? stg_q[(12+sc)*ITEM_W+:ITEM_W] : stg_q[sc*ITEM_W+:ITEM_W];
    end
  endgenerate

  assign rd_full = full_q[rd_buf];
  assign rd_job  = job_q[rd_buf];

endmodule
