module tb_wpath_small;
  wpath_bench #(
      .LAYERS  (4),
      .ANTENNAS(8)
  ) u_bench ();
endmodule

module tb_wpath_prod;
  wpath_bench #(
      .LAYERS  (16),
      .ANTENNAS(64)
  ) u_bench ();
endmodule
