// Two allocation-table banks in flops, loaded from descriptor beats and validation results.
module cm_ctl_tab #(
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24,
    parameter integer BEAT_W   = 8
) (
    clk,
    rst_n,
    fill_bank,
    cap_valid,
    cap_beat,
    cap_data,
    rec_we,
    rec_index,
    rec_data,
    slot_we,
    slot_data,
    irc_enable,
    wseq_we,
    wseq_bank,
    wseq_value,
    tab
);

  // Most names of the shared constant files are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire fill_bank;

  // RAW ALLOCATION WORDS FROM THE DESCRIPTOR READ
  input wire cap_valid;
  input wire [BEAT_W-1:0] cap_beat;
  input wire [8*ANTENNAS-1:0] cap_data;

  // VALIDATED RECORDS
  input wire rec_we;
  input wire [4:0] rec_index;
  input wire [CM_AR_W-1:0] rec_data;
  input wire slot_we;
  input wire [CM_SR_W-1:0] slot_data;
  input wire irc_enable;

  // BASE W SEQUENCE NUMBER AT SLOT START
  input wire wseq_we;
  input wire wseq_bank;
  input wire [15:0] wseq_value;

  output wire [2*CM_BANK_W-1:0] tab;


  localparam integer DW = 8 * ANTENNAS;
  localparam integer WORDS_PER_BEAT = DW / 32;
  localparam integer ALLOC_WORD0 = CM_DESC_HDR_BYTES / 4;
  localparam integer ALLOC_WORDS = CM_ALLOC_REC_BYTES / 4;
  localparam integer IRC_WORD0 = 12;  // residual_base, then K_max and gamma in word 14
  localparam integer IRC_BEAT0 = (IRC_WORD0 + 0) / WORDS_PER_BEAT;
  localparam integer IRC_BEAT1 = (IRC_WORD0 + 1) / WORDS_PER_BEAT;
  localparam integer IRC_BEAT2 = (IRC_WORD0 + 2) / WORDS_PER_BEAT;
  localparam integer IRC_LANE0 = (IRC_WORD0 + 0) % WORDS_PER_BEAT;
  localparam integer IRC_LANE1 = (IRC_WORD0 + 1) % WORDS_PER_BEAT;
  localparam integer IRC_LANE2 = (IRC_WORD0 + 2) % WORDS_PER_BEAT;

  // IRC WORDS OF THE DESCRIPTOR BEING READ
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] irc_word0 = cap_data[32*IRC_LANE0+:32];
  wire [31:0] irc_word1 = cap_data[32*IRC_LANE1+:32];
  wire [31:0] irc_word2 = cap_data[32*IRC_LANE2+:32];
  // verilator lint_on UNUSEDSIGNAL

  reg  [39:0] residual_base_q;
  reg  [ 3:0] k_max_q;
  reg  [15:0] gamma_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_base_q <= 40'd0;
      k_max_q         <= 4'd0;
      gamma_q         <= 16'd0;
    end else if (cap_valid) begin
      if (cap_beat == IRC_BEAT0[BEAT_W-1:0]) begin
        residual_base_q[31:0] <= irc_word0;
      end
      if (cap_beat == IRC_BEAT1[BEAT_W-1:0]) begin
        residual_base_q[39:32] <= irc_word1[7:0];
      end
      if (cap_beat == IRC_BEAT2[BEAT_W-1:0]) begin
        k_max_q <= irc_word2[3:0];
        gamma_q <= irc_word2[31:16];
      end
    end
  end

  // VIRTUAL-COLUMN SCALE
  wire [15:0] gm;
  wire [ 5:0] gexp;

  cm_ctl_gamma u_gamma (
      .clk  (clk),
      .gamma(gamma_q),
      .gm   (gm),
      .gexp (gexp)
  );

  reg [CM_IR_W-1:0] irc_record;

  always @(*) begin
    irc_record = {CM_IR_W{1'b0}};
    if (irc_enable) begin
      irc_record[CM_IR_RESBASE_LO+:40] = residual_base_q;
      irc_record[CM_IR_KMAX_LO+:4] = k_max_q;
      irc_record[CM_IR_GM_LO+:16] = gm;
      irc_record[CM_IR_GEXP_LO+:6] = gexp;
    end
  end

  genvar bank;
  genvar alloc;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_fill = (fill_bank == bank[0]);

      // SLOT RECORD
      reg [CM_SR_W-1:0] slot_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_q <= {CM_SR_W{1'b0}};
        end else if (slot_we && bank_fill) begin
          slot_q <= slot_data;
        end else if (wseq_we && (wseq_bank == bank[0])) begin
          slot_q[CM_SR_WSEQ_LO+:16] <= wseq_value;
        end
      end

      assign tab[bank*CM_BANK_W+:CM_SR_W] = slot_q;

      // ALLOCATION RECORDS
      for (alloc = 0; alloc < ALLOCS; alloc = alloc + 1) begin : g_alloc
        localparam integer Word0 = ALLOC_WORD0 + ALLOC_WORDS * alloc;
        localparam integer Beat0 = (Word0 + 0) / WORDS_PER_BEAT;
        localparam integer Beat1 = (Word0 + 1) / WORDS_PER_BEAT;
        localparam integer Beat2 = (Word0 + 2) / WORDS_PER_BEAT;
        localparam integer Beat4 = (Word0 + 4) / WORDS_PER_BEAT;
        localparam integer Beat5 = (Word0 + 5) / WORDS_PER_BEAT;
        localparam integer Beat6 = (Word0 + 6) / WORDS_PER_BEAT;
        localparam integer Beat7 = (Word0 + 7) / WORDS_PER_BEAT;
        localparam integer Lane0 = (Word0 + 0) % WORDS_PER_BEAT;
        localparam integer Lane1 = (Word0 + 1) % WORDS_PER_BEAT;
        localparam integer Lane2 = (Word0 + 2) % WORDS_PER_BEAT;
        localparam integer Lane4 = (Word0 + 4) % WORDS_PER_BEAT;
        localparam integer Lane5 = (Word0 + 5) % WORDS_PER_BEAT;
        localparam integer Lane6 = (Word0 + 6) % WORDS_PER_BEAT;
        localparam integer Lane7 = (Word0 + 7) % WORDS_PER_BEAT;

        wire [31:0] word0 = cap_data[32*Lane0+:32];
        wire [31:0] word1 = cap_data[32*Lane1+:32];
        wire [31:0] word2 = cap_data[32*Lane2+:32];
        wire [31:0] word4 = cap_data[32*Lane4+:32];
        wire [31:0] word5 = cap_data[32*Lane5+:32];
        wire [31:0] word6 = cap_data[32*Lane6+:32];
        wire [31:0] word7 = cap_data[32*Lane7+:32];

        // Reserved descriptor bits are ignored. Word 3 of a record is never loaded.
        wire unused_reserved_words = |cap_data;
        wire unused_word_bits = |{word0[31:25], word0[15:9], word1[31:25], word1[23], word1[19],
            word2[31:14], word5[31:8], word7[31:8]};

        reg [CM_AR_W-1:0] rec_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rec_q <= {CM_AR_W{1'b0}};
          end else if (rec_we && bank_fill && (rec_index == alloc[4:0])) begin
            rec_q <= rec_data;
          end else if (cap_valid && bank_fill) begin
            if (cap_beat == Beat0[BEAT_W-1:0]) begin
              rec_q[CM_AR_PRB0_LO+:9] <= word0[8:0];
              rec_q[CM_AR_NPRB_LO+:9] <= word0[24:16];
            end
            if (cap_beat == Beat1[BEAT_W-1:0]) begin
              rec_q[CM_AR_LAYERS_LO+:16] <= word1[15:0];
              rec_q[CM_AR_NLAY_LO+:3]    <= word1[18:16];
              rec_q[CM_AR_MOD_LO+:3]     <= word1[22:20];
              rec_q[CM_AR_TP]            <= word1[24];
            end
            if (cap_beat == Beat2[BEAT_W-1:0]) begin
              rec_q[CM_AR_BITMAP_LO+:14] <= word2[13:0];
            end
            if (cap_beat == Beat4[BEAT_W-1:0]) begin
              rec_q[CM_AR_LLRBASE_LO+:32] <= word4;
            end
            if (cap_beat == Beat5[BEAT_W-1:0]) begin
              rec_q[CM_AR_LLRBASE_LO+32+:8] <= word5[7:0];
            end
            if (cap_beat == Beat6[BEAT_W-1:0]) begin
              rec_q[CM_AR_REPORT_LO+:32] <= word6;
            end
            if (cap_beat == Beat7[BEAT_W-1:0]) begin
              rec_q[CM_AR_REPORT_LO+32+:8] <= word7[7:0];
            end
          end
        end

        assign tab[bank*CM_BANK_W+CM_SR_W+alloc*CM_AR_W+:CM_AR_W] = rec_q;
      end

      // The bank keeps the layout of the largest build. Records past ALLOCS hold no
      // flops and read as zero, so they are never active.
      if (ALLOCS < CM_MAX_ALLOCS) begin : g_unused
        assign tab[bank*CM_BANK_W+CM_SR_W+ALLOCS*CM_AR_W+:(CM_MAX_ALLOCS-ALLOCS)*CM_AR_W] =
            {((CM_MAX_ALLOCS - ALLOCS) * CM_AR_W) {1'b0}};
      end

      // MMSE-IRC RECORD
      reg [CM_IR_W-1:0] irc_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          irc_q <= {CM_IR_W{1'b0}};
        end else if (slot_we && bank_fill) begin
          irc_q <= irc_record;
        end
      end

      assign tab[bank*CM_BANK_W+CM_IR_LO+:CM_IR_W] = irc_q;
    end
  endgenerate

endmodule
