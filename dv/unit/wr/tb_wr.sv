module tb_wr_small;
  wr_bench #(
      .LAYERS  (4),
      .ANTENNAS(8),
      .PRBS    (6),
      .ALLOCS  (24)
  ) u_bench ();
endmodule

module tb_wr_prod;
  wr_bench #(
      .LAYERS  (16),
      .ANTENNAS(64),
      .PRBS    (273),
      .ALLOCS  (24)
  ) u_bench ();
endmodule

module tb_wr_allocs4;
  wr_bench #(
      .LAYERS  (4),
      .ANTENNAS(8),
      .PRBS    (6),
      .ALLOCS  (4)
  ) u_bench ();
endmodule
