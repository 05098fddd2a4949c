`timescale 1ns / 1ps

module tb_cond;

  parameter integer ANTENNAS = 8;
  parameter integer CASES = 60;

  localparam integer NA = ANTENNAS;
  localparam integer Q = ANTENNAS / 4;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer C_W = 7;
  localparam integer GROUPS = 12;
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
  logic acc_start;
  logic acc_buf;
  logic [3:0] acc_kv;
  logic [15:0] acc_gm;
  logic [5:0] acc_gexp;
  logic [NA*16-1:0] acc_factor;
  logic [NA*C_W-1:0] acc_shift;
  logic [NA*4-1:0] acc_exp;
  logic [NA-1:0] acc_live;
  logic acc_valid;
  logic [DW-1:0] acc_data;
  wire acc_done;
  wire [GROUPS*8-1:0] acc_vexp_flat;
  wire acc_vlive;
  wire pow_valid;
  wire [35:0] pow_pres;
  wire [31:0] pow_pa;
  logic vc_buf;
  logic [15:0] vc_gm;
  logic [5:0] vc_gexp;
  logic [NA*16-1:0] vc_factor;
  logic [NA*C_W-1:0] vc_shift;
  logic [NA*4-1:0] vc_exp;
  logic [NA-1:0] vc_live;
  logic vc_valid;
  logic [3:0] vc_group;
  logic [1:0] vc_qtr;
  logic [7:0] vc_dexp;
  wire vc_out_valid;
  wire [3:0] vc_out_group;
  wire [1:0] vc_out_qtr;
  wire [DW-1:0] vc_out_data;

  cm_cond_res #(
      .ANTENNAS(ANTENNAS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (1'b0),
      .acc_start    (acc_start),
      .acc_buf      (acc_buf),
      .acc_kv       (acc_kv),
      .acc_gm       (acc_gm),
      .acc_gexp     (acc_gexp),
      .acc_factor   (acc_factor),
      .acc_shift    (acc_shift),
      .acc_exp      (acc_exp),
      .acc_live     (acc_live),
      .acc_valid    (acc_valid),
      .acc_data     (acc_data),
      .acc_done     (acc_done),
      .acc_vexp_flat(acc_vexp_flat),
      .acc_vlive    (acc_vlive),
      .pow_valid    (pow_valid),
      .pow_pres     (pow_pres),
      .pow_pa       (pow_pa),
      .vc_buf       (vc_buf),
      .vc_gm        (vc_gm),
      .vc_gexp      (vc_gexp),
      .vc_factor    (vc_factor),
      .vc_shift     (vc_shift),
      .vc_exp       (vc_exp),
      .vc_live      (vc_live),
      .vc_valid     (vc_valid),
      .vc_group     (vc_group),
      .vc_qtr       (vc_qtr),
      .vc_dexp      (vc_dexp),
      .vc_out_valid (vc_out_valid),
      .vc_out_group (vc_out_group),
      .vc_out_qtr   (vc_out_qtr),
      .vc_out_data  (vc_out_data)
  );

  // CASES FROM THE MODEL
  typedef struct {
    int groups;
    int gm;
    int gexp;
    longint pres;
    longint pa;
    int vlive;
    logic [NA*16-1:0] factor;
    logic [NA*C_W-1:0] shift;
    logic [NA*4-1:0] exps;
    logic [NA-1:0] live;
    logic [DW-1:0] beats[48];
    int dexp[GROUPS];
    logic [DW-1:0] quarters[GROUPS*4];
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
    int code, r, sh, e, l, re, im, a, s, g;
    code = $fscanf(fd, "%d %d %d %d %d %d", c.groups, c.gm, c.gexp, c.pres, c.pa, c.vlive);
    for (a = 0; a < NA; a++) begin
      code = $fscanf(fd, "%d %d %d %d", r, sh, e, l);
      c.factor[a*16+:16] = r[15:0];
      c.shift[a*C_W+:C_W] = sh[C_W-1:0];
      c.exps[a*4+:4] = e[3:0];
      c.live[a] = l[0];
    end
    for (s = 0; s < 12; s++) begin
      for (a = 0; a < NA; a++) begin
        code = $fscanf(fd, "%d %d", re, im);
        c.beats[s*4+a/Q][(a%Q)*32+:32] = {im[15:0], re[15:0]};
      end
    end
    for (g = 0; g < c.groups; g++) code = $fscanf(fd, "%d", c.dexp[g]);
    for (g = 0; g < c.groups; g++) begin
      for (a = 0; a < NA; a++) begin
        code = $fscanf(fd, "%d %d", re, im);
        c.quarters[g*4+a/Q][(a%Q)*32+:32] = {im[15:0], re[15:0]};
      end
    end
    if (code != 2) begin
      $error("vector file ends early");
      $finish;
    end
  endtask

  // FIRST PASS: BEATS IN, EXPONENTS AND POWER OUT
  logic [7:0] vexp_got[][GROUPS];

  task automatic intake(input int n);
    int b, g;
    acc_buf    <= n[0];
    acc_kv     <= cases[n].groups[3:0];
    acc_gm     <= cases[n].gm[15:0];
    acc_gexp   <= cases[n].gexp[5:0];
    acc_factor <= cases[n].factor;
    acc_shift  <= cases[n].shift;
    acc_exp    <= cases[n].exps;
    acc_live   <= cases[n].live;
    acc_start  <= 1'b1;
    @(posedge clk);
    acc_start <= 1'b0;
    for (b = 0; b < 48; b++) begin
      // idle cycles between beats on one case in three
      while ((n % 3 == 2) && ($urandom % 4 == 0)) begin
        acc_valid <= 1'b0;
        @(posedge clk);
      end
      acc_valid <= 1'b1;
      acc_data  <= cases[n].beats[b];
      @(posedge clk);
    end
    acc_valid <= 1'b0;
    while (!acc_done) @(posedge clk);
    for (g = 0; g < GROUPS; g++) vexp_got[n][g] = acc_vexp_flat[g*8+:8];
    for (g = 0; g < cases[n].groups; g++) begin
      if ($signed(vexp_got[n][g]) != cases[n].dexp[g])
        fail($sformatf("case %0d group %0d: dexp %0d, model %0d", n, g, $signed(vexp_got[n][g]),
                       cases[n].dexp[g]));
      checks++;
    end
    if (acc_vlive != (cases[n].vlive != 0))
      fail($sformatf("case %0d: nonzero virtual column %0d, model %0d", n, acc_vlive,
                     cases[n].vlive));
    checks++;
    while (!pow_valid) @(posedge clk);
    if (pow_pres != cases[n].pres[35:0])
      fail($sformatf("case %0d: P_res %0d, model %0d", n, pow_pres, cases[n].pres));
    if (pow_pa != cases[n].pa[31:0])
      fail($sformatf("case %0d: pa %0d, model %0d", n, pow_pa, cases[n].pa));
    checks += 2;
    last_progress = cycle;
  endtask

  // SECOND PASS: QUARTER REQUESTS AND THEIR RESULTS
  task automatic columns(input int n);
    int g, qtr, seen;
    vc_buf    <= n[0];
    vc_gm     <= cases[n].gm[15:0];
    vc_gexp   <= cases[n].gexp[5:0];
    vc_factor <= cases[n].factor;
    vc_shift  <= cases[n].shift;
    vc_exp    <= cases[n].exps;
    vc_live   <= cases[n].live;
    @(posedge clk);
    seen = 0;
    fork
      begin
        for (g = cases[n].groups - 1; g >= 0; g--) begin
          for (qtr = 0; qtr < 4; qtr++) begin
            vc_valid <= 1'b1;
            vc_group <= g[3:0];
            vc_qtr   <= qtr[1:0];
            vc_dexp  <= vexp_got[n][g];
            @(posedge clk);
          end
        end
        vc_valid <= 1'b0;
      end
      begin
        while (seen < 4 * cases[n].groups) begin
          @(posedge clk);
          if (vc_out_valid) begin
            if (vc_out_data != cases[n].quarters[vc_out_group*4+vc_out_qtr])
              fail($sformatf("case %0d group %0d quarter %0d: %h, model %h", n, vc_out_group,
                             vc_out_qtr, vc_out_data, cases[n].quarters[vc_out_group*4+vc_out_qtr]));
            checks++;
            seen++;
          end
        end
      end
    join
    last_progress = cycle;
  endtask

  // MAIN
  string root;
  string vec;

  initial begin
    int code, n;
    rst_n = 1'b0;
    acc_start = 1'b0;
    acc_buf = 1'b0;
    acc_kv = '0;
    acc_gm = '0;
    acc_gexp = '0;
    acc_factor = '0;
    acc_shift = '0;
    acc_exp = '0;
    acc_live = '0;
    acc_valid = 1'b0;
    acc_data = '0;
    vc_buf = 1'b1;
    vc_gm = '0;
    vc_gexp = '0;
    vc_factor = '0;
    vc_shift = '0;
    vc_exp = '0;
    vc_live = '0;
    vc_valid = 1'b0;
    vc_group = '0;
    vc_qtr = '0;
    vc_dexp = '0;
    if (!$value$plusargs("root=%s", root)) root = "../..";
    void'($value$plusargs("seed=%d", seed));
    vec = "cond_vectors.txt";
    code = $system($sformatf("python3 %s/dv/unit/cond/cond_vectors.py %s --antennas %0d --cases %0d --seed %0d",
                             root, vec, ANTENNAS, CASES, seed));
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
    vexp_got = new[ncases];
    for (n = 0; n < ncases; n++) read_case(cases[n]);
    $fclose(fd);

    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Case n takes its beats on copy n mod 2 while case n - 1 forms its columns on the other
    for (n = 0; n <= ncases; n++) begin
      fork
        if (n < ncases) intake(n);
        if (n > 0) columns(n - 1);
      join
    end

    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d cases, %0d checks", ncases, checks);
    else $error("TEST FAILED with %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
