// Two-port RAM wrapper: one write port and one read port, one cycle read latency.
// A read of the address written in the same cycle returns the old data.
module cm_ram_2p #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 256,
    // The 128-word register file is left out by default, because the router cannot reach
    // most of its pins without a spacing fault against its supply rails.
    parameter integer TILE_DEPTH_MAX = 64,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  // MACRO TABLE
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer KIND_32X46 = 0;
  localparam integer KIND_64X64 = 1;
  localparam integer KIND_128X64 = 2;
  localparam integer KINDS = 3;

  function integer tile_depth(input integer kind);
    case (kind)
      KIND_32X46: tile_depth = 32;
      KIND_64X64: tile_depth = 64;
      default: tile_depth = 128;
    endcase
  endfunction

  function integer tile_width(input integer kind);
    case (kind)
      KIND_32X46: tile_width = 46;
      default: tile_width = 64;
    endcase
  endfunction

  // Liberty area in thousandths of a square micron
  function integer tile_area(input integer kind);
    case (kind)
      KIND_32X46: tile_area = 82413;
      KIND_64X64: tile_area = 229324;
      default: tile_area = 275188;
    endcase
  endfunction

  function integer tiled_area(input integer kind, input integer width, input integer depth);
    tiled_area = ((depth + tile_depth(kind) - 1) / tile_depth(kind)) *
        ((width + tile_width(kind) - 1) / tile_width(kind)) * tile_area(kind);
  endfunction

  function integer cheapest_kind(input integer width, input integer depth);
    integer kind;
    reg allowed;
    reg cheaper;
    begin
      cheapest_kind = 0;
      for (kind = 1; kind < KINDS; kind = kind + 1) begin
        allowed = tile_depth(kind) <= TILE_DEPTH_MAX;
        cheaper = tiled_area(kind, width, depth) < tiled_area(cheapest_kind, width, depth);
        if (allowed && cheaper) begin
          cheapest_kind = kind;
        end
      end
    end
  endfunction

  // Word that a flop array reads for an address past its last word. Each address bit that,
  // with the bits above it, can only reach words past the end is ignored, so the read mux
  // needs no added logic.
  function integer fold_address(input integer address);
    integer bit_index;
    begin
      fold_address = address;
      for (bit_index = ADDR_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (fold_address[bit_index] && ((fold_address >> bit_index) << bit_index) >= DEPTH) begin
          fold_address = fold_address - (1 << bit_index);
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
      localparam integer SPAN = 1 << ADDR_W;

      reg  [WIDTH-1:0] mem_q    [0:DEPTH-1];
      wire [WIDTH-1:0] read_word[ 0:SPAN-1];
      reg  [WIDTH-1:0] rdata_q;

      // The read mux spans the whole address, so a read past the end has one value in
      // every tool.
      genvar word;
      for (word = 0; word < SPAN; word = word + 1) begin : g_word
        localparam integer SOURCE = fold_address(word);
        assign read_word[word] = mem_q[SOURCE];
      end

      always @(posedge clk) begin
        if (we) begin
          mem_q[waddr] <= wdata;
        end
        if (re) begin
          rdata_q <= read_word[raddr];
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macros
      // Register file macros rather than banked single-port RAMs: the users read and
      // write arbitrary words in the same cycle, and a bank conflict would need a stall
      // that this interface does not have. The register file reads ahead of its write
      // on the same edge, which gives the old data on a collision.

      // Addresses are widened by one tile address so that the row field is never empty
      // and the word field is never wider than the address.
      wire [     WIDE_ADDR_W-1:0] waddr_wide;
      wire [     WIDE_ADDR_W-1:0] raddr_wide;
      wire [     TILE_ADDR_W-1:0] write_word;
      wire [     TILE_ADDR_W-1:0] read_word;
      wire [          ADDR_W-1:0] write_row;
      wire [          ADDR_W-1:0] read_row;

      // The padding bits above WIDTH are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDTH+TILE_WIDTH-1:0] wdata_wide;
      wire [           PAD_W-1:0] read_mux   [0:ROWS];
      /* verilator lint_on UNUSEDSIGNAL */

      assign waddr_wide = {{TILE_ADDR_W{1'b0}}, waddr};
      assign raddr_wide = {{TILE_ADDR_W{1'b0}}, raddr};
      assign write_word = waddr_wide[TILE_ADDR_W-1:0];
      assign read_word  = raddr_wide[TILE_ADDR_W-1:0];
      assign write_row  = waddr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
      assign read_row   = raddr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
      assign wdata_wide = {{TILE_WIDTH{1'b0}}, wdata};

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [31:0] ROW_INDEX = row;
        wire write_enable;
        wire read_enable;
        wire [PAD_W-1:0] row_rdata;
        reg read_hit_q;  // this row gave the last read

        assign write_enable = we && (write_row == ROW_INDEX[ADDR_W-1:0]);
        assign read_enable  = re && (read_row == ROW_INDEX[ADDR_W-1:0]);

        always @(posedge clk) begin
          if (re) begin
            read_hit_q <= read_enable;
          end
        end

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [TILE_WIDTH-1:0] tile_wdata;
          wire [TILE_WIDTH-1:0] tile_rdata;

          assign tile_wdata = wdata_wide[column*TILE_WIDTH+:TILE_WIDTH];
          assign row_rdata[column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

          if (KIND == KIND_32X46) begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (read_word),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (write_word),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (read_word),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (write_word),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (read_word),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (write_word),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}})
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
