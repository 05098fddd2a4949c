module cm_formal_kp (
    clk,
    rst_n,
    clear,
    quiesce,
    tab,
    ready_valid,
    ready_bank,
    abort,
    ctl_slot_ready,
    ctl_cmd_ready
);

  localparam integer LAYERS = 4;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_ctl.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire [2*CM_BANK_W-1:0] tab;
  input wire ready_valid;
  input wire ready_bank;
  input wire [1:0] abort;
  input wire ctl_slot_ready;
  input wire ctl_cmd_ready;

  // UNIT UNDER PROOF
  wire ctl_cmd_valid;
  wire [CM_HDR_W-1:0] ctl_cmd_hdr;

  cm_ctl_sched #(
      .LAYERS(LAYERS),
      .ALLOCS(ALLOCS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .quiesce       (quiesce),
      .tab           (tab),
      .ready_valid   (ready_valid),
      .ready_bank    (ready_bank),
      .abort         (abort),
      .go_live       (),
      .live_bank     (),
      .wseq_we       (),
      .wseq_value    (),
      .ctl_slot_valid(),
      .ctl_slot_ready(ctl_slot_ready),
      .ctl_slot_bank (),
      .ctl_slot_empty(),
      .slot_sent     (),
      .ctl_cmd_valid (ctl_cmd_valid),
      .ctl_cmd_ready (ctl_cmd_ready),
      .ctl_cmd_hdr   (ctl_cmd_hdr),
      .cmd_issued    (),
      .sched_done    ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ENVIRONMENT
  // Validation admits only layer indices below the build's layer count.
  wire [CM_BANK_W-1:0] live_tab = u_sched.live_tab;
  wire load = u_sched.state_q == 3'd1;
  integer v;
  integer p;

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (load) begin
      for (v = 0; v < ALLOCS; v = v + 1) begin
        for (p = 0; p < CM_MAX_ALLOC_LAYERS; p = p + 1) begin
          if (p < live_tab[CM_SR_W+v*CM_AR_W+CM_AR_NLAY_LO+:3]) begin
            assume (live_tab[CM_SR_W+v*CM_AR_W+CM_AR_LAYERS_LO+4*p+:4] < LAYERS);
          end
        end
      end
    end
  end

  // K_MAX OF THE LIVE SLOT
  reg [3:0] k_max_ref;

  always @(posedge clk) begin
    if (load) k_max_ref <= live_tab[CM_IR_LO+CM_IR_KMAX_LO+:4];
  end

  // REFERENCE
  // K_p = min(K_max, NL - L_p, 12) with L_p the layers of the command's own mask.
  function automatic [3:0] kp_of;
    input [3:0] k_max;
    input [15:0] lmask;
    integer i;
    reg [4:0] count;
    reg [4:0] room;
    reg [4:0] kp;
    begin
      count = 5'd0;
      for (i = 0; i < 16; i = i + 1) count = count + {4'd0, lmask[i]};
      room = LAYERS[4:0] - count;
      kp = {1'b0, k_max};
      if (room < kp) kp = room;
      if (kp > 5'd12) kp = 5'd12;
      kp_of = kp[3:0];
    end
  endfunction

  wire [2:0] state = u_sched.state_q;
  wire loaded_q = (state != 3'd0) && (state != 3'd1);
  wire [15:0] cmd_lmask = ctl_cmd_hdr[CM_HDR_LMASK_LO+:16];
  wire [3:0] cmd_kp = ctl_cmd_hdr[CM_HDR_KP_LO+:CM_KP_W];

  // HELPER INVARIANTS
  always @(*) begin
    if (!init_q && rst_n && loaded_q) begin
      assert (u_sched.k_max_q == k_max_ref);
      for (v = 0; v < ALLOCS; v = v + 1) assert ((u_sched.mask_q[v] & ~16'h000f) == 16'd0);
      if (state != 3'd2) assert ((u_sched.layers_q & ~16'h000f) == 16'd0);
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_q && rst_n && ctl_cmd_valid) begin
      assert (cmd_kp == kp_of(k_max_ref, cmd_lmask));
    end
  end

`ifdef COVER
  always @(*) begin
    if (!init_q) cover (ctl_cmd_valid && cmd_kp == 4'd2 && k_max_ref == 4'd5);
  end
`endif

endmodule
