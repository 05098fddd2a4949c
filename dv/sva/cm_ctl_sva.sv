// Properties sample the reset that the design uses asynchronously, as checkers must.
/* verilator lint_off SYNCASYNCNET */
module cm_ctl_sva #(
    parameter integer LAYERS = 16,
    parameter integer BANK_W = 5418,
    parameter integer HDR_W  = 256
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,

    // AXI4-LITE
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,

    // STREAMS
    input wire             ctl_drd_valid,
    input wire             ctl_drd_ready,
    input wire [     39:0] ctl_drd_addr,
    input wire [     10:0] ctl_drd_bytes,
    input wire             ctl_cmd_valid,
    input wire             ctl_cmd_ready,
    input wire [HDR_W-1:0] ctl_cmd_hdr,
    input wire             ctl_slot_valid,
    input wire             ctl_slot_ready,
    input wire             ctl_slot_bank,
    input wire             ctl_slot_empty,
    input wire             ctl_cqe_valid,
    input wire             ctl_cqe_ready,
    input wire [     39:0] ctl_cqe_addr,
    input wire [    255:0] ctl_cqe_data,
    input wire             wr_cqe_done,
    input wire             wr_done_valid,
    input wire             wr_done_ready,

    // BANKS
    input wire [2*BANK_W-1:0] ctl_tab,
    input wire [         1:0] ctl_abort,
    input wire [         5:0] bank_state,
    input wire                wr_prb_retire,
    input wire                wr_prb_retire_bank,
    input wire [         1:0] wr_abort_ack,
    input wire [         1:0] tpd_bank_busy,
    input wire                tab_write,
    input wire                fill_bank,

    // MMSE-IRC RECORD WRITE
    input wire        irc_write,
    input wire [15:0] irc_gamma,
    input wire [15:0] irc_gm,
    input wire [ 5:0] irc_gexp
);

  // Constant file of the unit: most of its names are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HDR_BANK = 0;

  // BANK STATES
  wire [2:0] state0 = bank_state[2:0];
  wire [2:0] state1 = bank_state[5:3];

  function automatic bit is_live(input [2:0] state);
    return (state == CM_BANK_LIVE) || (state == CM_BANK_DRAIN) || (state == CM_BANK_ABORT);
  endfunction

  wire [1:0] live = {is_live(state1), is_live(state0)};
  wire [2:0] fill_state = fill_bank ? state1 : state0;
  wire cmd_bank = ctl_cmd_hdr[HDR_BANK];

  // CHECKER-SIDE COUNTS
  // Commands issued and retired per bank since its slot started, and abort acknowledges.
  reg [15:0] issued_q[0:1];
  reg [15:0] retired_q[0:1];
  reg [1:0] ack_seen_q;
  reg [1:0] slot_open_q;
  reg cqe_inflight_q;
  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        issued_q[bank]  <= 16'd0;
        retired_q[bank] <= 16'd0;
      end
      ack_seen_q     <= 2'b00;
      slot_open_q    <= 2'b00;
      cqe_inflight_q <= 1'b0;
    end else if (ctl_clear) begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        issued_q[bank]  <= 16'd0;
        retired_q[bank] <= 16'd0;
      end
      ack_seen_q     <= 2'b00;
      slot_open_q    <= 2'b00;
      cqe_inflight_q <= 1'b0;
    end else begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        if (ctl_slot_valid && ctl_slot_ready && (ctl_slot_bank == bank[0])) begin
          issued_q[bank]    <= 16'd0;
          retired_q[bank]   <= 16'd0;
          ack_seen_q[bank]  <= 1'b0;
          slot_open_q[bank] <= 1'b1;
        end else begin
          if (ctl_cmd_valid && ctl_cmd_ready && (cmd_bank == bank[0])) begin
            issued_q[bank] <= issued_q[bank] + 16'd1;
          end
          if (wr_prb_retire && (wr_prb_retire_bank == bank[0])) begin
            retired_q[bank] <= retired_q[bank] + 16'd1;
          end
          if (wr_abort_ack[bank] && ctl_abort[bank]) begin
            ack_seen_q[bank] <= 1'b1;
          end
          if (!live[bank]) begin
            slot_open_q[bank] <= 1'b0;
          end
        end
      end
      if (ctl_cqe_valid && ctl_cqe_ready) begin
        cqe_inflight_q <= 1'b1;
      end else if (wr_cqe_done) begin
        cqe_inflight_q <= 1'b0;
      end
    end
  end

  // Release condition of an aborted bank as the checker counts it.
  wire [1:0] release_ok;

  assign release_ok[0] = (ack_seen_q[0] || wr_abort_ack[0]) && (issued_q[0] == retired_q[0]) &&
      !tpd_bank_busy[0];
  assign release_ok[1] = (ack_seen_q[1] || wr_abort_ack[1]) && (issued_q[1] == retired_q[1]) &&
      !tpd_bank_busy[1];

  // Multi-cycle properties run in simulation; proofs take the one-expression forms below.
