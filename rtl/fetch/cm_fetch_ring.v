// Reorder ring with reservation at issue and in-order reading.
module cm_fetch_ring #(
    parameter integer ANTENNAS = 64,
    parameter integer DEPTH = 1280,
    parameter integer RING_W = 11,
    parameter integer TILE_DEPTH_MAX = 64,
    parameter integer FREE_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // RESERVATION
    input  wire              resv_valid,
    input  wire [       8:0] resv_beats,
    output wire [RING_W-1:0] resv_base,
    output wire [FREE_W-1:0] free,

    // WRITE
    input wire                  we,
    input wire [    RING_W-1:0] waddr,
    input wire [8*ANTENNAS-1:0] wdata,

    // IN-ORDER READ
    input  wire                  re,
    output wire [8*ANTENNAS-1:0] rdata
);

  localparam integer DW = 8 * ANTENNAS;
  localparam integer RAM_AW = $clog2(DEPTH);

  reg [RING_W-1:0] resv_ptr_q;
  reg [RING_W-1:0] read_ptr_q;
  reg [FREE_W-1:0] free_q;

  // POINTERS AND SPACE
  wire [RING_W:0] resv_sum = {1'b0, resv_ptr_q} + {{(RING_W - 8) {1'b0}}, resv_beats};
  wire [RING_W-1:0] resv_next = (resv_sum >= DEPTH[RING_W:0]) ?
      resv_sum[RING_W-1:0] - DEPTH[RING_W-1:0] : resv_sum[RING_W-1:0];
  wire [RING_W-1:0] read_next = (read_ptr_q == DEPTH[RING_W-1:0] - 1'b1) ?
      {RING_W{1'b0}} : read_ptr_q + 1'b1;
  wire [FREE_W-1:0] resv_take = resv_valid ? {{(FREE_W - 9) {1'b0}}, resv_beats} : {FREE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_ptr_q <= {RING_W{1'b0}};
      read_ptr_q <= {RING_W{1'b0}};
      free_q     <= DEPTH[FREE_W-1:0];
    end else if (clear) begin
      resv_ptr_q <= {RING_W{1'b0}};
      read_ptr_q <= {RING_W{1'b0}};
      free_q     <= DEPTH[FREE_W-1:0];
    end else begin
      if (resv_valid) begin
        resv_ptr_q <= resv_next;
      end
      if (re) begin
        read_ptr_q <= read_next;
      end
      free_q <= free_q - resv_take + {{(FREE_W - 1) {1'b0}}, re};
    end
  end

  assign resv_base = resv_ptr_q;
  assign free = free_q;

  // STORAGE
  generate
    if (RAM_AW < RING_W) begin : g_narrow
      wire unused_waddr = ^waddr[RING_W-1:RAM_AW] ^ ^read_ptr_q[RING_W-1:RAM_AW];
    end
  endgenerate

  cm_ram_2p #(
      .WIDTH(DW),
      .DEPTH(DEPTH),
      .TILE_DEPTH_MAX(TILE_DEPTH_MAX)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr[RAM_AW-1:0]),
      .wdata(wdata),
      .re   (re),
      .raddr(read_ptr_q[RAM_AW-1:0]),
      .rdata(rdata)
  );

endmodule
