`timescale 1ns / 1ps

module tb_cond_set;

  parameter integer LAYERS = 4;
  parameter integer ANTENNAS = 8;
  parameter integer CASES = 40;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_cond.vh"

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer Q = ANTENNAS / 4;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer PE_W = CM_COND_PE_W;
  localparam integer RP_W = CM_COND_RP_W;
  localparam integer WATCHDOG = 20000;

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  longint last_progress = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > WATCHDOG) begin
      $error("watchdog: no progress after %0d cycles", cycle);
      $finish;
    end
  end

  // DUT
  logic [TAB_W-1:0] ctl_tab;
  logic [31:0] dead_thresh;
  logic fet_smp_valid;
  wire fet_smp_ready;
  logic [1:0] fet_smp_kind;
  logic [CM_HDR_W-1:0] fet_smp_hdr;
  logic fet_est_valid;
  wire fet_est_ready;
  logic [1:0] fet_est_kind;
  logic [CM_HDR_W-1:0] fet_est_hdr;
  logic [DW-1:0] fet_est_data;
  wire cond_smp_valid;
  wire [1:0] cond_smp_kind;
  wire [CM_HDR_W-1:0] cond_smp_hdr;
  wire [CM_SEXP_W-1:0] cond_smp_sexp;
  wire [CM_POW_W-1:0] cond_smp_epow;
  wire [DW-1:0] cond_smp_data;
  wire cond_hset_valid;
  logic cond_hset_ready;
  wire [CM_INFO_IRC_W-1:0] cond_hset_info;
  wire [NL*CM_DEXP_W-1:0] cond_hset_dexp;
  logic gram_hrd_en;
  logic [2:0] gram_hrd_set;
  logic [ANT_W-1:0] gram_hrd_ant;
  wire [NL*32-1:0] cond_hrd_data;
  wire [NL*32-1:0] cond_hrd2_data;
  logic sol_hset_free;
  logic [2:0] sol_hset_free_idx;
  wire cond_rpt_valid;
  wire [CM_HDR_W-1:0] cond_rpt_hdr;
  wire [63:0] cond_rpt_clip;
  wire [63:0] cond_rpt_dead;
  wire [63:0] cond_rpt_nfloor;

  cm_cond #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) dut (
      .clk                (clk),
      .rst_in_n           (rst_n),
      .ctl_clear          (1'b0),
      .ctl_tab            (ctl_tab),
      .ctl_abort          (2'b00),
      .ctl_cfg_dead_thresh(dead_thresh),
      .ctl_cfg_noise_floor(16'd1),
      .fet_smp_valid      (fet_smp_valid),
      .fet_smp_ready      (fet_smp_ready),
      .fet_smp_kind       (fet_smp_kind),
      .fet_smp_hdr        (fet_smp_hdr),
      .fet_smp_data       ({DW{1'b0}}),
      .fet_est_valid      (fet_est_valid),
      .fet_est_ready      (fet_est_ready),
      .fet_est_kind       (fet_est_kind),
      .fet_est_hdr        (fet_est_hdr),
      .fet_est_clip       (64'd0),
      .fet_est_data       (fet_est_data),
      .cond_smp_valid     (cond_smp_valid),
      .cond_smp_ready     (1'b1),
      .cond_smp_kind      (cond_smp_kind),
      .cond_smp_hdr       (cond_smp_hdr),
      .cond_smp_sexp      (cond_smp_sexp),
      .cond_smp_epow      (cond_smp_epow),
      .cond_smp_data      (cond_smp_data),
      .cond_hset_valid    (cond_hset_valid),
      .cond_hset_ready    (cond_hset_ready),
      .cond_hset_info     (cond_hset_info),
      .cond_hset_dexp     (cond_hset_dexp),
      .gram_hrd_en        (gram_hrd_en),
      .gram_hrd_set       (gram_hrd_set),
      .gram_hrd_ant       (gram_hrd_ant),
      .cond_hrd_data      (cond_hrd_data),
      .sol_hrd_en         (1'b0),
      .sol_hrd_set        (3'd0),
      .sol_hrd_ant        ({ANT_W{1'b0}}),
      .cond_hrd2_data     (cond_hrd2_data),
      .sol_hset_free      (sol_hset_free),
      .sol_hset_free_idx  (sol_hset_free_idx),
      .cond_rpt_valid     (cond_rpt_valid),
      .cond_rpt_ready     (1'b1),
      .cond_rpt_hdr       (cond_rpt_hdr),
      .cond_rpt_clip      (cond_rpt_clip),
      .cond_rpt_dead      (cond_rpt_dead),
      .cond_rpt_nfloor    (cond_rpt_nfloor)
  );

  // CASES FROM THE MODEL
  typedef struct {
    int layer_mask;
    int kp;
    int kv;
    int fallback;
    int erased;
    int gm;
    int gexp;
    longint dead_thresh;
    longint pres;
    longint pa;
    longint epow;
    logic [63:0] hc;
    logic [DW-1:0] beats[$];
    int dexp[NL];
    int cmap[NL];
    longint nq[NL];
    logic [NL*32-1:0] rows[NA];
  } case_t;

  case_t cases[];
  int errors = 0;
  int checks = 0;
  int fd;
  int seed = 1;
  int ncases;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endtask

  task automatic read_case(output case_t c);
    int code, v, re, im, a, k, s, b;
    logic [DW-1:0] beat;
    int ere[NL][NA], eim[NL][NA], eexp[NL][NA];
    code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d", c.layer_mask, c.kp, c.kv, c.fallback,
                   c.erased, c.gm, c.gexp, c.dead_thresh, c.pres, c.pa, c.epow);
    c.hc = '0;
    for (a = 0; a < NA; a++) begin
      code = $fscanf(fd, "%d", v);
      c.hc[a] = v[0];
    end
    for (k = 0; k < NL; k++)
    for (a = 0; a < NA; a++) code = $fscanf(fd, "%d %d", ere[k][a], eim[k][a]);
    for (k = 0; k < NL; k++) for (a = 0; a < NA; a++) code = $fscanf(fd, "%d", eexp[k][a]);
    // H beats: layer, then antenna quarter
    for (k = 0; k < NL; k++) begin
      for (b = 0; b < 4; b++) begin
        beat = '0;
        for (a = 0; a < Q; a++) beat[a*32+:32] = {eim[k][b*Q+a][15:0], ere[k][b*Q+a][15:0]};
        c.beats.push_back(beat);
      end
    end
    // exponent beats: two layers each
    for (b = 0; b < NL / 2; b++) begin
      beat = '0;
      for (a = 0; a < NA; a++) begin
        beat[a*4+:4] = eexp[2*b][a][3:0];
        beat[(NA+a)*4+:4] = eexp[2*b+1][a][3:0];
      end
      c.beats.push_back(beat);
    end
    // noise beats: half of the antennas each
    for (a = 0; a < NA; a++) begin
      code = $fscanf(fd, "%d", v);
      if (a % (NA / 2) == 0) beat = '0;
      beat[(a%(NA/2))*16+:16] = v[15:0];
      if (a % (NA / 2) == NA / 2 - 1) c.beats.push_back(beat);
    end
    // residual record, sent whenever kp is nonzero and zero on fallback
    beat = '0;
    for (a = 0; a < NA; a++) begin
      code = $fscanf(fd, "%d", v);
      beat[a*4+:4] = v[3:0];
    end
    if (c.kp != 0) c.beats.push_back(c.fallback ? '0 : beat);
    for (s = 0; s < 12; s++) begin
      for (b = 0; b < 4; b++) begin
        beat = '0;
        for (a = 0; a < Q; a++) begin
          code = $fscanf(fd, "%d %d", re, im);
          beat[a*32+:32] = {im[15:0], re[15:0]};
        end
        if (c.kp != 0) c.beats.push_back(c.fallback ? '0 : beat);
      end
    end
    for (k = 0; k < NL; k++) code = $fscanf(fd, "%d", c.dexp[k]);
    for (k = 0; k < NL; k++) code = $fscanf(fd, "%d", c.cmap[k]);
    for (k = 0; k < NL; k++) code = $fscanf(fd, "%d", c.nq[k]);
    for (a = 0; a < NA; a++) begin
      c.rows[a] = '0;
      for (k = 0; k < NL; k++) begin
        code = $fscanf(fd, "%d %d", re, im);
        c.rows[a][k*32+:32] = {im[15:0], re[15:0]};
      end
    end
    if (code != 2) begin
      $error("vector file ends early");
      $finish;
    end
  endtask

  function automatic logic [CM_HDR_W-1:0] header(input int n);
    logic [CM_HDR_W-1:0] h;
    h = '0;
    h[CM_HDR_UPD_LO+:2] = 2'b01;
    h[CM_HDR_PRB_LO+:CM_PRB_W] = n[CM_PRB_W-1:0];
    h[CM_HDR_LMASK_LO+:16] = cases[n].layer_mask[15:0];
    h[CM_HDR_WSEQ_LO+:16] = n[15:0];
    h[CM_HDR_KP_LO+:CM_KP_W] = cases[n].kp[CM_KP_W-1:0];
    h[CM_HDR_FALLBACK] = cases[n].fallback != 0;
    h[CM_HDR_ERASE] = cases[n].erased != 0;
    h[CM_HDR_SYM_LO+:14] = 14'd1;
    return h;
  endfunction

  // ESTIMATE STREAM
  // The bank's slot constants change with each case, so a case is sent only after the
  // previous one has left the record slots.
  longint head_cycle[$];

  task automatic send_estimates(input int n);
    int b;
    ctl_tab[CM_IR_LO+CM_IR_GM_LO+:CM_GM_W] = cases[n].gm[CM_GM_W-1:0];
    ctl_tab[CM_IR_LO+CM_IR_GEXP_LO+:CM_GEXP_W] = cases[n].gexp[CM_GEXP_W-1:0];
    ctl_tab[CM_IR_LO+CM_IR_KMAX_LO+:CM_KP_W] = 4'd12;
    ctl_tab[CM_SR_HEALTH_LO+:64] = cases[n].hc;
    dead_thresh = cases[n].dead_thresh[31:0];
    fet_est_valid <= 1'b1;
    fet_est_kind  <= CM_KIND_HEAD;
    fet_est_hdr   <= header(n);
    fet_est_data  <= '0;
    @(posedge clk);
    while (!fet_est_ready) @(posedge clk);
    head_cycle.push_back(cycle);
    for (b = 0; b < cases[n].beats.size(); b++) begin
      fet_est_kind <= CM_KIND_DATA;
      fet_est_data <= cases[n].beats[b];
      @(posedge clk);
      while (!fet_est_ready) @(posedge clk);
    end
    fet_est_valid <= 1'b0;
  endtask

  // One data symbol of zero samples. No allocation owns a layer in the empty table, so the
  // expected power of the symbol is its noise term alone. With +power=1 or +carry=1
  // allocation 0 owns every layer and has data on the symbol, so the power adds the norms of
  // the layer mask.
  task automatic send_samples(input int n);
    int b;
    fet_smp_valid <= 1'b1;
    fet_smp_kind  <= CM_KIND_HEAD;
    fet_smp_hdr   <= header(n);
    @(posedge clk);
    while (!fet_smp_ready) @(posedge clk);
    for (b = 0; b < 49; b++) begin
      fet_smp_kind <= (b == 0) ? CM_KIND_EXP : CM_KIND_DATA;
      @(posedge clk);
      while (!fet_smp_ready) @(posedge clk);
    end
    fet_smp_valid <= 1'b0;
  endtask

  int epow_seen = 0;

  always @(posedge clk) begin
    if (rst_n && cond_smp_valid && (cond_smp_kind == CM_KIND_EXP)) begin
      if (cond_smp_epow != cases[epow_seen].epow[CM_POW_W-1:0])
        fail($sformatf("case %0d: expected power %0d, model %0d", epow_seen, cond_smp_epow,
                       cases[epow_seen].epow));
      checks++;
      epow_seen <= epow_seen + 1;
    end
  end

  // SET CHECK
  longint set_cycle[$];

  task automatic check_set(input int n);
    int k, a;
    logic [2:0] idx;
    logic [CM_INFO_IRC_W-CM_INFO_W-1:0] xinfo;
    cond_hset_ready <= 1'b1;
    @(posedge clk);
    while (!cond_hset_valid) @(posedge clk);
    // Erased sets can leave on consecutive cycles, so only this one is taken
    cond_hset_ready <= 1'b0;
    idx = cond_hset_info[CM_INFO_IDX_LO+:3];
    set_cycle.push_back(cycle);
    xinfo = cond_hset_info[CM_INFO_W+:CM_INFO_IRC_W-CM_INFO_W];
    for (k = 0; k < NL; k++) begin
      if ($signed(cond_hset_dexp[k*8+:8]) != cases[n].dexp[k])
        fail($sformatf("case %0d position %0d: dexp %0d, model %0d", n, k,
                       $signed(cond_hset_dexp[k*8+:8]), cases[n].dexp[k]));
      if (xinfo[k*4+:4] != cases[n].cmap[k][3:0])
        fail($sformatf("case %0d position %0d: cmap %0d, model %0d", n, k, xinfo[k*4+:4],
                       cases[n].cmap[k]));
    end
    if (xinfo[64+:4] != cases[n].kv[3:0] || xinfo[68+:4] != cases[n].kp[3:0] ||
        xinfo[72] != (cases[n].fallback != 0))
      fail($sformatf("case %0d: kv %0d kp %0d fb %0d, model %0d %0d %0d", n, xinfo[64+:4],
                     xinfo[68+:4], xinfo[72], cases[n].kv, cases[n].kp, cases[n].fallback));
    checks += 2 * NL + 1;
    @(posedge clk);
    for (a = 0; a < NA; a++) begin
      gram_hrd_en  <= 1'b1;
      gram_hrd_set <= idx;
      gram_hrd_ant <= a[ANT_W-1:0];
      @(posedge clk);
      gram_hrd_en <= 1'b0;
      #0.1;
      if (cond_hrd_data != cases[n].rows[a])
        fail($sformatf("case %0d antenna %0d: H~ %h, model %h", n, a, cond_hrd_data,
                       cases[n].rows[a]));
      checks++;
    end
    sol_hset_free     <= 1'b1;
    sol_hset_free_idx <= idx;
    @(posedge clk);
    sol_hset_free <= 1'b0;
    last_progress = cycle;
  endtask

  // NORMS AND RESIDUAL POWER AT THE PARAMETER AND REPORT RECORDS
  int pres_seen = 0;

  always @(posedge clk) begin
    if (rst_n && dut.par_push && dut.par_space) begin
      // Rounded column norms of update 0, the only update that the headers use
      if (!cases[pres_seen].erased)
        for (int k = 0; k < NL; k++) begin
          if (dut.par_push_data[CM_COND_PE_N0+k*CM_COND_NQ_W+:CM_COND_NQ_W] !=
              cases[pres_seen].nq[k][CM_COND_NQ_W-1:0])
            fail($sformatf("case %0d layer %0d: rounded norm %0d, model %0d", pres_seen, k,
                           dut.par_push_data[CM_COND_PE_N0+k*CM_COND_NQ_W+:CM_COND_NQ_W],
                           cases[pres_seen].nq[k]));
          checks++;
        end
      if (dut.par_push_data[PE_W+:CM_COND_PRES_W] != cases[pres_seen].pres[CM_COND_PRES_W-1:0])
        fail($sformatf("case %0d: P_res %0d, model %0d", pres_seen, dut.par_push_data[PE_W+:CM_COND_PRES_W],
                       cases[pres_seen].pres));
      if (dut.rpt_push_data[RP_W+:32] != cases[pres_seen].pa[31:0])
        fail($sformatf("case %0d: pa %0d, model %0d", pres_seen, dut.rpt_push_data[RP_W+:32],
                       cases[pres_seen].pa));
      checks += 2;
      pres_seen <= pres_seen + 1;
    end
  end

  // MAIN
  string root;
  string vec;
  int stream = 0;
  int power = 0;
  int carry = 0;

  initial begin
    int code, n;
    rst_n = 1'b0;
    ctl_tab = '0;
    dead_thresh = '0;
    fet_smp_valid = 1'b0;
    fet_smp_kind = '0;
    fet_smp_hdr = '0;
    fet_est_valid = 1'b0;
    fet_est_kind = '0;
    fet_est_hdr = '0;
    fet_est_data = '0;
    cond_hset_ready = 1'b0;
    gram_hrd_en = 1'b0;
    gram_hrd_set = '0;
    gram_hrd_ant = '0;
    sol_hset_free = 1'b0;
    sol_hset_free_idx = '0;
    if (!$value$plusargs("root=%s", root)) root = "../..";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stream=%d", stream));
    void'($value$plusargs("power=%d", power));
    void'($value$plusargs("carry=%d", carry));
    vec = "cond_set_vectors.txt";
    code = $system($sformatf(
        "python3 %s/dv/unit/cond/cond_vectors.py %s --antennas %0d --sets %0d --cases %0d --seed %0d%s%s%s",
        root, vec, ANTENNAS, LAYERS, CASES, seed,
        (stream == 1) ? " --stream irc" : (stream == 2) ? " --stream base" :
        (stream == 3) ? " --stream mixed" : "", power ? " --power" : "", carry ? " --carry" : ""));
    if (code != 0) begin
      $error("vector generation failed");
      $finish;
    end
    fd = $fopen(vec, "r");
    if (fd == 0) begin
      $error("cannot open %s", vec);
      $finish;
    end
    code = $fscanf(fd, "%d", ncases);
    cases = new[ncases];
    for (n = 0; n < ncases; n++) read_case(cases[n]);
    $fclose(fd);

    if (power || carry) ctl_tab[CM_SR_W+CM_AR_BITMAP_LO] = 1'b1;

    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // A stream (1 with K_p > 0, 2 without, 3 with K_p > 0 and two erased records behind each)
    // sends every record back to back and measures the set interval
    if (stream) begin
      fork
        for (int e = 0; e < ncases; e++) send_estimates(e);
        for (int e = 0; e < ncases; e++) send_samples(e);
        for (int e = 0; e < ncases; e++) check_set(e);
      join
      $display("MEASURE cond_set_interval %0.1f",
               real'(set_cycle[ncases-1] - set_cycle[1]) / real'(ncases - 2));
    end else begin
      longint lead[2] = '{0, 0};
      int count[2] = '{0, 0};
      for (n = 0; n < ncases; n++) begin
        fork
          send_estimates(n);
          send_samples(n);
          check_set(n);
        join
        if (!cases[n].erased) begin
          lead[cases[n].kp != 0 && !cases[n].fallback] += set_cycle[n] - head_cycle[n];
          count[cases[n].kp != 0 && !cases[n].fallback]++;
        end
      end
      // Head to set record of a lone PRB, without and with a residual record that is used
      for (int w = 0; w < 2; w++)
        if (count[w] > 0)
          $display("MEASURE cond_head_to_set_%s %0.1f", w ? "irc" : "base",
                   real'(lead[w]) / real'(count[w]));
    end
    repeat (20) @(posedge clk);
    if (pres_seen != ncases) fail($sformatf("%0d parameter records for %0d cases", pres_seen, ncases));
    if (epow_seen != ncases) fail($sformatf("%0d symbols for %0d cases", epow_seen, ncases));

    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d sets, %0d checks", ncases, checks);
    else $error("TEST FAILED with %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
