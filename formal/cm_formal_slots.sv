module cm_formal_slots (
    clk,
    rst_n,
    clear,
    ctl_tab,
    ctl_abort,
    floor_code,
    fet_est_valid,
    fet_est_kind,
    fet_est_hdr,
    fet_est_clip,
    fet_est_data,
    slot_free
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_cond.vh"

  localparam integer NA = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer SLOTS = CM_COND_SLOTS;
  localparam integer SM_W = CM_COND_SM_W;
  localparam integer IRC_W = NA * 4 + 2 * CM_KP_W + 1 + CM_GM_W + CM_GEXP_W;
  localparam integer IRC_KV_LO = NA * 4;
  localparam integer IRC_KP_LO = IRC_KV_LO + CM_KP_W;
  localparam integer IRC_FB = IRC_KP_LO + CM_KP_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [15:0] floor_code;
  input wire fet_est_valid;
  input wire [1:0] fet_est_kind;
  input wire [CM_HDR_W-1:0] fet_est_hdr;
  input wire [63:0] fet_est_clip;
  input wire [DW-1:0] fet_est_data;
  input wire [SLOTS-1:0] slot_free;

  // UNIT UNDER PROOF
  wire fet_est_ready;
  wire alloc;
  wire [1:0] alloc_slot;
  wire [SLOTS*SM_W-1:0] meta_flat;
  wire [SLOTS*IRC_W-1:0] irc_flat;

  cm_cond_rx #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .ctl_tab       (ctl_tab),
      .ctl_abort     (ctl_abort),
      .floor_code    (floor_code),
      .fet_est_valid (fet_est_valid),
      .fet_est_ready (fet_est_ready),
      .fet_est_kind  (fet_est_kind),
      .fet_est_hdr   (fet_est_hdr),
      .fet_est_clip  (fet_est_clip),
      .fet_est_data  (fet_est_data),
      .slot_free     (slot_free),
      .alloc         (alloc),
      .alloc_slot    (alloc_slot),
      .fill_now      (),
      .fill_now_slot (),
      .fill_late     (),
      .fill_late_slot(),
      .raw_we        (),
      .raw_addr      (),
      .raw_wdata     (),
      .exp_we        (),
      .exp_addr      (),
      .exp_wdata     (),
      .res_we        (),
      .res_addr      (),
      .res_wdata     (),
      .meta_flat     (meta_flat),
      .irc_flat      (irc_flat),
      .res_in        (),
      .factor_flat   (),
      .shift_flat    (),
      .nfloor_flat   ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // PRB HEADS AND THEIR SLOTS
  // The head of a PRB is the first beat the unit takes after the PRB's last slot.
  wire head_take = fet_est_valid && fet_est_ready && (u_rx.state_q == 2'd0);
  reg seen_q;
  reg [1:0] umask_q;
  reg erase_q;
  reg [CM_KP_W-1:0] kp_q;
  reg fb_q;
  reg [1:0] allocs_q;
  reg [1:0] ring_q;

  wire [1:0] head_umask = fet_est_hdr[CM_HDR_UPD_LO+:2];
  wire head_erase = fet_est_hdr[CM_HDR_ERASE] || ctl_abort[fet_est_hdr[CM_HDR_BANK]];
  wire [1:0] expected = (umask_q == 2'b11) ? 2'd2 : 2'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q   <= 1'b0;
      allocs_q <= 2'd0;
      ring_q   <= 2'd0;
    end else if (clear) begin
      seen_q   <= 1'b0;
      allocs_q <= 2'd0;
      ring_q   <= 2'd0;
    end else begin
      if (head_take) begin
        seen_q   <= 1'b1;
        allocs_q <= 2'd0;
      end else if (alloc) begin
        allocs_q <= allocs_q + 2'd1;
      end
      if (alloc) ring_q <= (ring_q == SLOTS - 1) ? 2'd0 : ring_q + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (head_take) begin
      umask_q <= head_umask;
      erase_q <= head_erase;
      kp_q    <= fet_est_hdr[CM_HDR_KP_LO+:CM_KP_W];
      fb_q    <= fet_est_hdr[CM_HDR_FALLBACK];
    end
  end

  // REFERENCE SLOT RECORD
  // Slot n of a PRB holds its n-th used update, or the PRB alone when it has none.
  wire none = umask_q == 2'b00;
  wire ref_upd = (umask_q == 2'b10) ? 1'b1 : allocs_q[0];
  wire ref_last = none || (allocs_q == expected - 2'd1);
  wire [CM_KP_W-1:0] ref_kv = (erase_q || fb_q) ? {CM_KP_W{1'b0}} : kp_q;

  reg check_q;
  reg [1:0] check_slot_q;
  reg [SM_W-1:0] want_meta_q;
  reg [3*CM_KP_W-1:0] want_irc_q;
  reg want_fb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_q <= 1'b0;
    else check_q <= alloc && !clear;
  end

  always @(posedge clk) begin
    if (alloc) begin
      check_slot_q <= alloc_slot;
      want_meta_q <= {SM_W{1'b0}};
      want_meta_q[CM_COND_SM_NONE] <= none;
      want_meta_q[CM_COND_SM_LAST] <= ref_last;
      want_meta_q[CM_COND_SM_UIDX] <= allocs_q[0];
      want_meta_q[CM_COND_SM_UPD] <= ref_upd;
      want_meta_q[CM_COND_SM_ERASE] <= erase_q;
      want_irc_q <= {kp_q, ref_kv, kp_q};
      want_fb_q <= fb_q;
    end
  end

  wire [SM_W-1:0] got_meta = meta_flat[check_slot_q*SM_W+:SM_W];
  wire [IRC_W-1:0] got_irc = irc_flat[check_slot_q*IRC_W+:IRC_W];
  wire [CM_HDR_W-1:0] got_hdr = got_meta[CM_COND_SM_HDR+:CM_HDR_W];

  // HELPER INVARIANTS
  wire [1:0] state = u_rx.state_q;

  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      assert (ring_q < SLOTS);
      if (state == 2'd2) assert (u_rx.ptr_q == ((ring_q == 2'd0) ? SLOTS - 1 : ring_q - 2'd1));
      else assert (u_rx.ptr_q == ring_q);
      assert (state != 2'd3);
      if (state != 2'd0) begin
        assert (seen_q);
        assert (u_rx.umask_q == umask_q && u_rx.erase_q == erase_q);
        assert (u_rx.kp_q == kp_q && u_rx.fallback_q == fb_q);
        assert (u_rx.hdr_q[CM_HDR_KP_LO+:CM_KP_W] == kp_q);
        assert (u_rx.hdr_q[CM_HDR_FALLBACK] == fb_q && u_rx.hdr_q[CM_HDR_ERASE] == erase_q);
      end
      if (state == 2'd1) begin
        assert (allocs_q < expected);
        assert ((none || u_rx.upd_q == ref_upd) && u_rx.uidx_q == allocs_q[0]);
      end
      if (state == 2'd2) begin
        assert (allocs_q != 2'd0 && allocs_q <= expected && !none);
        assert (u_rx.upd_q == ((umask_q == 2'b10) ? 1'b1 : allocs_q[1]));
        assert (u_rx.uidx_q == (allocs_q == 2'd2));
      end
      if (state == 2'd0 && seen_q) assert (allocs_q == expected);
      if (seen_q && !none) assert (allocs_q <= expected);
      if (none) assert (allocs_q <= 2'd1);
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      // slots are taken in ring order, one per used update, or one for a PRB without one
      if (alloc) begin
        assert (alloc_slot == ring_q);
        assert (state == 2'd1 && allocs_q < expected);
      end
      if (head_take && seen_q) assert (allocs_q == expected);

      // the record of each slot
      if (check_q) begin
        assert (got_meta[CM_COND_SM_NONE] == want_meta_q[CM_COND_SM_NONE]);
        assert (got_meta[CM_COND_SM_LAST] == want_meta_q[CM_COND_SM_LAST]);
        assert (got_meta[CM_COND_SM_ERASE] == want_meta_q[CM_COND_SM_ERASE]);
        if (!want_meta_q[CM_COND_SM_NONE]) begin
          assert (got_meta[CM_COND_SM_UIDX] == want_meta_q[CM_COND_SM_UIDX]);
          assert (got_meta[CM_COND_SM_UPD] == want_meta_q[CM_COND_SM_UPD]);
        end
        assert (got_hdr[CM_HDR_ERASE] == want_meta_q[CM_COND_SM_ERASE]);
        assert (got_irc[IRC_KV_LO+:CM_KP_W] == want_irc_q[CM_KP_W+:CM_KP_W]);
        assert (got_irc[IRC_KP_LO+:CM_KP_W] == want_irc_q[0+:CM_KP_W]);
        assert (got_irc[IRC_FB] == want_fb_q);
        assert (got_hdr[CM_HDR_KP_LO+:CM_KP_W] == want_irc_q[0+:CM_KP_W]);
        assert (got_hdr[CM_HDR_FALLBACK] == want_fb_q);
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (!init_q && rst_n && !clear) cover (check_q && want_meta_q[CM_COND_SM_UIDX] && want_irc_q[CM_KP_W+:CM_KP_W] != 0);
  end
`endif

endmodule
