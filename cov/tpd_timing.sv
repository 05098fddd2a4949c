module cm_tpd_timing (
    input wire       clk,
    input wire       rst_n,
    input wire       in_req,
    input wire       issue_valid,
    input wire       readout_valid,
    input wire       store_fenced,
    input wire       tpd_x_valid,
    input wire       tpd_x_ready,
    input wire [1:0] tpd_x_kind,
    input wire [1:0] tpd_bank_busy
);

  localparam [1:0] HEAD = 2'd0;

  // Cycles since the synchronized reset rose, which is what the block's counter holds.
  longint unsigned count = 0;
  string last = "";

  always @(posedge clk) begin
    string flags;
    if (!rst_n) begin
      count = 0;
    end else begin
      flags = {in_req ? "I" : "-", store_fenced ? "F" : "-", issue_valid ? "P" : "-",
               readout_valid ? "R" : "-",
               tpd_x_valid && !tpd_x_ready ? (tpd_x_kind == HEAD ? "H" : "D") : "-",
               |tpd_bank_busy ? "B" : "-"};
      if (count == 0) $display("TPD_OFFSET %0d", tb_pkg::cycle - count);
      if (flags != last) $display("TPD %0d %s", count, flags);
      last = flags;
      count++;
    end
  end

endmodule

bind cm_tpd cm_tpd_timing u_cm_tpd_timing (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_req       (in_req),
    .issue_valid  (u_seq.iss_valid),
    .readout_valid(u_seq.ro_valid),
    .store_fenced (store_fenced),
    .tpd_x_valid  (tpd_x_valid),
    .tpd_x_ready  (tpd_x_ready),
    .tpd_x_kind   (tpd_x_kind),
    .tpd_bank_busy(tpd_bank_busy)
);

module cm_doorbell_timing (
    input wire        clk,
    input wire        rst_n,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready
);

  localparam [11:0] RING_HEAD = 12'h02C;

  always @(posedge clk) begin
    if (rst_n && s_axil_awvalid && s_axil_awready && s_axil_awaddr == RING_HEAD)
      $display("DOORBELL %0d", tb_pkg::cycle);
  end

endmodule

bind cm_top cm_doorbell_timing u_cm_doorbell_timing (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready)
);
