// Held matrices of cm_chol in column and row-parity banks, read as pairs with the pass loading.
module cm_chol_entry #(
    parameter integer LAYERS = 16
) (
    clk,
    wr_en,
    wr_ent,
    wr_row,
    wr_data,
    rd_en,
    rd_ent,
    rd_i0,
    rd_j0,
    rd_i1,
    rd_j1,
    rd_ev1,
    rd_erase,
    rd_delta0,
    rd_delta1,
    out_data
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_chol.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire wr_en;
  input wire [CH_ENT_W-1:0] wr_ent;
  input wire [CH_IDX_W-1:0] wr_row;
  input wire [LAYERS*64-1:0] wr_data;  // row entries, column j at [64j]
  input wire rd_en;
  input wire [CH_ENT_W-1:0] rd_ent;
  input wire [CH_IDX_W-1:0] rd_i0;
  input wire [CH_IDX_W-1:0] rd_j0;
  input wire [CH_IDX_W-1:0] rd_i1;
  input wire [CH_IDX_W-1:0] rd_j1;
  input wire rd_ev1;
  input wire rd_erase;
  input wire [32:0] rd_delta0;  // load - load0 of row i0, signed
  input wire [32:0] rd_delta1;
  output wire [127:0] out_data;  // slot 1 {Q, I}, then slot 0

  localparam integer NL = LAYERS;
  localparam integer BANKS = 2 * NL;
  localparam integer SEL_W = CH_IDX_W + 1;

  // Words of one matrix in the bank of column j
  function automatic integer bank_rows;
    input integer col;
    begin
      bank_rows = ((NL - 1) / 2) - (col / 2) + 1;
    end
  endfunction

  // Row at or below the diagonal of column col
  function automatic on_or_below;
    input [CH_IDX_W-1:0] row;
    input integer col;
    begin
      on_or_below = ({{(32 - CH_IDX_W) {1'b0}}, row} >= col);
    end
  endfunction

  // Word of a row in the bank of column col
  function automatic [CH_IDX_W-1:0] row_word;
    input [CH_IDX_W-1:0] row;
    input integer col;
    // verilator lint_off UNUSEDSIGNAL
    reg [31:0] word;
    // verilator lint_on UNUSEDSIGNAL
    begin
      word = ({{(32 - CH_IDX_W) {1'b0}}, row} >> 1) - (col / 2);
      row_word = word[CH_IDX_W-1:0];
    end
  endfunction

  // First word of an entry in a bank of the given rows per matrix
  function automatic [31:0] ent_base;
    input [CH_ENT_W-1:0] ent;
    input [31:0] rows;
    begin
      ent_base = {{(32 - CH_ENT_W) {1'b0}}, ent} * rows;
    end
  endfunction

  // READ SIDEBAND
  reg [SEL_W-1:0] sel0_q;
  reg [SEL_W-1:0] sel1_q;
  reg diag0_q;
  reg diag1_q;
  reg ev1_q;
  reg erase_q;
  reg signed [32:0] delta0_q;
  reg signed [32:0] delta1_q;

  always @(posedge clk) begin
    if (rd_en) begin
      sel0_q   <= {rd_j0, rd_i0[0]};
      sel1_q   <= {rd_j1, rd_i1[0]};
      diag0_q  <= (rd_i0 == rd_j0);
      diag1_q  <= (rd_i1 == rd_j1);
      ev1_q    <= rd_ev1;
      erase_q  <= rd_erase;
      delta0_q <= rd_delta0;
      delta1_q <= rd_delta1;
    end
  end

  // BANKS
  wire [63:0] bank_rdata[0:BANKS-1];

  genvar gj;
  genvar gp;
  generate
    for (gj = 0; gj < NL; gj = gj + 1) begin : g_col
      for (gp = 0; gp < 2; gp = gp + 1) begin : g_parity
        localparam integer ROWS = bank_rows(gj);
        localparam integer DEPTH = CH_ENTRIES * ROWS;
        localparam integer ADDR_W = $clog2(DEPTH);
        localparam [CH_IDX_W-1:0] COL = gj;
        localparam [31:0] ROWS32 = ROWS;

        wire wr_hit = wr_en && on_or_below(wr_row, gj) && (wr_row[0] == gp);
        wire [CH_IDX_W-1:0] wr_word = row_word(wr_row, gj);
        wire rd_hit0 = (rd_j0 == COL) && (rd_i0[0] == gp);
        wire rd_hit1 = rd_ev1 && (rd_j1 == COL) && (rd_i1[0] == gp);
        wire [CH_IDX_W-1:0] rd_row = rd_hit1 ? rd_i1 : rd_i0;
        wire [CH_IDX_W-1:0] rd_word = row_word(rd_row, gj);

        // Entry base plus word; the high bits are zero by construction.
        // verilator lint_off UNUSEDSIGNAL
        wire [31:0] wr_addr = ent_base(wr_ent, ROWS32) + {{(32 - CH_IDX_W) {1'b0}}, wr_word};
        wire [31:0] rd_addr = ent_base(rd_ent, ROWS32) + {{(32 - CH_IDX_W) {1'b0}}, rd_word};
        // verilator lint_on UNUSEDSIGNAL

        cm_ram_2p #(
            .WIDTH (64),
            .DEPTH (DEPTH),
            .ADDR_W(ADDR_W)
        ) u_bank (
            .clk  (clk),
            .we   (wr_hit),
            .waddr(wr_addr[ADDR_W-1:0]),
            .wdata(wr_data[64*gj+:64]),
            .re   (rd_en && (rd_hit0 || rd_hit1)),
            .raddr(rd_addr[ADDR_W-1:0]),
            .rdata(bank_rdata[2*gj+gp])
        );
      end
    end
  endgenerate

  // PAIR WITH THE PASS LOADING ON ITS DIAGONAL
  function automatic [63:0] load_entry;
    input [63:0] entry;
    input diag;
    input signed [32:0] delta;
    reg signed [33:0] sum;
    begin
      sum = $signed({{2{entry[31]}}, entry[31:0]}) + $signed({delta[32], delta});
      if (!diag) load_entry = entry;
      else if (sum > 34'sh07fffffff) load_entry = {32'd0, 32'h7fffffff};
      else if (sum < -34'sh080000000) load_entry = {32'd0, 32'h80000000};
      else load_entry = {32'd0, sum[31:0]};
    end
  endfunction

  wire [63:0] slot0 = load_entry(bank_rdata[sel0_q], diag0_q, delta0_q);
  wire [63:0] slot1 = load_entry(bank_rdata[sel1_q], diag1_q, delta1_q);

  assign out_data = erase_q ? 128'd0 : {ev1_q ? slot1 : 64'd0, slot0};

endmodule
