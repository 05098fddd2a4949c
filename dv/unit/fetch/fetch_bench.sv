module fetch_bench #(
    parameter integer LAYERS = 4,
    parameter integer ANTENNAS = 8,
    parameter integer PRBS = 6,
    parameter integer SLOTS = 8,
    parameter integer PRBS_PER_SLOT = 6,
    parameter integer RING_TILE_DEPTH_MAX = 128
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"

  localparam integer NA = ANTENNAS;
  localparam integer DW = 8 * NA;
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer REC = 4 * LAYERS + LAYERS / 2 + 2;
  localparam integer RES = 49;  // residual record: exponent beat and 12 REs of 4 beats
  localparam integer TIMEOUT = 4000;
  localparam integer LAT_MIN = 150;
  localparam integer LAT_MAX = 400;
  localparam integer STALL_LIMIT = 60000;
  localparam longint WATCHDOG = 3_000_000;
  localparam real RATE_MIN = 0.95;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #1 clk = ~clk;
  // Reset falls before the first clock edge, so it acts asynchronously from any start state.
  logic rst_n;
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
  end

  // A random start can leave the unit's reset stage low, so its registers would see no
  // falling edge before the first clock edge. The stage is pulsed once to give them one.
  initial begin
    force dut.u_rst_stage.stage_q = 1'b1;
    #0.1 force dut.u_rst_stage.stage_q = 1'b0;
    #0.1 release dut.u_rst_stage.stage_q;
  end
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic ctl_clear = 1'b0;
  logic ctl_quiesce = 1'b0;
  wire fet_idle;
  wire [4:0] arid[3];
  wire [39:0] araddr[3];
  wire [7:0] arlen[3];
  wire [2:0] arsize[3];
  wire [1:0] arburst[3];
  wire arvalid[3];
  logic arready_rand[3];
  logic ar_hold = 1'b0;  // holds arready low on every manager
  wire arready[3];
  assign arready[0] = arready_rand[0] && !ar_hold;
  assign arready[1] = arready_rand[1] && !ar_hold;
  assign arready[2] = arready_rand[2] && !ar_hold;
  logic [4:0] rid[3];
  logic [DW-1:0] rdata[3];
  logic [1:0] rresp[3];
  logic rlast[3];
  logic rvalid[3];
  wire rready[3];

  logic ctl_cmd_valid = 1'b0;
  wire ctl_cmd_ready;
  logic [255:0] ctl_cmd_hdr = '0;
  logic ctl_drd_valid = 1'b0;
  wire ctl_drd_ready;
  logic [39:0] ctl_drd_addr = '0;
  logic [10:0] ctl_drd_bytes = '0;
  wire fet_drd_valid;
  wire [DW-1:0] fet_drd_data;
  wire fet_drd_last;
  wire fet_drd_err;
  logic [TAB_W-1:0] ctl_tab = '0;
  logic [1:0] ctl_abort = 2'b00;
  logic [15:0] clip_thresh;
  logic [15:0] rd_timeout = TIMEOUT[15:0];
  wire fet_smp_valid;
  logic fet_smp_ready = 1'b0;
  wire [1:0] fet_smp_kind;
  wire [255:0] fet_smp_hdr;
  wire [DW-1:0] fet_smp_data;
  wire fet_est_valid;
  logic fet_est_ready = 1'b0;
  wire [1:0] fet_est_kind;
  wire [255:0] fet_est_hdr;
  wire [63:0] fet_est_clip;
  wire [DW-1:0] fet_est_data;

  cm_fetch #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .HDR_W   (256),
      .TAB_W   (TAB_W),
      .RING_TILE_DEPTH_MAX(RING_TILE_DEPTH_MAX)
  ) dut (
      .clk                (clk),
      .rst_in_n           (rst_n),
      .ctl_clear          (ctl_clear),
      .ctl_quiesce        (ctl_quiesce),
      .fet_idle           (fet_idle),
      .m_axi_a_arid       (arid[0]),
      .m_axi_a_araddr     (araddr[0]),
      .m_axi_a_arlen      (arlen[0]),
      .m_axi_a_arsize     (arsize[0]),
      .m_axi_a_arburst    (arburst[0]),
      .m_axi_a_arvalid    (arvalid[0]),
      .m_axi_a_arready    (arready[0]),
      .m_axi_a_rid        (rid[0]),
      .m_axi_a_rdata      (rdata[0]),
      .m_axi_a_rresp      (rresp[0]),
      .m_axi_a_rlast      (rlast[0]),
      .m_axi_a_rvalid     (rvalid[0]),
      .m_axi_a_rready     (rready[0]),
      .m_axi_b_arid       (arid[1]),
      .m_axi_b_araddr     (araddr[1]),
      .m_axi_b_arlen      (arlen[1]),
      .m_axi_b_arsize     (arsize[1]),
      .m_axi_b_arburst    (arburst[1]),
      .m_axi_b_arvalid    (arvalid[1]),
      .m_axi_b_arready    (arready[1]),
      .m_axi_b_rid        (rid[1]),
      .m_axi_b_rdata      (rdata[1]),
      .m_axi_b_rresp      (rresp[1]),
      .m_axi_b_rlast      (rlast[1]),
      .m_axi_b_rvalid     (rvalid[1]),
      .m_axi_b_rready     (rready[1]),
      .m_axi_c_arid       (arid[2]),
      .m_axi_c_araddr     (araddr[2]),
      .m_axi_c_arlen      (arlen[2]),
      .m_axi_c_arsize     (arsize[2]),
      .m_axi_c_arburst    (arburst[2]),
      .m_axi_c_arvalid    (arvalid[2]),
      .m_axi_c_arready    (arready[2]),
      .m_axi_c_rid        (rid[2]),
      .m_axi_c_rdata      (rdata[2]),
      .m_axi_c_rresp      (rresp[2]),
      .m_axi_c_rlast      (rlast[2]),
      .m_axi_c_rvalid     (rvalid[2]),
      .m_axi_c_rready     (rready[2]),
      .ctl_cmd_valid      (ctl_cmd_valid),
      .ctl_cmd_ready      (ctl_cmd_ready),
      .ctl_cmd_hdr        (ctl_cmd_hdr),
      .ctl_drd_valid      (ctl_drd_valid),
      .ctl_drd_ready      (ctl_drd_ready),
      .ctl_drd_addr       (ctl_drd_addr),
      .ctl_drd_bytes      (ctl_drd_bytes),
      .fet_drd_valid      (fet_drd_valid),
      .fet_drd_data       (fet_drd_data),
      .fet_drd_last       (fet_drd_last),
      .fet_drd_err        (fet_drd_err),
      .ctl_tab            (ctl_tab),
      .ctl_abort          (ctl_abort),
      .ctl_cfg_clip_thresh(clip_thresh),
      .ctl_cfg_rd_timeout (rd_timeout),
      .fet_smp_valid      (fet_smp_valid),
      .fet_smp_ready      (fet_smp_ready),
      .fet_smp_kind       (fet_smp_kind),
      .fet_smp_hdr        (fet_smp_hdr),
      .fet_smp_data       (fet_smp_data),
      .fet_est_valid      (fet_est_valid),
      .fet_est_ready      (fet_est_ready),
      .fet_est_kind       (fet_est_kind),
      .fet_est_hdr        (fet_est_hdr),
      .fet_est_clip       (fet_est_clip),
      .fet_est_data       (fet_est_data)
  );

  // ERROR COUNT
  int errors = 0;
  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endfunction

  // MEMORY CONTENTS
  // Every 32-bit word is a hash of its address. Words at every third word address clip
  // often and the others rarely, so clip counts fall on both sides of the threshold.
  // In the quiet region no sample clips, except the words listed in clip_words, which
  // clip in both mantissas.
  longint unsigned quiet_region = 0;
  bit clip_words[longint unsigned];

  function automatic bit full_scale(input logic [15:0] v);
    return (v == 16'h7FFF) || (v == 16'h8000);
  endfunction

  function automatic logic [31:0] word_at(input longint unsigned addr);
    longint unsigned h;
    logic [31:0] w;
    h = (addr >> 2) * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 31);
    h = h * 64'hBF58476D1CE4E5B9;
    h = h ^ (h >> 29);
    w = h[63:32];
    if ((addr >> 2) % 3 == 0) begin
      if (h[5:4] == 2'd0) w[15:0] = 16'h7FFF;
      if (h[9:8] == 2'd0) w[31:16] = 16'h8000;
    end else begin
      if (h[9:4] == 6'd0) w[15:0] = 16'h8000;
      if (h[15:10] == 6'd0) w[31:16] = 16'h7FFF;
    end
    if (quiet_region != 0 && (addr >> 32) == quiet_region) begin
      if (full_scale(w[15:0])) w[15:0] = 16'h4000;
      if (full_scale(w[31:16])) w[31:16] = 16'h4000;
      if (clip_words.exists(addr >> 2)) w = 32'h7FFF_7FFF;
    end
    return w;
  endfunction

  function automatic logic [DW-1:0] beat_at(input longint unsigned addr);
    logic [DW-1:0] b;
    for (int k = 0; k < NA / 4; k++) b[32*k+:32] = word_at(addr + 4 * k);
    return b;
  endfunction

  function automatic int popcount(input logic [13:0] bits);
    int n = 0;
    for (int i = 0; i < 14; i++) n += bits[i];
    return n;
  endfunction

  function automatic int sym_of(input logic [13:0] bits, input int rank);
    int n = 0;
    for (int l = 0; l < 14; l++) begin
      if (bits[l]) begin
        if (n == rank) return l;
        n++;
      end
    end
    return -1;
  endfunction

  // COMMANDS
  typedef struct {
    logic [255:0] hdr;
    int slot;
    int bank;
    int prb;
    logic [13:0] sym;
    logic [1:0] upd;
    longint unsigned sbase;
    longint unsigned ebase;
    longint unsigned cbase;
    longint unsigned rbase;  // residual_base of the slot
    int kp;  // interference columns in the command, a residual record per update when nonzero
    bit err;
    bit res_err;  // a residual burst failed or timed out: fallback unless erased
    bit res_err_maybe;
    bit abort_slot;
    bit must_abort;
    longint accept_cycle;
    int first_psym;
    bit smp_done;
    bit est_done;
    bit seen;
    logic [255:0] seen_hdr;
    bit err_maybe;  // a last beat landed within the scan window after its deadline
    longint last_ar;  // cycle of the command's latest new AR
    longint abort_at;  // cycle in which the abort of its bank rose, or -1
    bit abort_expect;  // accepted before an abort and frozen by no emitter
    int beats_done;
    int beats_total;
    bit clip_check;  // directed clip case: the mask must not be zero
    longint head_at;  // cycle of its first head on either stream, or -1
  } cmd_t;

  cmd_t cmds[$];
  int cmd_lo = 0;  // oldest command still in flight
  int psym_count = 0;
  int abort_min[int];  // lowest aborted command index per slot
  int clean_max[int];  // highest clean command index per slot
  int slot_of_abort = -1;

  // DESCRIPTOR READS
  bit drd_busy = 0;
  bit drd_fault = 0;
  longint unsigned drd_lo, drd_hi, drd_next;
  int drd_done = 0;
  int drd_beats = 0;
  int drd_faults = 0;
  longint unsigned drd_hung_lo[$];  // byte ranges of hung descriptor bursts, sent as zeros
  longint unsigned drd_hung_hi[$];
  longint unsigned drd_bad_lo[$];  // byte ranges of failed descriptor bursts, data unchecked
  longint unsigned drd_bad_hi[$];

  // FIGURES
  int max_out[3] = '{0, 0, 0};
  int page_splits = 0;
  int bursts_total = 0;
  int faults_injected = 0;
  int fault_kinds[3][4];  // per manager: SLVERR, DECERR and hung counts on PRB reads
  int prb_bursts[3] = '{0, 0, 0};
  int prb_erased = 0;
  int prb_aborted = 0;
  int prb_clean = 0;
  int clip_set = 0;
  int clip_clear = 0;
  int res_bursts = 0;
  int res_fault_turn = 0;  // residual bursts taken while faults are on
  int res_faults[4] = '{0, 0, 0, 0};  // residual bursts: SLVERR, DECERR and hung at [1] to [3]
  int prb_irc = 0;
  int prb_fallback = 0;
  int prb_res_erased = 0;  // a residual error on a PRB that was erased anyway
  int prb_irc_erased = 0;  // a PRB with kp nonzero erased by a read error
  int record_joins = 0;  // estimate-to-residual boundaries taken with the stream always ready
  int est_bubbles = 0;
  longint last_progress = 0;

  // AXI READ RESPONDERS
  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int beat;
    longint ready_at;
    longint t_issue;
    int fault;  // 0 none, 1 SLVERR, 2 DECERR, 3 hung
    int err_beat;
    bit poison;  // data inverted, for a burst that fails or whose data must be dropped
    int cmd;  // owning command, or -1
    longint t_new;  // cycle in which its AR was first presented
    longint last_at;  // earliest cycle of its last beat
    bit aimed;  // last beat aimed at the timeout
    bit held;  // carries the final sample beat of a directed clip case
    bit scan;  // carries the final sample beat of a directed scan case
    bit res;  // reads a residual record
  } burst_t;

  burst_t outq[3][$];
  int cur[3] = '{-1, -1, -1};
  int ar_ready_pct = 70;
  int r_gap_pct = 15;
  int fault_pm = 20;  // faults per thousand bursts
  bit faults_on = 1;
  bit prev_arvalid[3] = '{0, 0, 0};
  bit prev_ar_fire[3] = '{0, 0, 0};
  int abort_age[2] = '{0, 0};
  longint ar_new_at[3];

  // STREAM READY MODES
  bit ready_full = 0;
  bit est_hold = 0;
  bit smp_hold = 0;

  // MMSE-IRC
  int irc_pct = 50;  // slots that read residual records
  bit res_only = 0;  // random faults hit residual bursts alone, three in ten

  // DIRECTED STIMULUS MODES
  bit edge_mode = 0;  // last beats of PRB bursts land from 8 before to 40 after their timeout
  bit clip_mode = 0;  // the burst with a PRB's final sample beat returns after all others
  int edge_clean = 0;
  int edge_window = 0;
  int edge_late = 0;
  bit prev_quiesce = 0;

  // Directed scan case. The burst with a PRB's final sample beat returns last. With
  // scan_hang its last beat waits until released. With scan_aim set, a burst on the
  // reference manager and ID whose AR came a whole number of scan rounds after the
  // reference AR has its last beat taken in cycle scan_aim plus that distance; any other
  // burst returns at once and is counted as missed.
  bit scan_mode = 0;
  bit scan_hang = 0;
  longint scan_aim = -1;
  int scan_ref_manager = -1;
  int scan_ref_id = -1;
  longint scan_ref_ar = -1;
  int scan_manager = -1;  // manager, ID and first AR cycle of the latest such burst
  int scan_id = -1;
  longint scan_ar = -1;
  bit scan_aimed = 0;  // whether the latest such burst was aimed
  longint scan_taken = -1;  // cycle in which its last beat was taken

  function automatic bit in_range(input longint unsigned a, input int beats,
                                  input longint unsigned lo, input longint unsigned bytes);
    return (a >= lo) && (a + beats * NA <= lo + bytes);
  endfunction

  // Whether a burst on manager C reads a residual record of command i. The record of
  // update u and PRB p is at residual_base + (u NP + p) x 49 NA.
  function automatic bit is_residual(input int i, input longint unsigned a, input int beats);
    if (cmds[i].kp == 0) return 0;
    for (int u = 0; u < 2; u++) begin
      longint unsigned idx = u * PRBS + cmds[i].prb;
      if (cmds[i].upd[u] && in_range(a, beats, cmds[i].rbase + idx * RES * NA, RES * NA)) return 1;
    end
    return 0;
  endfunction

  // Finds the command that owns a burst and checks the manager it came on.
  function automatic int owner(input int m, input longint unsigned a, input int beats);
    for (int i = cmd_lo; i < cmds.size(); i++) begin
      if (m < 2) begin
        for (int r = 0; r < popcount(cmds[i].sym); r++) begin
          int l = sym_of(cmds[i].sym, r);
          longint unsigned idx = l * PRBS + cmds[i].prb;
          if (in_range(a, beats, cmds[i].ebase + idx * NA, NA) ||
              in_range(a, beats, cmds[i].sbase + idx * 48 * NA, 48 * NA)) begin
            if ((cmds[i].first_psym + r) % 2 != m)
              fail($sformatf("PRB-symbol %0d of PRB %0d read on manager %0d",
                             cmds[i].first_psym + r, cmds[i].prb, m));
            return i;
          end
        end
      end else begin
        for (int u = 0; u < 2; u++) begin
          longint unsigned idx = u * PRBS + cmds[i].prb;
          if (cmds[i].upd[u] && in_range(a, beats, cmds[i].cbase + idx * REC * NA, REC * NA))
            return i;
          if (is_residual(i, a, beats)) return i;
        end
      end
    end
    return -1;
  endfunction

  // Address of the last sample beat of a command's last PRB-symbol
  function automatic longint unsigned final_sample_beat(input int i);
    int r = popcount(cmds[i].sym) - 1;
    longint unsigned idx = sym_of(cmds[i].sym, r) * PRBS + cmds[i].prb;
    return cmds[i].sbase + (idx * 48 + 47) * NA;
  endfunction

  function automatic bit beat_ready(input burst_t b);
    if (b.ready_at > cycle) return 0;
    if (b.beat == b.len && b.last_at > cycle) return 0;
    if (b.held && cmds[b.cmd].beats_done + (b.len + 1 - b.beat) < cmds[b.cmd].beats_total) return 0;
    if (b.scan && b.beat == b.len && b.last_at < 0) return 0;
    return 1;
  endfunction

  // Sorts a last beat aimed at the timeout: before the deadline the burst is clean, far past
  // it the scan has certainly expired it, and in between either may happen.
  function automatic void edge_landed(input burst_t b);
    longint age = cycle - b.t_new;
    if (age <= rd_timeout - 2) begin
      edge_clean++;
    end else if (age >= rd_timeout + 32) begin
      edge_late++;
      if (b.res) cmds[b.cmd].res_err = 1;
      else cmds[b.cmd].err = 1;
    end else begin
      edge_window++;
      if (b.res) cmds[b.cmd].res_err_maybe = 1;
      else cmds[b.cmd].err_maybe = 1;
    end
  endfunction

  task automatic accept_burst(input int m);
    burst_t b;
    int i;
    int roll;
    bit short_timeout;
    bit timed_out;
    b.id = arid[m];
    b.addr = araddr[m];
    b.len = arlen[m];
    b.beat = 0;
    b.t_issue = cycle;
    b.fault = 0;
    b.err_beat = 0;
    bursts_total++;
    foreach (outq[m][k]) if (outq[m][k].id == b.id) fail($sformatf("ID %0d reused on manager %0d", b.id, m));
    if (arsize[m] != $clog2(NA) || arburst[m] != 2'b01) fail("AR size or burst type");
    if (b.addr % NA != 0) fail("unaligned AR address");
    if ((b.addr % 4096) + (b.len + 1) * NA > 4096) fail($sformatf("burst at %h crosses 4 KB", b.addr));
    if (((b.addr + (b.len + 1) * NA) % 4096) == 0) page_splits++;
    i = owner(m, b.addr, b.len + 1);
    b.res = (m == 2) && (i >= 0) && is_residual(i, b.addr, b.len + 1);
    if (b.res) res_bursts++;
    if (b.res && faults_on) res_fault_turn++;
    // Descriptor bursts are few, so they fail far more often, half of them on the last beat.
    roll = $urandom_range(0, 999);
    if (i >= 0) prb_bursts[m]++;
    // Besides the random faults, bursts 7, 17 and 27 of every manager fail in each way.
    // Residual bursts 3, 13 and 23 taken under faults fail in each way as well.
    if (faults_on && b.res && (res_fault_turn % 10 == 3) && res_fault_turn < 30) begin
      b.fault = 1 + res_fault_turn / 10;
      b.err_beat = $urandom_range(0, b.len);
      faults_injected++;
      fault_kinds[m][b.fault]++;
    end else if (faults_on && i >= 0 && (prb_bursts[m] % 10 == 7) && prb_bursts[m] < 30) begin
      b.fault = 1 + prb_bursts[m] / 10;
      b.err_beat = $urandom_range(0, b.len);
      faults_injected++;
      fault_kinds[m][b.fault]++;
    end else if (faults_on && roll < (res_only ? (b.res ? 300 : 0) :
                                      (i < 0) ? 500 : (m == 2) ? 4 * fault_pm : fault_pm)) begin
      b.fault = 1 + (roll % 3);
      b.err_beat = $urandom_range(0, 1) ? b.len : $urandom_range(0, b.len);
      faults_injected++;
      if (i >= 0) fault_kinds[m][b.fault]++;
    end
    b.ready_at = cycle + ((b.fault == 3) ? TIMEOUT + $urandom_range(300, 1500) :
                                           $urandom_range(LAT_MIN, LAT_MAX));
    b.cmd = i;
    b.t_new = ar_new_at[m];
    b.last_at = 0;
    b.aimed = edge_mode && (i >= 0);
    b.held = 0;
    if (b.aimed) b.last_at = b.t_new + rd_timeout + $urandom_range(0, 48) - 8;
    b.scan = 0;
    if ((clip_mode || scan_mode) && i >= 0 && m < 2) begin
      longint unsigned final_beat = final_sample_beat(i);
      b.held = (final_beat >= b.addr) && (final_beat < b.addr + (b.len + 1) * NA);
    end
    if (scan_mode && b.held) begin
      b.scan = 1;
      scan_manager = m;
      scan_id = b.id;
      scan_ar = b.t_new;
      scan_aimed = scan_aim >= 0 && m == scan_ref_manager && b.id == scan_ref_id &&
          (b.t_new - scan_ref_ar) % 32 == 0;
      // The responder presents a beat in the cycle after it becomes ready.
      b.last_at = scan_hang ? -1 : scan_aimed ? scan_aim + (b.t_new - scan_ref_ar) - 1 : 0;
    end
    // With the timeout off a hung burst is only late. Below the least latency every
    // burst times out before its first beat.
    short_timeout = (rd_timeout != 0) && (rd_timeout < LAT_MIN - 40);
    timed_out = short_timeout || (b.fault == 3 && rd_timeout != 0);
    b.poison = timed_out || b.fault == 1 || b.fault == 2;
    if (b.res && b.fault != 0) res_faults[b.fault]++;
    if (i >= 0) begin
      if ((b.fault == 1 || b.fault == 2 || timed_out) && b.res) cmds[i].res_err = 1;
      else if (b.fault == 1 || b.fault == 2 || timed_out) cmds[i].err = 1;
    end else if (m == 2 && drd_busy && b.addr >= drd_lo && b.addr + (b.len + 1) * NA <= drd_hi) begin
      if (b.addr != drd_next) fail("descriptor bursts out of order");
      drd_next = b.addr + (b.len + 1) * NA;
      if (b.fault == 1 || b.fault == 2 || timed_out) drd_fault = 1;
      if (timed_out) begin
        drd_hung_lo.push_back(b.addr);
        drd_hung_hi.push_back(b.addr + (b.len + 1) * NA);
      end else if (b.fault == 1 || b.fault == 2) begin
        drd_bad_lo.push_back(b.addr);
        drd_bad_hi.push_back(b.addr + (b.len + 1) * NA);
      end
      if (b.fault != 0) drd_faults++;
    end else begin
      fail($sformatf("burst at %h on manager %0d belongs to no read", b.addr, m));
    end
    outq[m].push_back(b);
    if (outq[m].size() > max_out[m]) max_out[m] = outq[m].size();
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < 3; m++) begin
        arready_rand[m] <= 1'b0;
        rvalid[m]  <= 1'b0;
        rlast[m]   <= 1'b0;
        rid[m]     <= '0;
        rresp[m]   <= 2'b00;
        rdata[m]   <= '0;
        outq[m].delete();
        cur[m] = -1;
      end
    end else begin
      for (int m = 0; m < 3; m++) begin
        // beat taken
        if (rvalid[m] && rready[m]) begin
          automatic burst_t b = outq[m][cur[m]];
          if (b.cmd >= 0) cmds[b.cmd].beats_done++;
          if (b.beat == b.len && b.aimed) edge_landed(b);
          if (b.beat == b.len && b.scan) scan_taken = cycle;
          if (b.beat == b.len) begin
            if (b.fault != 3 && rd_timeout == TIMEOUT[15:0] && cycle - b.t_issue > TIMEOUT - 64)
              fail("responder latency came within 64 cycles of the timeout");
            outq[m].delete(cur[m]);
          end else begin
            outq[m][cur[m]].beat++;
          end
          cur[m] = -1;
        end
        if (arvalid[m] && !prev_arvalid[m] && prev_quiesce) fail("new AR during quiesce");
        if (arvalid[m] && (!prev_arvalid[m] || prev_ar_fire[m])) begin
          automatic int i = owner(m, araddr[m], arlen[m] + 1);
          ar_new_at[m] = cycle;
          if (i >= 0) cmds[i].last_ar = cycle;
          // An AR first presented in the cycle after the abort rose was taken under it.
          if (i >= 0 && abort_age[cmds[i].bank] >= 1)
            fail($sformatf("read of PRB %0d issued under abort", cmds[i].prb));
          if (i >= 0 && cmds[i].hdr[CM_HDR_ERASE])
            fail($sformatf("read of PRB %0d issued although erased by its command", cmds[i].prb));
        end
        prev_arvalid[m] = arvalid[m];
        prev_ar_fire[m] = arvalid[m] && arready[m];
        if (arvalid[m] && arready[m]) accept_burst(m);
        arready_rand[m] <= ($urandom_range(0, 99) < ar_ready_pct);

        // next beat, from any ready burst
        if (cur[m] < 0 || !rvalid[m]) begin
          automatic int ready[$];
          foreach (outq[m][k]) if (beat_ready(outq[m][k])) ready.push_back(k);
          if (ready.size() > 0 && $urandom_range(0, 99) >= r_gap_pct) begin
            automatic int k = ready[$urandom_range(0, ready.size() - 1)];
            automatic burst_t b = outq[m][k];
            cur[m] = k;
            rvalid[m] <= 1'b1;
            rid[m] <= b.id[4:0];
            rlast[m] <= (b.beat == b.len);
            rdata[m] <= !b.poison ? beat_at(b.addr + b.beat * NA) :
                beat_at(b.addr + b.beat * NA) ^ {DW{1'b1}};
            rresp[m] <= ((b.fault == 1 || b.fault == 2) && b.beat == b.err_beat) ?
                ((b.fault == 1) ? CM_RESP_SLVERR : CM_RESP_DECERR) : CM_RESP_OKAY;
          end else begin
            cur[m] = -1;
            rvalid[m] <= 1'b0;
          end
        end
      end
      prev_quiesce = ctl_quiesce;
      for (int b = 0; b < 2; b++) begin
        if (ctl_abort[b] && abort_age[b] == 0) begin
          for (int i = cmd_lo; i < cmds.size(); i++)
            if (cmds[i].bank == b && cmds[i].abort_at < 0) cmds[i].abort_at = cycle;
        end
        abort_age[b] = ctl_abort[b] ? abort_age[b] + 1 : 0;
      end
    end
  end

  // SAMPLE STREAM CHECKER
  int smp_i = 0;
  int smp_item = -1;
  bit smp_erased;
  bit rate_on = 0;
  int rate_slot = -1;
  longint rate_start = -1;
  longint rate_end = 0;
  longint rate_items = 0;

  function automatic logic [255:0] check_head(input int i, input logic [255:0] got);
    logic [255:0] expect_hdr = cmds[i].hdr;
    bit aborted = got[CM_HDR_ABORT];
    if (aborted && !cmds[i].abort_slot) fail($sformatf("PRB %0d aborted outside the abort", cmds[i].prb));
    if (!aborted && cmds[i].must_abort) fail($sformatf("PRB %0d accepted under abort not aborted", cmds[i].prb));
    if (cmds[i].abort_slot) begin
      int s = cmds[i].slot;
      if (aborted && (!abort_min.exists(s) || i < abort_min[s])) abort_min[s] = i;
      if (!aborted && (!clean_max.exists(s) || i > clean_max[s])) clean_max[s] = i;
      if (abort_min.exists(s) && clean_max.exists(s) && abort_min[s] < clean_max[s])
        fail("abort flags not monotone in the slot");
    end
    if (aborted && cmds[i].abort_at >= 0 && cmds[i].last_ar > cmds[i].abort_at)
      fail($sformatf("read of PRB %0d issued after its abort rose", cmds[i].prb));
    if (!aborted && cmds[i].abort_expect)
      fail($sformatf("PRB %0d not aborted although no head of it had left", cmds[i].prb));
    // A burst aimed at the timeout that is still out when the head leaves has expired.
    for (int m = 0; m < 3; m++)
      foreach (outq[m][k])
        if ((outq[m][k].aimed || outq[m][k].scan) && outq[m][k].cmd == i) begin
          if (outq[m][k].res) cmds[i].res_err = 1;
          else cmds[i].err = 1;
        end
    if (cmds[i].head_at < 0) cmds[i].head_at = cycle;
    expect_hdr[CM_HDR_RDERR] = cmds[i].err || (cmds[i].err_maybe && got[CM_HDR_RDERR]);
    expect_hdr[CM_HDR_ABORT] = aborted;
    expect_hdr[CM_HDR_ERASE] = cmds[i].hdr[CM_HDR_ERASE] || expect_hdr[CM_HDR_RDERR] || aborted;
    // A failed residual read falls back to plain MMSE, unless the PRB is erased anyway.
    expect_hdr[CM_HDR_FALLBACK] = !expect_hdr[CM_HDR_ERASE] &&
        (cmds[i].res_err || (cmds[i].res_err_maybe && got[CM_HDR_FALLBACK]));
    if (got !== expect_hdr)
      fail($sformatf("head of PRB %0d: got %h expected %h", cmds[i].prb, got, expect_hdr));
    if (cmds[i].seen && cmds[i].seen_hdr !== got) fail("heads of one PRB differ between streams");
    if (!cmds[i].seen) begin
      if (expect_hdr[CM_HDR_ERASE]) prb_erased++;
      else prb_clean++;
      if (aborted) prb_aborted++;
      if (cmds[i].kp != 0) prb_irc++;
      if (expect_hdr[CM_HDR_FALLBACK]) prb_fallback++;
      if (expect_hdr[CM_HDR_ERASE] && cmds[i].res_err) prb_res_erased++;
      if (expect_hdr[CM_HDR_RDERR] && cmds[i].kp != 0) prb_irc_erased++;
    end
    cmds[i].seen = 1;
    cmds[i].seen_hdr = got;
    return expect_hdr;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !ctl_clear && fet_smp_valid && fet_smp_ready) begin
      last_progress = cycle;
      if (smp_i >= cmds.size()) begin
        fail("sample item without a command");
      end else if (smp_item < 0) begin
        logic [255:0] h;
        if (fet_smp_kind != CM_KIND_HEAD) fail($sformatf("sample stream: head expected, kind %0d", fet_smp_kind));
        h = check_head(smp_i, fet_smp_hdr);
        smp_erased = h[CM_HDR_ERASE];
        smp_item = 0;
        if (rate_on && cmds[smp_i].slot == rate_slot && rate_start < 0) rate_start = cycle;
      end else begin
        automatic int r = smp_item / 49;
        automatic int j = smp_item % 49;
        automatic int l = sym_of(cmds[smp_i].sym, r);
        automatic longint unsigned idx = l * PRBS + cmds[smp_i].prb;
        logic [DW-1:0] want;
        logic [1:0] kind;
        if (j == 0) begin
          want = beat_at(cmds[smp_i].ebase + idx * NA);
          want = want & {{(DW - 4 * NA) {1'b0}}, {(4 * NA) {1'b1}}};
          kind = CM_KIND_EXP;
        end else begin
          want = beat_at(cmds[smp_i].sbase + (idx * 48 + j - 1) * NA);
          kind = CM_KIND_DATA;
        end
        if (smp_erased) want = '0;
        if (fet_smp_kind != kind) fail($sformatf("sample item %0d of PRB %0d: kind %0d", smp_item, cmds[smp_i].prb, fet_smp_kind));
        else if (fet_smp_data !== want) fail($sformatf("sample item %0d of PRB %0d: data", smp_item, cmds[smp_i].prb));
        smp_item++;
      end
      if (rate_on && smp_i < cmds.size() && cmds[smp_i].slot == rate_slot) begin
        rate_items++;
        rate_end = cycle;
      end
      if (smp_i < cmds.size() && smp_item == 49 * popcount(cmds[smp_i].sym)) begin
        cmds[smp_i].smp_done = 1;
        smp_i++;
        smp_item = -1;
      end
    end
  end

  // ESTIMATE STREAM CHECKER
  int est_i = 0;
  int est_item = -1;
  bit est_erased;
  bit est_fallback;
  longint est_last_take = -1;

  function automatic logic [63:0] clip_mask(input int i);
    logic [63:0] mask = '0;
    for (int a = 0; a < NA; a++) begin
      int count = 0;
      for (int r = 0; r < popcount(cmds[i].sym); r++) begin
        longint unsigned idx = sym_of(cmds[i].sym, r) * PRBS + cmds[i].prb;
        for (int s = 0; s < 12; s++) begin
          logic [31:0] w = word_at(cmds[i].sbase + (idx * 12 + s) * 4 * NA + 4 * a);
          count += (w[15:0] == 16'h7FFF || w[15:0] == 16'h8000);
          count += (w[31:16] == 16'h7FFF || w[31:16] == 16'h8000);
        end
      end
      mask[a] = (count >= clip_thresh);
    end
    return mask;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !ctl_clear && fet_est_valid && fet_est_ready) begin
      last_progress = cycle;
      if (est_i >= cmds.size()) begin
        fail("estimate item without a command");
      end else if (est_item < 0) begin
        logic [255:0] h;
        logic [63:0] want_clip;
        if (fet_est_kind != CM_KIND_HEAD) fail("estimate stream: head expected");
        h = check_head(est_i, fet_est_hdr);
        est_erased = h[CM_HDR_ERASE];
        est_fallback = h[CM_HDR_FALLBACK];
        want_clip = est_erased ? 64'd0 : clip_mask(est_i);
        if (cmds[est_i].clip_check && (est_erased || want_clip == 64'd0))
          fail($sformatf("directed clip case of PRB %0d expects no flag", cmds[est_i].prb));
        if (fet_est_clip !== want_clip)
          fail($sformatf("clip mask of PRB %0d: got %h expected %h", cmds[est_i].prb, fet_est_clip, want_clip));
        if (!est_erased) begin
          clip_set += $countones(want_clip);
          clip_clear += NA - $countones(want_clip);
        end
        est_item = 0;
      end else begin
        // Each used update brings its estimate record, then its residual record when kp is
        // nonzero, with no idle cycle between them while the stream is ready.
        automatic int job = REC + ((cmds[est_i].kp != 0) ? RES : 0);
        automatic int rank = est_item / job;
        automatic int position = est_item % job;
        automatic int u = (cmds[est_i].upd[0] && rank == 0) ? 0 : 1;
        automatic longint unsigned idx = u * PRBS + cmds[est_i].prb;
        automatic logic [DW-1:0] want = (position < REC) ?
            beat_at(cmds[est_i].cbase + idx * REC * NA + position * NA) :
            beat_at(cmds[est_i].rbase + (idx * RES + position - REC) * NA);
        if (est_erased || (est_fallback && position >= REC)) want = '0;
        if (fet_est_kind != CM_KIND_DATA) fail("estimate item kind");
        else if (fet_est_data !== want) fail($sformatf("estimate item %0d of PRB %0d: data", est_item, cmds[est_i].prb));
        if (ready_full && est_item > 0 && cycle != est_last_take + 1) begin
          est_bubbles++;
          fail($sformatf("estimate item %0d of PRB %0d: %0d idle cycles before it with the stream ready",
                         est_item, cmds[est_i].prb, cycle - est_last_take - 1));
        end
        if (ready_full && position == REC) record_joins++;
        est_last_take = cycle;
        est_item++;
      end
      if (est_i < cmds.size() &&
          est_item == (REC + ((cmds[est_i].kp != 0) ? RES : 0)) * (cmds[est_i].upd[0] + cmds[est_i].upd[1])) begin
        cmds[est_i].est_done = 1;
        est_i++;
        est_item = -1;
      end
    end
  end

  always @(posedge clk) begin
    while (cmd_lo < cmds.size() && cmds[cmd_lo].smp_done && cmds[cmd_lo].est_done) cmd_lo++;
  end

  // DESCRIPTOR READ CHECKER
  always @(posedge clk) begin
    if (rst_n && fet_drd_valid) begin
      last_progress = cycle;
      if (!drd_busy) begin
        fail("descriptor beat without a request");
      end else begin
        automatic bit final_beat = (drd_lo + (drd_beats + 1) * NA == drd_hi);
        automatic longint unsigned a = drd_lo + drd_beats * NA;
        automatic bit hung = 0;
        automatic bit bad = 0;
        foreach (drd_hung_lo[k]) if (a >= drd_hung_lo[k] && a < drd_hung_hi[k]) hung = 1;
        foreach (drd_bad_lo[k]) if (a >= drd_bad_lo[k] && a < drd_bad_hi[k]) bad = 1;
        if (hung && fet_drd_data !== '0) fail($sformatf("descriptor beat %0d of a hung burst not zero", drd_beats));
        if (!hung && !bad && fet_drd_data !== beat_at(a))
          fail($sformatf("descriptor beat %0d data", drd_beats));
        if (fet_drd_last !== final_beat) fail("descriptor last flag");
        if (final_beat && fet_drd_err !== drd_fault) fail("descriptor error flag");
        if (!final_beat && fet_drd_err) fail("descriptor error before the last beat");
        drd_beats++;
        if (final_beat) begin
          drd_busy = 0;
          drd_done++;
        end
      end
    end
  end

  // STREAM READY
  always @(posedge clk) begin
    fet_smp_ready <= !smp_hold && (ready_full || ($urandom_range(0, 99) < 75));
    fet_est_ready <= !est_hold && (ready_full || ($urandom_range(0, 99) < 75));
  end

  // HANDSHAKE COUNTS SEEN AT THE PORTS
  int port_cmds = 0;
  int port_smp_heads = 0;
  always @(posedge clk) begin
    if (rst_n && ctl_cmd_valid && ctl_cmd_ready) port_cmds++;
    if (rst_n && fet_smp_valid && fet_smp_ready && fet_smp_kind == CM_KIND_HEAD) port_smp_heads++;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n && cycle - last_progress > STALL_LIMIT) begin
      $display("ERROR: no progress for %0d cycles (sample PRB %0d item %0d, estimate PRB %0d item %0d, %0d commands)",
               STALL_LIMIT, smp_i, smp_item, est_i, est_item, cmds.size());
      $display("  commands taken at the port %0d, sample heads %0d", port_cmds, port_smp_heads);
      $display("  live %b complete %b smp ptr %0d est ptr %0d quiesce %b abort %b",
               dut.u_ctx.live_q, dut.ctx_complete, dut.smp_ptr, dut.est_ptr, ctl_quiesce, ctl_abort);
      for (int c = 0; c < 8; c++)
        $display("  context %0d: jobs %0d out %0d %0d %0d", c, dut.u_ctx.jobs_q[c],
                 dut.u_ctx.out_a_q[c], dut.u_ctx.out_b_q[c], dut.u_ctx.out_c_q[c]);
      $display("  responder queues %0d %0d %0d, ring free %0d %0d %0d", outq[0].size(),
               outq[1].size(), outq[2].size(), dut.u_mgr_a.ring_free, dut.u_mgr_b.ring_free,
               dut.u_mgr_c.ring_free);
      $fatal(1, "stall");
    end
  end

  // DRIVER
  task automatic wait_slot_done(input int s);
    if (s < 0) return;
    forever begin
      bit done = 1;
      foreach (cmds[i]) if (cmds[i].slot == s && !(cmds[i].smp_done && cmds[i].est_done)) done = 0;
      if (done) break;
      @(posedge clk);
    end
  endtask

  // Ready is sampled at the falling edge, where it is settled for the rising edge that
  // takes the transfer; this keeps the handshake free of races in every simulator.
  task automatic wait_handshake(input bit drd);
    forever begin
      @(negedge clk);
      if (drd ? ctl_drd_ready : ctl_cmd_ready) break;
    end
    @(posedge clk);
  endtask

  task automatic descriptor_read(input longint unsigned region);
    longint unsigned a = region + 40'h0_3000_0000 + $urandom_range(0, 1 << 14);
    int bytes = $urandom_range(1, 1024);
    drd_lo = (a / NA) * NA;
    drd_hi = ((a + bytes - 1) / NA + 1) * NA;
    drd_next = drd_lo;
    drd_fault = 0;
    drd_beats = 0;
    drd_hung_lo.delete();
    drd_hung_hi.delete();
    drd_bad_lo.delete();
    drd_bad_hi.delete();
    drd_busy = 1;
    ctl_drd_addr <= a[39:0];
    ctl_drd_bytes <= bytes[10:0];
    ctl_drd_valid <= 1'b1;
    wait_handshake(1);
    ctl_drd_valid <= 1'b0;
  endtask

  bit first_at_once = 0;

  // Waits until the responders hold no burst, late ones included.
  task automatic wait_quiet();
    longint start = cycle;
    while ((outq[0].size() + outq[1].size() + outq[2].size()) > 0 && cycle - start < 3 * TIMEOUT)
      @(posedge clk);
    repeat (50) @(posedge clk);
    if (!fet_idle) fail("fet_idle low after all bursts returned");
    last_progress = cycle;
  endtask

  // Drops every expectation after a clear or a hard reset.
  task automatic forget_all();
    for (int i = 0; i < cmds.size(); i++) begin
      cmds[i].smp_done = 1;
      cmds[i].est_done = 1;
    end
    smp_i = cmds.size();
    est_i = cmds.size();
    smp_item = -1;
    est_item = -1;
    psym_count = 0;
    drd_busy = 0;
    last_progress = cycle;
  endtask

  // Runs one slot: programs its bank, then sends its PRB commands in ascending order.
  task automatic run_slot(input int s, input bit full_load, input int abort_after,
                          input int quiesce_after);
    int bank = s % 2;
    longint unsigned region = longint'(s + 1) << 32;
    // Bases sit just below a 16 MB boundary, so address sums carry into the high bits.
    longint unsigned sbase = region + 40'h0_0100_0000 - 64 * $urandom_range(1, 256);
    longint unsigned ebase = region + 40'h0_1100_0000 - NA * $urandom_range(1, 64);
    longint unsigned cbase = region + 40'h0_2100_0000 - 64 * $urandom_range(1, 256);
    longint unsigned rbase = region + 40'h0_3100_0000 - 64 * $urandom_range(1, 256);
    bit irc = full_load || ($urandom_range(0, 99) < irc_pct);
    int prbs[$];
    int sent = 0;
    int gap;
    wait_slot_done(s - 2);
    ctl_tab[bank*CM_BANK_W+CM_SR_SMPBASE_LO+:40] = sbase[39:0];
    ctl_tab[bank*CM_BANK_W+CM_SR_EXPBASE_LO+:40] = ebase[39:0];
    ctl_tab[bank*CM_BANK_W+CM_SR_ESTBASE_LO+:40] = cbase[39:0];
    ctl_tab[bank*CM_BANK_W+CM_IR_LO+CM_IR_RESBASE_LO+:40] = irc ? rbase[39:0] : 40'd0;
    if (PRBS <= PRBS_PER_SLOT) begin
      for (int p = 0; p < PRBS; p++) if (full_load || $urandom_range(0, 99) < 75) prbs.push_back(p);
      if (prbs.size() == 0) prbs.push_back($urandom_range(0, PRBS - 1));
    end else begin
      int p = $urandom_range(0, PRBS - 1 - 2 * PRBS_PER_SLOT);
      for (int k = 0; k < PRBS_PER_SLOT; k++) begin
        prbs.push_back(p);
        p += full_load ? 1 : $urandom_range(1, 2);
      end
    end
    if (abort_after >= prbs.size()) abort_after = prbs.size() - 1;
    foreach (prbs[k]) begin
      cmd_t c;
      logic [13:0] sym;
      logic [1:0] upd;
      if (full_load) begin
        sym = 14'h3FFB;
        upd = 2'b11;
      end else begin
        sym = $urandom();
        if (sym == 14'h3FFF) sym[$urandom_range(0, 13)] = 1'b0;
        if (sym == 0) sym[$urandom_range(0, 13)] = 1'b1;
        upd = $urandom_range(1, 3);
      end
      c.hdr = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      c.hdr[CM_HDR_BANK] = bank[0];
      c.hdr[CM_HDR_FIRST] = (k == 0);
      c.hdr[CM_HDR_LAST] = (k == prbs.size() - 1);
      c.hdr[CM_HDR_ERASE] = !full_load && ($urandom_range(0, 99) < 5);
      c.hdr[CM_HDR_ABORT] = 1'b0;
      c.hdr[CM_HDR_RDERR] = 1'b0;
      c.hdr[CM_HDR_UPD_LO+:2] = upd;
      c.hdr[CM_HDR_PRB_LO+:9] = prbs[k][8:0];
      c.hdr[CM_HDR_SYM_LO+:14] = sym;
      // With MMSE-IRC on, a PRB that carries NL layers still has kp = 0.
      c.kp = !irc ? 0 : ($urandom_range(0, 4) == 0 && !full_load) ? 0 : $urandom_range(1, 12);
      c.hdr[CM_HDR_KP_LO+:CM_KP_W] = c.kp[3:0];
      c.hdr[CM_HDR_FALLBACK] = 1'b0;
      c.slot = s;
      c.bank = bank;
      c.prb = prbs[k];
      c.sym = sym;
      c.upd = upd;
      c.sbase = sbase;
      c.ebase = ebase;
      c.cbase = cbase;
      c.rbase = rbase;
      c.err = 0;
      c.res_err = 0;
      c.res_err_maybe = 0;
      c.abort_slot = (abort_after >= 0);
      c.smp_done = 0;
      c.est_done = 0;
      c.seen = 0;
      c.err_maybe = 0;
      c.last_ar = -1;
      c.abort_expect = 0;
      c.beats_done = 0;
      c.beats_total = 49 * popcount(sym) + (REC + ((c.kp != 0) ? RES : 0)) * (upd[0] + upd[1]);
      c.clip_check = 0;
      c.head_at = -1;
      // Valid stays high between back-to-back commands; it drops only for a gap.
      gap = (first_at_once && k == 0) ? 0 : $urandom_range(0, full_load ? 0 : 40);
      if (sent == abort_after || sent == quiesce_after || gap > 0) ctl_cmd_valid <= 1'b0;
      if (sent == abort_after) begin
        // The estimate stream is held first, so some PRBs have left on the sample stream
        // only when the abort comes; their estimate heads must not change.
        est_hold = 1;
        repeat ($urandom_range(300, 1500)) @(posedge clk);
        ctl_abort[bank] <= 1'b1;
        slot_of_abort = s;
        repeat ($urandom_range(0, 200)) @(posedge clk);
        est_hold = 0;
      end
      if (sent == quiesce_after) return;
      repeat (gap) @(posedge clk);
      ctl_cmd_hdr <= c.hdr;
      ctl_cmd_valid <= 1'b1;
      wait_handshake(0);
      c.accept_cycle = cycle;
      c.must_abort = ctl_abort[bank];
      c.abort_at = c.must_abort ? c.accept_cycle : -1;
      c.first_psym = psym_count;
      psym_count += popcount(sym);
      cmds.push_back(c);
      sent++;
      // The edge case runs manager C with a short timeout and residual traffic, under which
      // an unaimed descriptor burst can expire, so descriptor reads wait for its end.
      if (!drd_busy && !edge_mode && $urandom_range(0, 99) < 40) fork descriptor_read(region); join_none
    end
    ctl_cmd_valid <= 1'b0;
  endtask

  // Holds the abort of a slot until all its PRBs have left on both streams.
  task automatic release_abort(input int s);
    wait_slot_done(s);
    ctl_abort[s%2] <= 1'b0;
  endtask

  // Programs the bases of slot s into its bank and returns them.
  task automatic program_bank(input int s, output longint unsigned sbase,
                              output longint unsigned ebase, output longint unsigned cbase);
    int bank = s % 2;
    longint unsigned region = longint'(s + 1) << 32;
    sbase = region + 40'h0_0100_0000 - 64 * $urandom_range(1, 256);
    ebase = region + 40'h0_1100_0000 - NA * $urandom_range(1, 64);
    cbase = region + 40'h0_2100_0000 - 64 * $urandom_range(1, 256);
    ctl_tab[bank*CM_BANK_W+CM_SR_SMPBASE_LO+:40] = sbase[39:0];
    ctl_tab[bank*CM_BANK_W+CM_SR_EXPBASE_LO+:40] = ebase[39:0];
    ctl_tab[bank*CM_BANK_W+CM_SR_ESTBASE_LO+:40] = cbase[39:0];
  endtask

  // Sends one clean command of slot s and records it.
  task automatic send_command(input int s, input int prb, input logic [13:0] sym,
                              input logic [1:0] upd, input bit first, input bit last,
                              input longint unsigned sbase, input longint unsigned ebase,
                              input longint unsigned cbase, output int index);
    cmd_t c;
    int bank = s % 2;
    c.hdr = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    c.hdr[CM_HDR_BANK] = bank[0];
    c.hdr[CM_HDR_FIRST] = first;
    c.hdr[CM_HDR_LAST] = last;
    c.hdr[CM_HDR_ERASE] = 1'b0;
    c.hdr[CM_HDR_ABORT] = 1'b0;
    c.hdr[CM_HDR_RDERR] = 1'b0;
    c.hdr[CM_HDR_UPD_LO+:2] = upd;
    c.hdr[CM_HDR_PRB_LO+:9] = prb[8:0];
    c.hdr[CM_HDR_SYM_LO+:14] = sym;
    c.hdr[CM_HDR_KP_LO+:CM_KP_W] = 4'd0;
    c.hdr[CM_HDR_FALLBACK] = 1'b0;
    c.kp = 0;
    c.slot = s;
    c.bank = bank;
    c.prb = prb;
    c.sym = sym;
    c.upd = upd;
    c.sbase = sbase;
    c.ebase = ebase;
    c.cbase = cbase;
    c.rbase = 0;
    c.err = 0;
    c.res_err = 0;
    c.res_err_maybe = 0;
    c.abort_slot = 0;
    c.smp_done = 0;
    c.est_done = 0;
    c.seen = 0;
    c.err_maybe = 0;
    c.last_ar = -1;
    c.abort_expect = 0;
    c.beats_done = 0;
    c.beats_total = 49 * popcount(sym) + REC * (upd[0] + upd[1]);
    c.clip_check = 0;
    c.head_at = -1;
    ctl_cmd_hdr <= c.hdr;
    ctl_cmd_valid <= 1'b1;
    wait_handshake(0);
    ctl_cmd_valid <= 1'b0;
    c.accept_cycle = cycle;
    c.must_abort = ctl_abort[bank];
    c.abort_at = c.must_abort ? c.accept_cycle : -1;
    c.first_psym = psym_count;
    psym_count += popcount(sym);
    index = cmds.size();
    cmds.push_back(c);
  endtask

  // One PRB of one data symbol in a region where nothing clips but the final sample beat,
  // which lands after every other beat of the PRB. Only that beat can raise the clip flags,
  // so the estimate head must wait for its count.
  task automatic run_clip_case(input int s);
    longint unsigned sbase, ebase, cbase;
    longint unsigned final_beat;
    logic [13:0] sym = 14'd1 << $urandom_range(0, 13);
    logic [1:0] upd = $urandom_range(1, 3);
    int prb = $urandom_range(0, PRBS - 1);
    int index;
    program_bank(s, sbase, ebase, cbase);
    quiet_region = s + 1;
    final_beat = sbase + ((sym_of(sym, 0) * PRBS + prb) * 48 + 47) * NA;
    for (int k = 0; k < NA / 4; k++) clip_words[(final_beat + 4 * k) >> 2] = 1;
    send_command(s, prb, sym, upd, 1, 1, sbase, ebase, cbase, index);
    cmds[index].clip_check = 1;
    wait_slot_done(s);
  endtask

  // An abort that rises in the cycle in which every manager takes its waiting AR and falls
  // again while the PRBs still have reads to issue and both streams are held. No head has
  // left, so every PRB must leave aborted, and none of its reads may be issued after the rise.
  task automatic run_abort_release(input int s);
    longint unsigned sbase, ebase, cbase;
    int bank = s % 2;
    int count = (PRBS < PRBS_PER_SLOT) ? PRBS : PRBS_PER_SLOT;
    int prb = $urandom_range(0, PRBS - count);
    int index;
    program_bank(s, sbase, ebase, cbase);
    smp_hold = 1;
    est_hold = 1;
    ar_hold <= 1'b1;
    for (int k = 0; k < count; k++) begin
      send_command(s, prb + k, 14'h3FFB, 2'b11, k == 0, k == count - 1, sbase, ebase, cbase,
                   index);
      cmds[index].abort_slot = 1;
      cmds[index].abort_expect = 1;
    end
    repeat (300) @(posedge clk);
    ar_hold <= 1'b0;
    ctl_abort[bank] <= 1'b1;
    repeat ($urandom_range(20, 60)) @(posedge clk);
    ctl_abort[bank] <= 1'b0;
    repeat (300) @(posedge clk);
    smp_hold = 0;
    repeat ($urandom_range(100, 400)) @(posedge clk);
    est_hold = 0;
    wait_slot_done(s);
  endtask

  // One PRB of two data symbols at the same addresses every time, so its final sample beat
  // is read on the same manager and ID. It is sent a whole number of scan rounds after
  // ref_cycle and returns once the AR of that beat's burst has been taken.
  longint unsigned scan_base[3];

  task automatic scan_command(input int s, input longint ref_cycle, output int index);
    int bank = s % 2;
    ctl_tab[bank*CM_BANK_W+CM_SR_SMPBASE_LO+:40] = scan_base[0][39:0];
    ctl_tab[bank*CM_BANK_W+CM_SR_EXPBASE_LO+:40] = scan_base[1][39:0];
    ctl_tab[bank*CM_BANK_W+CM_SR_ESTBASE_LO+:40] = scan_base[2][39:0];
    while ((cycle - ref_cycle) % 32 != 0) @(posedge clk);
    scan_ar = -1;
    send_command(s, PRBS - 1, 14'h0041, 2'b01, 1, 1, scan_base[0], scan_base[1], scan_base[2],
                 index);
    while (scan_ar < 0) @(posedge clk);
  endtask

  // A last beat and the timeout of its tracker entry in the same cycle. A burst that has
  // to time out gives the cycle in which the scan expires its entry, seen at the port as
  // its PRB's head less the head latency of a burst that ends with its last beat. The scan
  // visits an entry every 32 cycles, so a later burst on the same entry whose AR comes a
  // whole number of rounds later meets its expiry in the same cycle shifted by as much.
  // The last beat of such a burst is taken in that cycle, where it wins, and in the next
  // cycle, where the entry has expired. Both PRBs must carry the matching flags, and a beat
  // taken together with the expiry would stall the unit.
  task automatic run_scan_case(input int s);
    longint ref_cycle;
    longint latency;
    longint expiry;
    int index;
    program_bank(s, scan_base[0], scan_base[1], scan_base[2]);
    scan_mode = 1;
    ref_cycle = cycle;

    // head latency of a burst that ends with its last beat
    scan_command(s, ref_cycle, index);
    wait_slot_done(s);
    latency = cmds[index].head_at - scan_taken;
    wait_quiet();

    // expiry of a burst that never ends in time
    scan_hang = 1;
    scan_command(s + 2, ref_cycle, index);
    cmds[index].err = 1;
    wait_slot_done(s + 2);
    scan_hang = 0;
    scan_ref_manager = scan_manager;
    scan_ref_id = scan_id;
    scan_ref_ar = scan_ar;
    expiry = cmds[index].head_at - latency;
    for (int m = 0; m < 2; m++)
      foreach (outq[m][k]) if (outq[m][k].scan) outq[m][k].last_at = cycle;
    wait_quiet();
    $display("scan case: AR at %0d on manager %0d ID %0d, expiry seen as a last beat at %0d, head latency %0d",
             scan_ref_ar, scan_ref_manager, scan_ref_id, expiry, latency);
    // A beat reaches the tracker a few cycles after the port, so the expiry seen at the
    // port can come slightly before the timeout.
    if (expiry - scan_ref_ar < rd_timeout - 4 || expiry - scan_ref_ar > rd_timeout + 36)
      fail($sformatf("scan case: expiry %0d cycles after the AR, timeout %0d", expiry - scan_ref_ar,
                     rd_timeout));

    for (int late = 0; late < 2; late++) begin
      int tries = 0;
      scan_aim = expiry + late;
      do begin
        s += 2;
        scan_command(s + 2, ref_cycle, index);
        cmds[index].err = late && scan_aimed;
        tries++;
        wait_slot_done(s + 2);
        wait_quiet();
      end while (!scan_aimed && tries < 8);
      if (!scan_aimed) fail("scan case: no burst on the reference entry a whole number of rounds later");
      else if (scan_taken != scan_aim + scan_ar - scan_ref_ar)
        fail($sformatf("scan case: last beat taken at %0d, aimed at %0d", scan_taken,
                       scan_aim + scan_ar - scan_ref_ar));
      else
        $display("scan case: last beat %0d cycles after the expiry cycle, %0d rounds later, PRB %s",
                 late, (scan_ar - scan_ref_ar) / 32, cmds[index].seen_hdr[CM_HDR_RDERR] ? "erased" : "clean");
    end
    scan_aim = -1;
    scan_mode = 0;
  endtask

  real rate;

  initial begin
    int abort_slot;
    clip_thresh = $urandom_range(6, 16);
    $display("cm_fetch bench: LAYERS %0d ANTENNAS %0d PRBS %0d, clip threshold %0d",
             LAYERS, ANTENNAS, PRBS, clip_thresh);

    // reset, with every valid and ready output low
    repeat (5) begin
      @(posedge clk);
      if ({arvalid[0], arvalid[1], arvalid[2], rready[0], rready[1], rready[2], fet_smp_valid,
           fet_est_valid, fet_drd_valid, ctl_cmd_ready, ctl_drd_ready} !== 11'd0)
        fail("valid or ready output high in reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);

    // random traffic with faults and one aborted slot
    abort_slot = SLOTS / 2;
    for (int s = 0; s < SLOTS; s++) begin
      if (s == abort_slot) begin
        run_slot(s, 0, $urandom_range(1, 3), -1);
        fork release_abort(abort_slot); join_none
      end else begin
        run_slot(s, 0, -1, -1);
      end
    end
    wait_slot_done(SLOTS - 1);
    wait (!drd_busy);

    // full load, measured with the streams always ready
    faults_on = 0;
    ar_ready_pct = 100;
    r_gap_pct = 0;
    ready_full = 1;
    rate_on = 1;
    rate_slot = SLOTS;
    run_slot(SLOTS, 1, -1, -1);
    wait_slot_done(SLOTS);
    rate = real'(rate_items) / real'(rate_end - rate_start + 1);

    // quiesce in mid-traffic, clear, then one clean slot
    faults_on = 1;
    ar_ready_pct = 70;
    r_gap_pct = 15;
    ready_full = 0;
    wait (!drd_busy);
    // The quiesce comes while the last PRBs still have reads to issue.
    run_slot(SLOTS + 1, 0, -1, 3);
    repeat ($urandom_range(0, 10)) @(posedge clk);
    ctl_quiesce <= 1'b1;
    begin
      automatic longint start = cycle;
      do @(posedge clk); while (!(fet_idle && outq[0].size() == 0 && outq[1].size() == 0 &&
                                  outq[2].size() == 0) && cycle - start < 3 * TIMEOUT);
      if (!fet_idle) fail("fet_idle not reached under quiesce");
      $display("quiesce to idle: %0d cycles", cycle - start);
    end
    // A descriptor read cut off by the quiesce is abandoned by the clear.
    wait (!ctl_drd_valid);
    @(posedge clk);
    ctl_clear <= 1'b1;
    @(posedge clk);
    ctl_clear <= 1'b0;
    ctl_quiesce <= 1'b0;
    forget_all();
    repeat (20) begin
      @(posedge clk);
      if (fet_smp_valid || fet_est_valid) fail("stream item after clear");
    end
    run_slot(SLOTS + 2, 0, -1, -1);
    wait_slot_done(SLOTS + 2);
    wait (!drd_busy);

    // drain late bursts
    begin
      automatic longint start = cycle;
      while ((outq[0].size() + outq[1].size() + outq[2].size()) > 0 && cycle - start < 3 * TIMEOUT)
        @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (!fet_idle) fail("fet_idle low after all bursts returned");

    // hard reset in mid-traffic, then a command in the first cycle after it
    run_slot(SLOTS + 3, 0, -1, 4);
    repeat ($urandom_range(100, 600)) @(posedge clk);
    wait (!ctl_drd_valid);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    forget_all();
    repeat (4) begin
      @(posedge clk);
      if ({arvalid[0], arvalid[1], arvalid[2], rready[0], rready[1], rready[2], fet_smp_valid,
           fet_est_valid, fet_drd_valid, ctl_cmd_ready, ctl_drd_ready} !== 11'd0)
        fail("valid or ready output high in reset");
    end
    rst_n <= 1'b1;
    first_at_once = 1;
    run_slot(SLOTS + 4, 0, -1, -1);
    first_at_once = 0;
    wait_slot_done(SLOTS + 4);
    wait (!drd_busy);
    begin
      automatic longint start = cycle;
      while ((outq[0].size() + outq[1].size() + outq[2].size()) > 0 && cycle - start < 3 * TIMEOUT)
        @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (!fet_idle) fail("fet_idle low at the end");

    // timeout off: hung bursts only come late, and their PRBs stay clean
    rd_timeout = 16'd0;
    fault_pm = 100;
    run_slot(SLOTS + 5, 0, -1, -1);
    wait_slot_done(SLOTS + 5);
    wait (!drd_busy);
    wait_quiet();

    // timeout below the least latency: every burst times out and every PRB is erased
    rd_timeout = 16'd100;
    run_slot(SLOTS + 6, 0, -1, -1);
    wait_slot_done(SLOTS + 6);
    wait (!drd_busy);
    wait_quiet();
    rd_timeout = TIMEOUT[15:0];
    fault_pm = 20;
    foreach (cmds[i])
      if (cmds[i].slot == SLOTS + 6 && !cmds[i].err && !cmds[i].hdr[CM_HDR_ERASE])
        fail("PRB under the short timeout not erased");

    // last beats aimed at the timeout, so that some meet the scan of their entry
    faults_on = 0;
    rd_timeout = 16'd600;
    edge_mode = 1;
    for (int s = SLOTS + 7; s < SLOTS + 10; s++) begin
      run_slot(s, 0, -1, -1);
      wait_slot_done(s);
    end
    wait (!drd_busy);
    edge_mode = 0;
    wait_quiet();
    rd_timeout = TIMEOUT[15:0];
    $display("last beats aimed at the timeout: %0d before, %0d in the scan window, %0d after",
             edge_clean, edge_window, edge_late);
    if (edge_window == 0) fail("no last beat landed in the scan window of its entry");

    // clip flags that depend on the last beat to land
    clip_thresh = 2;
    ready_full = 1;
    ar_ready_pct = 100;
    r_gap_pct = 0;
    clip_mode = 1;
    for (int s = SLOTS + 10; s < SLOTS + 14; s++) run_clip_case(s);
    clip_mode = 0;
    quiet_region = 0;
    clip_words.delete();
    ready_full = 0;

    // abort raised and dropped again before any PRB of the slot has left
    run_abort_release(SLOTS + 14);
    wait_quiet();

    // a last beat in the cycle in which the scan expires its entry
    ready_full = 1;
    ar_ready_pct = 100;
    r_gap_pct = 0;
    rd_timeout = 16'd600;
    run_scan_case(SLOTS + 15);
    rd_timeout = TIMEOUT[15:0];
    ready_full = 0;
    faults_on = 1;
    ar_ready_pct = 70;
    r_gap_pct = 15;

    // faults on residual reads alone, so that PRBs fall back rather than being erased
    irc_pct = 100;
    res_only = 1;
    for (int s = SLOTS + 40; s < SLOTS + 42; s++) run_slot(s, 0, -1, -1);
    wait_slot_done(SLOTS + 41);
    wait (!drd_busy);
    wait_quiet();
    res_only = 0;
    irc_pct = 50;

    // FIGURES AND COVERAGE OF THE CHECKS
    $display("commands %0d, PRBs clean %0d, erased %0d (aborted %0d)", cmds.size(), prb_clean,
             prb_erased, prb_aborted);
    $display("bursts %0d, faults injected %0d, page splits %0d", bursts_total, faults_injected,
             page_splits);
    $display("most bursts outstanding: A %0d, B %0d, C %0d", max_out[0], max_out[1], max_out[2]);
    $display("descriptor reads %0d with %0d failed bursts, clip flags set %0d clear %0d", drd_done,
             drd_faults, clip_set, clip_clear);
    $display("full-load sample stream: %0d items in %0d cycles, %0.3f items per cycle", rate_items,
             rate_end - rate_start + 1, rate);
    if (max_out[0] < 32) fail("manager A never reached 32 bursts outstanding");
    if (prb_erased == 0 || prb_clean == 0 || prb_aborted == 0) fail("erase cases not all covered");
    if (page_splits == 0) fail("no burst was split at a 4 KB boundary");
    $display("faults on PRB reads (SLVERR, DECERR, hung): A %0d %0d %0d, B %0d %0d %0d, C %0d %0d %0d",
             fault_kinds[0][1], fault_kinds[0][2], fault_kinds[0][3], fault_kinds[1][1],
             fault_kinds[1][2], fault_kinds[1][3], fault_kinds[2][1], fault_kinds[2][2],
             fault_kinds[2][3]);
    for (int m = 0; m < 3; m++)
      if (fault_kinds[m][1] + fault_kinds[m][2] == 0) fail($sformatf("no error response on manager %0d", m));
    if (fault_kinds[0][3] + fault_kinds[1][3] + fault_kinds[2][3] == 0) fail("no hung burst");
    if (drd_done == 0) fail("no descriptor read ran");
    if (clip_set == 0 || clip_clear == 0) fail("clip flags not both seen");
    if (rate < RATE_MIN) fail($sformatf("sample stream rate %0.3f below %0.2f", rate, RATE_MIN));
    $display("residual bursts %0d (SLVERR %0d, DECERR %0d, hung %0d), PRBs with kp %0d, fallen back %0d, erased by a read error %0d, erased with a residual error too %0d",
             res_bursts, res_faults[1], res_faults[2], res_faults[3], prb_irc, prb_fallback,
             prb_irc_erased, prb_res_erased);
    $display("estimate-to-residual joins with the stream ready %0d, idle cycles inside a PRB %0d",
             record_joins, est_bubbles);
    if (res_bursts == 0 || prb_irc == 0) fail("no residual record read");
    if (res_faults[1] + res_faults[2] == 0) fail("no error response on a residual burst");
    if (res_faults[3] == 0) fail("no hung residual burst");
    if (prb_fallback == 0) fail("no PRB fell back");
    if (prb_irc_erased == 0) fail("no PRB with kp nonzero erased by a read error");
    if (record_joins == 0) fail("no estimate-to-residual join with the stream always ready");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    if (errors != 0) $error("cm_fetch bench failed");
    $finish;
  end

endmodule
