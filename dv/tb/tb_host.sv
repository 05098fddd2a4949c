module tb_host (
    input  logic        clk,
    output logic        rst_n,
    input  logic        start,
    output logic        done,
    output logic        reached_end,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready,
    input  logic        irq
);
  import tb_pkg::*;

  `include "cm_regs.vh"

  localparam integer RESET_CYCLES = 16;
  localparam integer CQE_BYTES = 32;
  localparam integer CQ_POLL_CYCLES = 32;

  // register shadows
  logic [31:0] ctrl_shadow;
  logic [31:0] irq_enable_shadow;
  logic [31:0] cq_base_lo;
  logic [31:0] cq_base_hi;
  logic [31:0] cq_size_shadow;
  int unsigned cq_seen;

  longint unsigned last_read_cycle;
  longint unsigned last_write_cycle;  // the later of the AW and W handshakes
  tb_random random;

  // Reset falls just after time zero so the asynchronous resets see an edge after the
  // design's random start state has been drawn.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    done = 1'b0;
    reached_end = 1'b0;
    awaddr = '0;
    awprot = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arprot = '0;
    arvalid = 1'b0;
    rready = 1'b0;
    reset_shadows();
  end

  function automatic void reset_shadows();
    ctrl_shadow = 0;
    irq_enable_shadow = 0;
    cq_base_lo = 0;
    cq_base_hi = 0;
    cq_size_shadow = 1;
    cq_seen = 0;
    doorbell_seen = 0;
    completion_seen = 0;
  endfunction

  // REGISTER ACCESS
  task automatic axil_write(input logic [11:0] offset, input logic [31:0] data,
                            input logic [3:0] strobe);
    bit address_done = 0;
    bit data_done = 0;
    awaddr <= offset;
    awprot <= 3'b000;
    awvalid <= 1'b1;
    wdata <= data;
    wstrb <= strobe;
    wvalid <= 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (!address_done && awready) begin
        address_done = 1;
        awvalid <= 1'b0;
      end
      if (!data_done && wready) begin
        data_done = 1;
        wvalid <= 1'b0;
        if (offset == CM_REG_RING_HEAD && !doorbell_seen) begin
          doorbell_seen = 1;
          doorbell_cycle = cycle;
        end
      end
      if (address_done && data_done) last_write_cycle = cycle;
    end
    repeat (random.range(0, 2)) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    if (bresp != 2'b00)
      tb_error($sformatf("register write %03h: response %0d, expected OKAY", offset, bresp));
    note_write(offset, data, strobe);
  endtask

  task automatic axil_read(input logic [11:0] offset, output logic [31:0] data);
    araddr <= offset;
    arprot <= 3'b000;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    last_read_cycle = cycle;
    arvalid <= 1'b0;
    repeat (random.range(0, 2)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    rready <= 1'b0;
    data = rdata;
    if (rresp != 2'b00)
      tb_error($sformatf("register read %03h: response %0d, expected OKAY", offset, rresp));
  endtask

  task automatic check_read(input logic [11:0] offset, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    axil_read(offset, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf("%s: register %03h read %08h, expected %08h under mask %08h", what,
                         offset, data, expected, mask));
  endtask

  function automatic void note_write(logic [11:0] offset, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] bytes;
    for (int i = 0; i < 4; i++) bytes[i*8+:8] = strobe[i] ? 8'hFF : 8'h00;
    case (offset)
      CM_REG_CTRL: ctrl_shadow = (ctrl_shadow & ~bytes) | (data & bytes);
      CM_REG_IRQ_ENABLE: irq_enable_shadow = (irq_enable_shadow & ~bytes) | (data & bytes);
      CM_REG_CQ_BASE_LO: cq_base_lo = (cq_base_lo & ~bytes) | (data & bytes);
      CM_REG_CQ_BASE_HI: cq_base_hi = (cq_base_hi & ~bytes) | (data & bytes);
      CM_REG_CQ_SIZE: cq_size_shadow = (cq_size_shadow & ~bytes) | (data & bytes);
      default: ;
    endcase
  endfunction

  // COMPLETIONS
  function automatic longint unsigned cq_entry_address(int unsigned index);
    longint unsigned base = {cq_base_hi[7:0], cq_base_lo[31:5], 5'b00000};
    int unsigned size = cq_size_shadow[8:0];
    if (size == 0) size = 1;
    return base + longint'((index % size) * CQE_BYTES);
  endfunction

  task automatic take_entries(input logic [31:0] tail);
    while (cq_seen[15:0] != tail[15:0]) begin
      longint unsigned address = cq_entry_address(cq_seen);
      longint unsigned response = scoreboard.response_cycle_of(address);
      if (!scoreboard.range_written(address, CQE_BYTES))
        tb_error($sformatf("completion entry %0d at %010h not in memory when CQ_TAIL read %0d",
                           cq_seen, address, tail[15:0]));
      if (!completion_seen || response > completion_cycle) completion_cycle = response;
      completion_seen = 1;
      completion_detect_cycle = cycle;
      cq_seen++;
    end
  endtask

  // IRQ_STATUS is left set, so the program can check the W1C behaviour itself. Once the
  // level is high, CQ_TAIL is polled.
  task automatic wait_cq(input int unsigned count);
    logic [31:0] tail;
    logic [31:0] status;
    bit status_checked = 0;
    if (irq_enable_shadow[0] !== 1'b1) begin
      tb_error("H WAIT_CQ with IRQ_ENABLE.CQ clear would never see the interrupt");
      return;
    end
    forever begin
      axil_read(CM_REG_CQ_TAIL, tail);
      if (tail[15:0] != cq_seen[15:0]) begin
        take_entries(tail);
        axil_write(CM_REG_CQ_HEAD, tail & 32'hFFFF, 4'hF);
      end
      if (tail[15:0] >= count[15:0]) break;
      if (irq === 1'b1) begin
        repeat (CQ_POLL_CYCLES) @(posedge clk);
      end else begin
        while (irq !== 1'b1) @(posedge clk);
      end
      if (!status_checked) begin
        axil_read(CM_REG_IRQ_STATUS, status);
        if (status[0] !== 1'b1) tb_error($sformatf("irq high with IRQ_STATUS %08h", status));
        status_checked = 1;
      end
    end
  endtask

  // Entries stay in the queue, so a full queue holds the block's completions back.
  task automatic wait_tail(input int unsigned count);
    logic [31:0] tail;
    forever begin
      axil_read(CM_REG_CQ_TAIL, tail);
      if (tail[15:0] >= count[15:0]) break;
      repeat (CQ_POLL_CYCLES) @(posedge clk);
    end
  endtask

  // RESETS
  task automatic first_access();
    fork
      check_read(CM_REG_ID, CM_ID_VALUE, 32'hFFFF_FFFF, "first access after reset");
      axil_write(CM_REG_CQ_HEAD, 32'h0, 4'hF);
    join
  endtask

  function automatic void report_traffic(string reset);
    $display("MEASURE %s_reads_in_flight %0d", reset,
             reads_in_flight["a"] + reads_in_flight["b"] + reads_in_flight["c"]);
    $display("MEASURE %s_write_beats_sent %0d", reset, write_beats_sent);
  endfunction

  task automatic hard_reset();
    @(posedge clk);
    report_traffic("hard_reset");
    rst_n <= 1'b0;

    // A beat taken in the cycle of the falling edge still belongs to the old run, so the
    // counts are cleared one cycle later, when the memory model is held in reset.
    @(posedge clk);
    scoreboard.forget_writes();
    reset_shadows();
    repeat (RESET_CYCLES - 1) @(posedge clk);
    if (test_case.reseed_at_reset) random = new(test_case.seed * 8 + 7);
    rst_n <= 1'b1;
    first_access();
  endtask

  task automatic soft_reset();
    logic [31:0] status;
    logic [31:0] ctrl;
    report_traffic("soft_reset");
    axil_write(CM_REG_CTRL, (ctrl_shadow & 32'h1) | 32'h2, 4'hF);
    ctrl_shadow = ctrl_shadow & 32'h1;
    do begin
      axil_read(CM_REG_STATUS, status);
      axil_read(CM_REG_CTRL, ctrl);
    end while (status[0] !== 1'b1 || ctrl[1] !== 1'b0);

    check_read(CM_REG_RING_HEAD, 0, 32'hFFFF, "after soft reset");
    check_read(CM_REG_RING_TAIL, 0, 32'hFFFF, "after soft reset");
    check_read(CM_REG_CQ_HEAD, 0, 32'hFFFF, "after soft reset");
    check_read(CM_REG_CQ_TAIL, 0, 32'hFFFF, "after soft reset");
    check_read(CM_REG_IRQ_STATUS, 0, 32'h1, "after soft reset");
    check_read(CM_REG_SLOTS_DONE, 0, 32'hFFFF_FFFF, "after soft reset");
    check_read(CM_REG_CTRL, ctrl_shadow, 32'h3, "after soft reset");
    scoreboard.forget_writes();
    cq_seen = 0;
    doorbell_seen = 0;
    completion_seen = 0;
  endtask

  // A STATUS read and a register write presented together, which the block must take in
  // the same cycle
  task automatic status_and_write(input logic [11:0] offset, input logic [31:0] data,
                                  output logic [31:0] status, output longint unsigned when);
    longint unsigned read_cycle;
    fork
      begin
        axil_read(CM_REG_STATUS, status);
        read_cycle = last_read_cycle;
      end
      begin
        axil_write(offset, data, 4'hF);
        when = last_write_cycle;
      end
    join
    if (read_cycle != when)
      tb_error($sformatf("STATUS read taken at cycle %0d, write of %03h at %0d", read_cycle, offset,
                         when));
  endtask

  // The end of the soft reset is polled with a STATUS read and a RING_HEAD write that the
  // block takes in the same cycle. The write of the first pair that reads READY set comes
  // after the reset is done and must count, so the doorbell follows the reset's end by at
  // most one poll.
  task automatic soft_reset_ring(input int unsigned head);
    logic [31:0] status;
    longint unsigned write_cycle;
    int unsigned polls = 0;
    logic [15:0] probe = 16'(cq_seen + 7);
    report_traffic("soft_reset");
    axil_write(CM_REG_CTRL, (ctrl_shadow & 32'h1) | 32'h2, 4'hF);
    ctrl_shadow = ctrl_shadow & 32'h1;

    // A CQ_HEAD write taken while STATUS reads READY low is ignored, and CQ_HEAD keeps its
    // value until the reset clears it.
    status_and_write(CM_REG_CQ_HEAD, {16'h0, probe}, status, write_cycle);
    if (status[0] === 1'b0) begin
      logic [31:0] value;
      axil_read(CM_REG_CQ_HEAD, value);
      if (value[15:0] != cq_seen[15:0] && value[15:0] != 16'h0)
        tb_error($sformatf("CQ_HEAD read %0d after a write of %0d during the soft reset, expected %0d or 0",
                           value[15:0], probe, cq_seen[15:0]));
    end else begin
      axil_write(CM_REG_CQ_HEAD, 32'h0, 4'hF);
      $display("MEASURE soft_reset_ring_probe unchecked, reset done before the first poll");
    end

    do begin
      status_and_write(CM_REG_RING_HEAD, head, status, write_cycle);
      polls++;
    end while (status[0] !== 1'b1);
    scoreboard.forget_writes();
    cq_seen = 0;
    completion_seen = 0;
    doorbell_seen = 1;
    doorbell_cycle = write_cycle;
    $display("MEASURE soft_reset_ring_polls %0d, doorbell at cycle %0d", polls, write_cycle);

    check_read(CM_REG_CTRL, ctrl_shadow, 32'h3, "doorbell at the end of a soft reset");
    check_read(CM_REG_RING_HEAD, head, 32'hFFFF, "doorbell at the end of a soft reset");
    check_read(CM_REG_CQ_HEAD, 0, 32'hFFFF, "doorbell at the end of a soft reset");
    check_read(CM_REG_CQ_TAIL, 0, 32'hFFFF, "doorbell at the end of a soft reset");
    check_read(CM_REG_SLOTS_DONE, 0, 32'hFFFF_FFFF, "doorbell at the end of a soft reset");
  endtask

  // A soft reset that a read which never returns must hold for `cycles`, with the block
  // out of reach of doorbells. Only a hard reset ends it.
  task automatic soft_reset_held(input int unsigned cycles);
    logic [31:0] status;
    longint unsigned stop;
    int unsigned polls = 0;
    report_traffic("soft_reset");
    axil_write(CM_REG_CTRL, (ctrl_shadow & 32'h1) | 32'h2, 4'hF);
    stop = cycle + cycles;
    while (cycle < stop) begin
      axil_read(CM_REG_STATUS, status);
      polls++;
      if (status[0] !== 1'b0)
        tb_error($sformatf("STATUS %08h at cycle %0d, a read that never returns must hold the soft reset",
                           status, last_read_cycle));
    end
    check_read(CM_REG_CTRL, 32'h2, 32'h2, "soft reset held by a read that never returns");
    $display("MEASURE soft_reset_held_polls %0d over %0d cycles", polls, cycles);
  endtask

  // Deadline of a descriptor in memory, `lag` cycles before the block counter at which a
  // slot without a deadline issued the first burst of the report of allocation `alloc` of
  // ring index `ring`
  function automatic void set_deadline(longint unsigned address, int unsigned ring,
                                       int unsigned alloc, longint signed lag);
    byte unsigned bytes[$];
    longint unsigned deadline;
    bit [23:0] key = {ring[15:0], alloc[7:0]};
    if (!report_issue_counter.exists(key)) begin
      tb_error($sformatf(
               "H SET_DEADLINE: no report of allocation %0d of ring index %0d seen in a slot without a deadline",
               alloc, ring));
      return;
    end
    deadline = report_issue_counter[key] - longint'(lag);
    for (int i = 0; i < 8; i++) bytes.push_back(byte'(deadline >> (8 * i)));
    memory.write_block(address, bytes);
    $display("MEASURE set_deadline %0d, %0d cycles before the report of allocation %0d of ring index %0d at %0d",
             deadline, lag, alloc, ring, report_issue_counter[key]);
  endfunction

  // DUT counter against the testbench's own, over two reads of CYCLE_LO
  task automatic check_cycle_counter();
    logic [31:0] first, second, high;
    longint unsigned first_cycle, second_cycle;
    longint signed drift;
    axil_read(CM_REG_CYCLE_LO, first);
    first_cycle = last_read_cycle;
    axil_read(CM_REG_CYCLE_HI, high);
    repeat (37) @(posedge clk);
    axil_read(CM_REG_CYCLE_LO, second);
    second_cycle = last_read_cycle;
    if (high !== 32'h0) tb_error($sformatf("CYCLE_HI captured %08h, expected 0", high));
    drift = longint'(second - first) - longint'(second_cycle - first_cycle);
    if (drift > 1 || drift < -1)
      tb_error($sformatf("CYCLE_LO advanced %0d over %0d cycles", second - first,
                         second_cycle - first_cycle));
    $display("MEASURE cycle_counter_offset %0d", longint'(first_cycle) - longint'(first));
  endtask

  // PROGRAM
  task automatic run();
    foreach (test_case.host[i]) begin
      automatic tb_record record = test_case.host[i];
      case (record.kind)
        "H W", "H WS": axil_write(record.address[11:0], record.value[31:0], record.mask[3:0]);
        "H R":
        check_read(record.address[11:0], record.value[31:0], record.mask[31:0],
                   $sformatf("H R on line %0d", record.line));
        "H RW": begin
          fork
            axil_write(record.address[11:0], record.value[31:0], 4'hF);
            check_read(record.address[11:0], record.count[31:0], record.mask[31:0],
                       $sformatf("H RW on line %0d", record.line));
          join
        end
        "H WAIT_CQ": wait_cq(record.count);
        "H WAIT_TAIL": wait_tail(record.count);
        "H DELAY": repeat (record.count) @(posedge clk);
        "H SOFT_RESET": soft_reset();
        "H SOFT_RESET_RING": soft_reset_ring(record.count);
        "H SOFT_RESET_HELD": soft_reset_held(record.count);
        "H SET_DEADLINE":
        set_deadline(record.address, record.mask, record.count, longint'(record.value));
        "H HARD_RESET": hard_reset();
        "H CYCLE": check_cycle_counter();
        "H END": begin
          reached_end = 1'b1;
          break;
        end
        default: tb_error($sformatf("host record %s not handled", record.kind));
      endcase
    end
  endtask

  initial begin
    wait (start === 1'b1);
    random = new(test_case.seed * 8 + 7);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    first_access();
    run();
    done <= 1'b1;
  end

endmodule