`ifndef FORMAL

  // AXI4-LITE HANDSHAKES
  // A two-state random start can hold the synchronized reset asserted from time zero.
  // Its registers then see no reset edge and clear only at the first clock edge, so the
  // reset checks start at the second edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) after_first_edge <= 1'b1;

  a_axil_quiet_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |->
      !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid));
  a_axil_aw_w_together :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == s_axil_wready);
  a_axil_aw_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready |-> (s_axil_awvalid && s_axil_wvalid));
  a_axil_ar_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> s_axil_arvalid);
  a_axil_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid && !s_axil_bready) |=> s_axil_bvalid);
  a_axil_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_rvalid && !s_axil_rready) |=> (s_axil_rvalid && $stable(
      s_axil_rdata
  )));
  a_axil_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00));
  a_axil_no_b_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid && !s_axil_bready) |-> !s_axil_awready);
  a_axil_no_r_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_rvalid && !s_axil_rready) |-> !s_axil_arready);

  // DESCRIPTOR READS
  // The hold checks name ctl_clear in the antecedent. In disable iff it is read at its
  // current value, which excuses the cycle before the clear and not the clear cycle.
  a_drd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_drd_valid && !ctl_drd_ready && !ctl_clear) |=>
      (ctl_drd_valid && $stable(
      ctl_drd_addr
  ) && $stable(
      ctl_drd_bytes
  )));
  a_drd_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_drd_valid |-> (ctl_drd_bytes != 11'd0) && (ctl_drd_bytes <= 11'd1024));

  // PRB COMMANDS
  // A command may be withdrawn without a handshake only when its bank is aborted, or
  // after the clear cycle, whose offer both ends drop.
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_cmd_valid && !ctl_cmd_ready && !ctl_clear) |=>
      ((ctl_cmd_valid && $stable(
      ctl_cmd_hdr
  )) || ctl_abort[$past(
      cmd_bank
  )]));
  a_cmd_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cmd_valid |-> !ctl_abort[cmd_bank]);
  a_cmd_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_cmd_valid |-> slot_open_q[cmd_bank] && live[cmd_bank]);
  a_cmd_flags_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_cmd_valid |-> ctl_cmd_hdr[5:3] == 3'b000 && !ctl_cmd_hdr[CM_HDR_FALLBACK]);

  // INTERFERENCE COLUMNS
  // K_p = min(K_max, NL - L_p, 12), with K_max zero in the IRC record when MMSE-IRC is off.
  function automatic integer kp_rule(input [3:0] k_max, input [15:0] layer_mask);
    integer count;
    integer kp;
    count = 0;
    for (int k = 0; k < 16; k++) count += layer_mask[k];
    kp = k_max;
    if (LAYERS - count < kp) kp = LAYERS - count;
    if (kp > 12) kp = 12;
    return kp;
  endfunction

  wire [3:0] cmd_kp = ctl_cmd_hdr[CM_HDR_KP_LO+:CM_KP_W];
  wire [3:0] cmd_k_max = ctl_tab[cmd_bank*BANK_W+CM_IR_LO+CM_IR_KMAX_LO+:4];

  a_cmd_kp_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cmd_valid |-> cmd_kp == kp_rule(
      cmd_k_max, ctl_cmd_hdr[CM_HDR_LMASK_LO+:16]
  ));
  c_cmd_kp_room :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_cmd_valid && cmd_kp != 4'd0 && cmd_kp < cmd_k_max);

  // SLOT START
  a_slot_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_slot_valid && !ctl_slot_ready && !ctl_clear) |=>
      (ctl_slot_valid && $stable(
      ctl_slot_bank
  ) && $stable(
      ctl_slot_empty
  )));
  a_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_slot_valid |-> live[ctl_slot_bank]);

  // TABLE BANKS
  a_bank0_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) live[0] |=> (!live[0] || $stable(
      ctl_tab[0+:BANK_W]
  )));
  a_bank1_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) live[1] |=> (!live[1] || $stable(
      ctl_tab[BANK_W+:BANK_W]
  )));
  a_fill_only_free :
  assert property (@(posedge clk) disable iff (!rst_n) tab_write |-> fill_state == CM_BANK_FILL);
  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((state0 == CM_BANK_READY) && (state1 == CM_BANK_READY)));

  // ABORT AND RELEASE
  a_abort_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_abort[0] |-> state0 == CM_BANK_ABORT) and (ctl_abort[1] |-> state1 == CM_BANK_ABORT));
  a_abort_from_running0 :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) $rose(
      ctl_abort[0]
  ) |-> $past(
      state0 == CM_BANK_LIVE || state0 == CM_BANK_DRAIN
  ));
  a_abort_from_running1 :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) $rose(
      ctl_abort[1]
  ) |-> $past(
      state1 == CM_BANK_LIVE || state1 == CM_BANK_DRAIN
  ));
  a_release_after_abort0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_abort[0] && !ctl_clear ##1 !ctl_abort[0]) |->
      $past(
      release_ok[0]
  ));
  a_release_after_abort1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_abort[1] && !ctl_clear ##1 !ctl_abort[1]) |->
      $past(
      release_ok[1]
  ));
  // A soft reset frees the banks one cycle after its clear pulse.
  reg clear_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_late_q <= 1'b0;
    end else begin
      clear_late_q <= ctl_clear;
    end
  end

  a_release_normal0 :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_late_q)
      ((state0 == CM_BANK_LIVE || state0 == CM_BANK_DRAIN) ##1 state0 == CM_BANK_FREE) |->
      $past(
      wr_done_valid && wr_done_ready
  ));
  a_release_normal1 :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_late_q)
      ((state1 == CM_BANK_LIVE || state1 == CM_BANK_DRAIN) ##1 state1 == CM_BANK_FREE) |->
      $past(
      wr_done_valid && wr_done_ready
  ));

  // COMPLETION ENTRIES
  a_cqe_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_cqe_valid && !ctl_cqe_ready && !ctl_clear) |=>
      (ctl_cqe_valid && $stable(
      ctl_cqe_addr
  ) && $stable(
      ctl_cqe_data
  )));
  a_cqe_one_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_cqe_valid && cqe_inflight_q));
  a_cqe_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cqe_valid |-> ctl_cqe_addr[4:0] == 5'd0);

  // VIRTUAL-COLUMN SCALE
  // gm 2^gexp must be within the numerics' relative bound of 2.5e-5 of sqrt(gamma/12),
  // with gm in [2^15, 2^16) and gexp from -23 to -15.
  always @(posedge clk) begin
    if (rst_n && irc_write) begin
      automatic int  exponent = $signed(irc_gexp);
      automatic real want = $sqrt(real'(irc_gamma) / 4096.0 / 12.0);
      automatic real got = real'(irc_gm) * (2.0 ** exponent);
      automatic real error = (got > want) ? (got - want) / want : (want - got) / want;
      a_gamma_scale :
      assert (irc_gm[15] && exponent >= -23 && exponent <= -15 && error < 2.5e-5)
      else $error("gamma %0d gives gm %0d gexp %0d, error %g", irc_gamma, irc_gm, exponent, error);
    end
  end

`endif

  // ONE-EXPRESSION FORMS FOR PROOFS
  f_cmd_not_aborted :
  assert property (@(posedge clk) !rst_n || !(ctl_cmd_valid && ctl_abort[cmd_bank]));
  f_abort_live :
  assert property (@(posedge clk) !rst_n || ((!ctl_abort[0] || state0 == CM_BANK_ABORT) &&
      (!ctl_abort[1] || state1 == CM_BANK_ABORT)));
  f_fill_only_free :
  assert property (@(posedge clk) !rst_n || !tab_write || fill_state == CM_BANK_FILL);
  f_cqe_one_inflight :
  assert property (@(posedge clk) !rst_n || !(ctl_cqe_valid && cqe_inflight_q));
  f_cmd_after_slot :
  assert property (@(posedge clk) !rst_n || !ctl_cmd_valid || (slot_open_q[cmd_bank] &&
      live[cmd_bank]));

