module cm_formal_dtp (
    clk,
    rst_in_n,
    tpd_x_valid,
    tpd_x_kind,
    tpd_x_nprb,
    dt_llr_ready
);

  `include "cm_defs.vh"

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_dtp.rst_n;  // the unit's staged reset
  input wire tpd_x_valid;
  input wire [1:0] tpd_x_kind;
  input wire [8:0] tpd_x_nprb;
  input wire dt_llr_ready;

  // UNIT UNDER PROOF
  // Only the PRB count of the chunk word steers the framing, so the other fields and the
  // REs are tied off.
  reg [CM_CHK_W-1:0] chunk;

  always @(*) begin
    chunk = {CM_CHK_W{1'b0}};
    chunk[CM_CHK_NPRB_LO+:9] = tpd_x_nprb;
  end

  wire tpd_x_ready;
  wire dt_llr_valid;
  wire [1:0] dt_llr_kind;

  cm_demap_tp u_dtp (
      .clk               (clk),
      .rst_in_n          (rst_in_n),
      .ctl_clear         (1'b0),
      .ctl_cfg_evm_thresh(16'd0),
      .tpd_x_valid       (tpd_x_valid),
      .tpd_x_ready       (tpd_x_ready),
      .tpd_x_kind        (tpd_x_kind),
      .tpd_x_chk         (chunk),
      .tpd_x_data        (256'd0),
      .dt_llr_valid      (dt_llr_valid),
      .dt_llr_ready      (dt_llr_ready),
      .dt_llr_kind       (dt_llr_kind),
      .dt_llr_chk        (),
      .dt_llr_data       (),
      .dt_llr_sat        (),
      .dt_llr_zero       (),
      .dt_llr_flags      ()
  );

  // RESET
  reg init_q = 1'b1;
  reg run_q = 1'b0;

  always @(posedge clk) begin
    init_q <= 1'b0;
    run_q  <= rst_n;
  end

  // ENVIRONMENT
  // The readout sends heads and data items only, of chunks of 1 to 6 PRBs.
  always @(*) begin
    if (init_q) assume (!rst_in_n);
    else assume (rst_in_n);
    if (tpd_x_valid) assume (tpd_x_kind == CM_KIND_HEAD || tpd_x_kind == CM_KIND_DATA);
    if (tpd_x_valid && tpd_x_kind == CM_KIND_HEAD) assume (tpd_x_nprb != 9'd0 && tpd_x_nprb <= 9'd6);
  end

  // WAIT FOR THE OUTPUT
  // Counts the cycles in a row with no output item while an item is offered or held inside.
  localparam integer GAP = `DTP_GAP;

  wire holding = (|u_dtp.tok_valid_q) || u_dtp.side_pending_q;
  reg [4:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 5'd0;
    end else begin
      wait_q <= (!dt_llr_valid && (tpd_x_valid || holding)) ? wait_q + 5'd1 : 5'd0;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_q && rst_n) begin
      if (run_q) assert (u_dtp.alive_q);
      assert (wait_q <= GAP);
      if (dt_llr_valid) assert (!u_dtp.u_out_skid.skid_valid_q || u_dtp.u_out_skid.out_valid_q);
    end
  end

`ifdef COVER
  always @(*) begin
    if (!init_q && rst_n) cover (wait_q == GAP);
  end
`endif

endmodule
