module wr_bench #(
    parameter integer LAYERS = 4,
    parameter integer ANTENNAS = 8,
    parameter integer PRBS = 6,
    parameter integer ALLOCS = 24
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"

  localparam integer BEAT = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer NSLOT = 24;
  localparam integer MAXA = 24;
  localparam longint WATCHDOG = 4_000_000;
  localparam real TP_RATE_MIN = 0.85;  // beats a cycle, at 90% wready
  localparam longint LLR_REGION = 64'h10_0000_0000 >> 4;
  localparam longint RPT_REGION = 64'h20_0000_0000 >> 4;
  localparam longint CQ_REGION = 64'h30_0000_0000 >> 4;
  localparam integer USYM0 = 2;
  localparam integer USYM1 = 11;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;

  // Reset is low from time zero, so the writer's reset stage starts unknown and the
  // registers behind it would see no falling edge before the first clock edge. The stage
  // is pulsed once to give them one.
  initial begin
    force u_dut.u_rst_stage.stage_q = 1'b1;
    #0.1 force u_dut.u_rst_stage.stage_q = 1'b0;
    #0.1 release u_dut.u_rst_stage.stage_q;
  end
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
  int errors = 0;

  // DUT SIGNALS
  logic ctl_clear = 1'b0;
  logic ctl_quiesce = 1'b0;
  wire wr_idle;
  wire [3:0] awid;
  wire [39:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awvalid;
  logic awready = 1'b0;
  wire [DW-1:0] wdata;
  wire [BEAT-1:0] wstrb;
  wire wlast;
  wire wvalid;
  logic wready = 1'b0;
  logic [3:0] bid = 4'd0;
  logic [1:0] bresp = 2'd0;
  logic bvalid = 1'b0;
  wire bready;
  logic [TAB_W-1:0] ctl_tab = '0;
  logic [1:0] ctl_abort = 2'b00;
  logic ctl_slot_valid = 1'b0;
  wire ctl_slot_ready;
  logic ctl_slot_bank = 1'b0;
  logic ctl_slot_empty = 1'b0;
  wire wr_prb_retire;
  wire wr_prb_retire_bank;
  wire [1:0] wr_abort_ack;
  wire wr_done_valid;
  logic wr_done_ready = 1'b0;
  wire [7:0] wr_done_slot;
  wire [15:0] wr_done_wrerr;
  wire [15:0] wr_done_erased;
  wire [7:0] wr_done_flags;
  logic ctl_cqe_valid = 1'b0;
  wire ctl_cqe_ready;
  logic [39:0] ctl_cqe_addr = '0;
  logic [255:0] ctl_cqe_data = '0;
  wire wr_cqe_done;
  wire wr_cqe_err;
  logic dm_valid = 1'b0;
  wire dm_ready;
  logic [1:0] dm_kind = '0;
  logic [255:0] dm_hdr = '0;
  logic [3:0] dm_sym = '0;
  logic [LAYERS-1:0] dm_lvalid = '0;
  logic [LAYERS*64-1:0] dm_data = '0;
  logic [LAYERS*8-1:0] dm_sat = '0;
  logic [LAYERS*8-1:0] dm_zero = '0;
  logic [7:0] dm_flags = '0;
  logic dt_valid = 1'b0;
  wire dt_ready;
  logic [1:0] dt_kind = '0;
  logic [63:0] dt_chk = '0;
  logic [511:0] dt_data = '0;
  logic [15:0] dt_sat = '0;
  logic [15:0] dt_zero = '0;
  logic [7:0] dt_flags = '0;
  logic sol_valid = 1'b0;
  wire sol_ready;
  logic [CM_INFO_IRC_W-1:0] sol_info = '0;
  logic [LAYERS*32-1:0] sol_sinr = '0;
  logic [LAYERS*16-1:0] sol_mu = '0;
  logic [LAYERS-1:0] sol_drop = '0;
  logic [CM_VDROP_W-1:0] sol_vdrop = '0;
  logic cond_valid = 1'b0;
  wire cond_ready;
  logic [255:0] cond_hdr = '0;
  logic [63:0] cond_clip = '0;
  logic [63:0] cond_dead = '0;
  logic [63:0] cond_nfloor = '0;
  logic [63:0] cond_pa = '0;

  cm_wr #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .ALLOCS  (ALLOCS)
  ) u_dut (
      .clk               (clk),
      .rst_in_n          (rst_n),
      .ctl_clear         (ctl_clear),
      .ctl_quiesce       (ctl_quiesce),
      .wr_idle           (wr_idle),
      .m_axi_w_awid      (awid),
      .m_axi_w_awaddr    (awaddr),
      .m_axi_w_awlen     (awlen),
      .m_axi_w_awsize    (awsize),
      .m_axi_w_awburst   (awburst),
      .m_axi_w_awvalid   (awvalid),
      .m_axi_w_awready   (awready),
      .m_axi_w_wdata     (wdata),
      .m_axi_w_wstrb     (wstrb),
      .m_axi_w_wlast     (wlast),
      .m_axi_w_wvalid    (wvalid),
      .m_axi_w_wready    (wready),
      .m_axi_w_bid       (bid),
      .m_axi_w_bresp     (bresp),
      .m_axi_w_bvalid    (bvalid),
      .m_axi_w_bready    (bready),
      .ctl_tab           (ctl_tab),
      .ctl_abort         (ctl_abort),
      .ctl_slot_valid    (ctl_slot_valid),
      .ctl_slot_ready    (ctl_slot_ready),
      .ctl_slot_bank     (ctl_slot_bank),
      .ctl_slot_empty    (ctl_slot_empty),
      .wr_prb_retire     (wr_prb_retire),
      .wr_prb_retire_bank(wr_prb_retire_bank),
      .wr_abort_ack      (wr_abort_ack),
      .wr_done_valid     (wr_done_valid),
      .wr_done_ready     (wr_done_ready),
      .wr_done_slot      (wr_done_slot),
      .wr_done_wrerr     (wr_done_wrerr),
      .wr_done_erased    (wr_done_erased),
      .wr_done_flags     (wr_done_flags),
      .ctl_cqe_valid     (ctl_cqe_valid),
      .ctl_cqe_ready     (ctl_cqe_ready),
      .ctl_cqe_addr      (ctl_cqe_addr),
      .ctl_cqe_data      (ctl_cqe_data),
      .wr_cqe_done       (wr_cqe_done),
      .wr_cqe_err        (wr_cqe_err),
      .dm_llr_valid      (dm_valid),
      .dm_llr_ready      (dm_ready),
      .dm_llr_kind       (dm_kind),
      .dm_llr_hdr        (dm_hdr),
      .dm_llr_sym        (dm_sym),
      .dm_llr_lvalid     (dm_lvalid),
      .dm_llr_data       (dm_data),
      .dm_llr_sat        (dm_sat),
      .dm_llr_zero       (dm_zero),
      .dm_llr_flags      (dm_flags),
      .dt_llr_valid      (dt_valid),
      .dt_llr_ready      (dt_ready),
      .dt_llr_kind       (dt_kind),
      .dt_llr_chk        (dt_chk),
      .dt_llr_data       (dt_data),
      .dt_llr_sat        (dt_sat),
      .dt_llr_zero       (dt_zero),
      .dt_llr_flags      (dt_flags),
      .sol_rpt_valid     (sol_valid),
      .sol_rpt_ready     (sol_ready),
      .sol_rpt_info      (sol_info),
      .sol_rpt_sinr      (sol_sinr),
      .sol_rpt_mu        (sol_mu),
      .sol_rpt_drop      (sol_drop),
      .sol_rpt_vdrop     (sol_vdrop),
      .cond_rpt_valid    (cond_valid),
      .cond_rpt_ready    (cond_ready),
      .cond_rpt_hdr      (cond_hdr),
      .cond_rpt_clip     (cond_clip),
      .cond_rpt_dead     (cond_dead),
      .cond_rpt_nfloor   (cond_nfloor),
      .cond_rpt_pa       (cond_pa)
  );

  // HANDSHAKE COUNTERS
  // The driver threads change inputs only at falling edges and learn of a handshake from
  // these counters, so the result does not depend on the simulator's scheduling. They use
  // blocking assignments, because Verilator keeps the first of two nonblocking writes to
  // one signal in a time step of a suspended process, which dropped valid between items.
  int dm_taken = 0, dt_taken = 0, sol_taken = 0, cond_taken = 0, slot_taken = 0, cqe_taken = 0;
  always @(posedge clk) begin
    if (dm_valid && dm_ready) dm_taken++;
    if (dt_valid && dt_ready) dt_taken++;
    if (sol_valid && sol_ready) sol_taken++;
    if (cond_valid && cond_ready) cond_taken++;
    if (ctl_slot_valid && ctl_slot_ready) slot_taken++;
    if (ctl_cqe_valid && ctl_cqe_ready) cqe_taken++;
  end

  // SLOT CONFIGURATION
  typedef enum int {
    AK_ACTIVE,
    AK_ZFILL,
    AK_BAD
  } alloc_kind_e;

  int n_slots = 0;
  int tp_rate_slot = -1;  // slot whose DFT-s-OFDM write rate is checked
  int s_bank[NSLOT];
  int s_nalloc[NSLOT];
  int s_abort_at[NSLOT];
  int s_empty[NSLOT];
  int s_err_pct[NSLOT];
  int s_erase_pct[NSLOT];
  int s_reset_at[NSLOT];  // PRB at which a soft (0) or hard (1) reset hits the slot
  int s_reset_kind[NSLOT];
  bit s_abort_settled[NSLOT];  // abort only after every PRB sent so far has retired
  int s_gain0[NSLOT];  // layer sent with gain 0 and the dropped flag on every W set
  bit s_late_sums[NSLOT];  // records of the last PRB only after its LLRs are answered
  int s_side_wait[NSLOT];  // cycles before each DFT-s-OFDM side item
  bit s_b_wide[NSLOT];  // B 1 to 120 cycles after a burst's last beat, not 4 to 60
  int s_quiet_at[NSLOT];  // PRB sent only once allocation 0 is written and answered
  bit s_irc[NSLOT];  // MMSE-IRC on
  longint late_records_at[NSLOT];
  bit early_report[int];
  bit [63:0] s_health[NSLOT];
  string s_name[NSLOT];
  alloc_kind_e a_kind[NSLOT][MAXA];
  int a_p0[NSLOT][MAXA];
  int a_n[NSLOT][MAXA];
  int a_nu[NSLOT][MAXA];
  int a_lay[NSLOT][MAXA][4];
  int a_mod[NSLOT][MAXA];
  int a_tp[NSLOT][MAXA];
  bit [13:0] a_map[NSLOT][MAXA];
  int a_reason[NSLOT][MAXA];
  longint a_base[NSLOT][MAXA];
  longint a_rpt[NSLOT][MAXA];
  longint next_llr = LLR_REGION << 4;
  longint next_rpt = RPT_REGION << 4;
  longint next_cq = CQ_REGION << 4;

  // SCOREBOARD STATE
  int owner[longint];  // byte address -> slot * 10000 + alloc * 10 + kind
  int wcnt[longint];
  byte unsigned mem[longint];
  int e_sat[NSLOT][MAXA][4];
  int e_lz[NSLOT][MAXA][4];
  int e_pb[NSLOT][MAXA];
  int e_db[NSLOT][MAXA];
  int e_er[NSLOT][MAXA];
  int e_we[NSLOT][MAXA];
  int e_nset[NSLOT][MAXA];
  longint e_sinr[NSLOT][MAXA][4];
  longint e_mu[NSLOT][MAXA][4];
  bit [3:0] e_drop[NSLOT][MAXA];
  bit [63:0] e_clip[NSLOT][MAXA];
  bit [63:0] e_dead[NSLOT][MAXA];
  bit [63:0] e_nf[NSLOT][MAXA];
  // MMSE-IRC report fields
  int e_kp_min[NSLOT][MAXA];  // -1 before the first unerased PRB
  int e_fallback[NSLOT][MAXA];
  int e_vdrop[NSLOT][MAXA];
  longint e_pa_sum[NSLOT][MAXA];
  int e_pa_sets[NSLOT][MAXA];
  bit e_slot_fallback[NSLOT];
  int e_slot_err[NSLOT];
  int e_slot_erased[NSLOT];
  int e_heads[2];
  int retires[2];
  int s_done[NSLOT];
  bit [255:0] s_cqe[NSLOT];
  longint s_cq_addr[NSLOT];
  int s_cqe_err[NSLOT];
  int tp_sent[NSLOT][MAXA];  // data-symbol chunks sent, in order
  // per chunk values of the CP side items: [slot][alloc][j][prb]
  int c_flags[NSLOT][MAXA][14][64];
  int c_sat[NSLOT][MAXA][14][64][4];
  int c_zero[NSLOT][MAXA][14][64][4];
  int c_erase[NSLOT][MAXA][14][64];
  int c_abort[NSLOT][MAXA][14][64];
  int t_flags[NSLOT][MAXA][14];
  // DFT-s-OFDM PRB-symbols sent before any abort: distance flag, power flag, and erasure on
  // the first data symbol, per [slot][alloc][j][PRB - p0]
  bit w_dist[NSLOT][MAXA][14][64];
  bit w_pow[NSLOT][MAXA][14][64];
  bit w_er[NSLOT][MAXA][64];
  // PRBs that certainly count (retired before the abort) and that may count (sent before it)
  bit s_prb_lo[NSLOT][64];
  bit s_prb_hi[NSLOT][64];
  int t_sat[NSLOT][MAXA][14];
  int t_zero[NSLOT][MAXA][14];

  function automatic int qm_of(int mod_code);
    case (mod_code)
      0: return 1;
      1: return 2;
      2: return 4;
      3: return 6;
      default: return 8;
    endcase
  endfunction

  function automatic int nsym_of(bit [13:0] map);
    int n = 0;
    for (int l = 0; l < 14; l++) n += map[l];
    return n;
  endfunction

  function automatic int chunk_of(int s, int a);
    return a_tp[s][a] ? 12 * a_n[s][a] * qm_of(a_mod[s][a]) : 12 * a_nu[s][a] * qm_of(a_mod[s][a]);
  endfunction

  function automatic longint count_of(int s, int a);
    if (a_kind[s][a] == AK_BAD) return 0;
    return longint'(12) * a_n[s][a] * a_nu[s][a] * qm_of(a_mod[s][a]) * nsym_of(a_map[s][a]);
  endfunction

  // LLR value of (slot, allocation, data symbol, PRB or sample, subcarrier, layer position, bit)
  function automatic byte unsigned llr_value(int s, int a, int j, int p, int sc, int i, int b);
    return byte'(1 + ((s * 13 + a * 37 + j * 11 + p * 5 + sc * 3 + i * 17 + b * 7) % 250));
  endfunction

  function automatic int upd_of(int l);
    return (2 * l <= USYM0 + USYM1) ? 0 : 1;
  endfunction

  function automatic bit alloc_uses(int s, int a, int u);
    for (int l = 0; l < 14; l++) if (a_map[s][a][l] && upd_of(l) == u) return 1'b1;
    return 1'b0;
  endfunction

  // The MMSE-IRC inputs are drawn from a hash of their place rather than from $urandom, so
  // these draws take nothing from the seed's random stream.
  function automatic int unsigned irc_draw(int s, int p, int u, int field);
    int unsigned x = 32'h9e37_79b9 * (s + 1) ^ 32'h85eb_ca6b * (p + 7) ^ 32'hc2b2_ae35 * (u * 5 + field + 3);
    x ^= x >> 15;
    x *= 32'h2c1b_3c6d;
    x ^= x >> 12;
    x *= 32'h297a_2d39;
    x ^= x >> 15;
    return x;
  endfunction

  // Half of the erased PRBs have no interference column, so that counting them would show.
  function automatic int kp_of(int s, int p, bit [15:0] lmask, bit erase);
    int room = LAYERS - $countones(lmask);
    int kp = irc_draw(s, p, 0, 1) % 13;
    if (!s_irc[s] || (erase && p % 2 == 0)) return 0;
    return kp < room ? kp : room;
  endfunction

  // TABLE BANK
  task automatic load_bank(int s);
    logic [CM_BANK_W-1:0] bank;
    bank = '0;
    bank[CM_SR_VALID] = 1'b1;
    bank[CM_SR_ID_LO+:16] = 16'h0100 + s;
    bank[CM_SR_NALLOC_LO+:5] = s_nalloc[s];
    bank[CM_SR_NUPD_LO+:2] = 2;
    bank[CM_SR_USYM0_LO+:4] = USYM0;
    bank[CM_SR_USYM1_LO+:4] = USYM1;
    bank[CM_SR_STATUS_LO+:8] = s_empty[s] ? CM_ST_BAD_HEADER : CM_ST_OK;
    bank[CM_SR_SLOTNUM_LO+:8] = s;
    bank[CM_SR_HEALTH_LO+:64] = s_health[s];
    for (int a = 0; a < s_nalloc[s]; a++) begin
      logic [CM_AR_W-1:0] r;
      r = '0;
      r[CM_AR_ACTIVE] = (a_kind[s][a] == AK_ACTIVE);
      r[CM_AR_ZFILL] = (a_kind[s][a] == AK_ZFILL);
      r[CM_AR_PRB0_LO+:9] = a_p0[s][a];
      r[CM_AR_NPRB_LO+:9] = a_n[s][a];
      for (int i = 0; i < 4; i++) r[CM_AR_LAYERS_LO+4*i+:4] = a_lay[s][a][i];
      r[CM_AR_NLAY_LO+:3] = a_nu[s][a];
      r[CM_AR_MOD_LO+:3] = a_mod[s][a];
      r[CM_AR_TP] = a_tp[s][a];
      r[CM_AR_BITMAP_LO+:14] = a_map[s][a];
      r[CM_AR_NSYM_LO+:4] = nsym_of(a_map[s][a]);
      r[CM_AR_QM_LO+:4] = qm_of(a_mod[s][a]);
      r[CM_AR_CHUNK_LO+:15] = chunk_of(s, a);
      r[CM_AR_LLRBASE_LO+:40] = a_base[s][a];
      r[CM_AR_REPORT_LO+:40] = a_rpt[s][a];
      r[CM_AR_REASON_LO+:8] = a_reason[s][a];
      r[CM_AR_COUNT_LO+:32] = count_of(s, a);
      bank[CM_SR_W+a*CM_AR_W+:CM_AR_W] = r;
    end
    ctl_tab[s_bank[s]*CM_BANK_W+:CM_BANK_W] = bank;
  endtask

  // Register every byte an allocation may write, with its owner.
  task automatic claim(int s);
    for (int a = 0; a < s_nalloc[s]; a++) begin
      longint L = count_of(s, a);
      for (longint x = 0; x < L; x++) owner[a_base[s][a]+x] = s * 10000 + a * 10;
      if (a_rpt[s][a] % 64 != 0) continue;
      for (int x = 0; x < CM_REPORT_BYTES; x++) owner[a_rpt[s][a]+x] = s * 10000 + a * 10 + 1;
    end
  endtask

  // CASE SETUP
  function automatic void add_alloc(int s, alloc_kind_e kind, int p0, int n, int nu, int l0, int l1,
                                    int l2, int l3, int mod_code, int tp, bit [13:0] map,
                                    int reason);
    int a = s_nalloc[s];
    // a build with fewer allocations runs each slot's first ALLOCS
    if (a >= ALLOCS) return;
    a_kind[s][a] = kind;
    a_p0[s][a] = p0;
    a_n[s][a] = n;
    a_nu[s][a] = nu;
    a_lay[s][a][0] = l0;
    a_lay[s][a][1] = l1;
    a_lay[s][a][2] = l2;
    a_lay[s][a][3] = l3;
    a_mod[s][a] = mod_code;
    a_tp[s][a] = tp;
    a_map[s][a] = map;
    a_reason[s][a] = reason;
    a_base[s][a] = next_llr + 64 * ($urandom_range(0, 63) == 0);
    next_llr += ((count_of(s, a) + 4095) / 4096 + 1) * 4096;
    // Report addresses sit just below a 4 KB boundary now and then, so a report splits.
    a_rpt[s][a] = next_rpt + (a % 3 == 0 ? 4096 - 64 : 0);
    next_rpt += 8192;
    s_nalloc[s] = a + 1;
  endfunction

  function automatic int new_slot(string name, int abort_at, int err_pct, int erase_pct, int empty);
    int s = n_slots;
    n_slots++;
    s_name[s] = name;
    s_bank[s] = s % 2;
    s_nalloc[s] = 0;
    s_abort_at[s] = abort_at;
    s_err_pct[s] = err_pct;
    s_erase_pct[s] = erase_pct;
    s_empty[s] = empty;
    s_reset_at[s] = -1;
    s_reset_kind[s] = 0;
    s_abort_settled[s] = 0;
    s_gain0[s] = -1;
    s_late_sums[s] = 0;
    late_records_at[s] = 0;
    s_side_wait[s] = 0;
    s_b_wide[s] = 0;
    s_quiet_at[s] = -1;
    s_irc[s] = (s % 3 != 2);
    for (int a = 0; a < MAXA; a++) e_kp_min[s][a] = -1;
    s_health[s] = {$urandom, $urandom};
    return s;
  endfunction

  // A malformed allocation of one of the classes of the interface specification
  function automatic void add_malformed(int s);
    int a = s_nalloc[s];
    case ($urandom_range(0, 5))
      0: add_alloc(s, AK_BAD, 0, 0, 1, 1, 0, 0, 0, 1, 0, 14'h0ff0, CM_RS_BAD_PRB);
      1: add_alloc(s, AK_BAD, 0, 1, 0, 1, 0, 0, 0, 1, 0, 14'h0ff0, CM_RS_BAD_LAYERS);
      2: add_alloc(s, AK_BAD, 0, 1, 1, 1, 0, 0, 0, 6, 0, 14'h0ff0, CM_RS_BAD_MOD);
      3: add_alloc(s, AK_BAD, 0, 1, 1, 1, 0, 0, 0, 1, 0, 14'h0000, CM_RS_BAD_BITMAP);
      4: add_alloc(s, AK_BAD, 0, 1, 1, 1, 0, 0, 0, 1, 0, 14'h3fff, CM_RS_BAD_BITMAP);
      default: begin
        add_alloc(s, AK_BAD, 0, 1, 1, 1, 0, 0, 0, 1, 0, 14'h0ff0, CM_RS_BAD_ADDR);
        a_base[s][a] += 4 * $urandom_range(1, 15);
      end
    endcase
  endfunction

  // Cases of report rules of the interface specification, at either size
  task automatic add_report_cases(bit [13:0] all, bit [13:0] one);
    int s;
    // Allocation 0 ends on the PRB before allocations 1 and 2. That PRB is sent once the
    // writes of allocation 0 are answered, so its report is ready, and B responses take up
    // to 120 cycles, so the writes of the next PRB can still wait for their responses when
    // the report has been built.
    for (int k = 0; k < 3; k++) begin
      int n0 = $urandom_range(1, PRBS < 192 ? PRBS / 3 : 64);
      s = new_slot("report behind the next PRB's writes", -1, 0, 0, 0);
      s_b_wide[s] = 1;
      s_quiet_at[s] = n0;
      add_alloc(s, AK_ACTIVE, 0, n0, 1, 0, 0, 0, 0, $urandom_range(1, 4), 0, one, 0);
      add_alloc(s, AK_ACTIVE, n0, 1, 1, 1, 0, 0, 0, $urandom_range(1, 4), 0, one, 0);
      add_alloc(s, AK_ACTIVE, n0, 1, 1, 2, 0, 0, 0, $urandom_range(1, 4), 0, one, 0);
    end
    // A report address 4 to 60 bytes into its 64-byte line makes the allocation malformed
    // and leaves it without a report.
    s = new_slot("report address off its line", -1, 0, 0, 0);
    add_alloc(s, AK_BAD, 0, 2, 1, 0, 0, 0, 0, 2, 0, all, CM_RS_BAD_ADDR);
    a_rpt[s][0] += 4 * $urandom_range(1, 15);
    add_alloc(s, AK_ACTIVE, 0, 3, 2, 1, 2, 0, 0, 1, 0, all, 0);
    // Aborted slots with malformed allocations, the deadline passed before the slot starts
    // or while it runs
    for (int k = 0; k < 2; k++) begin
      s = new_slot("malformed allocations in an aborted slot", k, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 2, 1, 0, 0, 0, 0, 2, 0, all, 0);
      for (int a = 1; a < 4; a++) add_malformed(s);
    end
  endtask

  task automatic setup_cases();
    int s;
    bit [13:0] all = 14'h3ff7;  // symbol 3 carries DMRS
    bit [13:0] half = 14'h007e;
    bit [13:0] late = 14'h3f80;
    bit [13:0] one = 14'h0010;
    if (LAYERS == 4) begin
      s = new_slot("layers and modulations", -1, 0, 10, 0);
      add_alloc(s, AK_ACTIVE, 0, 3, 1, 0, 0, 0, 0, 1, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 0, 6, 2, 2, 1, 0, 0, 2, 0, half, 0);
      add_alloc(s, AK_ACTIVE, 3, 3, 1, 0, 0, 0, 0, 4, 0, late, 0);
      add_alloc(s, AK_ACTIVE, 1, 2, 1, 3, 0, 0, 0, 3, 0, all, 0);
      // One data symbol a PRB and every layer its own allocation, so the records of this
      // slot are walked for much of its time while the reports of the slot before read
      // the sums RAM.
      for (int k = 0; k < 4; k++) begin
        s = new_slot("reports beside record walks", -1, 0, 0, 0);
        for (int a = 0; a < 4; a++) add_alloc(s, AK_ACTIVE, 0, 6, 1, a, 0, 0, 0, a % 5, 0, one, 0);
      end
      // A layer whose gain is zero is dropped like a guard-dropped layer: its LLRs are zero
      // and counted as forced to zero, and the report flags it.
      s = new_slot("gain-0 dropped layer", -1, 0, 0, 0);
      s_gain0[s] = 1;
      add_alloc(s, AK_ACTIVE, 0, 6, 2, 0, 1, 0, 0, 2, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 1, 4, 1, 2, 0, 0, 0, 1, 0, half, 0);
      // The W sets and antenna records of the last PRB arrive only after its LLRs are
      // written and answered, so the reports on that PRB must wait for them.
      s = new_slot("sums held back", -1, 0, 0, 0);
      s_late_sums[s] = 1;
      add_alloc(s, AK_ACTIVE, 0, 6, 2, 0, 2, 0, 0, 1, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 1, 3, 1, 1, 0, 0, 0, 2, 0, half, 0);
      add_alloc(s, AK_ACTIVE, 4, 2, 1, 3, 0, 0, 0, 3, 0, late, 0);
      s = new_slot("mixes, zero-fill and malformed", -1, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 3, 3, 3, 0, 2, 0, 4, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 0, 3, 1, 1, 0, 0, 0, 0, 0, half, 0);
      add_alloc(s, AK_ZFILL, 0, 3, 2, 1, 2, 0, 0, 1, 0, all, CM_RS_LAYER_CONFLICT);
      add_alloc(s, AK_BAD, 0, 2, 1, 0, 0, 0, 0, 7, 0, all, CM_RS_BAD_MOD);
      add_alloc(s, AK_ACTIVE, 3, 3, 4, 0, 1, 2, 3, 3, 0, late, 0);
      s = new_slot("abort in mid-slot", 3, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 6, 4, 1, 3, 0, 2, 2, 0, all, 0);
      add_alloc(s, AK_ZFILL, 0, 6, 1, 0, 0, 0, 0, 4, 0, all, CM_RS_TP_SIZE);
      add_alloc(s, AK_ACTIVE, 2, 4, 1, 0, 0, 0, 0, 1, 1, all, 0);
      s = new_slot("write errors beside zero-fill", -1, 15, 10, 0);
      add_alloc(s, AK_ACTIVE, 0, 6, 2, 0, 3, 0, 0, 3, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 1, 5, 2, 1, 2, 0, 0, 1, 0, late, 0);
      s = new_slot("DFT-s-OFDM chunks", -1, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 4, 1, 0, 0, 0, 0, 2, 1, all, 0);
      add_alloc(s, AK_ACTIVE, 4, 1, 1, 1, 0, 0, 0, 3, 1, half, 0);
      add_alloc(s, AK_ACTIVE, 5, 1, 2, 2, 3, 0, 0, 1, 0, all, 0);
      s = new_slot("invalid header", -1, 0, 0, 1);
      add_alloc(s, AK_ZFILL, 0, 6, 2, 0, 1, 0, 0, 2, 0, all, CM_RS_SLOT_HEADER);
      add_alloc(s, AK_BAD, 0, 0, 1, 0, 0, 0, 0, 1, 0, all, CM_RS_BAD_PRB);
      add_alloc(s, AK_ZFILL, 1, 2, 1, 3, 0, 0, 0, 4, 0, half, CM_RS_SLOT_HEADER);
      s = new_slot("soft reset in mid-slot", -1, 0, 0, 0);
      s_reset_at[s] = 2;
      add_alloc(s, AK_ACTIVE, 0, 6, 4, 0, 1, 2, 3, 4, 0, all, 0);
      add_alloc(s, AK_ZFILL, 0, 6, 2, 0, 1, 0, 0, 4, 0, all, CM_RS_LAYER_CONFLICT);
      s = new_slot("after the soft reset", -1, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 6, 2, 3, 1, 0, 0, 2, 0, all, 0);
      s = new_slot("hard reset in mid-slot", -1, 0, 0, 0);
      s_reset_at[s] = 3;
      s_reset_kind[s] = 1;
      add_alloc(s, AK_ACTIVE, 0, 6, 4, 0, 1, 2, 3, 3, 0, all, 0);
      s = new_slot("after the hard reset", -1, 10, 0, 0);
      add_alloc(s, AK_ACTIVE, 1, 5, 3, 2, 0, 3, 0, 1, 0, late, 0);
      add_alloc(s, AK_ZFILL, 0, 2, 1, 1, 0, 0, 0, 2, 0, all, CM_RS_BPSK_LAYERS);
      s = new_slot("abort after its PRBs retire", 3, 0, 50, 0);
      s_abort_settled[s] = 1;
      add_alloc(s, AK_ACTIVE, 0, 4, 1, 0, 0, 0, 0, 2, 1, all, 0);
      add_alloc(s, AK_ACTIVE, 0, 6, 2, 1, 3, 0, 0, 1, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 4, 2, 1, 0, 0, 0, 0, 3, 1, half, 0);
      add_report_cases(all, one);
      // Each 12-byte chunk starts 2 bytes into the last beat of a 4 KB page, so it takes two
      // one-beat bursts, and its side item comes late. The second burst must then not be
      // granted while the first pushes its beat, because its own beat waits for the flush.
      s = new_slot("DFT-s-OFDM chunks across a 4 KB page", -1, 0, 0, 0);
      s_side_wait[s] = 8;
      for (int a = 0; a < 4; a++) begin
        add_alloc(s, AK_ACTIVE, a, 1, 1, a, 0, 0, 0, 0, 1, one, 0);
        a_base[s][a] = (a_base[s][a] / 4096 + 1) * 4096 - 6;
      end
    end else begin
      s = new_slot("16 layers of 256QAM", -1, 0, 0, 0);
      for (int a = 0; a < 4; a++)
      add_alloc(s, AK_ACTIVE, 0, 8, 4, 4 * a, 4 * a + 1, 4 * a + 2, 4 * a + 3, 4, 0, 14'h3ffe, 0);
      s = new_slot("16 single-layer allocations", -1, 0, 0, 0);
      for (int a = 0; a < 16; a++)
      add_alloc(s, AK_ACTIVE, 0, 8, 1, a, 0, 0, 0, a % 5, 0, 14'h3ffe, 0);
      s = new_slot("reports beside record walks", -1, 0, 0, 0);
      for (int a = 0; a < 16; a++) add_alloc(s, AK_ACTIVE, 0, 12, 1, a, 0, 0, 0, a % 5, 0, one, 0);
      s = new_slot("abort in mid-slot", 4, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 10, 4, 5, 1, 9, 2, 4, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 3, 9, 3, 0, 12, 7, 0, 3, 0, half, 0);
      add_alloc(s, AK_ZFILL, 0, 20, 2, 0, 1, 0, 0, 4, 0, all, CM_RS_LAYER_CONFLICT);
      add_alloc(s, AK_ACTIVE, 12, 6, 1, 3, 0, 0, 0, 2, 1, all, 0);
      s = new_slot("second abort while zero-fill runs", 2, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 12, 4, 8, 9, 10, 11, 4, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 0, 12, 4, 0, 1, 2, 3, 3, 0, all, 0);
      s = new_slot("gain-0 dropped layer", -1, 0, 0, 0);
      s_gain0[s] = 6;
      add_alloc(s, AK_ACTIVE, 0, 10, 4, 4, 5, 6, 7, 4, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 3, 5, 1, 0, 0, 0, 0, 2, 0, half, 0);
      s = new_slot("sums held back", -1, 0, 0, 0);
      s_late_sums[s] = 1;
      add_alloc(s, AK_ACTIVE, 0, 12, 4, 0, 1, 2, 3, 4, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 2, 5, 2, 4, 5, 0, 0, 2, 0, half, 0);
      add_alloc(s, AK_ACTIVE, 8, 4, 1, 6, 0, 0, 0, 1, 0, late, 0);
      s = new_slot("mixes and write errors", -1, 15, 10, 0);
      add_alloc(s, AK_ACTIVE, 0, 5, 2, 0, 15, 0, 0, 2, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 2, 7, 3, 4, 5, 6, 0, 4, 0, late, 0);
      add_alloc(s, AK_BAD, 0, 2, 5, 0, 0, 0, 0, 1, 0, all, CM_RS_BAD_LAYERS);
      add_alloc(s, AK_ACTIVE, 1, 3, 1, 8, 0, 0, 0, 0, 0, half, 0);
      add_alloc(s, AK_ACTIVE, 4, 5, 1, 9, 0, 0, 0, 1, 1, all, 0);
      s = new_slot("soft reset in mid-slot", -1, 0, 0, 0);
      s_reset_at[s] = 2;
      for (int a = 0; a < 4; a++)
      add_alloc(s, AK_ACTIVE, 0, 6, 4, 4 * a, 4 * a + 1, 4 * a + 2, 4 * a + 3, 4, 0, all, 0);
      s = new_slot("after the soft reset", -1, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 4, 2, 3, 1, 0, 0, 2, 0, all, 0);
      add_alloc(s, AK_ZFILL, 2, 30, 4, 4, 5, 6, 7, 4, 0, all, CM_RS_LAYER_CONFLICT);
      s = new_slot("abort after its PRBs retire", 5, 0, 30, 0);
      s_abort_settled[s] = 1;
      add_alloc(s, AK_ACTIVE, 0, 8, 1, 0, 0, 0, 0, 3, 1, all, 0);
      add_alloc(s, AK_ACTIVE, 0, 12, 4, 4, 5, 6, 7, 4, 0, all, 0);
      add_alloc(s, AK_ACTIVE, 3, 9, 1, 1, 0, 0, 0, 1, 1, half, 0);
      add_report_cases(all, one);
      // A long DFT-s-OFDM chunk stream at 256QAM, one beat per item, whose write rate the
      // deprecoder's tail budget assumes
      s = new_slot("DFT-s-OFDM at 256QAM", -1, 0, 0, 0);
      add_alloc(s, AK_ACTIVE, 0, 64, 1, 0, 0, 0, 0, 4, 1, all, 0);
      tp_rate_slot = s;
    end
  endtask

  // AXI WRITE RESPONDER
  typedef struct {
    longint addr;
    int len;
    int beats;
    int own;
    int own_aw;  // owner of the first owned byte of its first beat
    bit err;
  } burst_t;
  burst_t aw_q[$];
  burst_t b_wait[$];
  longint b_time[$];
  int aw_accepted = 0;
  int w_bursts = 0;
  longint w_beats = 0;
  // Beats of kept DFT-s-OFDM chunks at the port, and the cycles from the first to the last
  // beat of each chunk, summed
  longint tp_beats[NSLOT];
  longint tp_span[NSLOT];
  int tp_chunk[NSLOT];
  longint tp_chunk_first[NSLOT];
  longint tp_chunk_last[NSLOT];
  int err_pct = 0;
  bit b_wide = 0;
  longint stall_until = 0;

  function automatic int owner_at(longint addr);
    for (int lane = 0; lane < BEAT; lane++) if (owner.exists(addr + lane)) return owner[addr+lane];
    return -1;
  endfunction

  function automatic bit alloc_written(int s, int a);
    for (longint x = 0; x < count_of(s, a); x++) if (!wcnt.exists(a_base[s][a] + x)) return 1'b0;
    return 1'b1;
  endfunction

  // LLR and zero-fill bursts of a slot whose address was taken and whose B has not come
  function automatic int llr_waiting(int s);
    int waiting = 0;
    foreach (aw_q[i]) if (aw_q[i].own_aw >= 0 && aw_q[i].own_aw % 10 == 0 && aw_q[i].own_aw / 10000 == s) waiting++;
    foreach (b_wait[i]) if (b_wait[i].own_aw >= 0 && b_wait[i].own_aw % 10 == 0 && b_wait[i].own_aw / 10000 == s) waiting++;
    return waiting;
  endfunction

  // The first burst of a report that is not malformed is issued only when every LLR and
  // zero-fill burst of its slot whose address was taken has its B response.
  function automatic void check_report_quiet(int s, int a, longint addr);
    int waiting;
    if (addr != a_rpt[s][a] || a_kind[s][a] == AK_BAD) return;
    waiting = llr_waiting(s);
    if (waiting != 0) begin
      $error("slot %0d alloc %0d report issued while %0d LLR or zero-fill bursts of its slot wait for B",
             s, a, waiting);
      errors++;
    end
  endfunction

  // Cycles with two aborted slots still zero-filling
  longint two_zf_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && $countones(u_dut.u_ctx.live & u_dut.u_ctx.aborted) >= 2) two_zf_cycles++;
  end

  // Cycles in which a report waits for the sums RAM while a record is walked
  longint rpt_wait_cycles = 0;
  int gain0_reports = 0;
  int irc_reports[4] = '{0, 0, 0, 0};  // residual power, fallback, dropped columns, K_p
  always @(posedge clk) begin
    if (rst_n && u_dut.u_ctx.u_sum.rd_req && u_dut.u_ctx.u_sum.issue) rpt_wait_cycles++;
  end

  // Cycles in which a built report waits for its slot's responses, and reports that give
  // way or are built again
  longint rpt_held_cycles = 0;
  int rpt_restarts = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_rpt.pl_req_valid && !u_dut.u_rpt.req_valid) rpt_held_cycles++;
    if (rst_n && u_dut.u_rpt.restart) rpt_restarts++;
  end

  // Share of write beats taken by zero-fill while it has work
  longint zf_beats = 0;
  longint zf_busy_beats = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.zf_pending && wvalid && wready) begin
      zf_busy_beats++;
      if (wstrb == '0 || wdata == '0) zf_beats++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // the memory side is reset with the block
      aw_q.delete();
      b_wait.delete();
      b_time.delete();
      bvalid <= 1'b0;
    end else begin
      // address channel
      if (awvalid && awready) begin
        burst_t b;
        b.addr = awaddr;
        b.len = awlen + 1;
        b.beats = 0;
        b.own = -1;
        b.own_aw = owner_at(awaddr);
        b.err = ($urandom_range(0, 99) < err_pct);
        if (awsize != $clog2(BEAT) || awburst != 2'b01) begin
          $error("AW size %0d or burst %0d not full-width INCR", awsize, awburst);
          errors++;
        end
        if (awaddr % BEAT != 0 || (awaddr % 4096) + b.len * BEAT > 4096) begin
          $error("AW %h len %0d misaligned or crosses 4 KB", awaddr, b.len);
          errors++;
        end
        if (b.own_aw >= 0 && b.own_aw % 10 == 1)
          check_report_quiet(b.own_aw / 10000, (b.own_aw / 10) % 1000, awaddr);
        aw_q.push_back(b);
        aw_accepted++;
      end
      // data channel
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          $error("W beat without an accepted AW");
          errors++;
        end else begin
          burst_t h;
          h = aw_q[0];
          for (int lane = 0; lane < BEAT; lane++) begin
            if (wstrb[lane]) begin
              longint x;
              x = h.addr + h.beats * BEAT + lane;
              if (!owner.exists(x)) begin
                $error("write to unexpected byte %h", x);
                errors++;
              end else begin
                if (h.own < 0) h.own = owner[x];
                if (owner[x] % 10 == 1) check_report_after_sums(owner[x] / 10000, (owner[x] / 10) % 1000);
                else if (owner[x] / 10 != h.own / 10) begin
                  $error("burst at %h mixes owners %0d and %0d", h.addr, h.own, owner[x]);
                  errors++;
                end
                wcnt[x] = wcnt.exists(x) ? wcnt[x] + 1 : 1;
                mem[x] = wdata[8*lane+:8];
              end
            end
          end
          h.beats++;
          w_beats++;
          if (h.own >= 0 && h.own % 10 == 0 && h.own / 10000 < NSLOT) begin
            int s, a;
            s = h.own / 10000;
            a = (h.own / 10) % 1000;
            if (a < MAXA && a_tp[s][a] && a_kind[s][a] == AK_ACTIVE && s_abort_at[s] < 0) begin
              int j;
              j = (h.addr + (h.beats - 1) * BEAT - a_base[s][a]) / (12 * a_n[s][a] * qm_of(a_mod[s][a]));
              if (tp_beats[s] == 0 || j != tp_chunk[s]) begin
                if (tp_beats[s] != 0) tp_span[s] += tp_chunk_last[s] - tp_chunk_first[s] + 1;
                tp_chunk[s] = j;
                tp_chunk_first[s] = cycle;
              end
              tp_beats[s]++;
              tp_chunk_last[s] = cycle;
            end
          end
          if (wlast != (h.beats == h.len)) begin
            $error("wlast %0b on beat %0d of %0d at %h", wlast, h.beats, h.len, h.addr);
            errors++;
          end
          if (h.beats == h.len) begin
            void'(aw_q.pop_front());
            b_wait.push_back(h);
            b_time.push_back(cycle + (b_wide ? $urandom_range(1, 120) : $urandom_range(4, 60)));
            w_bursts++;
          end else begin
            aw_q[0] = h;
          end
        end
      end
      // response channel
      if (bvalid && bready) begin
        burst_t h;
        h = b_wait.pop_front();
        void'(b_time.pop_front());
        if (bresp != (h.err ? CM_RESP_SLVERR : CM_RESP_OKAY)) begin
          $error("bench response order broken");
          errors++;
        end
        if (h.err && h.own >= 0) begin
          int s, a;
          s = h.own / 10000;
          a = (h.own / 10) % 1000;
          if (s < NSLOT) begin
            if (h.own % 10 == 0) e_we[s][a]++;
            if (h.own % 10 <= 1) e_slot_err[s]++;
            if (h.own % 10 == 2) s_cqe_err[s] = 1;
          end
        end
      end
      if (!bvalid || bready) begin
        if (b_wait.size() > 0 && b_time[0] <= cycle) begin
          bvalid <= 1'b1;
          bresp  <= b_wait[0].err ? CM_RESP_SLVERR : CM_RESP_OKAY;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    awready <= rst_n && ($urandom_range(0, 99) < 90);
    wready  <= rst_n && (cycle >= stall_until) && ($urandom_range(0, 99) < 90);
  end

  // RETIRE AND ABORT MONITORS
  int acks[2];
  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_prb_retire) retires[wr_prb_retire_bank]++;
      for (int b = 0; b < 2; b++) begin
        if (wr_abort_ack[b]) begin
          acks[b]++;
          if (!ctl_abort[b]) begin
            $error("abort acknowledge on bank %0d without an abort", b);
            errors++;
          end
        end
      end
    end
  end

  // STREAM DRIVERS
  task automatic dm_send(logic [1:0] kind);
    int n0 = dm_taken;
    dm_kind  = kind;
    dm_valid = 1'b1;
    do @(negedge clk); while (dm_taken == n0);
    dm_valid = 1'b0;
  endtask

  task automatic dt_send(logic [1:0] kind);
    int n0 = dt_taken;
    dt_kind  = kind;
    dt_valid = 1'b1;
    do @(negedge clk); while (dt_taken == n0);
    dt_valid = 1'b0;
  endtask

  task automatic sol_send();
    int n0 = sol_taken;
    sol_valid = 1'b1;
    do @(negedge clk); while (sol_taken == n0);
    sol_valid = 1'b0;
  endtask

  task automatic cond_send();
    int n0 = cond_taken;
    cond_valid = 1'b1;
    do @(negedge clk); while (cond_taken == n0);
    cond_valid = 1'b0;
  endtask

  function automatic int owner_of_layer(int s, int p, int k, output int pos);
    for (int a = 0; a < s_nalloc[s]; a++) begin
      if (a_kind[s][a] == AK_ACTIVE && p >= a_p0[s][a] && p < a_p0[s][a] + a_n[s][a]) begin
        for (int i = 0; i < a_nu[s][a]; i++) begin
          if (a_lay[s][a][i] == k) begin
            pos = i;
            return a;
          end
        end
      end
    end
    pos = 0;
    return -1;
  endfunction

  function automatic int j_of(int s, int a, int l);
    int j = 0;
    for (int x = 0; x < l; x++) j += a_map[s][a][x];
    return j;
  endfunction

  task automatic send_prb(int s, int p, bit first, bit last, bit erase, bit aborted);
    bit [23:0] amap = '0;
    bit [13:0] syms = '0;
    bit [15:0] lmask = '0;
    bit [79:0] own = '0;
    logic [255:0] hdr = '0;
    bit [1:0] used = 2'b00;
    bit late = last && !aborted && s_late_sums[s];
    for (int a = 0; a < s_nalloc[s]; a++) begin
      if (a_kind[s][a] == AK_ACTIVE && p >= a_p0[s][a] && p < a_p0[s][a] + a_n[s][a]) begin
        amap[a] = 1'b1;
        syms |= a_map[s][a];
        for (int i = 0; i < a_nu[s][a]; i++) begin
          lmask[a_lay[s][a][i]] = 1'b1;
          own[5*a_lay[s][a][i]+:5] = a;
        end
      end
    end
    for (int l = 0; l < 14; l++) if (syms[l]) used[upd_of(l)] = 1'b1;
    hdr[CM_HDR_BANK] = s_bank[s];
    hdr[CM_HDR_FIRST] = first;
    hdr[CM_HDR_LAST] = last;
    hdr[CM_HDR_ERASE] = erase;
    hdr[CM_HDR_ABORT] = aborted;
    hdr[CM_HDR_RDERR] = erase && !aborted;
    hdr[CM_HDR_UPD_LO+:2] = used;
    hdr[CM_HDR_PRB_LO+:9] = p;
    hdr[CM_HDR_SYM_LO+:14] = syms;
    hdr[CM_HDR_LMASK_LO+:16] = lmask;
    hdr[CM_HDR_AMAP_LO+:24] = amap;
    hdr[CM_HDR_SLOT_LO+:8] = s;
    hdr[CM_HDR_OWNER_LO+:80] = own;
    hdr[CM_HDR_KP_LO+:CM_KP_W] = kp_of(s, p, lmask, erase);
    // The fetch never sends both flags, but a deadline abort in the conditioning unit erases
    // a PRB that fell back.
    hdr[CM_HDR_FALLBACK] = (hdr[CM_HDR_KP_LO+:CM_KP_W] != 0) && (erase || irc_draw(s, p, 0, 2) % 5 == 0);

    // W set and antenna reports ahead of the PRB's LLRs, or behind them on the last PRB
    // of a slot that holds its sums back
    if (!aborted && !late) send_records(s, p, hdr, used, lmask, own, amap, erase);

    // head, then 12 items and a side item per symbol
    dm_hdr = hdr;
    e_heads[s_bank[s]]++;
    dm_send(CM_KIND_HEAD);
    for (int l = 0; l < 14; l++) begin
      if (syms[l]) begin
        logic [LAYERS-1:0] lv = '0;
        for (int k = 0; k < LAYERS; k++) begin
          int pos;
          int a = owner_of_layer(s, p, k, pos);
          if (a >= 0 && !a_tp[s][a] && a_map[s][a][l]) lv[k] = 1'b1;
        end
        dm_sym = l;
        dm_lvalid = lv;
        for (int sc = 0; sc < 12; sc++) begin
          logic [LAYERS*64-1:0] d;
          for (int k = 0; k < LAYERS; k++) begin
            int pos;
            int a = owner_of_layer(s, p, k, pos);
            for (int b = 0; b < 8; b++) begin
              d[64*k+8*b+:8] = $urandom_range(1, 255);
              if (a >= 0 && lv[k] && b < qm_of(a_mod[s][a])) begin
                d[64*k+8*b+:8] = (erase || k == s_gain0[s]) ? 8'd0
                    : llr_value(s, a, j_of(s, a, l), p, sc, pos, b);
              end
            end
          end
          dm_data = d;
          dm_send(CM_KIND_DATA);
        end
        begin
          logic [LAYERS*8-1:0] sat, zero;
          logic [7:0] flags;
          for (int k = 0; k < LAYERS; k++) begin
            int pos;
            int a = owner_of_layer(s, p, k, pos);
            sat[8*k+:8] = $urandom_range(0, 20);
            zero[8*k+:8] = $urandom_range(0, 3);
            if (k == s_gain0[s] && a >= 0 && lv[k]) begin
              sat[8*k+:8] = '0;
              zero[8*k+:8] = 8'(12 * qm_of(a_mod[s][a]));
            end
          end
          flags = '0;
          flags[CM_FL_POWER_BURST] = ($urandom_range(0, 9) == 0);
          flags[CM_FL_DIST_BURST] = ($urandom_range(0, 9) == 0);
          flags[CM_FL_ERASED] = erase;
          flags[CM_FL_ABORTED] = aborted;
          for (int a = 0; a < s_nalloc[s]; a++) begin
            if (amap[a] && a_tp[s][a] && a_map[s][a][l] && !aborted) begin
              int j = j_of(s, a, l);
              w_dist[s][a][j][p-a_p0[s][a]] = flags[CM_FL_DIST_BURST];
              w_pow[s][a][j][p-a_p0[s][a]] = flags[CM_FL_POWER_BURST];
              if (j == 0) w_er[s][a][p-a_p0[s][a]] = erase;
            end
            if (amap[a] && !a_tp[s][a] && a_map[s][a][l]) begin
              int j = j_of(s, a, l);
              c_flags[s][a][j][p-a_p0[s][a]] = flags;
              c_erase[s][a][j][p-a_p0[s][a]] = erase;
              c_abort[s][a][j][p-a_p0[s][a]] = aborted;
              for (int i = 0; i < 4; i++) begin
                c_sat[s][a][j][p-a_p0[s][a]][i] = sat[8*a_lay[s][a][i]+:8];
                c_zero[s][a][j][p-a_p0[s][a]][i] = zero[8*a_lay[s][a][i]+:8];
              end
            end
          end
          dm_sat = sat;
          dm_zero = zero;
          dm_flags = flags;
          dm_send(CM_KIND_EXP);
        end
      end
    end

    if (late) begin
      // Every chunk of the PRB is written and answered before its records arrive.
      while (retires[s_bank[s]] != e_heads[s_bank[s]] || b_wait.size() != 0 || aw_q.size() != 0)
        @(negedge clk);
      repeat (200) @(negedge clk);
      send_records(s, p, hdr, used, lmask, own, amap, erase);
      late_records_at[s] = cycle;
    end
  endtask

  // On a slot that holds its sums back, a report of an allocation on the last PRB is
  // written only after that PRB's records.
  function automatic void check_report_after_sums(int s, int a);
    int last_end = 0;
    if (!s_late_sums[s]) return;
    for (int k = 0; k < s_nalloc[s]; k++)
    if (a_kind[s][k] == AK_ACTIVE && a_p0[s][k] + a_n[s][k] > last_end) last_end = a_p0[s][k] + a_n[s][k];
    if (a_kind[s][a] == AK_ACTIVE && a_p0[s][a] + a_n[s][a] == last_end
        && (late_records_at[s] == 0 || cycle <= late_records_at[s]) && !early_report.exists(s * 100 + a)) begin
      $error("slot %0d alloc %0d report written before the sums of its last PRB", s, a);
      early_report[s*100+a] = 1'b1;
      errors++;
    end
  endfunction

  task automatic send_records(int s, int p, logic [255:0] hdr, bit [1:0] used, bit [15:0] lmask,
                              bit [79:0] own, bit [23:0] amap, bit erase);
    int kp = hdr[CM_HDR_KP_LO+:CM_KP_W];
    bit fallback = hdr[CM_HDR_FALLBACK];
    int kv = (fallback || erase) ? 0 : kp;
    bit [31:0] pa[2];
    for (int u = 0; u < 2; u++) begin
      pa[u] = (irc_draw(s, p, u, 3) % 8 == 0) ? 32'hffff_ffff : irc_draw(s, p, u, 4);
    end
    for (int u = 0; u < 2; u++) begin
      if (used[u]) begin
        logic [CM_INFO_IRC_W-1:0] info = '0;
        info[CM_INFO_TAG_LO+CM_TAG_PRB_LO+:9] = p;
        info[CM_INFO_TAG_LO+CM_TAG_UPD] = u;
        info[CM_INFO_TAG_LO+CM_TAG_BANK] = s_bank[s];
        info[CM_INFO_TAG_LO+CM_TAG_ERASE] = erase;
        info[CM_INFO_TAG_LO+CM_TAG_SLOT_LO+:8] = s;
        info[CM_INFO_LMASK_LO+:16] = lmask;
        info[CM_INFO_OWNER_LO+:80] = own;
        info[CM_INFO_CMAP_LO+:64] = {irc_draw(s, p, u, 5), irc_draw(s, p, u, 6)};
        info[CM_INFO_KV_LO+:4] = kv;
        info[CM_INFO_KP_LO+:4] = kp;
        info[CM_INFO_FB] = fallback;
        sol_info = info;
        sol_vdrop = (kv != 0 && irc_draw(s, p, u, 7) % 3 == 0) ? 1 + irc_draw(s, p, u, 8) % kv : 0;
        for (int k = 0; k < LAYERS; k++) begin
          sol_sinr[32*k+:32] = $urandom;
          sol_mu[16*k+:16] = $urandom;
          sol_drop[k] = ($urandom_range(0, 49) == 0);
          if (s_gain0[s] >= 0) begin
            sol_drop[k] = (k == s_gain0[s]);
            if (k == s_gain0[s]) begin
              sol_sinr[32*k+:32] = '0;
              sol_mu[16*k+:16] = '0;
            end
          end
        end
        @(negedge clk);
        if (!erase) begin
          for (int a = 0; a < s_nalloc[s]; a++) begin
            if (amap[a] && alloc_uses(s, a, u)) begin
              e_nset[s][a]++;
              for (int i = 0; i < a_nu[s][a]; i++) begin
                e_sinr[s][a][i] += sol_sinr[32*a_lay[s][a][i]+:32];
                e_mu[s][a][i] += sol_mu[16*a_lay[s][a][i]+:16];
                e_drop[s][a][i] |= sol_drop[a_lay[s][a][i]];
              end
              e_vdrop[s][a] += sol_vdrop;
            end
          end
        end
        sol_send();
      end
    end
    cond_hdr = hdr;
    cond_clip = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
    cond_dead = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
    cond_nfloor = ($urandom_range(0, 3) == 0) ? 64'h1 << $urandom_range(0, 63) : 64'h0;
    cond_pa = {pa[1], pa[0]};
    @(negedge clk);
    for (int a = 0; a < s_nalloc[s]; a++) begin
      if (amap[a]) begin
        e_clip[s][a] |= cond_clip;
        e_dead[s][a] |= cond_dead;
        e_nf[s][a] |= cond_nfloor;
        if (!erase) begin
          if (e_kp_min[s][a] < 0 || kp < e_kp_min[s][a]) e_kp_min[s][a] = kp;
          if (fallback) begin
            e_fallback[s][a]++;
            e_slot_fallback[s] = 1'b1;
          end
          for (int u = 0; u < 2; u++) begin
            if (kv != 0 && used[u] && alloc_uses(s, a, u)) begin
              e_pa_sum[s][a] += pa[u];
              e_pa_sets[s][a]++;
            end
          end
        end
      end
    end
    cond_send();
    if (erase) e_slot_erased[s]++;
  endtask

  task automatic send_tp_chunk(int s, int a, int j);
    logic [63:0] chk = '0;
    int n_re = 12 * a_n[s][a];
    int qm = qm_of(a_mod[s][a]);
    chk[CM_CHK_BANK] = s_bank[s];
    chk[CM_CHK_ALLOC_LO+:5] = a;
    chk[CM_CHK_J_LO+:4] = j;
    chk[CM_CHK_MOD_LO+:3] = a_mod[s][a];
    chk[CM_CHK_NPRB_LO+:9] = a_n[s][a];
    chk[CM_CHK_SLOT_LO+:8] = s;
    dt_chk = chk;
    dt_send(CM_KIND_HEAD);
    for (int t0 = 0; t0 < n_re; t0 += 8) begin
      logic [511:0] d;
      for (int r = 0; r < 8; r++)
      for (int b = 0; b < 8; b++)
      d[64*r+8*b+:8] = (t0 + r < n_re && b < qm) ? llr_value(s, a, j, 0, t0 + r, 0, b)
          : byte'($urandom_range(1, 255));
      dt_data = d;
      dt_send(CM_KIND_DATA);
    end
    t_sat[s][a][j] = $urandom_range(0, 300);
    t_zero[s][a][j] = $urandom_range(0, 5);
    t_flags[s][a][j] = ($urandom_range(0, 3) == 0) ? 1 << CM_FL_POWER_BURST : 0;
    if ($urandom_range(0, 5) == 0) t_flags[s][a][j] |= 1 << CM_FL_DIST_BURST;
    dt_sat = t_sat[s][a][j];
    dt_zero = t_zero[s][a][j];
    dt_flags = t_flags[s][a][j];
    repeat (s_side_wait[s]) @(negedge clk);
    dt_send(CM_KIND_EXP);
    tp_sent[s][a]++;
  endtask

  task automatic send_tp(int s, int upto_half);
    for (int a = 0; a < s_nalloc[s]; a++) begin
      if (a_kind[s][a] == AK_ACTIVE && a_tp[s][a]) begin
        int last = upto_half ? nsym_of(a_map[s][a]) / 2 : nsym_of(a_map[s][a]);
        for (int j = tp_sent[s][a]; j < last; j++) send_tp_chunk(s, a, j);
      end
    end
  endtask

  // SLOT SEQUENCE
  bit bank_busy[2];
  longint t_first[NSLOT];
  longint t_prbs_done[NSLOT];
  longint w_first[NSLOT];
  longint w_last[NSLOT];
  int n_prbsym[NSLOT];

  task automatic run_slot(int s);
    int sched[$];
    int b = s_bank[s];
    int heads_at_start;
    if (s_reset_at[s] >= 0) begin
      for (int x = 0; x < s; x++) while (!s_done[x]) @(negedge clk);
    end
    while (bank_busy[b]) @(negedge clk);
    bank_busy[b] = 1'b1;
    load_bank(s);
    claim(s);
    err_pct = s_err_pct[s];
    b_wide = s_b_wide[s];
    ctl_slot_bank = b;
    ctl_slot_empty = s_empty[s];
    begin
      int n0 = slot_taken;
      ctl_slot_valid = 1'b1;
      do @(negedge clk); while (slot_taken == n0);
      ctl_slot_valid = 1'b0;
    end
    if (s_empty[s]) return;

    for (int p = 0; p < PRBS; p++) begin
      bit covered = 1'b0;
      for (int a = 0; a < s_nalloc[s]; a++)
      if (a_kind[s][a] == AK_ACTIVE && p >= a_p0[s][a] && p < a_p0[s][a] + a_n[s][a]) covered = 1'b1;
      if (covered) sched.push_back(p);
    end
    t_first[s] = cycle;
    w_first[s] = w_beats;
    heads_at_start = e_heads[b];
    if (s_abort_at[s] >= 0) send_tp(s, 1);
    for (int n = 0; n < sched.size(); n++) begin
      bit [13:0] syms = '0;
      if (n == s_reset_at[s]) begin
        apply_reset(s);
        return;
      end
      if (n == s_abort_at[s]) begin
        int ack_before;
        if (s_abort_settled[s]) while (retires[b] - heads_at_start != n) @(negedge clk);
        for (int k = 0; k < retires[b] - heads_at_start; k++) s_prb_lo[s][sched[k]] = 1'b1;
        ack_before = acks[b];
        // the write port stalls across the deadline
        stall_until = cycle + 400;
        ctl_abort[b] = 1'b1;
        // one PRB already issued flows on as erased
        send_prb(s, sched[n], n == 0, 1'b0, 1'b1, 1'b1);
        while (acks[b] == ack_before) @(negedge clk);
        while (retires[b] != e_heads[b]) @(negedge clk);
        repeat ($urandom_range(0, 20)) @(negedge clk);
        ctl_abort[b] = 1'b0;
        bank_busy[b] = 1'b0;
        t_prbs_done[s] = cycle;
        return;
      end
      if (sched[n] == s_quiet_at[s]) begin
        while (!alloc_written(s, 0) || llr_waiting(s) != 0) @(negedge clk);
        repeat ($urandom_range(0, 8)) @(negedge clk);
      end
      for (int a = 0; a < s_nalloc[s]; a++)
      if (a_kind[s][a] == AK_ACTIVE && sched[n] >= a_p0[s][a] && sched[n] < a_p0[s][a] + a_n[s][a])
        syms |= a_map[s][a];
      n_prbsym[s] += nsym_of(syms);
      s_prb_hi[s][sched[n]] = 1'b1;
      if (s_abort_at[s] < 0) s_prb_lo[s][sched[n]] = 1'b1;
      send_prb(s, sched[n], n == 0, n == sched.size() - 1,
               ($urandom_range(0, 99) < s_erase_pct[s]), 1'b0);
    end
    t_prbs_done[s] = cycle;
    w_last[s] = w_beats;
    send_tp(s, 0);
  endtask

  // Soft reset: quiesce, wait for idle, clear. Hard reset: pull rst_n. Either way the slot
  // is abandoned and the next one starts in the first cycle after the reset.
  task automatic apply_reset(int s);
    if (s_reset_kind[s] == 0) begin
      longint t0 = cycle;
      ctl_quiesce = 1'b1;
      @(negedge clk);
      while (!wr_idle) begin
        @(negedge clk);
        if (cycle - t0 > 20000) begin
          $error("write unit not idle %0d cycles after quiesce", cycle - t0);
          errors++;
          break;
        end
      end
      $display("soft reset: idle %0d cycles after quiesce", cycle - t0);
      ctl_clear = 1'b1;
      @(negedge clk);
      ctl_clear = 1'b0;
      ctl_quiesce = 1'b0;
    end else begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end
    e_heads = '{0, 0};
    retires = '{0, 0};
    acks = '{0, 0};
    bank_busy = '{0, 0};
    ctl_abort = 2'b00;
    s_done[s] = 1;
  endtask

  // COMPLETION HANDLER
  int cq_index = 0;
  longint t_done[NSLOT];

  initial begin : completion
    wait (rst_n);
    forever begin
      int s;
      int wrerr, erased, flags;
      @(negedge clk);
      if (wr_done_valid) begin
        repeat ($urandom_range(0, 4)) @(negedge clk);
        s = wr_done_slot;
        wrerr = wr_done_wrerr;
        erased = wr_done_erased;
        flags = wr_done_flags;
        wr_done_ready = 1'b1;
        @(negedge clk);
        wr_done_ready = 1'b0;
        if (s >= n_slots || s_done[s] != 0) begin
          $error("completion for unknown or finished slot %0d", s);
          errors++;
        end else begin
          t_done[s] = cycle;
          check_done(s, wrerr, erased, flags);
          if (s_abort_at[s] < 0) bank_busy[s_bank[s]] = 1'b0;
          s_cq_addr[s] = next_cq + 32 * cq_index;
          cq_index++;
          s_cqe[s] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          for (int x = 0; x < 32; x++) owner[s_cq_addr[s]+x] = s * 10000 + 2;
          ctl_cqe_addr = s_cq_addr[s];
          ctl_cqe_data = s_cqe[s];
          begin
            int n0;
            n0 = cqe_taken;
            ctl_cqe_valid = 1'b1;
            do @(negedge clk); while (cqe_taken == n0);
            ctl_cqe_valid = 1'b0;
          end
          while (!wr_cqe_done) @(negedge clk);
          if (wr_cqe_err != s_cqe_err[s]) begin
            $error("slot %0d completion entry error flag %0b, expected %0d", s, wr_cqe_err, s_cqe_err[s]);
            errors++;
          end
          check_slot(s);
          s_done[s] = 1;
        end
      end
    end
  end

  // CHECKS
  task automatic check_done(int s, int wrerr, int erased, int flags);
    bit any_z = 0, any_b = 0, any_d = 0;
    bit [7:0] exp_flags;
    for (int a = 0; a < s_nalloc[s]; a++) begin
      any_z |= (a_kind[s][a] == AK_ZFILL);
      any_b |= (a_kind[s][a] == AK_BAD);
      any_d |= (a_kind[s][a] == AK_ACTIVE && e_drop[s][a] != 0);
    end
    exp_flags = {1'b0, e_slot_fallback[s], any_b, any_z, any_d, e_slot_err[s] != 0,
                 e_slot_erased[s] != 0, s_abort_at[s] >= 0};
    if (wrerr != e_slot_err[s] || erased != e_slot_erased[s] || flags != exp_flags) begin
      $error("slot %0d done: wrerr %0d/%0d erased %0d/%0d flags %h/%h", s, wrerr, e_slot_err[s],
             erased, e_slot_erased[s], flags, exp_flags);
      errors++;
    end
  endtask

  function automatic int rd32(longint x);
    int v = 0;
    for (int k = 0; k < 4; k++) v |= int'(mem.exists(x + k) ? mem[x+k] : 8'hxx) << (8 * k);
    return v;
  endfunction

  task automatic expect32(int s, int a, string what, int got, longint want);
    if (got !== int'(want)) begin
      $error("slot %0d alloc %0d report %s: %h, expected %h", s, a, what, got, int'(want));
      errors++;
    end
  endtask

  // A count that lies between what certainly and what possibly reached the writer
  task automatic expect_range(int s, int a, string what, int got, int lo, int hi);
    if (lo != hi) begin
      $display("slot %0d alloc %0d report %s: %0d, between %0d and %0d", s, a, what, got, lo, hi);
      if (got < lo || got > hi) begin
        $error("slot %0d alloc %0d report %s: %0d, expected %0d to %0d", s, a, what, got, lo, hi);
        errors++;
      end
    end
  endtask

  task automatic check_slot(int s);
    bit aborted = (s_abort_at[s] >= 0);
    for (int a = 0; a < s_nalloc[s]; a++) begin
      int qm = qm_of(a_mod[s][a]);
      int nu = a_nu[s][a];
      int S = nsym_of(a_map[s][a]);
      int ch = chunk_of(s, a);
      longint fz = 0;
      int lz[4] = '{0, 0, 0, 0};
      int sat[4] = '{0, 0, 0, 0};
      int pb = 0, db = 0, er = 0;
      longint r = a_rpt[s][a];
      int flags;
      int irc_upper[4];
      // every byte exactly once
      for (longint x = 0; x < count_of(s, a); x++) begin
        if (!wcnt.exists(a_base[s][a] + x) || wcnt[a_base[s][a]+x] != 1) begin
          $error("slot %0d alloc %0d byte %0d written %0d times", s, a, x,
                 wcnt.exists(a_base[s][a] + x) ? wcnt[a_base[s][a]+x] : 0);
          errors++;
          break;
        end
      end
      if (a_kind[s][a] == AK_ZFILL) begin
        for (longint x = 0; x < count_of(s, a); x++) begin
          if (mem[a_base[s][a]+x] != 0) begin
            $error("slot %0d alloc %0d zero-fill byte %0d is %h", s, a, x, mem[a_base[s][a]+x]);
            errors++;
            break;
          end
        end
        fz = count_of(s, a);
        for (int i = 0; i < nu; i++) lz[i] = 12 * a_n[s][a] * S * qm;
      end else if (a_kind[s][a] == AK_ACTIVE && !a_tp[s][a]) begin
        for (int j = 0; j < S; j++) begin
          bit zero_seen = 0;
          for (int p = 0; p < a_n[s][a]; p++) begin
            longint c0 = a_base[s][a] + longint'(j * a_n[s][a] + p) * ch;
            int n_ok = 0, n_zero = 0;
            for (int sc = 0; sc < 12; sc++)
            for (int i = 0; i < nu; i++)
            for (int b = 0; b < qm; b++) begin
              longint x = c0 + sc * nu * qm + i * qm + b;
              byte unsigned want = (c_erase[s][a][j][p] || a_lay[s][a][i] == s_gain0[s]) ? 8'd0
                  : llr_value(s, a, j, a_p0[s][a] + p, sc, i, b);
              if (mem[x] == want) n_ok++;
              if (mem[x] == 0) n_zero++;
            end
            if (c_abort[s][a][j][p] && n_zero == ch) begin
              zero_seen = 1;
              for (int i = 0; i < nu; i++) lz[i] += 12 * qm;
            end else if (n_ok == ch && !(aborted && zero_seen)) begin
              for (int i = 0; i < nu; i++) begin
                sat[i] += c_sat[s][a][j][p][i];
                lz[i] += c_erase[s][a][j][p] ? 12 * qm : c_zero[s][a][j][p][i];
              end
              pb += c_flags[s][a][j][p][CM_FL_POWER_BURST];
              db += c_flags[s][a][j][p][CM_FL_DIST_BURST];
              er += (j == 0) && c_erase[s][a][j][p];
            end else if (aborted && n_zero == ch) begin
              zero_seen = 1;
              for (int i = 0; i < nu; i++) lz[i] += 12 * qm;
            end else begin
              $error("slot %0d alloc %0d chunk j %0d prb %0d: %0d of %0d bytes right", s, a, j,
                     p, n_ok, ch);
              errors++;
            end
          end
        end
        for (int i = 0; i < nu; i++) fz += lz[i];
      end else if (a_kind[s][a] == AK_ACTIVE) begin
        // Counts of PRB-symbols that certainly reached the writer before any abort, and of
        // those that may have. The two agree unless an abort overtook staged PRBs.
        int pb_hi = 0, db_hi = 0, er_hi = 0;
        for (int p = 0; p < a_n[s][a]; p++) begin
          er += w_er[s][a][p] && s_prb_lo[s][a_p0[s][a]+p];
          er_hi += w_er[s][a][p] && s_prb_hi[s][a_p0[s][a]+p];
        end
        for (int j = 0; j < S; j++) begin
          longint c0 = a_base[s][a] + longint'(j) * ch;
          int n_ok = 0, n_zero = 0;
          int walk_lo = 0, walk_hi = 0;
          for (int p = 0; p < a_n[s][a]; p++) begin
            bit lo = s_prb_lo[s][a_p0[s][a]+p];
            bit hi = s_prb_hi[s][a_p0[s][a]+p];
            walk_lo += w_dist[s][a][j][p] && lo;
            walk_hi += w_dist[s][a][j][p] && hi;
            pb += w_pow[s][a][j][p] && lo;
            pb_hi += w_pow[s][a][j][p] && hi;
          end
          for (int t = 0; t < 12 * a_n[s][a]; t++)
          for (int b = 0; b < qm; b++) begin
            if (mem[c0+t*qm+b] == llr_value(s, a, j, 0, t, 0, b)) n_ok++;
            if (mem[c0+t*qm+b] == 0) n_zero++;
          end
          if (j < tp_sent[s][a] && n_ok == ch) begin
            sat[0] += t_sat[s][a][j];
            lz[0] += t_zero[s][a][j];
            // a chunk whose own check fired counts every PRB-symbol of its data symbol
            if ((t_flags[s][a][j] >> CM_FL_DIST_BURST) & 1) begin
              walk_lo = a_n[s][a];
              walk_hi = a_n[s][a];
            end
          end else if (aborted && j >= tp_sent[s][a] && n_zero == ch) begin
            lz[0] += ch;
          end else begin
            $error("slot %0d TP alloc %0d chunk %0d: %0d of %0d bytes right", s, a, j, n_ok, ch);
            errors++;
          end
          db += walk_lo;
          db_hi += walk_hi;
        end
        fz = lz[0];
        expect_range(s, a, "power bursts", rd32(r + 16), pb, pb_hi);
        expect_range(s, a, "erased", rd32(r + 20), er, er_hi);
        expect_range(s, a, "distance bursts", rd32(r + 28), db, db_hi);
        if (aborted)
          $display("slot %0d TP alloc %0d after the abort: power %0d to %0d, erased %0d to %0d, distance %0d to %0d",
                   s, a, pb, pb_hi, er, er_hi, db, db_hi);
        if (pb != pb_hi) pb = rd32(r + 16);
        if (er != er_hi) er = rd32(r + 20);
        if (db != db_hi) db = rd32(r + 28);
      end

      // report, none at an address off its 64-byte line
      if (r % 64 != 0) continue;
      for (int x = 0; x < CM_REPORT_BYTES; x++) begin
        if (!wcnt.exists(r + x) || wcnt[r+x] != 1) begin
          $error("slot %0d alloc %0d report byte %0d not written once", s, a, x);
          errors++;
          break;
        end
      end
      flags = 0;
      flags |= aborted && a_kind[s][a] != AK_BAD;
      flags |= (a_kind[s][a] == AK_ZFILL) << 1;
      flags |= (a_kind[s][a] == AK_BAD) << 2;
      if (a_kind[s][a] == AK_ACTIVE) begin
        flags |= (er != 0) << 3;
        flags |= int'(e_drop[s][a]) << 4;
        flags |= (e_nf[s][a] != 0) << 8;
        flags |= (e_we[s][a] != 0) << 9;
        flags |= (pb != 0) << 10;
        flags |= (db != 0) << 11;
        flags |= (e_fallback[s][a] != 0) << 12;
        flags |= (e_vdrop[s][a] != 0) << 13;
        flags |= (e_kp_min[s][a] > 0 ? e_kp_min[s][a] : 0) << 16;
      end else begin
        flags |= (e_we[s][a] != 0) << 9;
      end
      expect32(s, a, "id", rd32(r), (16'h0100 + s) | (a << 16)
               | ((aborted && a_kind[s][a] == AK_ACTIVE ? CM_RS_ABORTED : a_reason[s][a]) << 24));
      expect32(s, a, "flags", rd32(r + 4), flags);
      expect32(s, a, "count", rd32(r + 8), count_of(s, a));
      expect32(s, a, "forced zero", rd32(r + 12), fz);
      expect32(s, a, "power bursts", rd32(r + 16), pb);
      expect32(s, a, "erased", rd32(r + 20), er);
      expect32(s, a, "write errors", rd32(r + 24), e_we[s][a]);
      expect32(s, a, "distance bursts", rd32(r + 28), db);
      begin
        longint pa_mean = e_pa_sets[s][a] != 0 ? e_pa_sum[s][a] / e_pa_sets[s][a] : 0;
        irc_upper[0] = pa_mean & 16'hffff;
        irc_upper[1] = pa_mean >> 16;
        irc_upper[2] = e_fallback[s][a] < 65535 ? e_fallback[s][a] : 65535;
        irc_upper[3] = e_vdrop[s][a] < 65535 ? e_vdrop[s][a] : 65535;
        if (a_kind[s][a] != AK_ACTIVE) irc_upper = '{0, 0, 0, 0};
        irc_reports[0] += (pa_mean != 0);
        irc_reports[1] += (irc_upper[2] != 0);
        irc_reports[2] += (irc_upper[3] != 0);
        irc_reports[3] += (a_kind[s][a] == AK_ACTIVE && e_kp_min[s][a] > 0);
      end
      for (int i = 0; i < 4; i++) begin
        longint sinr = (a_kind[s][a] == AK_ACTIVE && e_nset[s][a] != 0) ? e_sinr[s][a][i] / e_nset[s][a] : 0;
        longint mu = (a_kind[s][a] == AK_ACTIVE && e_nset[s][a] != 0) ? e_mu[s][a][i] / e_nset[s][a] : 0;
        expect32(s, a, $sformatf("sinr %0d", i), rd32(r + 32 + 4 * i), sinr);
        expect32(s, a, $sformatf("mu %0d", i), rd32(r + 48 + 4 * i), mu | (irc_upper[i] << 16));
        expect32(s, a, $sformatf("sat %0d", i), rd32(r + 64 + 4 * i), sat[i]);
        expect32(s, a, $sformatf("zero %0d", i), rd32(r + 80 + 4 * i), lz[i]);
      end
      // The gain-0 layer, from the allocation's shape alone
      for (int i = 0; i < nu; i++) begin
        if (a_kind[s][a] == AK_ACTIVE && a_lay[s][a][i] == s_gain0[s]) begin
          int got_flags = rd32(r + 4);
          gain0_reports++;
          expect32(s, a, "gain-0 layer dropped", got_flags[4+i], 1);
          expect32(s, a, "gain-0 layer mu", rd32(r + 48 + 4 * i) & 32'hffff, 0);
          expect32(s, a, "gain-0 layer sinr", rd32(r + 32 + 4 * i), 0);
          expect32(s, a, "gain-0 layer zero", rd32(r + 80 + 4 * i), count_of(s, a) / nu);
          expect32(s, a, "gain-0 layer sat", rd32(r + 64 + 4 * i), 0);
        end
      end
      expect32(s, a, "health lo", rd32(r + 96), s_health[s][31:0]);
      expect32(s, a, "health hi", rd32(r + 100), s_health[s][63:32]);
      expect32(s, a, "clip lo", rd32(r + 104), e_clip[s][a][31:0]);
      expect32(s, a, "clip hi", rd32(r + 108), e_clip[s][a][63:32]);
      expect32(s, a, "dead lo", rd32(r + 112), e_dead[s][a][31:0]);
      expect32(s, a, "dead hi", rd32(r + 116), e_dead[s][a][63:32]);
      expect32(s, a, "noise floor lo", rd32(r + 120), e_nf[s][a][31:0]);
      expect32(s, a, "noise floor hi", rd32(r + 124), e_nf[s][a][63:32]);
    end
    // completion entry
    for (int x = 0; x < 32; x++) begin
      if (!wcnt.exists(s_cq_addr[s] + x) || wcnt[s_cq_addr[s]+x] != 1
          || mem[s_cq_addr[s]+x] != s_cqe[s][8*x+:8]) begin
        $error("slot %0d completion entry byte %0d wrong", s, x);
        errors++;
        break;
      end
    end
  endtask

  // MAIN
  initial begin : main
    setup_cases();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    fork
      begin
        for (int s = 0; s < n_slots; s++) run_slot(s);
        wait (s_done.sum() == n_slots);
      end
      begin
        while (cycle < WATCHDOG) @(negedge clk);
        $error("watchdog: %0d of %0d slots completed; handshakes: slot %0d, dm %0d, dt %0d, sol %0d, cond %0d, cqe %0d; AW %0d, write beats %0d",
               s_done.sum(), n_slots, slot_taken, dm_taken, dt_taken, sol_taken, cond_taken,
               cqe_taken, aw_accepted, w_beats);
        errors++;
      end
    join_any
    disable fork;
    repeat (20) @(negedge clk);
    if (!wr_idle) begin
      $error("write unit not idle at the end");
      errors++;
    end
    for (int s = 0; s < n_slots; s++) begin
      if (s_abort_at[s] < 0 && s_reset_at[s] < 0 && !s_empty[s] && n_prbsym[s] > 0) begin
        automatic real per_sym = real'(t_prbs_done[s] - t_first[s]) / n_prbsym[s];
        $display("slot %0d (%s): %0d PRB-symbols in %0d cycles, %0.1f cycles and %0.1f write beats each, %0.2f beats a cycle",
                 s, s_name[s], n_prbsym[s], t_prbs_done[s] - t_first[s], per_sym,
                 real'(w_last[s] - w_first[s]) / n_prbsym[s],
                 real'(w_last[s] - w_first[s]) / (t_prbs_done[s] - t_first[s]));
        // The production throughput cases must keep up with one PRB-symbol per 48 cycles.
        if (LAYERS == 16 && s < 2 && per_sym > 48.0) begin
          $error("slot %0d takes %0.1f cycles per PRB-symbol, more than 48", s, per_sym);
          errors++;
        end
      end
    end
    for (int s = 0; s < n_slots; s++) begin
      if (e_slot_err[s] != 0) $display("slot %0d (%s): %0d write errors injected", s, s_name[s], e_slot_err[s]);
    end
    $display("write beats %0d in %0d bursts, %0d cycles", w_beats, w_bursts, cycle);
    $display("two aborted slots zero-filling at once for %0d cycles", two_zf_cycles);
    if (LAYERS == 16 && two_zf_cycles == 0) begin
      $error("the second abort did not overlap the first zero-fill");
      errors++;
    end
    $display("reports with a gain-0 layer: %0d", gain0_reports);
    if (gain0_reports == 0) begin
      $error("no report carried a gain-0 layer");
      errors++;
    end
    $display("reports with a residual power %0d, a fallback %0d, dropped columns %0d, K_p above 0 %0d",
             irc_reports[0], irc_reports[1], irc_reports[2], irc_reports[3]);
    if (irc_reports[0] == 0 || irc_reports[1] == 0 || irc_reports[2] == 0 || irc_reports[3] == 0) begin
      $error("a MMSE-IRC report field was never nonzero");
      errors++;
    end
    $display("reports waited for a record walk in %0d cycles", rpt_wait_cycles);
    if (ALLOCS >= 6 && rpt_wait_cycles == 0) begin
      $error("no report read met a record walk");
      errors++;
    end
    $display("built reports waited for their slot's responses in %0d cycles, %0d gave way or were built again",
             rpt_held_cycles, rpt_restarts);
    if (rpt_held_cycles == 0) begin
      $error("no built report waited for its slot's responses");
      errors++;
    end
    $display("zero-fill took %0d of %0d write beats while it had work (%0.2f)", zf_beats,
             zf_busy_beats, zf_busy_beats ? real'(zf_beats) / zf_busy_beats : 0.0);
    if (tp_rate_slot >= 0) begin
      automatic int t = tp_rate_slot;
      automatic longint span = tp_span[t] + (tp_beats[t] != 0 ? tp_chunk_last[t] - tp_chunk_first[t] + 1 : 0);
      automatic real tp_rate = span == 0 ? 0.0 : real'(tp_beats[t]) / span;
      $display("MEASURE wr_tp_write_rate %0.3f (%0d DFT-s-OFDM beats at 256QAM in %0d cycles, first to last beat of each chunk)",
               tp_rate, tp_beats[t], span);
      if (tp_rate < TP_RATE_MIN) begin
        $error("DFT-s-OFDM chunks written at %0.3f beats a cycle, less than %0.2f", tp_rate,
               TP_RATE_MIN);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
