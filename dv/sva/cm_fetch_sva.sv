// The checker samples rst_n in its disable conditions as well as its own reset.
/* verilator lint_off SYNCASYNCNET */
module cm_fetch_sva #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer HDR_W = 256
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire ctl_quiesce,
    input wire fet_idle,

    input wire [ 4:0] m_axi_a_arid,
    input wire [39:0] m_axi_a_araddr,
    input wire [ 7:0] m_axi_a_arlen,
    input wire [ 2:0] m_axi_a_arsize,
    input wire [ 1:0] m_axi_a_arburst,
    input wire        m_axi_a_arvalid,
    input wire        m_axi_a_arready,
    input wire [ 4:0] m_axi_a_rid,
    input wire        m_axi_a_rlast,
    input wire        m_axi_a_rvalid,
    input wire        m_axi_a_rready,

    input wire [ 4:0] m_axi_b_arid,
    input wire [39:0] m_axi_b_araddr,
    input wire [ 7:0] m_axi_b_arlen,
    input wire [ 2:0] m_axi_b_arsize,
    input wire [ 1:0] m_axi_b_arburst,
    input wire        m_axi_b_arvalid,
    input wire        m_axi_b_arready,
    input wire [ 4:0] m_axi_b_rid,
    input wire        m_axi_b_rlast,
    input wire        m_axi_b_rvalid,
    input wire        m_axi_b_rready,

    input wire [ 4:0] m_axi_c_arid,
    input wire [39:0] m_axi_c_araddr,
    input wire [ 7:0] m_axi_c_arlen,
    input wire [ 2:0] m_axi_c_arsize,
    input wire [ 1:0] m_axi_c_arburst,
    input wire        m_axi_c_arvalid,
    input wire        m_axi_c_arready,
    input wire [ 4:0] m_axi_c_rid,
    input wire        m_axi_c_rlast,
    input wire        m_axi_c_rvalid,
    input wire        m_axi_c_rready,

    input wire                  fet_smp_valid,
    input wire                  fet_smp_ready,
    input wire [           1:0] fet_smp_kind,
    input wire [     HDR_W-1:0] fet_smp_hdr,
    input wire [8*ANTENNAS-1:0] fet_smp_data,
    input wire                  fet_est_valid,
    input wire                  fet_est_ready,
    input wire [           1:0] fet_est_kind,
    input wire [     HDR_W-1:0] fet_est_hdr,
    input wire [          63:0] fet_est_clip,
    input wire [8*ANTENNAS-1:0] fet_est_data
);

  // Shared constant files, of which the checker uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire unused_prbs = PRBS[0];

  localparam integer REC_BEATS = 4 * LAYERS + LAYERS / 2 + 2;
  localparam integer BEAT_BYTES = ANTENNAS;
  localparam integer SIZE_CODE = $clog2(BEAT_BYTES);
  localparam [2:0] AR_SIZE = SIZE_CODE[2:0];
  localparam [39:0] BEAT_MASK = {8'd0, BEAT_BYTES - 1};
  localparam [12:0] BEAT_BYTES13 = BEAT_BYTES[12:0];

  function automatic bit in_window(input int waddr, input int read_ptr, input int free,
                                   input int depth);
    int held = depth - free;
    int span = (waddr >= read_ptr) ? waddr - read_ptr : waddr + depth - read_ptr;
    return span < held;
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  // AXI READ ADDRESS RULES, ONE BLOCK PER MANAGER
  `define CM_FETCH_AR_CHECKS(M) \
    ar_stable_``M : assert property (m_axi_``M``_arvalid && !m_axi_``M``_arready |=> \
        m_axi_``M``_arvalid && $stable({m_axi_``M``_arid, m_axi_``M``_araddr, m_axi_``M``_arlen})); \
    ar_page_``M : assert property (@(posedge clk) disable iff (!rst_n) \
        !m_axi_``M``_arvalid || ({1'b0, m_axi_``M``_araddr[11:0]} + \
        (({5'd0, m_axi_``M``_arlen} + 13'd1) * BEAT_BYTES13) <= 13'd4096)); \
    ar_align_``M : assert property (@(posedge clk) disable iff (!rst_n) \
        !m_axi_``M``_arvalid || ((m_axi_``M``_araddr & BEAT_MASK) == 40'd0)); \
    ar_form_``M : assert property (m_axi_``M``_arvalid |-> (m_axi_``M``_arburst == 2'b01) && \
        (m_axi_``M``_arsize == AR_SIZE)); \
    ar_quiet_``M : assert property (ctl_quiesce && !m_axi_``M``_arvalid |=> !m_axi_``M``_arvalid);

  `CM_FETCH_AR_CHECKS(a)
  `CM_FETCH_AR_CHECKS(b)
  `CM_FETCH_AR_CHECKS(c)
  `undef CM_FETCH_AR_CHECKS

  // ID UNIQUENESS AMONG OUTSTANDING BURSTS
  reg [31:0] busy_a_q, busy_b_q, busy_c_q;
  wire ar_a = m_axi_a_arvalid && m_axi_a_arready;
  wire ar_b = m_axi_b_arvalid && m_axi_b_arready;
  wire ar_c = m_axi_c_arvalid && m_axi_c_arready;
  wire rl_a = m_axi_a_rvalid && m_axi_a_rready && m_axi_a_rlast;
  wire rl_b = m_axi_b_rvalid && m_axi_b_rready && m_axi_b_rlast;
  wire rl_c = m_axi_c_rvalid && m_axi_c_rready && m_axi_c_rlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_a_q <= 32'd0;
      busy_b_q <= 32'd0;
      busy_c_q <= 32'd0;
    end else begin
      busy_a_q <= (busy_a_q | (ar_a ? (32'd1 << m_axi_a_arid) : 32'd0)) &
          ~(rl_a ? (32'd1 << m_axi_a_rid) : 32'd0);
      busy_b_q <= (busy_b_q | (ar_b ? (32'd1 << m_axi_b_arid) : 32'd0)) &
          ~(rl_b ? (32'd1 << m_axi_b_rid) : 32'd0);
      busy_c_q <= (busy_c_q | (ar_c ? (32'd1 << m_axi_c_arid) : 32'd0)) &
          ~(rl_c ? (32'd1 << m_axi_c_rid) : 32'd0);
    end
  end

  id_unique_a : assert property (@(posedge clk) disable iff (!rst_n) !ar_a || !busy_a_q[m_axi_a_arid]);
  id_unique_b : assert property (@(posedge clk) disable iff (!rst_n) !ar_b || !busy_b_q[m_axi_b_arid]);
  id_unique_c : assert property (@(posedge clk) disable iff (!rst_n) !ar_c || !busy_c_q[m_axi_c_arid]);
  idle_means_none : assert property (fet_idle |-> (busy_a_q | busy_b_q | busy_c_q) == 32'd0 &&
      !m_axi_a_arvalid && !m_axi_b_arvalid && !m_axi_c_arvalid);

  // RING OWNERSHIP
  // A write lands only in the reserved, unread window of its ring, and a reservation
  // never exceeds the free space.
  `define CM_FETCH_RING_CHECKS(M, DEPTH) \
    ring_window_``M : assert property (@(posedge clk) disable iff (!rst_n) \
        !u_mgr_``M.u_ring.we || in_window(int'(u_mgr_``M.u_ring.waddr), \
        int'(u_mgr_``M.u_ring.read_ptr_q), int'(u_mgr_``M.u_ring.free_q), DEPTH)); \
    ring_reserve_``M : assert property (@(posedge clk) disable iff (!rst_n) \
        !u_mgr_``M.u_ring.resv_valid || \
        (int'(u_mgr_``M.u_ring.resv_beats) <= int'(u_mgr_``M.u_ring.free_q))); \
    ring_read_``M : assert property (@(posedge clk) disable iff (!rst_n) \
        !u_mgr_``M.u_ring.re || (int'(u_mgr_``M.u_ring.free_q) < DEPTH));

  `CM_FETCH_RING_CHECKS(a, CM_FET_SRING_DEPTH)
  `CM_FETCH_RING_CHECKS(b, CM_FET_SRING_DEPTH)
  `CM_FETCH_RING_CHECKS(c, CM_FET_ERING_DEPTH)
  `undef CM_FETCH_RING_CHECKS

  // STREAM HANDSHAKES
  smp_hold : assert property (fet_smp_valid && !fet_smp_ready && !ctl_clear |=> fet_smp_valid &&
      $stable({fet_smp_kind, fet_smp_data}) &&
      ((fet_smp_kind != CM_KIND_HEAD) || $stable(fet_smp_hdr)));
  est_hold : assert property (fet_est_valid && !fet_est_ready && !ctl_clear |=> fet_est_valid &&
      $stable({fet_est_kind, fet_est_data}) &&
      ((fet_est_kind != CM_KIND_HEAD) || $stable({fet_est_hdr, fet_est_clip})));

  // ITEM COUNTS PER PRB
  function automatic [3:0] popcount14(input [13:0] bits);
    integer i;
    begin
      popcount14 = 4'd0;
      for (i = 0; i < 14; i = i + 1) popcount14 = popcount14 + {3'd0, bits[i]};
    end
  endfunction

  wire smp_take = fet_smp_valid && fet_smp_ready;
  wire est_take = fet_est_valid && fet_est_ready;
  wire smp_head = smp_take && (fet_smp_kind == CM_KIND_HEAD);
  wire est_head = est_take && (fet_est_kind == CM_KIND_HEAD);
  reg [9:0] smp_left_q;
  reg [5:0] smp_beat_q;
  reg [8:0] est_left_q;
  reg [6:0] est_rec_q;  // beats left in the record pair of the current update
  wire [1:0] est_upd = fet_est_hdr[CM_HDR_UPD_LO+:2];
  wire est_irc = (fet_est_hdr[CM_HDR_KP_LO+:CM_KP_W] != 4'd0);
  wire [8:0] est_job = REC_BEATS[8:0] + (est_irc ? CM_RES_BEATS[8:0] : 9'd0);
  reg est_irc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_left_q <= 10'd0;
      smp_beat_q <= 6'd0;
      est_left_q <= 9'd0;
      est_rec_q  <= 7'd0;
      est_irc_q  <= 1'b0;
    end else if (ctl_clear) begin
      smp_left_q <= 10'd0;
      smp_beat_q <= 6'd0;
      est_left_q <= 9'd0;
    end else begin
      if (smp_head) begin
        smp_left_q <= popcount14(fet_smp_hdr[CM_HDR_SYM_LO+:14]) * 10'd49;
        smp_beat_q <= 6'd0;
      end else if (smp_take) begin
        smp_left_q <= smp_left_q - 10'd1;
        smp_beat_q <= (smp_beat_q == 6'd48) ? 6'd0 : smp_beat_q + 6'd1;
      end
      if (est_head) begin
        est_left_q <= ({8'd0, est_upd[0]} + {8'd0, est_upd[1]}) * est_job;
        est_rec_q  <= est_job[6:0];
        est_irc_q  <= est_irc;
      end else if (est_take) begin
        est_left_q <= est_left_q - 9'd1;
        est_rec_q  <= (est_rec_q == 7'd1) ? (est_irc_q ? 7'(REC_BEATS + CM_RES_BEATS) : 7'(REC_BEATS))
            : est_rec_q - 7'd1;
      end
    end
  end

  smp_count : assert property (smp_head |-> smp_left_q == 10'd0);
  smp_no_extra : assert property (smp_take && !smp_head |-> smp_left_q != 10'd0);
  smp_kind : assert property (smp_take && !smp_head |->
      fet_smp_kind == ((smp_beat_q == 6'd0) ? CM_KIND_EXP : CM_KIND_DATA));
  est_count : assert property (est_head |-> est_left_q == 9'd0);
  est_no_extra : assert property (est_take && !est_head |-> est_left_q != 9'd0);
  est_kind : assert property (est_take && !est_head |-> fet_est_kind == CM_KIND_DATA);

  // Erased PRBs carry zero data.
  reg smp_zero_q, est_zero_q, est_fallback_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_zero_q <= 1'b0;
      est_zero_q <= 1'b0;
      est_fallback_q <= 1'b0;
    end else begin
      if (smp_head) smp_zero_q <= fet_smp_hdr[CM_HDR_ERASE];
      if (est_head) est_zero_q <= fet_est_hdr[CM_HDR_ERASE];
      if (est_head) est_fallback_q <= fet_est_hdr[CM_HDR_FALLBACK];
    end
  end

  // A PRB that fell back carries zero residual beats, and erasure excludes the fallback.
  est_fallback_zero : assert property (est_take && !est_head && est_fallback_q && est_irc_q &&
      est_rec_q <= 7'(CM_RES_BEATS) |-> fet_est_data == '0);
  est_fallback_irc : assert property (est_head && fet_est_hdr[CM_HDR_FALLBACK] |-> est_irc &&
      !fet_est_hdr[CM_HDR_ERASE]);
  smp_fallback_irc : assert property (smp_head && fet_smp_hdr[CM_HDR_FALLBACK] |->
      fet_smp_hdr[CM_HDR_KP_LO+:CM_KP_W] != 4'd0 && !fet_smp_hdr[CM_HDR_ERASE]);

  smp_erased_zero : assert property (smp_take && !smp_head && smp_zero_q |-> fet_smp_data == '0);
  est_erased_zero : assert property (est_take && !est_head && est_zero_q |-> fet_est_data == '0);
  est_erased_clip : assert property (est_head && fet_est_hdr[CM_HDR_ERASE] |-> fet_est_clip == 64'd0);

  cover_id_full_a : cover property (busy_a_q == 32'hFFFF_FFFF);
  cover_erase : cover property (smp_head && fet_smp_hdr[CM_HDR_RDERR]);
  cover_fallback : cover property (est_head && fet_est_hdr[CM_HDR_FALLBACK]);

endmodule

bind cm_fetch cm_fetch_sva #(
    .LAYERS  (LAYERS),
    .ANTENNAS(ANTENNAS),
    .PRBS    (PRBS),
    .HDR_W   (HDR_W)
) u_cm_fetch_sva (
    .*
);
