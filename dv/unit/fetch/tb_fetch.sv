module tb_fetch_small;
  fetch_bench #(
      .LAYERS  (4),
      .ANTENNAS(8),
      .PRBS    (6),
      .SLOTS   (8),
      .PRBS_PER_SLOT(6)
  ) u_bench ();
endmodule

// The size that is laid out, with the rings tiled from the 64-word register file
module tb_fetch_layout;
  fetch_bench #(
      .LAYERS  (4),
      .ANTENNAS(8),
      .PRBS    (6),
      .SLOTS   (8),
      .PRBS_PER_SLOT(6),
      .RING_TILE_DEPTH_MAX(64)
  ) u_bench ();
endmodule

module tb_fetch_prod;
  fetch_bench #(
      .LAYERS  (16),
      .ANTENNAS(64),
      .PRBS    (273),
      .SLOTS   (6),
      .PRBS_PER_SLOT(8)
  ) u_bench ();
endmodule
