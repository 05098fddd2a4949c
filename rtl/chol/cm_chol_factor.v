// Factor buffer of cm_chol in column and row-parity banks, written in pairs and read by rows.
module cm_chol_factor #(
    parameter integer LAYERS = 16
) (
    clk,
    wr_en0,
    wr_i0,
    wr_j0,
    wr_data0,
    wr_en1,
    wr_i1,
    wr_j1,
    wr_data1,
    rd_en,
    rd_row,
    out_row
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_chol.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire wr_en0;
  input wire [CH_IDX_W-1:0] wr_i0;
  input wire [CH_IDX_W-1:0] wr_j0;
  input wire [63:0] wr_data0;
  input wire wr_en1;
  input wire [CH_IDX_W-1:0] wr_i1;
  input wire [CH_IDX_W-1:0] wr_j1;
  input wire [63:0] wr_data1;
  input wire rd_en;
  input wire [CH_IDX_W-1:0] rd_row;
  output reg [LAYERS*64-1:0] out_row;  // column j at [64j], zero above the diagonal

  localparam integer NL = LAYERS;

  // Words in the bank of column j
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

  // READ ROW
  reg [CH_IDX_W-1:0] row_q;

  always @(posedge clk) begin
    if (rd_en) begin
      row_q <= rd_row;
    end
  end

  // BANKS
  wire [63:0] bank_rdata[0:2*NL-1];

  genvar gj;
  genvar gp;
  generate
    for (gj = 0; gj < NL; gj = gj + 1) begin : g_col
      for (gp = 0; gp < 2; gp = gp + 1) begin : g_parity
        localparam integer DEPTH = (bank_rows(gj) > 1) ? bank_rows(gj) : 2;
        localparam integer ADDR_W = $clog2(DEPTH);
        localparam [CH_IDX_W-1:0] COL = gj;

        wire wr_hit0 = wr_en0 && (wr_j0 == COL) && (wr_i0[0] == gp);
        wire wr_hit1 = wr_en1 && (wr_j1 == COL) && (wr_i1[0] == gp);
        wire [CH_IDX_W-1:0] wr_row = wr_hit1 ? wr_i1 : wr_i0;
        // The word index is narrower than a row index.
        // verilator lint_off UNUSEDSIGNAL
        wire [CH_IDX_W-1:0] wr_addr = row_word(wr_row, gj);
        wire [CH_IDX_W-1:0] rd_addr = row_word(rd_row, gj);
        // verilator lint_on UNUSEDSIGNAL

        cm_ram_2p #(
            .WIDTH (64),
            .DEPTH (DEPTH),
            .ADDR_W(ADDR_W)
        ) u_bank (
            .clk  (clk),
            .we   (wr_hit0 || wr_hit1),
            .waddr(wr_addr[ADDR_W-1:0]),
            .wdata(wr_hit1 ? wr_data1 : wr_data0),
            .re   (rd_en && on_or_below(rd_row, gj) && (rd_row[0] == gp)),
            .raddr(rd_addr[ADDR_W-1:0]),
            .rdata(bank_rdata[2*gj+gp])
        );
      end
    end
  endgenerate

  // ROW ASSEMBLY
  integer j;

  always @(*) begin
    out_row = {NL * 64{1'b0}};
    for (j = 0; j < NL; j = j + 1) begin
      if (j <= row_q) out_row[64*j+:64] = bank_rdata[2*j+row_q[0]];
    end
  end

endmodule
