module tb_top #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ALLOCS = 24
);
  import tb_pkg::*;

  localparam integer DW = 8 * ANTENNAS;
  localparam integer DRAIN_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [4:0] m_axi_a_arid, m_axi_b_arid, m_axi_c_arid;
  logic [39:0] m_axi_a_araddr, m_axi_b_araddr, m_axi_c_araddr;
  logic [7:0] m_axi_a_arlen, m_axi_b_arlen, m_axi_c_arlen;
  logic [2:0] m_axi_a_arsize, m_axi_b_arsize, m_axi_c_arsize;
  logic [1:0] m_axi_a_arburst, m_axi_b_arburst, m_axi_c_arburst;
  logic m_axi_a_arvalid, m_axi_b_arvalid, m_axi_c_arvalid;
  logic m_axi_a_arready, m_axi_b_arready, m_axi_c_arready;
  logic [4:0] m_axi_a_rid, m_axi_b_rid, m_axi_c_rid;
  logic [DW-1:0] m_axi_a_rdata, m_axi_b_rdata, m_axi_c_rdata;
  logic [1:0] m_axi_a_rresp, m_axi_b_rresp, m_axi_c_rresp;
  logic m_axi_a_rlast, m_axi_b_rlast, m_axi_c_rlast;
  logic m_axi_a_rvalid, m_axi_b_rvalid, m_axi_c_rvalid;
  logic m_axi_a_rready, m_axi_b_rready, m_axi_c_rready;

  logic [3:0] m_axi_w_awid;
  logic [39:0] m_axi_w_awaddr;
  logic [7:0] m_axi_w_awlen;
  logic [2:0] m_axi_w_awsize;
  logic [1:0] m_axi_w_awburst;
  logic m_axi_w_awvalid;
  logic m_axi_w_awready;
  logic [DW-1:0] m_axi_w_wdata;
  logic [DW/8-1:0] m_axi_w_wstrb;
  logic m_axi_w_wlast;
  logic m_axi_w_wvalid;
  logic m_axi_w_wready;
  logic [3:0] m_axi_w_bid;
  logic [1:0] m_axi_w_bresp;
  logic m_axi_w_bvalid;
  logic m_axi_w_bready;

  logic irq;

  cm_top #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .ALLOCS  (ALLOCS)
  ) u_dut (
      .*
  );

