// AXI4 read manager with an ID free list, trackers and a timeout scan.
module cm_fetch_rdm #(
    parameter integer ANTENNAS = 64,
    parameter integer RING_DEPTH = 1280,
    parameter integer ADDR_W = 40,
    parameter integer ID_W = 5,
    parameter integer CTX_W = 3,
    parameter integer RING_W = 11
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire quiesce,
    input wire [15:0] cfg_timeout,

    // BURST REQUESTS
    input  wire              req_valid,
    output wire              req_ready,
    input  wire [ADDR_W-1:0] req_addr,
    input  wire [       7:0] req_len,
    input  wire [       1:0] req_kind,
    input  wire [ CTX_W-1:0] req_ctx,
    input  wire [RING_W-1:0] req_ptr,
    input  wire [       1:0] req_group,
    input  wire              req_final,

    // AXI4 READ MANAGER
    output wire [      ID_W-1:0] m_axi_arid,
    output wire [    ADDR_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    input  wire [      ID_W-1:0] m_axi_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,

    // LANDED BEATS
    output wire                  beat_valid,
    output wire [           1:0] beat_kind,
    output wire [     CTX_W-1:0] beat_ctx,
    output wire [    RING_W-1:0] beat_ptr,
    output wire [           1:0] beat_group,
    output wire                  beat_last,
    output wire                  beat_final,
    output wire                  beat_err,
    output wire [8*ANTENNAS-1:0] beat_data,

    // TIMEOUTS
    output wire             tmo_valid,
    output wire [      1:0] tmo_kind,
    output wire [CTX_W-1:0] tmo_ctx,

    output wire idle
);

  // Shared constant files, of which each module uses a few names.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_fetch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = 8 * ANTENNAS;
  localparam integer SIZE_CODE = $clog2(ANTENNAS);
  localparam [1:0] BURST_INCR = 2'b01;

  // ID FREE LIST
  reg     [CM_FET_IDS-1:0] busy_q;
  reg     [CM_FET_IDS-1:0] timed_out_q;
  reg     [      ID_W-1:0] alloc_id;
  wire                     any_free = ~&busy_q;
  integer                  i;

  always @* begin
    alloc_id = {ID_W{1'b0}};
    for (i = CM_FET_IDS - 1; i >= 0; i = i - 1) begin
      if (!busy_q[i]) begin
        alloc_id = i[ID_W-1:0];
      end
    end
  end

  // ADDRESS CHANNEL
  reg              arvalid_q;
  reg [  ID_W-1:0] arid_q;
  reg [ADDR_W-1:0] araddr_q;
  reg [       7:0] arlen_q;

  assign req_ready = !quiesce && any_free && (!arvalid_q || m_axi_arready);
  wire req_fire = req_valid && req_ready;

  assign m_axi_arid    = arid_q;
  assign m_axi_araddr  = araddr_q;
  assign m_axi_arlen   = arlen_q;
  assign m_axi_arsize  = SIZE_CODE[2:0];
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arvalid = arvalid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
      arid_q    <= {ID_W{1'b0}};
      araddr_q  <= {ADDR_W{1'b0}};
      arlen_q   <= 8'd0;
    end else if (clear) begin
      arvalid_q <= 1'b0;
    end else if (req_fire) begin
      arvalid_q <= 1'b1;
      arid_q    <= alloc_id;
      araddr_q  <= req_addr;
      arlen_q   <= req_len;
    end else if (m_axi_arready) begin
      arvalid_q <= 1'b0;
    end
  end

  // TRACKER FIELDS
  // Written when the ID is handed out, so they need no reset.
  reg [        RING_W-1:0] ptr_q                                   [0:CM_FET_IDS-1];
  reg [               1:0] group_q                                 [0:CM_FET_IDS-1];
  reg [               1:0] kind_q                                  [0:CM_FET_IDS-1];
  reg [         CTX_W-1:0] ctx_q                                   [0:CM_FET_IDS-1];
  reg                      final_q                                 [0:CM_FET_IDS-1];
  reg [CM_FET_STAMP_W-1:0] stamp_q                                 [0:CM_FET_IDS-1];
  reg [CM_FET_STAMP_W-1:0] now_q;

  // READ DATA INPUT STAGE
  reg                      rready_q;
  reg                      r_valid_q;
  reg [          ID_W-1:0] r_id_q;
  reg [    CM_FET_IDS-1:0] r_hot_q;  // decoded rid of a valid beat
  reg [            DW-1:0] r_data_q;
  reg                      r_err_q;
  reg                      r_last_q;

  assign m_axi_rready = rready_q;
  wire unused_resp = m_axi_rresp[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q    <= {ID_W{1'b0}};
      r_hot_q   <= {CM_FET_IDS{1'b0}};
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      r_valid_q <= m_axi_rvalid && rready_q;
      r_id_q <= m_axi_rid;
      r_hot_q   <= (m_axi_rvalid && rready_q) ? ({{(CM_FET_IDS - 1) {1'b0}}, 1'b1} << m_axi_rid) :
          {CM_FET_IDS{1'b0}};
      r_err_q <= m_axi_rresp[1];  // SLVERR or DECERR
      r_last_q <= m_axi_rlast;
    end
  end

  always @(posedge clk) begin
    r_data_q <= m_axi_rdata;
  end

  // The tracker is read through the decoded rid, which keeps the read, the increment and
  // the write back of the slot pointer within one cycle.
  reg [RING_W-1:0] sel_ptr;
  reg [1:0] sel_group;
  reg [1:0] sel_kind;
  reg [CTX_W-1:0] sel_ctx;
  reg sel_final;
  reg sel_drop;
  integer e;
  integer w;
  always @* begin
    sel_ptr   = {RING_W{1'b0}};
    sel_group = 2'd0;
    sel_kind  = 2'd0;
    sel_ctx   = {CTX_W{1'b0}};
    sel_final = 1'b0;
    sel_drop  = 1'b0;
    for (e = 0; e < CM_FET_IDS; e = e + 1) begin
      if (r_hot_q[e]) begin
        sel_ptr   = sel_ptr | ptr_q[e];
        sel_group = sel_group | group_q[e];
        sel_kind  = sel_kind | kind_q[e];
        sel_ctx   = sel_ctx | ctx_q[e];
        sel_final = sel_final | final_q[e];
        sel_drop  = sel_drop | timed_out_q[e] | !busy_q[e];
      end
    end
  end

  wire [RING_W:0] ptr_inc = {1'b0, sel_ptr} + 1'b1;
  wire [RING_W-1:0] ptr_next = (ptr_inc == RING_DEPTH[RING_W:0]) ?
      {RING_W{1'b0}} : ptr_inc[RING_W-1:0];
  wire r_drop = sel_drop;
  wire r_free = r_valid_q && r_last_q;

  // TIMEOUT SCAN
  // One entry is checked per cycle, so a hung burst is seen at most 32 cycles after
  // its deadline. A last beat in the input stage wins over an expiry of the same entry.
  reg [ID_W-1:0] scan_q;
  wire [CM_FET_STAMP_W-1:0] scan_age = now_q - stamp_q[scan_q];
  wire scan_expire = (cfg_timeout != 16'd0) && busy_q[scan_q] && !timed_out_q[scan_q] &&
      (scan_age >= {{(CM_FET_STAMP_W - 16) {1'b0}}, cfg_timeout}) &&
      !(r_free && (r_id_q == scan_q));

  // TRACKER CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= {CM_FET_IDS{1'b0}};
      timed_out_q <= {CM_FET_IDS{1'b0}};
      now_q       <= {CM_FET_STAMP_W{1'b0}};
      scan_q      <= {ID_W{1'b0}};
    end else if (clear) begin
      busy_q      <= {CM_FET_IDS{1'b0}};
      timed_out_q <= {CM_FET_IDS{1'b0}};
      now_q       <= {CM_FET_STAMP_W{1'b0}};
      scan_q      <= {ID_W{1'b0}};
    end else begin
      now_q  <= now_q + 1'b1;
      scan_q <= scan_q + 1'b1;
      if (req_fire) begin
        busy_q[alloc_id]      <= 1'b1;
        timed_out_q[alloc_id] <= 1'b0;
      end
      if (r_free) begin
        busy_q[r_id_q] <= 1'b0;
      end
      if (scan_expire) begin
        timed_out_q[scan_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (req_fire) begin
      ptr_q[alloc_id]   <= req_ptr;
      group_q[alloc_id] <= req_group;
      kind_q[alloc_id]  <= req_kind;
      ctx_q[alloc_id]   <= req_ctx;
      final_q[alloc_id] <= req_final;
      stamp_q[alloc_id] <= now_q;
    end
    for (w = 0; w < CM_FET_IDS; w = w + 1) begin
      if (r_hot_q[w] && !r_drop) begin
        ptr_q[w]   <= ptr_next;
        group_q[w] <= sel_group + 1'b1;
      end
    end
  end

  // BEAT AND TIMEOUT EVENTS
  reg              beat_valid_q;
  reg [       1:0] beat_kind_q;
  reg [ CTX_W-1:0] beat_ctx_q;
  reg [RING_W-1:0] beat_ptr_q;
  reg [       1:0] beat_group_q;
  reg              beat_last_q;
  reg              beat_final_q;
  reg              beat_err_q;
  reg [    DW-1:0] beat_data_q;
  reg              tmo_valid_q;
  reg [       1:0] tmo_kind_q;
  reg [ CTX_W-1:0] tmo_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_kind_q  <= 2'd0;
      beat_ctx_q   <= {CTX_W{1'b0}};
      beat_ptr_q   <= {RING_W{1'b0}};
      beat_group_q <= 2'd0;
      beat_last_q  <= 1'b0;
      beat_final_q <= 1'b0;
      beat_err_q   <= 1'b0;
      tmo_valid_q  <= 1'b0;
      tmo_kind_q   <= 2'd0;
      tmo_ctx_q    <= {CTX_W{1'b0}};
    end else if (clear) begin
      beat_valid_q <= 1'b0;
      tmo_valid_q  <= 1'b0;
    end else begin
      beat_valid_q <= r_valid_q && !r_drop;
      beat_kind_q  <= sel_kind;
      beat_ctx_q   <= sel_ctx;
      beat_ptr_q   <= sel_ptr;
      beat_group_q <= sel_group;
      beat_last_q  <= r_last_q;
      beat_final_q <= sel_final;
      beat_err_q   <= r_err_q;
      tmo_valid_q  <= scan_expire;
      tmo_kind_q   <= kind_q[scan_q];
      tmo_ctx_q    <= ctx_q[scan_q];
    end
  end

  always @(posedge clk) begin
    beat_data_q <= r_data_q;
  end

  assign beat_valid = beat_valid_q;
  assign beat_kind  = beat_kind_q;
  assign beat_ctx   = beat_ctx_q;
  assign beat_ptr   = beat_ptr_q;
  assign beat_group = beat_group_q;
  assign beat_last  = beat_last_q;
  assign beat_final = beat_final_q;
  assign beat_err   = beat_err_q;
  assign beat_data  = beat_data_q;
  assign tmo_valid  = tmo_valid_q;
  assign tmo_kind   = tmo_kind_q;
  assign tmo_ctx    = tmo_ctx_q;
  assign idle       = ~|busy_q;

endmodule
