module wpath_bench #(
    parameter integer LAYERS   = 4,
    parameter integer ANTENNAS = 8
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"

  localparam integer NA = ANTENNAS;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer ROW_W = LAYERS * 32;
  localparam integer MAX_SETS = 112;
  localparam integer MAX_INTERVAL = 128;
  localparam integer MAX_LATENCY = 640;
  localparam integer MAX_CHOL_LATENCY = 224;  // the architecture's budget of a Cholesky pass
  localparam integer STALL_LIMIT = 50000;
  localparam integer ISOLATED = 4;  // sets after the throughput run that enter an empty pipeline

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic   rst_n = 1'b0;

  // Reset is low from time zero, so the units' reset stages start unknown and their
  // registers would see no falling edge before the first clock edge. Each stage is
  // pulsed once to give them one.
  initial begin
    force u_gram.u_rst_stage.stage_q = 1'b1;
    force u_chol.u_rst_stage.stage_q = 1'b1;
    force u_solve.u_rst_stage.stage_q = 1'b1;
    #0.1;
    force u_gram.u_rst_stage.stage_q = 1'b0;
    force u_chol.u_rst_stage.stage_q = 1'b0;
    force u_solve.u_rst_stage.stage_q = 1'b0;
    #0.1;
    release u_gram.u_rst_stage.stage_q;
    release u_chol.u_rst_stage.stage_q;
    release u_solve.u_rst_stage.stage_q;
  end
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
  integer                        errors = 0;

  // DUT SIGNALS
  logic                          ctl_clear = 1'b0;
  logic   [           TAB_W-1:0] ctl_tab = '0;
  logic                          cond_hset_valid = 1'b0;
  wire                           cond_hset_ready;
  logic   [   CM_INFO_IRC_W-1:0] cond_hset_info = '0;
  logic   [LAYERS*CM_DEXP_W-1:0] cond_hset_dexp = '0;
  wire                           gram_hrd_en;
  wire    [                 2:0] gram_hrd_set;
  wire    [           ANT_W-1:0] gram_hrd_ant;
  logic   [           ROW_W-1:0] cond_hrd_data = '0;
  wire                           sol_hrd_en;
  wire    [                 2:0] sol_hrd_set;
  wire    [           ANT_W-1:0] sol_hrd_ant;
  logic   [           ROW_W-1:0] cond_hrd2_data = '0;
  wire                           sol_hset_free;
  wire    [                 2:0] sol_hset_free_idx;
  wire                           sol_adv;
  wire                           gram_a_valid;
  wire                           gram_a_ready;
  wire    [                 1:0] gram_a_kind;
  wire    [   CM_INFO_IRC_W-1:0] gram_a_info;
  wire    [LAYERS*CM_DEXP_W-1:0] gram_a_dexp;
  wire    [   LAYERS*CM_A_W-1:0] gram_a_load;
  wire    [ LAYERS*2*CM_A_W-1:0] gram_a_data;
  wire                           chol_l_valid;
  wire                           chol_l_ready;
  wire    [                 1:0] chol_l_kind;
  wire    [   CM_INFO_IRC_W-1:0] chol_l_info;
  wire    [LAYERS*CM_DEXP_W-1:0] chol_l_dexp;
  wire    [   LAYERS*CM_A_W-1:0] chol_l_load;
  wire    [          LAYERS-1:0] chol_l_drop;
  wire    [ LAYERS*2*CM_A_W-1:0] chol_l_data;
  logic                          direct = 1'b0;  // the bench drives the factor stream
  logic                          drive_valid = 1'b0;
  logic   [                 1:0] drive_kind = '0;
  logic   [   CM_INFO_IRC_W-1:0] drive_info = '0;
  logic   [LAYERS*CM_DEXP_W-1:0] drive_dexp = '0;
  logic   [   LAYERS*CM_A_W-1:0] drive_load = '0;
  logic   [          LAYERS-1:0] drive_drop = '0;
  logic   [ LAYERS*2*CM_A_W-1:0] drive_data = '0;
  wire                           solve_l_ready;
  wire                           sol_w_we;
  wire                           sol_w_set;
  wire    [           ANT_W-1:0] sol_w_ant;
  wire    [           ROW_W-1:0] sol_w_data;
  wire                           sol_w_sc_we;
  wire                           sol_w_sc_set;
  wire    [        CM_TAG_W-1:0] sol_w_sc_tag;
  wire    [  LAYERS*CM_SC_W-1:0] sol_w_sc_data;
  wire    [        CM_SEQ_W-1:0] sol_commit_count;
  logic   [        CM_SEQ_W-1:0] comb_release_count = '0;
  wire                           sol_rpt_valid;
  logic                          sol_rpt_ready = 1'b0;
  wire    [   CM_INFO_IRC_W-1:0] sol_rpt_info;
  wire    [LAYERS*CM_SINR_W-1:0] sol_rpt_sinr;
  wire    [  LAYERS*CM_MU_W-1:0] sol_rpt_mu;
  wire    [          LAYERS-1:0] sol_rpt_drop;
  wire    [      CM_VDROP_W-1:0] sol_rpt_vdrop;

  // UNITS UNDER TEST
  cm_gram #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_gram (
      .clk            (clk),
      .rst_in_n       (rst_n),
      .ctl_clear      (ctl_clear),
      .sol_adv        (sol_adv),
      .cond_hset_valid(cond_hset_valid),
      .cond_hset_ready(cond_hset_ready),
      .cond_hset_info (cond_hset_info),
      .cond_hset_dexp (cond_hset_dexp),
      .gram_hrd_en    (gram_hrd_en),
      .gram_hrd_set   (gram_hrd_set),
      .gram_hrd_ant   (gram_hrd_ant),
      .cond_hrd_data  (cond_hrd_data),
      .gram_a_valid   (gram_a_valid),
      .gram_a_ready   (gram_a_ready),
      .gram_a_kind    (gram_a_kind),
      .gram_a_info    (gram_a_info),
      .gram_a_dexp    (gram_a_dexp),
      .gram_a_load    (gram_a_load),
      .gram_a_data    (gram_a_data)
  );

  cm_chol #(
      .LAYERS(LAYERS)
  ) u_chol (
      .clk         (clk),
      .rst_in_n    (rst_n),
      .ctl_clear   (ctl_clear),
      .sol_adv     (sol_adv),
      .gram_a_valid(gram_a_valid),
      .gram_a_ready(gram_a_ready),
      .gram_a_kind (gram_a_kind),
      .gram_a_info (gram_a_info),
      .gram_a_dexp (gram_a_dexp),
      .gram_a_load (gram_a_load),
      .gram_a_data (gram_a_data),
      .chol_l_valid(chol_l_valid),
      .chol_l_ready(chol_l_ready),
      .chol_l_kind (chol_l_kind),
      .chol_l_info (chol_l_info),
      .chol_l_dexp (chol_l_dexp),
      .chol_l_load (chol_l_load),
      .chol_l_drop (chol_l_drop),
      .chol_l_data (chol_l_data)
  );

  // The Cholesky unit is held off the substitution while the bench sends factors itself.
  assign chol_l_ready = solve_l_ready && !direct;

  cm_solve #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_solve (
      .clk               (clk),
      .rst_in_n          (rst_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .chol_l_valid      (direct ? drive_valid : chol_l_valid),
      .chol_l_ready      (solve_l_ready),
      .chol_l_kind       (direct ? drive_kind : chol_l_kind),
      .chol_l_info       (direct ? drive_info : chol_l_info),
      .chol_l_dexp       (direct ? drive_dexp : chol_l_dexp),
      .chol_l_load       (direct ? drive_load : chol_l_load),
      .chol_l_drop       (direct ? drive_drop : chol_l_drop),
      .chol_l_data       (direct ? drive_data : chol_l_data),
      .sol_hrd_en        (sol_hrd_en),
      .sol_hrd_set       (sol_hrd_set),
      .sol_hrd_ant       (sol_hrd_ant),
      .cond_hrd2_data    (cond_hrd2_data),
      .sol_hset_free     (sol_hset_free),
      .sol_hset_free_idx (sol_hset_free_idx),
      .sol_adv           (sol_adv),
      .sol_w_we          (sol_w_we),
      .sol_w_set         (sol_w_set),
      .sol_w_ant         (sol_w_ant),
      .sol_w_data        (sol_w_data),
      .sol_w_sc_we       (sol_w_sc_we),
      .sol_w_sc_set      (sol_w_sc_set),
      .sol_w_sc_tag      (sol_w_sc_tag),
      .sol_w_sc_data     (sol_w_sc_data),
      .sol_commit_count  (sol_commit_count),
      .comb_release_count(comb_release_count),
      .sol_rpt_valid     (sol_rpt_valid),
      .sol_rpt_ready     (sol_rpt_ready),
      .sol_rpt_info      (sol_rpt_info),
      .sol_rpt_sinr      (sol_rpt_sinr),
      .sol_rpt_mu        (sol_rpt_mu),
      .sol_rpt_drop      (sol_rpt_drop),
      .sol_rpt_vdrop     (sol_rpt_vdrop)
  );

  // VECTORS FROM THE INTEGER MODEL
  integer set_count = 0;
  integer throughput_sets = 0;
  integer irc_start = -1;  // first IRC set for the timing figures, then its two runs
  integer irc_isolated = 0;
  integer irc_throughput = 0;
  logic [CM_INFO_IRC_W-1:0] exp_info[MAX_SETS];
  logic [LAYERS*CM_DEXP_W-1:0] exp_dexp[MAX_SETS];
  integer exp_passes[MAX_SETS];
  integer exp_erased[MAX_SETS];
  integer exp_direct[MAX_SETS];
  integer chained_sets = 0;
  logic [ROW_W-1:0] q_rows[MAX_SETS*NA];
  logic [ROW_W-1:0] w_cols[MAX_SETS*NA];
  logic [LAYERS*CM_SC_W-1:0] exp_sc[MAX_SETS];
  logic [LAYERS*CM_SINR_W-1:0] exp_sinr[MAX_SETS];
  logic [LAYERS*CM_MU_W-1:0] exp_mu[MAX_SETS];
  logic [LAYERS-1:0] exp_drop[MAX_SETS];
  logic [CM_VDROP_W-1:0] exp_vdrop[MAX_SETS];
  logic [LAYERS*CM_A_W-1:0] exp_gload[MAX_SETS];
  logic [LAYERS*2*CM_A_W-1:0] exp_a[MAX_SETS*LAYERS];
  logic [LAYERS*CM_A_W-1:0] exp_lload[MAX_SETS];
  logic [LAYERS-1:0] exp_ldrop[MAX_SETS];
  logic [LAYERS*2*CM_A_W-1:0] exp_l[MAX_SETS*LAYERS];

  task automatic load_vectors(input string path);
    integer
        fd,
        count,
        set_index,
        q_index,
        w_index,
        a_index,
        l_index,
        layers,
        antennas,
        bank,
        alloc,
        mode;
    string line, kind;
    set_index = -1;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      line  = "";
      count = $fgets(line, fd);
      if (count == 0 || line.len() < 2) continue;
      count = $sscanf(line, "%s", kind);
      case (kind)
        "P": begin
          count = $sscanf(line, "P %d %d %d %d", layers, antennas, set_count, throughput_sets);
          if (layers != LAYERS || antennas != ANTENNAS)
            $fatal(1, "vectors are for %0d layers and %0d antennas", layers, antennas);
          if (set_count > MAX_SETS) $fatal(1, "too many sets");
        end
        "IRC": count = $sscanf(line, "IRC %d %d %d", irc_start, irc_isolated, irc_throughput);
        "TAB": begin
          count = $sscanf(line, "TAB %d %d %d", bank, alloc, mode);
          ctl_tab[bank*CM_BANK_W+CM_SR_W+alloc*CM_AR_W+CM_AR_MOD_LO+:CM_MOD_W] = mode[CM_MOD_W-1:0];
          ctl_tab[bank*CM_BANK_W+CM_SR_W+alloc*CM_AR_W+CM_AR_ACTIVE] = 1'b1;
        end
        "SET": begin
          set_index = set_index + 1;
          q_index = 0;
          w_index = 0;
          a_index = 0;
          l_index = 0;
          count = $sscanf(
              line,
              "SET %h %h %d %d %d",
              exp_info[set_index],
              exp_dexp[set_index],
              exp_passes[set_index],
              exp_erased[set_index],
              exp_direct[set_index]
          );
          if (count != 5) $fatal(1, "bad SET line: %s", line);
          if (!exp_direct[set_index]) chained_sets++;
        end
        "Q": begin
          count   = $sscanf(line, "Q %h", q_rows[set_index*NA+q_index]);
          q_index = q_index + 1;
        end
        "W": begin
          count   = $sscanf(line, "W %h", w_cols[set_index*NA+w_index]);
          w_index = w_index + 1;
        end
        "GA": count = $sscanf(line, "GA %h", exp_gload[set_index]);
        "A": begin
          count   = $sscanf(line, "A %h", exp_a[set_index*LAYERS+a_index]);
          a_index = a_index + 1;
        end
        "CL": count = $sscanf(line, "CL %h %h", exp_lload[set_index], exp_ldrop[set_index]);
        "L": begin
          count   = $sscanf(line, "L %h", exp_l[set_index*LAYERS+l_index]);
          l_index = l_index + 1;
        end
        "SC": count = $sscanf(line, "SC %h", exp_sc[set_index]);
        "R":
        count = $sscanf(
            line,
            "R %h %h %h %h",
            exp_sinr[set_index],
            exp_mu[set_index],
            exp_drop[set_index],
            exp_vdrop[set_index]
        );
        default: ;
      endcase
    end
    $fclose(fd);
    if (set_index + 1 != set_count) $fatal(1, "read %0d sets of %0d", set_index + 1, set_count);
  endtask

  // H~ BUFFER
  // Each entry has an allocation and a free counter, written by one process each, so the
  // producer and the free monitor never race on a shared busy mask.
  logic [ROW_W-1:0] hbuf[8*NA];
  integer entry_alloc[8];
  integer entry_free[8];
  initial
    for (int i = 0; i < 8; i++) begin
      entry_alloc[i] = 0;
      entry_free[i]  = 0;
    end

  function automatic bit entry_busy(input integer idx);
    return entry_alloc[idx] != entry_free[idx];
  endfunction

  // The read data register loads only on a read, so a frozen reader keeps its row.
  always @(posedge clk) begin
    if (gram_hrd_en) begin
      if (!entry_busy(gram_hrd_set)) begin
        $error("gram reads free H~ entry %0d", gram_hrd_set);
        errors++;
      end
      cond_hrd_data <= hbuf[gram_hrd_set*NA+gram_hrd_ant];
    end
    if (sol_hrd_en) begin
      if (!entry_busy(sol_hrd_set)) begin
        $error("solve reads free H~ entry %0d", sol_hrd_set);
        errors++;
      end
      cond_hrd2_data <= hbuf[sol_hrd_set*NA+sol_hrd_ant];
    end
    if (rst_n && sol_hset_free) begin
      if (!entry_busy(sol_hset_free_idx)) begin
        $error("free of idle H~ entry %0d", sol_hset_free_idx);
        errors++;
      end
      entry_free[sol_hset_free_idx] <= entry_free[sol_hset_free_idx] + 1;
    end
  end

  // TIMED RUNS
  function automatic bit irc_isolated_set(input integer index);
    return irc_start >= 0 && index >= irc_start && index < irc_start + irc_isolated;
  endfunction

  function automatic bit irc_throughput_set(input integer index);
    return irc_start >= 0 && index >= irc_start + irc_isolated &&
        index < irc_start + irc_isolated + irc_throughput;
  endfunction

  // The sets of a back-to-back run see no wait for a release or a report.
  function automatic bit paced_set(input integer index);
    return index < throughput_sets || irc_throughput_set(index);
  endfunction

  // SET PRODUCER
  longint t_in[MAX_SETS];
  integer sets_in = 0;

  task automatic send_set(input integer index);
    integer idx;
    idx = -1;
    while (idx < 0) begin
      for (int i = 0; i < 8; i++) if (idx < 0 && !entry_busy(i)) idx = i;
      if (idx < 0) @(negedge clk);
    end
    for (int a = 0; a < NA; a++) hbuf[idx*NA+a] = q_rows[index*NA+a];
    entry_alloc[idx] = entry_alloc[idx] + 1;
    cond_hset_info = exp_info[index];
    cond_hset_info[CM_INFO_IDX_LO+:3] = idx[2:0];
    cond_hset_dexp = exp_dexp[index];
    cond_hset_valid = 1'b1;
    do @(posedge clk); while (!(cond_hset_ready && sol_adv));
    t_in[index] = cycle;
    sets_in++;
    @(negedge clk);
    cond_hset_valid = 1'b0;
  endtask

  // DIRECT FACTOR PRODUCER
  task automatic send_direct(input integer index);
    integer idx;
    idx = -1;
    while (idx < 0) begin
      for (int i = 0; i < 8; i++) if (idx < 0 && !entry_busy(i)) idx = i;
      if (idx < 0) @(negedge clk);
    end
    for (int a = 0; a < NA; a++) hbuf[idx*NA+a] = q_rows[index*NA+a];
    entry_alloc[idx] = entry_alloc[idx] + 1;
    drive_info = exp_info[index];
    drive_info[CM_INFO_IDX_LO+:3] = idx[2:0];
    drive_dexp = exp_dexp[index];
    drive_load = exp_lload[index];
    drive_drop = exp_ldrop[index];
    for (int row = -1; row < LAYERS; row++) begin
      drive_kind  = (row < 0) ? CM_KIND_HEAD : CM_KIND_DATA;
      drive_data  = (row < 0) ? '0 : exp_l[index*LAYERS+row];
      drive_valid = 1'b1;
      do @(posedge clk); while (!(solve_l_ready && sol_adv));
      if (row < 0) begin
        t_in[index] = cycle;
        sets_in++;
      end
      @(negedge clk);
    end
    drive_valid = 1'b0;
  endtask

  // W CONSUMER
  logic [ROW_W-1:0] wbuf[2*NA];
  logic [LAYERS*CM_SC_W-1:0] scbuf[2];
  logic [CM_TAG_W-1:0] tagbuf[2];
  longint t_commit[MAX_SETS];
  longint release_at[MAX_SETS];
  integer committed = 0;
  integer reports = 0;
  longint last_progress = 0;

  always @(posedge clk) begin
    if (sol_w_we || sol_w_sc_we) begin
      if (sol_commit_count - comb_release_count >= 2) begin
        $error("W write while both sets are held by the consumer");
        errors++;
      end
    end
    if (sol_w_we) wbuf[sol_w_set*NA+sol_w_ant] <= sol_w_data;
    if (sol_w_sc_we) begin
      scbuf[sol_w_sc_set]  <= sol_w_sc_data;
      tagbuf[sol_w_sc_set] <= sol_w_sc_tag;
    end
  end

  task automatic check_set(input integer index);
    integer slot;
    slot = index % 2;
    if (!exp_erased[index])
      for (int a = 0; a < NA; a++)
        if (wbuf[slot*NA+a] !== w_cols[index*NA+a]) begin
          $error("set %0d antenna %0d W expected %h seen %h", index, a, w_cols[index*NA+a],
                 wbuf[slot*NA+a]);
          errors++;
        end
    for (int k = 0; k < LAYERS; k++)
      if (scbuf[slot][k*CM_SC_W+:CM_SC_W] !== exp_sc[index][k*CM_SC_W+:CM_SC_W]) begin
        $error("set %0d layer %0d scalars expected %h seen %h", index, k,
               exp_sc[index][k*CM_SC_W+:CM_SC_W], scbuf[slot][k*CM_SC_W+:CM_SC_W]);
        errors++;
      end
    if (tagbuf[slot] !== exp_info[index][CM_INFO_TAG_LO+:CM_TAG_W]) begin
      $error("set %0d tag expected %h seen %h", index, exp_info[index][CM_INFO_TAG_LO+:CM_TAG_W],
             tagbuf[slot]);
      errors++;
    end
  endtask

  logic [CM_SEQ_W-1:0] seen_commit = '0;
  always @(posedge clk) begin
    if (rst_n && sol_commit_count != seen_commit) begin
      if (sol_commit_count != seen_commit + 1'b1) begin
        $error("commit count jumped from %0d to %0d", seen_commit, sol_commit_count);
        errors++;
      end
      seen_commit <= sol_commit_count;
      if (committed >= set_count) begin
        $error("commit beyond the last set");
        errors++;
      end else begin
        check_set(committed);
        t_commit[committed] = cycle;
        release_at[committed] = cycle + 1 +
            (paced_set(committed) ? 0 : $urandom_range(0, 300));
        committed++;
        last_progress = cycle;
      end
    end
    if (rst_n && comb_release_count < committed && cycle >= release_at[comb_release_count])
      comb_release_count <= comb_release_count + 1'b1;
  end

  // GRAM AND CHOLESKY STREAM CHECKS
  // Both streams carry a head and LAYERS rows per set; an item moves when valid, ready and
  // the advance enable are high together.
  integer gram_item = 0;
  integer chol_item = 0;
  longint t_chol[MAX_SETS];
  longint t_gram_last[MAX_SETS];  // last row of each stream
  longint t_chol_last[MAX_SETS];

  // Cholesky output pace over the throughput run, a partial figure of the interval
  task automatic report_chol_pace();
    if (chol_item >= throughput_sets * (LAYERS + 1) && throughput_sets > 1)
      $display(
          "MEASURE wpath_chol_interval %0d",
          (t_chol[throughput_sets-1] - t_chol[0]) / (throughput_sets - 1)
      );
  endtask

  task automatic check_item(
      input string name, input integer item, input logic [1:0] kind,
      input logic [CM_INFO_IRC_W-1:0] info, input logic [LAYERS*CM_DEXP_W-1:0] dexp,
      input logic [LAYERS*CM_A_W-1:0] load, input logic [LAYERS*CM_A_W-1:0] exp_load,
      input logic [LAYERS*2*CM_A_W-1:0] data, input logic [LAYERS*2*CM_A_W-1:0] exp_data);
    integer index, row;
    index = item / (LAYERS + 1);
    row   = item % (LAYERS + 1) - 1;
    if (index >= set_count) begin
      $error("%s item beyond the last set", name);
      errors++;
      return;
    end
    if (kind !== (row < 0 ? CM_KIND_HEAD : CM_KIND_DATA) ||
        info[CM_INFO_IRC_W-1:CM_INFO_TAG_LO] !== exp_info[index][CM_INFO_IRC_W-1:CM_INFO_TAG_LO] ||
        dexp !== exp_dexp[index]) begin
      $error("%s set %0d item %0d kind %0d info %h dexp %h, expected info %h dexp %h", name, index,
             row, kind, info, dexp, exp_info[index], exp_dexp[index]);
      errors++;
    end
    if (load !== exp_load) begin
      $error("%s set %0d item %0d load expected %h seen %h", name, index, row, exp_load, load);
      errors++;
    end
    if (row >= 0 && data !== exp_data) begin
      $error("%s set %0d row %0d expected %h seen %h", name, index, row, exp_data, data);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && gram_a_valid && gram_a_ready && sol_adv) begin
      check_item("gram_a", gram_item, gram_a_kind, gram_a_info, gram_a_dexp, gram_a_load,
                 exp_gload[gram_item/(LAYERS+1)], gram_a_data,
                 exp_a[(gram_item/(LAYERS+1))*LAYERS+(gram_item%(LAYERS+1))-1]);
      if (gram_item % (LAYERS + 1) == LAYERS && gram_item / (LAYERS + 1) < MAX_SETS)
        t_gram_last[gram_item/(LAYERS+1)] = cycle;
      gram_item++;
    end
    if (rst_n && chol_l_valid && chol_l_ready && sol_adv) begin
      check_item("chol_l", chol_item, chol_l_kind, chol_l_info, chol_l_dexp, chol_l_load,
                 exp_lload[chol_item/(LAYERS+1)], chol_l_data,
                 exp_l[(chol_item/(LAYERS+1))*LAYERS+(chol_item%(LAYERS+1))-1]);
      if (chol_item % (LAYERS + 1) == 0 && chol_item / (LAYERS + 1) < MAX_SETS)
        t_chol[chol_item/(LAYERS+1)] = cycle;
      if (chol_item % (LAYERS + 1) == LAYERS && chol_item / (LAYERS + 1) < MAX_SETS)
        t_chol_last[chol_item/(LAYERS+1)] = cycle;
      if (chol_item % (LAYERS + 1) == 0 && chol_l_drop !== exp_ldrop[chol_item/(LAYERS+1)]) begin
        $error("chol_l set %0d drop expected %h seen %h", chol_item / (LAYERS + 1),
               exp_ldrop[chol_item/(LAYERS+1)], chol_l_drop);
        errors++;
      end
      chol_item++;
    end
  end

  // REPORT CONSUMER
  always @(posedge clk) begin
    if (rst_n && sol_rpt_valid && sol_rpt_ready) begin
      if (reports >= set_count) begin
        $error("report beyond the last set");
        errors++;
      end else if (sol_rpt_info[CM_INFO_IRC_W-1:CM_INFO_TAG_LO] !==
                   exp_info[reports][CM_INFO_IRC_W-1:CM_INFO_TAG_LO]) begin
        $error("report %0d info expected %h seen %h", reports, exp_info[reports], sol_rpt_info);
        errors++;
      end else if (sol_rpt_sinr !== exp_sinr[reports] || sol_rpt_mu !== exp_mu[reports] ||
                   sol_rpt_drop !== exp_drop[reports] || sol_rpt_vdrop !== exp_vdrop[reports]) begin
        $error("report %0d expected sinr %h mu %h drop %h vdrop %0d seen %h %h %h %0d", reports,
               exp_sinr[reports], exp_mu[reports], exp_drop[reports], exp_vdrop[reports],
               sol_rpt_sinr, sol_rpt_mu, sol_rpt_drop, sol_rpt_vdrop);
        errors++;
      end
      reports++;
    end
    sol_rpt_ready <= paced_set(committed) ? 1'b1 : ($urandom_range(0, 9) < 7);
  end

  // ROWS WITH c_k ABOVE 8
  // The direct factors exist to reach this branch of the gain stage, so the bench fails
  // when they stop reaching it.
  integer wide_shift_rows = 0;
  always @(posedge clk)
    if (rst_n && sol_adv && u_solve.u_scalar.valid_q[1] && u_solve.u_scalar.u_gain.q1_shift > 4'd8)
      wide_shift_rows++;

  // MAIN
  string path;
  longint interval, latency, worst_latency;
  longint irc_interval, irc_latency, chol_latency, irc_chol_latency;

  // Worst W latency and Cholesky pass latency over isolated sets that passed the guard at once
  task automatic isolated_latency(input integer first, input integer count, output longint w_worst,
                                  output longint chol_worst);
    w_worst = 0;
    chol_worst = 0;
    for (int s = first; s < first + count && s < set_count; s++) begin
      if (exp_passes[s] <= 1) begin
        if (t_commit[s] - t_in[s] > w_worst) w_worst = t_commit[s] - t_in[s];
        if (t_chol_last[s] - t_gram_last[s] > chol_worst)
          chol_worst = t_chol_last[s] - t_gram_last[s];
      end
    end
  endtask
  initial begin
    if (!$value$plusargs("case=%s", path)) $fatal(1, "no +case= vector file");
    load_vectors(path);
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    fork
      begin
        for (int s = 0; s < set_count; s++) begin
          if (exp_direct[s]) begin
            while (committed < chained_sets) @(negedge clk);
            direct = 1'b1;
            send_direct(s);
          end else begin
            if ((s >= throughput_sets && s < throughput_sets + ISOLATED) || irc_isolated_set(s) ||
                (irc_throughput_set(s) && !irc_throughput_set(s - 1)))
              while (committed < s) @(negedge clk);
            else if (s >= throughput_sets && !irc_throughput_set(s))
              repeat ($urandom_range(0, 40)) @(negedge clk);
            send_set(s);
          end
        end
      end
      begin
        last_progress = cycle;
        while (committed < set_count || reports < set_count || comb_release_count != set_count) begin
          @(posedge clk);
          if (cycle - last_progress > STALL_LIMIT) begin
            $error(
                "no commit for %0d cycles: %0d sets in, %0d gram and %0d chol items, %0d committed, %0d reports",
                STALL_LIMIT, sets_in, gram_item, chol_item, committed, reports);
            report_chol_pace();
            $fatal(1, "stall");
          end
        end
      end
    join
    repeat (20) @(posedge clk);

    if (gram_item != chained_sets * (LAYERS + 1) || chol_item != chained_sets * (LAYERS + 1)) begin
      $error("items: gram %0d chol %0d, expected %0d each", gram_item, chol_item,
             chained_sets * (LAYERS + 1));
      errors++;
    end
    if (chained_sets < set_count && wide_shift_rows == 0) begin
      $error("no inverse row with a unit column shift above 8");
      errors++;
    end
    for (int i = 0; i < 8; i++)
    if (entry_busy(i)) begin
      $error("H~ entry %0d never freed", i);
      errors++;
    end

    // interval over the throughput run, latency over the sets that met an empty pipeline
    interval = (t_commit[throughput_sets-1] - t_commit[0]) / (throughput_sets - 1);
    isolated_latency(throughput_sets, ISOLATED, worst_latency, chol_latency);
    latency = 0;
    for (int s = 0; s < throughput_sets; s++)
    if (t_commit[s] - t_in[s] > latency) latency = t_commit[s] - t_in[s];
    $display("MEASURE wpath_latency_loaded %0d", latency);
    report_chol_pace();
    $display("MEASURE wpath_interval %0d", interval);
    $display("MEASURE wpath_latency %0d", worst_latency);
    $display("MEASURE wpath_chol_latency %0d", chol_latency);
    if (irc_start < 0 || irc_isolated < 1 || irc_throughput < 2) begin
      $error("the vectors carry no timed IRC runs");
      errors++;
    end else begin
      isolated_latency(irc_start, irc_isolated, irc_latency, irc_chol_latency);
      irc_interval = (t_commit[irc_start+irc_isolated+irc_throughput-1] -
                      t_commit[irc_start+irc_isolated]) / (irc_throughput - 1);
      $display("MEASURE wpath_interval_irc %0d", irc_interval);
      $display("MEASURE wpath_latency_irc %0d", irc_latency);
      $display("MEASURE wpath_chol_latency_irc %0d", irc_chol_latency);
      if (irc_interval > MAX_INTERVAL) begin
        $error("initiation interval %0d above %0d with virtual columns", irc_interval, MAX_INTERVAL);
        errors++;
      end
      if (irc_latency > MAX_LATENCY) begin
        $error("latency %0d above %0d with virtual columns", irc_latency, MAX_LATENCY);
        errors++;
      end
    end
    if (interval > MAX_INTERVAL) begin
      $error("initiation interval %0d above %0d", interval, MAX_INTERVAL);
      errors++;
    end
    if (worst_latency > MAX_LATENCY) begin
      $error("latency %0d above %0d", worst_latency, MAX_LATENCY);
      errors++;
    end
    if (chol_latency > MAX_CHOL_LATENCY || irc_chol_latency > MAX_CHOL_LATENCY) begin
      $error("Cholesky pass latency %0d and %0d with virtual columns, above %0d", chol_latency,
             irc_chol_latency, MAX_CHOL_LATENCY);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
