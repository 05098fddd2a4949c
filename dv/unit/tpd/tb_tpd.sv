module tb_tpd;

  `include "cm_defs.vh"
  `include "cm_tab.vh"

  parameter integer LAYERS = 4;
  localparam integer MAXM = 3240;
  localparam integer WATCHDOG = 6000000;
  localparam integer TAIL_BUDGET = 11000;
  localparam integer FILLER_PRBS = 3;
  localparam integer PACE_DELAY = 1600;  // puts the erased allocation in the radix-3 passes

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b1;  // falls at time zero, so a random start state is reset
  always #1 clk = ~clk;

  reg ctl_clear = 1'b0;
  reg [2*CM_BANK_W-1:0] ctl_tab;
  reg [1:0] ctl_abort = 2'b00;
  wire [1:0] tpd_bank_busy;
  reg comb_t_valid;
  wire comb_t_ready;
  reg [1:0] comb_t_kind;
  reg [CM_HDR_W-1:0] comb_t_hdr;
  reg [CM_SYM_W-1:0] comb_t_sym;
  reg [LAYERS-1:0] comb_t_lvalid;
  reg [LAYERS*32-1:0] comb_t_data;
  reg [LAYERS*CM_MU_W-1:0] comb_t_mu;
  reg [LAYERS*CM_VAR_W-1:0] comb_t_var;
  reg [7:0] comb_t_flags;
  wire tpd_x_valid;
  reg tpd_x_ready;
  wire [1:0] tpd_x_kind;
  wire [CM_CHK_W-1:0] tpd_x_chk;
  wire [CM_TP_LANES*32-1:0] tpd_x_data;

  cm_tpd #(
      .LAYERS(LAYERS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .ctl_tab      (ctl_tab),
      .ctl_abort    (ctl_abort),
      .tpd_bank_busy(tpd_bank_busy),
      .comb_t_valid (comb_t_valid),
      .comb_t_ready (comb_t_ready),
      .comb_t_kind  (comb_t_kind),
      .comb_t_hdr   (comb_t_hdr),
      .comb_t_sym   (comb_t_sym),
      .comb_t_lvalid(comb_t_lvalid),
      .comb_t_data  (comb_t_data),
      .comb_t_mu    (comb_t_mu),
      .comb_t_var   (comb_t_var),
      .comb_t_flags (comb_t_flags),
      .tpd_x_valid  (tpd_x_valid),
      .tpd_x_ready  (tpd_x_ready),
      .tpd_x_kind   (tpd_x_kind),
      .tpd_x_chk    (tpd_x_chk),
      .tpd_x_data   (tpd_x_data)
  );

  // CYCLES AND ERRORS
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no progress after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $error("%s", what);
  endtask

  // CASE DATA
  int n, nsym, bitmap, modc, nupd, usym0, usym1, mode;
  int prb0;  // first PRB of the allocation, varied per case
  int mu[2][270], vr[2][270], er[2][270];
  int burst[13][270];
  int din_i[13][MAXM], din_q[13][MAXM];
  int e_llrm[13], e_llrs[13], e_burst[13], e_erased[13];
  real e_abs[13], e_rel[13], e_rms[13];
  real ref_i[13][MAXM], ref_q[13][MAXM];
  int exact_i[2][13][MAXM], exact_q[2][13][MAXM];  // model output, then for negated data
  int syms  [13];
  int upd_of[13];

  int fd;

  task automatic read_case;
    int p, j, t, code;
    code = $fscanf(fd, "%d %d %d %d %d %d %d %d", n, nsym, bitmap, modc, nupd, usym0, usym1, mode);
    if (code != 8) begin
      fail("vector file ends early");
      $finish;
    end
    for (p = 0; p < n; p++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d", mu[0][p], vr[0][p], mu[1][p], vr[1][p], er[0][p],
                     er[1][p]);
    end
    for (j = 0; j < nsym; j++) begin
      for (p = 0; p < n; p++) code = $fscanf(fd, "%d", burst[j][p]);
    end
    for (j = 0; j < nsym; j++) begin
      for (t = 0; t < 12 * n; t++) code = $fscanf(fd, "%d %d", din_i[j][t], din_q[j][t]);
    end
    for (j = 0; j < nsym; j++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %f %f %f",
          e_llrm[j],
          e_llrs[j],
          e_burst[j],
          e_erased[j],
          e_abs[j],
          e_rel[j],
          e_rms[j]
      );
      for (t = 0; t < 12 * n; t++) code = $fscanf(fd, "%f %f", ref_i[j][t], ref_q[j][t]);
      for (t = 0; t < 12 * n; t++) code = $fscanf(fd, "%d %d", exact_i[0][j][t], exact_q[0][j][t]);
      if (mode == 4 || mode == 6)
        for (t = 0; t < 12 * n; t++)
        code = $fscanf(fd, "%d %d", exact_i[1][j][t], exact_q[1][j][t]);
      if (code != 2) begin
        fail("vector file ends early");
        $finish;
      end
    end
    j = 0;
    for (t = 0; t < 14; t++) begin
      if (bitmap[t]) begin
        syms[j]   = t;
        upd_of[j] = ((nupd == 2) && (2 * t > usym0 + usym1)) ? 1 : 0;
        j++;
      end
    end
  endtask

  // TABLE BANK
  task automatic write_bank(input int bank, input int alloc, input int layer, input int slot,
                            input int pair);
    logic [CM_BANK_W-1:0] b;
    logic [  CM_AR_W-1:0] rec;
    b = '0;
    b[CM_SR_VALID] = 1'b1;
    b[CM_SR_NALLOC_LO+:5] = alloc + 1;
    b[CM_SR_NUPD_LO+:2] = nupd;
    b[CM_SR_USYM0_LO+:4] = usym0;
    b[CM_SR_USYM1_LO+:4] = usym1;
    b[CM_SR_SLOTNUM_LO+:8] = slot;
    rec = '0;
    rec[CM_AR_ACTIVE] = 1'b1;
    rec[CM_AR_PRB0_LO+:9] = prb0;
    rec[CM_AR_NPRB_LO+:9] = n;
    rec[CM_AR_LAYERS_LO+:4] = layer;
    rec[CM_AR_NLAY_LO+:3] = 1;
    rec[CM_AR_MOD_LO+:3] = modc;
    rec[CM_AR_TP] = 1'b1;
    rec[CM_AR_BITMAP_LO+:14] = bitmap;
    rec[CM_AR_NSYM_LO+:4] = nsym;
    rec[CM_AR_STOREOFF_LO+:12] = 3276 - 12 * n;
    b[CM_SR_W+alloc*CM_AR_W+:CM_AR_W] = rec;
    if (pair) begin
      rec[CM_AR_LAYERS_LO+:4] = layer + 1;
      rec[CM_AR_STOREOFF_LO+:12] = 3276 - 24 * n;
      b[CM_SR_W+(alloc+1)*CM_AR_W+:CM_AR_W] = rec;
      b[CM_SR_NALLOC_LO+:5] = alloc + 2;
    end
    ctl_tab[bank*CM_BANK_W+:CM_BANK_W] = b;
  endtask

  // INPUT DRIVER
  longint last_in_cycle;
  longint first_data_cycle;
  longint first_done;
  bit arm_first = 1'b0;

  // PACED INPUT
  // The combiner offers a transform-precoded layer's items at 13 per 48 cycles and holds two
  // in its output skid, so it stalls when item k is still waiting at the offer of item k + 2.
  bit pace_on = 1'b0;
  longint pace_start;
  int pace_index;
  int pace_late = 0;
  longint pace_worst = 0;
  longint in_items = 0;  // items taken in the case, and the cycle of the first
  longint first_in_cycle = 0;

  task automatic put(input logic [1:0] kind);
    longint nominal;
    nominal = pace_start + (pace_index * 48) / 13;
    if (pace_on) begin
      while (cycle < nominal) begin
        @(posedge clk);
        #0.1;
      end
    end
    comb_t_kind  = kind;
    comb_t_valid = 1'b1;
    @(posedge clk);
    while (!comb_t_ready) @(posedge clk);
    last_in_cycle = cycle;
    if (in_items == 0) first_in_cycle = cycle;
    in_items++;
    if (pace_on) begin
      if (cycle - nominal > pace_worst) pace_worst = cycle - nominal;
      if (cycle > pace_start + ((pace_index + 2) * 48) / 13) pace_late++;
      pace_index++;
    end
    if (arm_first && kind == CM_KIND_DATA) begin
      first_data_cycle = cycle;
      arm_first = 1'b0;
    end
    #0.1;
    comb_t_valid = 1'b0;
    comb_t_hdr   = '0;
    comb_t_data  = '0;
    comb_t_mu    = '0;
    comb_t_var   = '0;
    comb_t_flags = '0;
    comb_t_lvalid = '0;
    comb_t_sym   = '0;
  endtask

  task automatic drive_case(input int bank, input int alloc, input int layer, input int slot,
                            input int pair, input int sign = 1);
    int p, j, s, u;
    for (p = 0; p < n; p++) begin
      comb_t_hdr = '0;
      comb_t_hdr[CM_HDR_BANK] = bank;
      comb_t_hdr[CM_HDR_FIRST] = (p == 0);
      comb_t_hdr[CM_HDR_LAST] = (p == n - 1);
      comb_t_hdr[CM_HDR_PRB_LO+:9] = prb0 + p;
      comb_t_hdr[CM_HDR_SYM_LO+:14] = bitmap;
      comb_t_hdr[CM_HDR_LMASK_LO+layer] = 1'b1;
      comb_t_hdr[CM_HDR_AMAP_LO+alloc] = 1'b1;
      comb_t_hdr[CM_HDR_SLOT_LO+:8] = slot;
      comb_t_hdr[CM_HDR_OWNER_LO+5*layer+:5] = alloc;
      if (pair) begin
        comb_t_hdr[CM_HDR_LMASK_LO+layer+1] = 1'b1;
        comb_t_hdr[CM_HDR_AMAP_LO+alloc+1] = 1'b1;
        comb_t_hdr[CM_HDR_OWNER_LO+5*(layer+1)+:5] = alloc + 1;
      end
      put(CM_KIND_HEAD);
      for (j = 0; j < nsym; j++) begin
        u = upd_of[j];
        for (s = 0; s < 12; s++) begin
          comb_t_sym = syms[j];
          comb_t_lvalid = '0;
          comb_t_lvalid[layer] = 1'b1;
          comb_t_data = '0;
          comb_t_data[32*layer+:16] = sign * din_i[j][12*p+s];
          comb_t_data[32*layer+16+:16] = sign * din_q[j][12*p+s];
          if (pair) begin
            comb_t_lvalid[layer+1] = 1'b1;
            comb_t_data[32*(layer+1)+:16] = -din_i[j][12*p+s];
            comb_t_data[32*(layer+1)+16+:16] = -din_q[j][12*p+s];
          end
          put(CM_KIND_DATA);
        end
        comb_t_sym = syms[j];
        comb_t_lvalid = '0;
        comb_t_lvalid[layer] = 1'b1;
        comb_t_mu = '0;
        comb_t_var = '0;
        comb_t_mu[16*layer+:16] = mu[u][p];
        comb_t_var[CM_VAR_W*layer+:CM_VAR_W] = vr[u][p];
        if (pair) begin
          comb_t_lvalid[layer+1] = 1'b1;
          comb_t_mu[16*(layer+1)+:16] = mu[u][p];
          comb_t_var[CM_VAR_W*(layer+1)+:CM_VAR_W] = vr[u][p];
        end
        comb_t_flags = '0;
        comb_t_flags[CM_FL_POWER_BURST] = burst[j][p];
        comb_t_flags[CM_FL_ERASED] = er[u][p];
        put(CM_KIND_EXP);
      end
    end
  endtask

  // ERASED ALLOCATION BEHIND THE CASE
  // Mode 7 stores it in the same bank while the case transforms: PRBs after the case's, store
  // offset 0, zero data, gain and variance zero and every PRB erased.
  task automatic write_filler(input int bank, input int alloc, input int layer);
    logic [CM_AR_W-1:0] rec;
    rec = '0;
    rec[CM_AR_ACTIVE] = 1'b1;
    rec[CM_AR_PRB0_LO+:9] = prb0 + n;
    rec[CM_AR_NPRB_LO+:9] = FILLER_PRBS;
    rec[CM_AR_LAYERS_LO+:4] = layer;
    rec[CM_AR_NLAY_LO+:3] = 1;
    rec[CM_AR_MOD_LO+:3] = modc;
    rec[CM_AR_TP] = 1'b1;
    rec[CM_AR_BITMAP_LO+:14] = bitmap;
    rec[CM_AR_NSYM_LO+:4] = nsym;
    rec[CM_AR_STOREOFF_LO+:12] = 0;
    ctl_tab[bank*CM_BANK_W+CM_SR_W+alloc*CM_AR_W+:CM_AR_W] = rec;
    ctl_tab[bank*CM_BANK_W+CM_SR_NALLOC_LO+:5] = alloc + 1;
  endtask

  task automatic drive_filler(input int bank, input int alloc, input int layer, input int slot);
    int p, j, s;
    for (p = 0; p < FILLER_PRBS; p++) begin
      comb_t_hdr = '0;
      comb_t_hdr[CM_HDR_BANK] = bank;
      comb_t_hdr[CM_HDR_LAST] = (p == FILLER_PRBS - 1);
      comb_t_hdr[CM_HDR_PRB_LO+:9] = prb0 + n + p;
      comb_t_hdr[CM_HDR_SYM_LO+:14] = bitmap;
      comb_t_hdr[CM_HDR_LMASK_LO+layer] = 1'b1;
      comb_t_hdr[CM_HDR_AMAP_LO+alloc] = 1'b1;
      comb_t_hdr[CM_HDR_SLOT_LO+:8] = slot;
      comb_t_hdr[CM_HDR_OWNER_LO+5*layer+:5] = alloc;
      put(CM_KIND_HEAD);
      for (j = 0; j < nsym; j++) begin
        for (s = 0; s < 12; s++) begin
          comb_t_sym = syms[j];
          comb_t_lvalid = '0;
          comb_t_lvalid[layer] = 1'b1;
          put(CM_KIND_DATA);
        end
        comb_t_sym = syms[j];
        comb_t_lvalid = '0;
        comb_t_lvalid[layer] = 1'b1;
        comb_t_flags = '0;
        comb_t_flags[CM_FL_ERASED] = 1'b1;
        put(CM_KIND_EXP);
      end
    end
  endtask

  // OUTPUT CHECKER
  real worst_ratio = 0.0;
  real worst_rms_ratio = 0.0;
  real worst_abs = 0.0;
  longint last_out_cycle;
  longint first_head_cycle;
  bit random_ready = 1'b1;

  always @(negedge clk) begin
    tpd_x_ready <= random_ready ? ($urandom_range(0, 9) < 8) : 1'b1;
  end

  task automatic get_item(output logic [1:0] kind, output logic [CM_CHK_W-1:0] chk,
                          output logic [CM_TP_LANES*32-1:0] data);
    @(posedge clk);
    while (!(tpd_x_valid && tpd_x_ready)) @(posedge clk);
    kind = tpd_x_kind;
    chk = tpd_x_chk;
    data = tpd_x_data;
    last_out_cycle = cycle;
    checks++;
    if (!tpd_bank_busy[tpd_x_chk[CM_CHK_BANK]]) fail("bank busy low while its chunk is sent");
  endtask

  task automatic check_case(input int bank, input int alloc, input int slot, input string name,
                            input real sign);
    int j, it, r, t, items, m, neg;
    logic [1:0] kind;
    logic [CM_CHK_W-1:0] chk;
    logic [CM_TP_LANES*32-1:0] data;
    real gi, gq, di, dq, lim, sq, rms;
    m = 12 * n;
    items = (m + 7) / 8;
    neg = (sign < 0.0);
    for (j = 0; j < nsym; j++) begin
      get_item(kind, chk, data);
      if (j == 0) first_head_cycle = cycle;
      if (kind != CM_KIND_HEAD)
        fail($sformatf("%s: chunk %0d does not start with a head", name, j));
      if (chk[CM_CHK_BANK] !== bank[0] || chk[CM_CHK_ALLOC_LO+:5] != alloc || chk[CM_CHK_J_LO+:4] != j ||
          chk[CM_CHK_SYM_LO+:4] != syms[j] || chk[CM_CHK_MOD_LO+:3] != modc ||
          chk[CM_CHK_NPRB_LO+:9] != n || chk[CM_CHK_SLOT_LO+:8] != slot)
        fail($sformatf("%s: chunk %0d head fields %h", name, j, chk));
      if (chk[CM_CHK_LLRM_LO+:16] != e_llrm[j] || chk[CM_CHK_LLRS_LO+:5] != e_llrs[j])
        fail($sformatf(
             "%s: chunk %0d LLR scale %0d/%0d, expected %0d/%0d",
             name,
             j,
             chk[CM_CHK_LLRM_LO+:16],
             chk[CM_CHK_LLRS_LO+:5],
             e_llrm[j],
             e_llrs[j]
             ));
      if (chk[CM_CHK_FLAGS_LO+:8] != (e_burst[j] | (e_erased[j] << 1)))
        fail($sformatf(
             "%s: chunk %0d flags %b, expected burst %0d erased %0d",
             name,
             j,
             chk[CM_CHK_FLAGS_LO+:8],
             e_burst[j],
             e_erased[j]
             ));
      sq = 0.0;
      for (it = 0; it < items; it++) begin
        get_item(kind, chk, data);
        if (kind != CM_KIND_DATA)
          fail($sformatf("%s: chunk %0d item %0d is not data", name, j, it));
        for (r = 0; r < 8; r++) begin
          t = 8 * it + r;
          if (t >= m) begin
            if (data[32*r+:32] != 32'd0)
              fail($sformatf("%s: lane past the chunk end not zero", name));
          end else begin
            gi = $itor($signed(data[32*r+:16]));
            gq = $itor($signed(data[32*r+16+:16]));
            if ($signed(
                    data[32*r+:16]
                ) != exact_i[neg][j][t] || $signed(
                    data[32*r+16+:16]
                ) != exact_q[neg][j][t])
              fail($sformatf(
                   "%s: N=%0d chunk %0d t=%0d is %0.0f %0.0f, model %0d %0d",
                   name,
                   n,
                   j,
                   t,
                   gi,
                   gq,
                   exact_i[neg][j][t],
                   exact_q[neg][j][t]
                   ));
            di  = gi - sign * ref_i[j][t];
            dq  = gq - sign * ref_q[j][t];
            lim = e_abs[j] + e_rel[j] * ((ref_i[j][t] < 0) ? -ref_i[j][t] : ref_i[j][t]);
            if ((di < 0 ? -di : di) > lim)
              fail($sformatf(
                   "%s: N=%0d chunk %0d t=%0d I %0.0f, expected %0.2f, bound %0.2f",
                   name,
                   n,
                   j,
                   t,
                   gi,
                   ref_i[j][t],
                   lim
                   ));
            if (lim > 0 && (di < 0 ? -di : di) / lim > worst_ratio)
              worst_ratio = (di < 0 ? -di : di) / lim;
            if ((di < 0 ? -di : di) > worst_abs) worst_abs = (di < 0 ? -di : di);
            lim = e_abs[j] + e_rel[j] * ((ref_q[j][t] < 0) ? -ref_q[j][t] : ref_q[j][t]);
            if ((dq < 0 ? -dq : dq) > lim)
              fail($sformatf(
                   "%s: N=%0d chunk %0d t=%0d Q %0.0f, expected %0.2f, bound %0.2f",
                   name,
                   n,
                   j,
                   t,
                   gq,
                   ref_q[j][t],
                   lim
                   ));
            if (lim > 0 && (dq < 0 ? -dq : dq) / lim > worst_ratio)
              worst_ratio = (dq < 0 ? -dq : dq) / lim;
            if ((dq < 0 ? -dq : dq) > worst_abs) worst_abs = (dq < 0 ? -dq : dq);
            sq = sq + di * di + dq * dq;
            checks++;
          end
        end
      end
      rms = $sqrt(sq / (2.0 * m));
      if (rms > e_rms[j])
        fail($sformatf("%s: N=%0d chunk %0d RMS error %0.3f above %0.3f", name, n, j, rms, e_rms[j]
             ));
      if (rms / e_rms[j] > worst_rms_ratio) worst_rms_ratio = rms / e_rms[j];
    end
  endtask

  // A chunk of the erased allocation has SINR zero, so LLR scale 0 and 31, and zero REs.
  task automatic check_filler(input int bank, input int alloc, input int slot, input string name);
    int j, it;
    logic [1:0] kind;
    logic [CM_CHK_W-1:0] chk;
    logic [CM_TP_LANES*32-1:0] data;
    for (j = 0; j < nsym; j++) begin
      get_item(kind, chk, data);
      if (kind != CM_KIND_HEAD || chk[CM_CHK_BANK] !== bank[0] || chk[CM_CHK_ALLOC_LO+:5] != alloc ||
          chk[CM_CHK_J_LO+:4] != j || chk[CM_CHK_SYM_LO+:4] != syms[j] ||
          chk[CM_CHK_MOD_LO+:3] != modc || chk[CM_CHK_NPRB_LO+:9] != FILLER_PRBS ||
          chk[CM_CHK_SLOT_LO+:8] != slot || chk[CM_CHK_LLRM_LO+:16] != 0 ||
          chk[CM_CHK_LLRS_LO+:5] != 31 || chk[CM_CHK_FLAGS_LO+:8] != 8'd2)
        fail($sformatf("%s: erased chunk %0d head %h", name, j, chk));
      for (it = 0; it < (12 * FILLER_PRBS + 7) / 8; it++) begin
        get_item(kind, chk, data);
        if (kind != CM_KIND_DATA || data != '0)
          fail($sformatf("%s: erased chunk %0d item %0d kind %0d data %h", name, j, it, kind, data
               ));
      end
    end
  endtask

  // ABORT AND CLEAR
  // Mode 1 aborts while the transform runs and expects no chunk, mode 2 aborts after the
  // first head and expects exactly that chunk, modes 3 and 5 clear and reset while the
  // transform runs.
  int out_items = 0;
  int out_heads = 0;
  always @(posedge clk) begin
    if (tpd_x_valid && tpd_x_ready) begin
      out_items <= out_items + 1;
      if (tpd_x_kind == CM_KIND_HEAD) out_heads <= out_heads + 1;
    end
  end

  task automatic interrupt_case(input int bank, input int how, input string name);
    int heads0, items0, expect_items;
    longint start;
    heads0 = out_heads;
    items0 = out_items;
    expect_items = 0;
    if (how == 2) begin
      start = cycle;
      while (out_heads == heads0 && cycle - start < 400000) @(posedge clk);
      if (out_heads == heads0) fail($sformatf("%s: no chunk before the abort", name));
      expect_items = 1 + (12 * n + 7) / 8;
    end else begin
      repeat (200) @(posedge clk);
    end
    #0.1;
    if (how == 3) begin
      ctl_clear = 1'b1;
      @(posedge clk);
      #0.1 ctl_clear = 1'b0;
    end else if (how == 5) begin
      // the next case offers its first item in the first cycle after reset
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #0.1 rst_n = 1'b1;
    end else begin
      ctl_abort[bank] = 1'b1;
      start = cycle;
      while (tpd_bank_busy[bank] && cycle - start < 20000) @(posedge clk);
      if (tpd_bank_busy[bank]) fail($sformatf("%s: bank busy stays high after the abort", name));
      #0.1 ctl_abort[bank] = 1'b0;
    end
    if (how != 5) repeat (2000) @(posedge clk);
    if (how == 2) begin
      if (out_heads != heads0 + 1 || out_items - items0 != expect_items)
        fail($sformatf(
             "%s: %0d heads and %0d items after the abort, expected 1 and %0d",
             name,
             out_heads - heads0,
             out_items - items0,
             expect_items
             ));
    end else if (out_items != items0) begin
      fail($sformatf("%s: %0d items after an interrupted transform", name, out_items - items0));
    end
    if (tpd_bank_busy != 2'b00)
      fail($sformatf("%s: busy %b after the interruption", name, tpd_bank_busy));
    checks++;
  endtask

  // MAIN
  string root;
  string vec;
  int ncases;
  int seed = 1;

  initial begin
    int c, code, bank, alloc, layer;
    longint start;
    rst_n = 1'b0;
    comb_t_valid = 1'b0;
    comb_t_hdr = '0;
    comb_t_data = '0;
    comb_t_mu = '0;
    comb_t_var = '0;
    comb_t_flags = '0;
    comb_t_lvalid = '0;
    comb_t_sym = '0;
    comb_t_kind = '0;
    ctl_tab = '0;
    if (!$value$plusargs("root=%s", root)) root = "../..";
    void'($value$plusargs("seed=%d", seed));
    vec = "tpd_vectors.txt";
    code =
        $system($sformatf("python3 %s/dv/unit/tpd/tpd_vectors.py %s --seed %0d", root, vec, seed));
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
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (c = 0; c < ncases; c++) begin
      read_case();
      prb0  = (mode == 7) ? 0 : (c * 37) % (274 - n);
      bank  = c % 2;
      alloc = (c * 7) % 23;
      layer = c % (LAYERS - 1);
      while (tpd_bank_busy != 2'b00) @(posedge clk);
      write_bank(bank, alloc, layer, c % 256, mode == 4);
      random_ready = (n != 270 || nsym != 13);
      in_items = 0;
      case (mode)
        1, 2, 3, 5: begin
          drive_case(bank, alloc, layer, c % 256, 0);
          interrupt_case(bank, mode, $sformatf("case %0d", c));
        end
        4: begin
          fork
            drive_case(bank, alloc, layer, c % 256, 1);
            begin
              check_case(bank, alloc, c % 256, $sformatf("case %0d first", c), 1.0);
              check_case(bank, alloc + 1, c % 256, $sformatf("case %0d second", c), -1.0);
            end
          join
        end
        6: begin
          // the other bank's allocation arrives while this one is still read out
          write_bank(1 - bank, alloc + 1, layer + 1, (c + 1) % 256, 0);
          fork
            begin
              drive_case(bank, alloc, layer, c % 256, 0);
              arm_first = 1'b1;
              drive_case(1 - bank, alloc + 1, layer + 1, (c + 1) % 256, 0, -1);
            end
            begin
              check_case(bank, alloc, c % 256, $sformatf("case %0d first bank", c), 1.0);
              first_done = last_out_cycle;
              check_case(1 - bank, alloc + 1, (c + 1) % 256, $sformatf("case %0d second bank", c),
                         -1.0);
            end
          join
          start = cycle;
          while (tpd_bank_busy[1-bank] && cycle - start < 100) @(posedge clk);
          if (first_data_cycle <= first_done)
            fail($sformatf(
                 "case %0d: the other bank stored data at %0d before the readout ended at %0d",
                 c,
                 first_data_cycle,
                 first_done
                 ));
          checks++;
        end
        7: begin
          write_filler(bank, alloc + 1, layer + 1);
          fork
            begin
              drive_case(bank, alloc, layer, c % 256, 0);
              pace_on = 1'b1;
              pace_start = cycle + PACE_DELAY;
              pace_index = 0;
              drive_filler(bank, alloc + 1, layer + 1, c % 256);
              pace_on = 1'b0;
            end
            begin
              check_case(bank, alloc, c % 256, $sformatf("case %0d", c), 1.0);
              check_filler(bank, alloc + 1, c % 256, $sformatf("case %0d erased", c));
            end
          join
          $display(
              "MEASURE tpd_tail_cycles_stored %0d (3240-point, 13 symbols, then %0d PRBs stored during the transform, last store write to last output item)",
              last_out_cycle - last_in_cycle, FILLER_PRBS);
          if (last_out_cycle - last_in_cycle > TAIL_BUDGET)
            fail($sformatf(
                 "case %0d: tail %0d cycles with store writes, budget %0d",
                 c,
                 last_out_cycle - last_in_cycle,
                 TAIL_BUDGET
                 ));
          $display(
              "MEASURE tpd_input_lag_worst %0d (erased allocation offered at the combiner's pace during the transform, cycles behind its offer)",
              pace_worst);
          if (pace_late != 0)
            fail($sformatf(
                 "case %0d: %0d items still waiting two offers later, the combiner would stall",
                 c,
                 pace_late
                 ));
          checks += 2;
        end
        default: begin
          fork
            drive_case(bank, alloc, layer, c % 256, 0);
            check_case(bank, alloc, c % 256, $sformatf("case %0d", c), 1.0);
          join
        end
      endcase
      if (n == 270 && nsym == 13 && mode == 0) begin
        $display(
            "MEASURE tpd_tail_cycles %0d (3240-point, 13 symbols, last store write to last output item)",
            last_out_cycle - last_in_cycle);
        $display(
            "MEASURE tpd_transform_cycles %0d (3240-point, 13 symbols, last store write to first head)",
            first_head_cycle - last_in_cycle);
        $display("MEASURE tpd_tail_budget %0d", TAIL_BUDGET);
        $display("MEASURE tpd_input_cycles %0d for %0d items (3240-point, 13 symbols, offered back to back)",
                 last_in_cycle - first_in_cycle + 1, in_items);
        // One single-layer item a cycle, apart from the side items' own cycle and the wait
        // of each PRB's head for the side pipeline
        if (4 * (last_in_cycle - first_in_cycle + 1) > 5 * in_items)
          fail($sformatf(
               "case %0d: %0d items taken in %0d cycles, more than 5 cycles for 4 items",
               c,
               in_items,
               last_in_cycle - first_in_cycle + 1
               ));
        if (last_out_cycle - last_in_cycle > TAIL_BUDGET)
          fail($sformatf(
               "case %0d: tail %0d cycles, budget %0d",
               c,
               last_out_cycle - last_in_cycle,
               TAIL_BUDGET
               ));
        checks += 2;
      end
      start = cycle;
      while (tpd_bank_busy[bank] && cycle - start < 100) @(posedge clk);
      if (tpd_bank_busy[bank])
        fail($sformatf("case %0d: bank %0d still busy after its last chunk", c, bank));
    end

    $display(
        "tpd: %0d cases, %0d checks, worst error %0.2f LSB, %0.3f of the bound, RMS %0.3f of its limit",
        ncases, checks, worst_abs, worst_ratio, worst_rms_ratio);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