`ifdef TB_RTL_RESET
  // A random start can leave the synchronizer low and a block's reset stage high, so the
  // falling rst_n gives that stage no edge. The synchronized reset is pulsed once before
  // rst_n falls and released while rst_n is still low. The netlist has no such net.
  initial begin
    force u_dut.rst_sync_n = 1'b1;
    #0.25 force u_dut.rst_sync_n = 1'b0;
    #1.25 release u_dut.rst_sync_n;
  end
`endif

  // MEMORY MODEL
  longint unsigned beats_a, beats_b, beats_c, beats_w;
  int unsigned outstanding_a, outstanding_b, outstanding_c;
  int unsigned peak_a, peak_b, peak_c;
  longint unsigned write_errors;
  int unsigned writes_in_flight;

  tb_axi_rd_sub #(
      .DW  (DW),
      .PORT("a")
  ) u_mem_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .arid       (m_axi_a_arid),
      .araddr     (m_axi_a_araddr),
      .arlen      (m_axi_a_arlen),
      .arsize     (m_axi_a_arsize),
      .arburst    (m_axi_a_arburst),
      .arvalid    (m_axi_a_arvalid),
      .arready    (m_axi_a_arready),
      .rid        (m_axi_a_rid),
      .rdata      (m_axi_a_rdata),
      .rresp      (m_axi_a_rresp),
      .rlast      (m_axi_a_rlast),
      .rvalid     (m_axi_a_rvalid),
      .rready     (m_axi_a_rready),
      .beats      (beats_a),
      .outstanding     (outstanding_a),
      .peak_outstanding(peak_a)
  );

  tb_axi_rd_sub #(
      .DW  (DW),
      .PORT("b")
  ) u_mem_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .arid       (m_axi_b_arid),
      .araddr     (m_axi_b_araddr),
      .arlen      (m_axi_b_arlen),
      .arsize     (m_axi_b_arsize),
      .arburst    (m_axi_b_arburst),
      .arvalid    (m_axi_b_arvalid),
      .arready    (m_axi_b_arready),
      .rid        (m_axi_b_rid),
      .rdata      (m_axi_b_rdata),
      .rresp      (m_axi_b_rresp),
      .rlast      (m_axi_b_rlast),
      .rvalid     (m_axi_b_rvalid),
      .rready     (m_axi_b_rready),
      .beats      (beats_b),
      .outstanding     (outstanding_b),
      .peak_outstanding(peak_b)
  );

  tb_axi_rd_sub #(
      .DW  (DW),
      .PORT("c")
  ) u_mem_c (
      .clk        (clk),
      .rst_n      (rst_n),
      .arid       (m_axi_c_arid),
      .araddr     (m_axi_c_araddr),
      .arlen      (m_axi_c_arlen),
      .arsize     (m_axi_c_arsize),
      .arburst    (m_axi_c_arburst),
      .arvalid    (m_axi_c_arvalid),
      .arready    (m_axi_c_arready),
      .rid        (m_axi_c_rid),
      .rdata      (m_axi_c_rdata),
      .rresp      (m_axi_c_rresp),
      .rlast      (m_axi_c_rlast),
      .rvalid     (m_axi_c_rvalid),
      .rready     (m_axi_c_rready),
      .beats      (beats_c),
      .outstanding     (outstanding_c),
      .peak_outstanding(peak_c)
  );

  tb_axi_wr_sub #(
      .DW(DW)
  ) u_mem_w (
      .clk            (clk),
      .rst_n          (rst_n),
      .awid           (m_axi_w_awid),
      .awaddr         (m_axi_w_awaddr),
      .awlen          (m_axi_w_awlen),
      .awsize         (m_axi_w_awsize),
      .awburst        (m_axi_w_awburst),
      .awvalid        (m_axi_w_awvalid),
      .awready        (m_axi_w_awready),
      .wdata          (m_axi_w_wdata),
      .wstrb          (m_axi_w_wstrb),
      .wlast          (m_axi_w_wlast),
      .wvalid         (m_axi_w_wvalid),
      .wready         (m_axi_w_wready),
      .bid            (m_axi_w_bid),
      .bresp          (m_axi_w_bresp),
      .bvalid         (m_axi_w_bvalid),
      .bready         (m_axi_w_bready),
      .beats          (beats_w),
      .error_responses(write_errors),
      .in_flight      (writes_in_flight)
  );

  // SLOT CHECKS AT THE PORTS
  // Instantiated here rather than bound into cm_top, so a random start state of the
  // block never reaches the checker's own state.
  cm_slot_sva #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .PRBS    (PRBS),
      .ALLOCS  (ALLOCS)
  ) u_slot_sva (
      .*
  );

  // RESET CHECKS AT THE PORTS
  cm_port_reset_sva u_port_reset_sva (.*);

  // HOST
  logic host_start = 1'b0;
  logic host_done;
  logic host_reached_end;

  tb_host u_host (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (host_start),
      .done       (host_done),
      .reached_end(host_reached_end),
      .awaddr     (s_axil_awaddr),
      .awprot     (s_axil_awprot),
      .awvalid    (s_axil_awvalid),
      .awready    (s_axil_awready),
      .wdata      (s_axil_wdata),
      .wstrb      (s_axil_wstrb),
      .wvalid     (s_axil_wvalid),
      .wready     (s_axil_wready),
      .bresp      (s_axil_bresp),
      .bvalid     (s_axil_bvalid),
      .bready     (s_axil_bready),
      .araddr     (s_axil_araddr),
      .arprot     (s_axil_arprot),
      .arvalid    (s_axil_arvalid),
      .arready    (s_axil_arready),
      .rdata      (s_axil_rdata),
      .rresp      (s_axil_rresp),
      .rvalid     (s_axil_rvalid),
      .rready     (s_axil_rready),
      .irq        (irq)
  );

  // SAMPLE PORT RATES
  // Beats are counted from the first doorbell; the host marks the end when it takes the
  // last completion entry.
  longint unsigned window_beats_a, window_beats_b, window_beats_w;

  always @(posedge clk) begin
    if (doorbell_seen && !host_done) begin
      if (m_axi_a_rvalid && m_axi_a_rready) window_beats_a <= window_beats_a + 1;
      if (m_axi_b_rvalid && m_axi_b_rready) window_beats_b <= window_beats_b + 1;
      if (m_axi_w_wvalid && m_axi_w_wready) window_beats_w <= window_beats_w + 1;
    end
  end

  // LATE ESTIMATOR
  initial begin
    wait (host_start === 1'b1);
    foreach (test_case.late[i]) begin
      automatic tb_record record = test_case.late[i];
      while (cycle < record.value) @(posedge clk);
      memory.write_block(record.address, record.bytes);
    end
  end

  // WATCHDOG
  initial begin
    wait (host_start === 1'b1);
    while (cycle < test_case.max_cycles && host_done !== 1'b1) @(posedge clk);
    if (host_done !== 1'b1) begin
      tb_error($sformatf("watchdog: %0d cycles reached before the host program ended",
                         test_case.max_cycles));
      finish_test();
    end
  end

  // CASE AND RESULT
  function automatic string find_case(string path);
    string prefixes[4] = '{"", "../", "../../", "../../../"};
    foreach (prefixes[i]) begin
      int handle = $fopen({prefixes[i], path}, "r");
      if (handle != 0) begin
        $fclose(handle);
        return {prefixes[i], path};
      end
    end
    return path;
  endfunction

  function automatic void report_measures();
    longint unsigned window;
    if (!doorbell_seen || !completion_seen) return;
    if (completion_cycle >= doorbell_cycle) begin
      $display("MEASURE cycles %0d", completion_cycle - doorbell_cycle);
      if (test_case.have_cycle_limit && completion_cycle - doorbell_cycle > test_case.cycle_limit)
        tb_error($sformatf("E CYCLES: %0d cycles from the first doorbell, limit %0d",
                           completion_cycle - doorbell_cycle, test_case.cycle_limit));
    end
    window = completion_detect_cycle - doorbell_cycle;
    if (window == 0) return;
    $display("MEASURE sample_beats_a %0d", window_beats_a);
    $display("MEASURE sample_beats_b %0d", window_beats_b);
    $display("MEASURE sample_rate_a %0.3f", real'(window_beats_a) / real'(window));
    $display("MEASURE sample_rate_b %0.3f", real'(window_beats_b) / real'(window));
    $display("MEASURE write_rate %0.3f", real'(window_beats_w) / real'(window));
  endfunction

  task automatic finish_test();
    if (test_case.have_cycle_limit && !completion_seen)
      tb_error("E CYCLES given but no completion entry was taken");
    scoreboard.check_ranges(test_case.writes);
    scoreboard.check_contents(test_case.contents, memory);
    test_case.check_hits();
    report_measures();
    $display("MEASURE bytes_written %0d", scoreboard.bytes_written);
    $display("MEASURE peak_outstanding_a %0d", peak_a);
    $display("MEASURE peak_outstanding_b %0d", peak_b);
    $display("MEASURE peak_outstanding_c %0d", peak_c);
    $display("MEASURE write_error_responses %0d", write_errors);
    if (host_reached_end !== 1'b1) tb_error("the host program did not reach H END");
    if (writes_in_flight != 0)
      tb_error($sformatf("%0d write bursts still in flight at the end", writes_in_flight));
    u_slot_sva.final_check();
    u_port_reset_sva.final_check();
    $display("SUMMARY %0d errors, %0d bytes outside every range, %0d bytes written too often",
             error_count, scoreboard.outside_bytes, scoreboard.repeated_bytes);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", error_count);
    end
    $finish;
  endtask

  initial begin
    string path;
    memory = new;
    scoreboard = new;
    test_case = new;
    void'($value$plusargs("error_limit=%d", error_print_limit));
    if (!$value$plusargs("case=%s", path)) begin
      tb_error("no +case= given");
      finish_test();
    end
    if (!test_case.load(find_case(path), memory)) begin
      tb_error($sformatf("case file %s not loaded", path));
      finish_test();
    end
    if (test_case.layers != LAYERS || test_case.antennas != ANTENNAS || test_case.prbs != PRBS
        || test_case.allocs != ALLOCS) begin
      tb_error($sformatf("case is for P %0d %0d %0d %0d, testbench runs %0d %0d %0d %0d",
                         test_case.layers, test_case.antennas, test_case.prbs, test_case.allocs,
                         LAYERS, ANTENNAS, PRBS, ALLOCS));
      finish_test();
    end
    foreach (test_case.writes[i])
      scoreboard.expect_range(test_case.writes[i].address, test_case.writes[i].count);
    if (test_case.host.size() == 0) tb_error("case has no host program");
    host_start = 1'b1;
    wait (host_done === 1'b1);
    repeat (DRAIN_CYCLES) @(posedge clk);
    finish_test();
  end

endmodule