`ifdef FORMAL
  // Proofs start in reset.
  reg formal_first_q = 1'b1;

  always @(posedge clk) begin
    formal_first_q <= 1'b0;
  end

  always @(*) begin
    if (formal_first_q) begin
      assume (!rst_n);
    end
  end
`else

  // COVER
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ctl_abort[0]));
  c_cmd_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_cmd_valid && !ctl_cmd_ready);
  c_both_live :
  cover property (@(posedge clk) disable iff (!rst_n) live == 2'b11);

`endif

endmodule

bind cm_ctl cm_ctl_sva #(
    .LAYERS(LAYERS),
    .BANK_W(CM_BANK_W),
    .HDR_W (CM_HDR_W)
) u_cm_ctl_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_clear         (ctl_clear),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .ctl_drd_valid     (ctl_drd_valid),
    .ctl_drd_ready     (ctl_drd_ready),
    .ctl_drd_addr      (ctl_drd_addr),
    .ctl_drd_bytes     (ctl_drd_bytes),
    .ctl_cmd_valid     (ctl_cmd_valid),
    .ctl_cmd_ready     (ctl_cmd_ready),
    .ctl_cmd_hdr       (ctl_cmd_hdr),
    .ctl_slot_valid    (ctl_slot_valid),
    .ctl_slot_ready    (ctl_slot_ready),
    .ctl_slot_bank     (ctl_slot_bank),
    .ctl_slot_empty    (ctl_slot_empty),
    .ctl_cqe_valid     (ctl_cqe_valid),
    .ctl_cqe_ready     (ctl_cqe_ready),
    .ctl_cqe_addr      (ctl_cqe_addr),
    .ctl_cqe_data      (ctl_cqe_data),
    .wr_cqe_done       (wr_cqe_done),
    .wr_done_valid     (wr_done_valid),
    .wr_done_ready     (wr_done_ready),
    .ctl_tab           (ctl_tab),
    .ctl_abort         (ctl_abort),
    .bank_state        (bank_state),
    .wr_prb_retire     (wr_prb_retire),
    .wr_prb_retire_bank(wr_prb_retire_bank),
    .wr_abort_ack      (wr_abort_ack),
    .tpd_bank_busy     (tpd_bank_busy),
    .tab_write         (tab_write),
    .fill_bank         (fill_bank),
    .irc_write         (slot_we && irc_enable),
    .irc_gamma         (u_tab.gamma_q),
    .irc_gm            (u_tab.gm),
    .irc_gexp          (u_tab.gexp)
);
