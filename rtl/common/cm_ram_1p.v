// Single-port RAM wrapper with one cycle read latency; a write returns no data.
module cm_ram_1p #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // MACRO TABLE
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer KIND_256X32 = 0;
  localparam integer KIND_128X64 = 1;
  localparam integer KIND_64X256 = 2;
  localparam integer KIND_256X256 = 3;
  localparam integer KIND_2048X39 = 4;
  localparam integer KINDS = 5;

  function integer tile_depth(input integer kind);
    case (kind)
      KIND_256X32: tile_depth = 256;
      KIND_128X64: tile_depth = 128;
      KIND_64X256: tile_depth = 64;
      KIND_256X256: tile_depth = 256;
      default: tile_depth = 2048;
    endcase
  endfunction

  function integer tile_width(input integer kind);
    case (kind)
      KIND_256X32: tile_width = 32;
      KIND_128X64: tile_width = 64;
      KIND_64X256: tile_width = 256;
      KIND_256X256: tile_width = 256;
      default: tile_width = 39;
    endcase
  endfunction

  // Liberty area in thousandths of a square micron
  function integer tile_area(input integer kind);
    case (kind)
      KIND_256X32: tile_area = 343985;
      KIND_128X64: tile_area = 343985;
      KIND_64X256: tile_area = 1517411;
      KIND_256X256: tile_area = 2751883;
      default: tile_area = 3353857;
    endcase
  endfunction

  function integer tiled_area(input integer kind, input integer width, input integer depth);
    tiled_area = ((depth + tile_depth(kind) - 1) / tile_depth(kind)) *
        ((width + tile_width(kind) - 1) / tile_width(kind)) * tile_area(kind);
  endfunction

  function integer cheapest_kind(input integer width, input integer depth);
    integer kind;
    begin
      cheapest_kind = 0;
      for (kind = 1; kind < KINDS; kind = kind + 1) begin
        if (tiled_area(kind, width, depth) < tiled_area(cheapest_kind, width, depth)) begin
          cheapest_kind = kind;
        end
      end
    end
  endfunction

  // TILING
  localparam integer KIND = cheapest_kind(WIDTH, DEPTH);
  localparam integer TILE_DEPTH = tile_depth(KIND);
  localparam integer TILE_WIDTH = tile_width(KIND);
  localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer PAD_W = COLUMNS * TILE_WIDTH;
  localparam integer WIDE_ADDR_W = ADDR_W + TILE_ADDR_W;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_q[addr] <= wdata;
          end else begin
            rdata_q <= mem_q[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macros
      // Addresses are widened by one tile address so that the row field is never empty
      // and the word field is never wider than the address.
      wire [     WIDE_ADDR_W-1:0] addr_wide;
      wire [     TILE_ADDR_W-1:0] word;
      wire [          ADDR_W-1:0] row_addr;

      // The padding bits above WIDTH are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDTH+TILE_WIDTH-1:0] wdata_wide;
      wire [           PAD_W-1:0] read_mux   [0:ROWS];
      /* verilator lint_on UNUSEDSIGNAL */

      assign addr_wide  = {{TILE_ADDR_W{1'b0}}, addr};
      assign word       = addr_wide[TILE_ADDR_W-1:0];
      assign row_addr   = addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
      assign wdata_wide = {{TILE_WIDTH{1'b0}}, wdata};

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [31:0] ROW_INDEX = row;
        wire             select;
        wire [PAD_W-1:0] row_rdata;
        reg              read_hit_q;  // this row gave the last read

        assign select = en && (row_addr == ROW_INDEX[ADDR_W-1:0]);

        always @(posedge clk) begin
          if (en && !we) begin
            read_hit_q <= select;
          end
        end

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [TILE_WIDTH-1:0] tile_wdata;
          wire [TILE_WIDTH-1:0] tile_rdata;

          assign tile_wdata = wdata_wide[column*TILE_WIDTH+:TILE_WIDTH];
          assign row_rdata[column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

          if (KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_tile (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_tile (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_64X256) begin : g_64x256
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_256X256) begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        end

        // Read row select
        assign read_mux[row+1] = read_mux[row] | (row_rdata & {PAD_W{read_hit_q}});
      end

      assign read_mux[0] = {PAD_W{1'b0}};
      assign rdata = read_mux[ROWS][WIDTH-1:0];
    end
  endgenerate

endmodule
