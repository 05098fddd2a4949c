module cm_slot_sva #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ALLOCS = 24,

    // ABORT PROGRESS BOUND
    // Cycles from the abort to the completion entry, counting only cycles in which the
    // write port does not stall the block and the completion queue has room.
    parameter integer ABORT_SETTLE_CYCLES = 64,  // counter compare, table and AXI handshakes
    parameter integer ABORT_RING_BEATS = 2560,  // two sample rings, combined at a beat a cycle
    parameter integer ABORT_PRB_BEATS = 49,  // smallest PRB in a ring: one symbol and exponent
    parameter integer ABORT_PRB_CYCLES = 256,  // two W sets of an in-flight PRB at 128 cycles
    parameter integer ABORT_W_LATENCY = 640,  // H~ to W committed
    parameter integer ABORT_BEAT_CYCLES = 6,  // one zero-fill beat in four, 1.5 cycles a beat

    // ORDER BOUNDS
    // Entries of later-completing admitted slots that may pass a complete slot's entry,
    // older slots whose reports may pass a ready report, and write grants that may pass
    // an offered burst.
    parameter integer COMPLETION_PASS_LIMIT = 2,
    parameter integer REPORT_OLDER_SLOTS = 2,
    parameter integer WRITE_PASS_LIMIT = 7,
    // One report can already be in the builder when the ports show a report ready, and
    // a refused slot's entry reaches the write arbiter some cycles after its descriptor's
    // last beat. Both widen the windows seen at the ports.
    parameter integer REPORT_SLACK = 1,
    parameter integer ENTRY_OFFER_CYCLES = 16,

    // Cycles from the deadline to a report's first burst up to which the report was built
    // before the abort
    parameter integer REPORT_ABORT_CYCLES = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,

    input wire [ 4:0] m_axi_c_arid,
    input wire [39:0] m_axi_c_araddr,
    input wire        m_axi_c_arvalid,
    input wire        m_axi_c_arready,
    input wire [ 4:0] m_axi_c_rid,
    input wire        m_axi_c_rlast,
    input wire        m_axi_c_rvalid,
    input wire        m_axi_c_rready,

    input wire [           3:0] m_axi_w_awid,
    input wire [          39:0] m_axi_w_awaddr,
    input wire [           7:0] m_axi_w_awlen,
    input wire                  m_axi_w_awvalid,
    input wire                  m_axi_w_awready,
    input wire [8*ANTENNAS-1:0] m_axi_w_wdata,
    input wire [  ANTENNAS-1:0] m_axi_w_wstrb,
    input wire                  m_axi_w_wlast,
    input wire                  m_axi_w_wvalid,
    input wire                  m_axi_w_wready,
    input wire [           3:0] m_axi_w_bid,
    input wire                  m_axi_w_bvalid,
    input wire                  m_axi_w_bready
);
  import tb_pkg::*;

  localparam integer BEAT_BYTES = ANTENNAS;
  localparam integer DESC_BYTES = 1024;
  localparam integer DESC_READ_BYTES = 64 + ALLOCS * 32;
  localparam integer REPORT_BYTES = 128;
  localparam integer ENTRY_BYTES = 32;
  localparam longint unsigned ADDR_LIMIT = 64'h100_0000_0000;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [11:0] REG_RING_SIZE = 12'h028;
  localparam logic [11:0] REG_CQ_BASE_LO = 12'h040;
  localparam logic [11:0] REG_CQ_BASE_HI = 12'h044;
  localparam logic [11:0] REG_CQ_SIZE = 12'h048;
  localparam logic [11:0] REG_CQ_HEAD = 12'h04C;
  localparam logic [11:0] REG_RD_TIMEOUT = 12'h070;
  localparam logic [11:0] REG_CYCLE_LO = 12'h078;

  // SLOT AND BURST RECORDS
  typedef class burst_track;

  class slot_track;
    int unsigned ring_index;  // free-running, as in the completion entry
    longint unsigned start_cycle;
    longint unsigned deadline;
    bit refused;
    int unsigned slot_id;
    int unsigned prbs_used;
    longint unsigned fill_beats;  // zero-fill, report and entry beats at most
    longint unsigned reports[$];
    longint unsigned report_llr_base[$];  // LLR range of each report's allocation
    longint unsigned report_llr_length[$];
    bit report_seen[$];
    int unsigned report_alloc[$];  // allocation index of each report
    int unsigned report_reason[$];  // malformed reason code, zero for every other class
    longint unsigned report_issue[$];  // AW cycle of each report's first burst
    bit [7:0] report_flags[$];  // flags [7:0] as the report's first burst wrote them
    bit report_flags_seen[$];
    longint unsigned close_cycle;  // completion entry's last beat
    bit [63:0] expect_lines[longint unsigned];  // bytes the slot must write, per 64-byte line
    bit [63:0] seen_lines[longint unsigned];
    int unsigned expect_extra[longint unsigned];  // further allocations covering a byte
    int unsigned seen_extra[longint unsigned];
    longint unsigned expected_bytes;
    longint unsigned written_bytes;
    int unsigned open_bursts;  // bursts with bytes of the slot still waiting for B
    longint unsigned last_response_cycle;
    bit aborted;
    longint unsigned abort_cycle;
    longint unsigned progress;
    longint unsigned bound;
    bit overdue;
    longint unsigned descriptor_end;  // last R beat of the descriptor read, zero until seen
    int unsigned alloc_open[$];  // per report: bursts with LLR bytes of its allocation waiting for B
    longint unsigned alloc_last_response[$];
    int unsigned llr_open;  // LLR and zero-fill bursts of the slot waiting for B
    longint unsigned quiet_cycles[$];  // B responses that left none waiting
    longint unsigned llr_address_cycles[$];  // AW of LLR and zero-fill bursts
    burst_track llr_bursts[$];  // bursts that carried LLR or zero-fill bytes of the slot
  endclass

  class burst_track;
    int unsigned id;
    longint unsigned address;
    int unsigned length;
    int unsigned beat;
    longint unsigned address_cycle;
    longint unsigned valid_cycle;  // first cycle of awvalid for this address
    longint unsigned response_cycle;  // B handshake, zero until then
    bit entry;  // completion-queue entry
    bit entry_placed;
    longint unsigned entry_address;
    byte unsigned entry_bytes[ENTRY_BYTES];
    slot_track slots[$];
    longint unsigned entry_response_before;  // B of the previous entry when this one took AW
    slot_track alloc_slots[$];  // allocations whose LLR bytes the burst carries
    int unsigned alloc_reports[$];
  endclass

  slot_track open_slots[$];  // in ring order
  slot_track closed_slots[$];
  slot_track abandoned_slots[$];
  burst_track address_queue[$];  // address taken, data not complete
  burst_track response_queue[$];  // data complete, B not yet taken

  // register shadows
  logic [39:0] ring_base;
  logic [ 8:0] ring_size;
  logic [39:0] cq_base;
  logic [ 8:0] cq_size;
  logic [15:0] cq_head;
  logic [15:0] rd_timeout;
  int unsigned next_ring_index;
  int unsigned entries_issued;  // completion entries whose address was taken since the reset
  bit quiesce;  // soft reset written, slot state dropped

  // block cycle counter, as seen through CYCLE_LO reads
  longint unsigned reset_release_cycle;
  bit counter_known;
  longint signed counter_offset;
  bit reset_seen_high;

  // register port transfers
  logic [11:0] lite_write_address[$];
  logic [35:0] lite_write_data[$];
  logic [11:0] lite_read_address[$];
  longint unsigned lite_read_cycle[$];

  // event flags, sampled by the assertions one cycle later
  bit abort_overdue;
  bit llr_repeat;
  bit llr_late;
  bit llr_incomplete;
  bit entry_early;
  bit entry_unknown;
  bit report_early;
  bit report_unquiet;
  bit write_stray;
  bit malformed_report_wrong;
  bit report_deadline_wrong;

  // order bound logs
  longint unsigned grant_cycle[$];  // AW handshakes, entries marked
  bit grant_entry[$];
  longint unsigned report_cycle[$];  // AW of each report's first burst, with its slot
  int unsigned report_ring[$];
  int unsigned report_index[$];
  longint unsigned cq_full_cycle;  // last cycle with the completion queue full
  longint unsigned entry_response_cycle;
  bit cq_full_seen;
  int unsigned descriptor_ids[int unsigned];  // C read ID to the ring index it reads

  bit completion_overtaken;
  bit report_overtaken;
  bit report_unanswered;
  bit entry_overtaken;
  int unsigned completion_pass_peak;
  int unsigned completion_wait_peak;  // other complete admitted slots waiting at an entry
  int unsigned report_pass_peak;
  int unsigned report_out_of_order;
  int unsigned entry_grant_peak;
  longint unsigned completion_checks;
  longint unsigned report_order_checks;
  longint unsigned entry_checks;

  longint unsigned slots_checked;
  longint unsigned bytes_checked;
  longint unsigned aborts_checked;
  longint unsigned reports_checked;
  longint unsigned reports_before_responses;  // reports begun while an LLR write of theirs waits for B
  longint unsigned reports_not_quiet;  // reports begun while other LLR writes of their slot wait for B
  longint unsigned aborted_reports;  // reports of aborted slots, whose order is not checked
  longint unsigned reports_quiet_checked;  // reports checked against every LLR write of their slot
  longint unsigned stray_bytes;
  longint unsigned malformed_reports_checked;
  longint unsigned deadline_reports_built_before;  // issued at most REPORT_ABORT_CYCLES after
  longint unsigned deadline_reports_built_after;
  longint unsigned deadline_reports_either;  // on the cycle that a shared abort cycle leaves open
  longint unsigned deadline_reports_unchecked;  // counter not read or slot not yet compared
  longint signed deadline_lag_low;
  longint signed deadline_lag_high;
  bit deadline_lag_seen[longint];  // lags of the reports checked against the rule

  // write address presentation
  bit aw_waiting;
  longint unsigned aw_valid_cycle;

  // TABLE DECODE
  function automatic longint unsigned read_word(longint unsigned address, int unsigned bytes);
    longint unsigned value = 0;
    for (int unsigned i = 0; i < bytes; i++)
    value |= longint'(memory.read_byte(address + i)) << (8 * i);
    return value;
  endfunction

  function automatic void add_range(slot_track slot, longint unsigned address,
                                    longint unsigned length);
    longint unsigned stop = address + length;
    for (longint unsigned key = address >> 6; key <= (stop - 1) >> 6; key++) begin
      bit [63:0] mask = '0;
      bit [63:0] held = '0;
      for (int unsigned i = 0; i < 64; i++) begin
        longint unsigned byte_address = (key << 6) + i;
        mask[i] = byte_address >= address && byte_address < stop;
      end
      if (slot.expect_lines.exists(key)) held = slot.expect_lines[key];
      for (int unsigned i = 0; i < 64; i++) begin
        if (mask[i] && held[i]) begin
          longint unsigned byte_address = (key << 6) + i;
          if (slot.expect_extra.exists(byte_address)) slot.expect_extra[byte_address]++;
          else slot.expect_extra[byte_address] = 1;
        end
      end
      slot.expect_lines[key] = held | mask;
    end
    slot.expected_bytes += length;
  endfunction

  function automatic int unsigned count_bits(longint unsigned value);
    int unsigned count = 0;
    for (int i = 0; i < 64; i++) count += int'(value[i]);
    return count;
  endfunction

  // Allocation classes as the interface defines them: a malformed allocation writes its
  // report only, every other one its LLR range and its report.
  function automatic slot_track open_slot(longint unsigned address);
    slot_track slot = new;
    longint unsigned word0 = read_word(address, 4);
    int unsigned count = int'((word0 >> 16) & 8'hFF);
    bit [1:0] response;
    bit hang;
    bit [PRBS-1:0] used = '0;
    longint unsigned beats = 0;
    slot.ring_index = next_ring_index;
    slot.slot_id = int'(word0 & 'hFFFF);
    slot.start_cycle = cycle;
    slot.deadline = read_word(address + 8, 8);
    test_case.read_fault("c", address, address + DESC_READ_BYTES, response, hang);
    slot.refused = response != 2'b00 || hang || count > ALLOCS;
    if (!slot.refused) begin
      for (int unsigned i = 0; i < count; i++) begin
        longint unsigned record = address + 64 + 32 * i;
        longint unsigned a0 = read_word(record, 4);
        longint unsigned a1 = read_word(record + 4, 4);
        longint unsigned a2 = read_word(record + 8, 4);
        longint unsigned llr_base = read_word(record + 16, 8) & (ADDR_LIMIT - 1);
        longint unsigned report = read_word(record + 24, 8) & (ADDR_LIMIT - 1);
        int unsigned p0 = int'(a0 & 'h1FF);
        int unsigned nprb = int'((a0 >> 16) & 'h1FF);
        int unsigned nu = int'((a1 >> 16) & 7);
        int unsigned modulation = int'((a1 >> 20) & 7);
        int unsigned bitmap = int'(a2 & 'h3FFF);
        int unsigned qm = modulation == 0 ? 1 : 2 * modulation;
        int unsigned symbols = count_bits(longint'(bitmap));
        longint unsigned length = 12 * longint'(nprb) * nu * qm * symbols;
        bit malformed;
        int unsigned reason = 0;
        bit bad_layer = nu == 0 || nu > 4;
        for (int unsigned k = 0; k < nu && k < 4; k++)
        if (((a1 >> (4 * k)) & 'hF) >= LAYERS) bad_layer = 1;

        // lowest reason code that applies
        if (nprb == 0 || p0 + nprb > PRBS) reason = 1;
        else if (bad_layer) reason = 2;
        else if (modulation > 4) reason = 3;
        else if (symbols == 0 || symbols == 14) reason = 4;
        else if (llr_base % 64 != 0 || report % 64 != 0 || llr_base + length > ADDR_LIMIT)
          reason = 5;
        malformed = reason != 0;

        if (report % 64 == 0) begin
          slot.reports.push_back(report);
          slot.report_llr_base.push_back(llr_base);
          slot.report_llr_length.push_back(malformed ? 0 : length);
          slot.report_seen.push_back(1'b0);
          slot.report_alloc.push_back(i);
          slot.report_reason.push_back(reason);
          slot.report_issue.push_back(0);
          slot.report_flags.push_back(8'h00);
          slot.report_flags_seen.push_back(1'b0);
          slot.alloc_open.push_back(0);
          slot.alloc_last_response.push_back(0);
          add_range(slot, report, REPORT_BYTES);
          beats += (REPORT_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
        end
        if (malformed) continue;
        add_range(slot, llr_base, length);
        beats += (length + BEAT_BYTES - 1) / BEAT_BYTES + 1;
        for (int unsigned p = p0; p < p0 + nprb && p < PRBS; p++) used[p] = 1'b1;
      end
    end
    beats += (ENTRY_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
    slot.fill_beats = beats;
    slot.prbs_used = 0;
    for (int unsigned p = 0; p < PRBS; p++) slot.prbs_used += int'(used[p]);
    return slot;
  endfunction

  // Bound on the cycles from the abort to the completion entry. PRBs in flight drain
  // first: their reads return within the memory latency (or time out), the sample rings
  // hold at most ABORT_RING_BEATS beats of them, and each needs at most two W sets. Then
  // the zero-fill, reports and entry get one write beat in four.
  function automatic longint unsigned abort_bound(slot_track slot);
    longint unsigned read_wait = test_case.latency_max;
    longint unsigned in_flight = ABORT_RING_BEATS / ABORT_PRB_BEATS;
    foreach (test_case.faults[i])
    if (test_case.faults[i].kind == "F HANG") read_wait += rd_timeout;
    if (slot.prbs_used < in_flight) in_flight = slot.prbs_used;
    return ABORT_SETTLE_CYCLES + read_wait + ABORT_RING_BEATS + ABORT_W_LATENCY
        + in_flight * ABORT_PRB_CYCLES + test_case.b_latency_max
        + ABORT_BEAT_CYCLES * slot.fill_beats;
  endfunction

  function automatic longint unsigned block_counter();
    if (counter_known) return longint'(cycle) - counter_offset;
    return cycle - reset_release_cycle;
  endfunction

  // REGISTER PORT
  function automatic void register_write(logic [11:0] offset, logic [31:0] data,
                                         logic [3:0] strobe);
    logic [31:0] bytes;
    for (int i = 0; i < 4; i++) bytes[i*8+:8] = strobe[i] ? 8'hFF : 8'h00;
    case (offset)
      REG_CTRL: if (strobe[0] && data[1]) soft_reset();
      REG_RING_BASE_LO:
      ring_base[31:0] = ((ring_base[31:0] & ~bytes) | (data & bytes)) & 32'hFFFF_FC00;
      REG_RING_BASE_HI: if (strobe[0]) ring_base[39:32] = data[7:0];
      REG_RING_SIZE: ring_size = 9'(({23'b0, ring_size} & ~bytes) | (data & bytes));
      REG_CQ_BASE_LO:
      cq_base[31:0] = ((cq_base[31:0] & ~bytes) | (data & bytes)) & 32'hFFFF_FFE0;
      REG_CQ_BASE_HI: if (strobe[0]) cq_base[39:32] = data[7:0];
      REG_CQ_SIZE: cq_size = 9'(({23'b0, cq_size} & ~bytes) | (data & bytes));
      REG_CQ_HEAD: if (!quiesce) cq_head = 16'(({16'b0, cq_head} & ~bytes) | (data & bytes));
      REG_RD_TIMEOUT: rd_timeout = 16'(({16'b0, rd_timeout} & ~bytes) | (data & bytes));
      default: ;
    endcase
  endfunction

  function automatic void soft_reset();
    foreach (open_slots[i]) abandoned_slots.push_back(open_slots[i]);
    open_slots.delete();
    descriptor_ids.delete();
    next_ring_index = 0;
    entries_issued = 0;
    cq_head = 0;
    quiesce = 1;
  endfunction

  function automatic void hard_reset();
    open_slots.delete();
    closed_slots.delete();
    abandoned_slots.delete();
    address_queue.delete();
    response_queue.delete();
    lite_write_address.delete();
    lite_write_data.delete();
    lite_read_address.delete();
    lite_read_cycle.delete();
    grant_cycle.delete();
    grant_entry.delete();
    report_cycle.delete();
    report_ring.delete();
    report_index.delete();
    descriptor_ids.delete();
    cq_full_seen = 0;
    entry_response_cycle = 0;
    aw_waiting = 0;
    ring_base = '0;
    ring_size = 9'd1;
    cq_base = '0;
    cq_size = 9'd1;
    cq_head = '0;
    rd_timeout = 16'h1000;
    next_ring_index = 0;
    entries_issued = 0;
    quiesce = 0;
    counter_known = 0;
    reset_seen_high = 0;
  endfunction

  // WRITE PORT
  function automatic bit in_queue(longint unsigned address);
    longint unsigned size = cq_size == 0 ? 1 : longint'(cq_size);
    longint unsigned base = longint'(cq_base);
    return address >= base && address < base + size * ENTRY_BYTES;
  endfunction

  function automatic bit burst_in_queue(longint unsigned address, int unsigned length);
    longint unsigned size = cq_size == 0 ? 1 : longint'(cq_size);
    longint unsigned base = longint'(cq_base);
    longint unsigned first = address - (address % BEAT_BYTES);
    return first < base + size * ENTRY_BYTES && first + longint'(length) * BEAT_BYTES > base;
  endfunction

  function automatic void note_burst(burst_track burst, slot_track slot);
    foreach (burst.slots[i]) if (burst.slots[i] == slot) return;
    burst.slots.push_back(slot);
    slot.open_bursts++;
  endfunction

  // The allocations whose LLR range a burst overlaps wait for its B response. They are
  // taken from the burst's address when it is issued, so that a burst whose data has not
  // been sent yet still counts, and again from the bytes it carries.
  function automatic bit note_alloc(burst_track burst, slot_track slot, longint unsigned low,
                                    longint unsigned high);
    bit found = 0;
    foreach (slot.reports[r]) begin
      bit known = 0;
      if (slot.report_llr_length[r] == 0) continue;
      if (low >= slot.report_llr_base[r] + slot.report_llr_length[r]) continue;
      if (high <= slot.report_llr_base[r]) continue;
      found = 1;
      foreach (burst.alloc_slots[i])
      if (burst.alloc_slots[i] == slot && burst.alloc_reports[i] == r) known = 1;
      if (known) continue;
      burst.alloc_slots.push_back(slot);
      burst.alloc_reports.push_back(r);
      slot.alloc_open[r]++;
      slot.llr_open++;
    end
    return found;
  endfunction

  function automatic longint unsigned first_address(bit [63:0] bytes, longint unsigned key);
    for (int i = 0; i < 64; i++) if (bytes[i]) return (key << 6) + i;
    return key << 6;
  endfunction

  // Write bursts into [low, high) whose B response has not arrived
  function automatic bit responses_pending(longint unsigned low, longint unsigned high);
    foreach (address_queue[i]) begin
      longint unsigned first = address_queue[i].address - (address_queue[i].address % BEAT_BYTES);
      if (first < high && first + longint'(address_queue[i].length) * BEAT_BYTES > low) return 1;
    end
    foreach (response_queue[i]) begin
      longint unsigned first = response_queue[i].address - (response_queue[i].address % BEAT_BYTES);
      if (first < high && first + longint'(response_queue[i].length) * BEAT_BYTES > low) return 1;
    end
    return 0;
  endfunction

  // A report's first burst follows the B responses of every LLR write of its allocation.
  // It counts as ready from the first later cycle in which no LLR or zero-fill write of
  // its slot waits for B, as the writer builds a report only then. A quiet cycle before a
  // later LLR or zero-fill address of the slot is not taken, because a chunk that the ports
  // do not show may have been waiting in the writer then. Only reports of at most
  // two older slots and of its own slot with a lower index may pass it afterwards. Reports
  // of younger slots or higher indices are allowed REPORT_SLACK times, for one already in
  // the builder and for chunks that the ports do not show. In an aborted slot a report
  // waits also for zero-fill of the rest of its slot that the ports cannot see coming, so
  // only the total is checked there.
  function automatic void check_report_wait(slot_track slot, int unsigned r, burst_track burst);
    longint unsigned ready = 0;
    longint unsigned last_address = 0;
    bit quiet = 0;
    int unsigned passed = 0;
    int unsigned misplaced = 0;
    int unsigned older[$];
    if (slot.alloc_open[r] != 0 || slot.alloc_last_response[r] >= burst.address_cycle) begin
      report_unanswered = 1;
      tb_error($sformatf(
               "slot of ring index %0d: report %010h issued at cycle %0d before the B response of its LLR writes (%0d waiting, last at %0d)",
               slot.ring_index, slot.reports[r], burst.address_cycle, slot.alloc_open[r],
               slot.alloc_last_response[r]));
      return;
    end
    foreach (slot.llr_address_cycles[i])
    if (slot.llr_address_cycles[i] < burst.address_cycle) last_address = slot.llr_address_cycles[i];
    foreach (slot.quiet_cycles[q]) begin
      if (slot.quiet_cycles[q] < slot.alloc_last_response[r]) continue;
      if (slot.quiet_cycles[q] < last_address) continue;
      ready = slot.quiet_cycles[q];
      quiet = 1;
      break;
    end
    if (!quiet || ready >= burst.address_cycle) begin
      reports_not_quiet++;
      return;
    end
    if (slot.aborted) aborted_reports++;
    foreach (report_cycle[i]) begin
      if (report_cycle[i] <= ready) continue;
      passed++;
      if (report_ring[i] < slot.ring_index) begin
        bit known = 0;
        foreach (older[k]) if (older[k] == report_ring[i]) known = 1;
        if (!known) older.push_back(report_ring[i]);
      end else if (report_ring[i] > slot.ring_index || report_index[i] > r) begin
        misplaced++;
      end
    end
    report_order_checks++;
    if (passed > report_pass_peak) report_pass_peak = passed;
    if (misplaced > report_out_of_order) report_out_of_order = misplaced;
    if (slot.aborted) begin
      misplaced = 0;
      older.delete();
    end
    if (misplaced > REPORT_SLACK || older.size() > REPORT_OLDER_SLOTS
        || passed > 3 * ALLOCS - 1 + REPORT_SLACK) begin
      report_overtaken = 1;
      tb_error($sformatf(
               "slot of ring index %0d: report %010h ready at cycle %0d passed by %0d reports, %0d of younger slots or higher indices, from %0d older slots",
               slot.ring_index, slot.reports[r], ready, passed, misplaced, older.size()));
      foreach (report_cycle[i])
      if (report_cycle[i] > ready)
        tb_error($sformatf("  passed by report %0d of ring index %0d, issued at cycle %0d",
                           report_index[i], report_ring[i], report_cycle[i]));
    end
  endfunction

  // The first burst of a report that has LLR writes is issued only when every LLR and
  // zero-fill burst of its slot issued before it has its B response. Bursts belong to the
  // slot whose LLR bytes they carried, which is known for each of them by the time the
  // report's first beat moves, because write data follows the address order.
  function automatic void check_report_quiet(slot_track slot, int unsigned r, burst_track burst);
    int unsigned waiting = 0;
    burst_track first = null;
    foreach (slot.llr_bursts[i]) begin
      burst_track other = slot.llr_bursts[i];
      if (other.address_cycle >= burst.valid_cycle) continue;
      if (other.response_cycle != 0 && other.response_cycle < burst.valid_cycle) continue;
      if (first == null) first = other;
      waiting++;
    end
    reports_quiet_checked++;
    if (waiting == 0) return;
    report_unquiet = 1;
    tb_error($sformatf(
             "slot of ring index %0d: report %010h of allocation %0d issued at cycle %0d while %0d LLR or zero-fill bursts of its slot wait for B, the first at %010h, address at cycle %0d, B %s",
             slot.ring_index, slot.reports[r], slot.report_alloc[r], burst.valid_cycle, waiting,
             first.address, first.address_cycle,
             first.response_cycle == 0 ? "not yet" : $sformatf("at cycle %0d", first.response_cycle)));
  endfunction

  function automatic void note_llr_burst(slot_track slot, burst_track burst);
    foreach (slot.llr_bursts[i]) if (slot.llr_bursts[i] == burst) return;
    slot.llr_bursts.push_back(burst);
  endfunction

  // A malformed allocation's report carries its reason, the malformed flag alone and no
  // LLR, whatever happened to the rest of its slot.
  function automatic void check_malformed_report(slot_track slot, int unsigned r);
    longint unsigned address = slot.reports[r];
    longint unsigned want[4];
    longint unsigned seen[4];
    want[0] = slot.slot_id | (slot.report_alloc[r] << 16) | (slot.report_reason[r] << 24);
    want[1] = 'h4;
    want[2] = 0;
    want[3] = 0;
    for (int i = 0; i < 4; i++) seen[i] = read_word(address + 4 * i, 4);
    malformed_reports_checked++;
    if (seen[0] == want[0] && seen[1] == want[1] && seen[2] == want[2] && seen[3] == want[3])
      return;
    malformed_report_wrong = 1;
    tb_error($sformatf(
             "slot of ring index %0d: malformed allocation %0d, report %010h holds %08h %08h %08h %08h, expected %08h %08h %08h %08h%s",
             slot.ring_index, slot.report_alloc[r], address, seen[0], seen[1], seen[2], seen[3],
             want[0], want[1], want[2], want[3], slot.aborted ? " (slot aborted)" : ""));
  endfunction

  // A report is written after the last LLR write of its allocation has been issued, so
  // every LLR byte of the allocation is taken before the report's first byte.
  function automatic void check_report_order(slot_track slot, longint unsigned key,
                                            burst_track burst);
    foreach (slot.reports[r]) begin
      longint unsigned base = slot.report_llr_base[r];
      longint unsigned stop = base + slot.report_llr_length[r];
      if (slot.report_seen[r] || key != slot.reports[r] >> 6) continue;
      slot.report_seen[r] = 1'b1;
      slot.report_issue[r] = burst.valid_cycle;
      if (slot.deadline == 0 && counter_known)
        report_issue_counter[{slot.ring_index[15:0], slot.report_alloc[r][7:0]}] =
            longint'(burst.valid_cycle) - counter_offset;
      if (slot.report_llr_length[r] != 0) begin
        check_report_quiet(slot, r, burst);
        check_report_wait(slot, r, burst);
      end
      report_cycle.push_back(burst.address_cycle);
      report_ring.push_back(slot.ring_index);
      report_index.push_back(r);
      if (report_cycle.size() > 4096) begin
        void'(report_cycle.pop_front());
        void'(report_ring.pop_front());
        void'(report_index.pop_front());
      end
      if (slot.report_llr_length[r] == 0) continue;
      reports_checked++;
      if (responses_pending(base, stop)) reports_before_responses++;
      for (longint unsigned line = base >> 6; line <= (stop - 1) >> 6; line++) begin
        bit [63:0] want = slot.expect_lines[line];
        bit [63:0] seen = slot.seen_lines.exists(line) ? slot.seen_lines[line] : '0;
        bit [63:0] range = '0;
        for (int i = 0; i < 64; i++)
        range[i] = (line << 6) + i >= base && (line << 6) + i < stop;
        if ((want & range & ~seen) != 0) begin
          report_early = 1;
          tb_error($sformatf(
                   "slot of ring index %0d: report %010h written before LLR byte %010h of its allocation",
                   slot.ring_index, slot.reports[r], first_address(want & range & ~seen, line)));
          break;
        end
      end
    end
  endfunction

  // Bytes go to the oldest open slot that covers them and has not written them yet, so two
  // slots in flight may share an output range.
  function automatic void take_bytes(burst_track burst, longint unsigned key,
                                     bit [63:0] incoming);
    bit [63:0] remaining = incoming;
    foreach (open_slots[s]) begin
      slot_track slot = open_slots[s];
      bit [63:0] covered, seen, fresh, again;
      if (remaining == 0) break;
      if (!slot.expect_lines.exists(key)) continue;
      covered = slot.expect_lines[key] & remaining;
      if (covered == 0) continue;
      seen = slot.seen_lines.exists(key) ? slot.seen_lines[key] : '0;
      fresh = covered & ~seen;
      again = covered & seen;
      if (fresh != 0) slot.seen_lines[key] = seen | fresh;
      if (again != 0 && slot.expect_extra.size() != 0) begin
        for (int i = 0; i < 64; i++) begin
          longint unsigned byte_address = (key << 6) + i;
          int unsigned done;
          if (!again[i] || !slot.expect_extra.exists(byte_address)) continue;
          done = slot.seen_extra.exists(byte_address) ? slot.seen_extra[byte_address] : 0;
          if (done < slot.expect_extra[byte_address]) begin
            slot.seen_extra[byte_address] = done + 1;
            again[i] = 1'b0;
            fresh[i] = 1'b1;
          end
        end
      end
      slot.written_bytes += count_bits(fresh);
      bytes_checked += count_bits(fresh);
      if (fresh != 0) begin
        if (note_alloc(burst, slot, key << 6, (key << 6) + 64)) note_llr_burst(slot, burst);
        check_report_order(slot, key, burst);
      end
      remaining &= ~fresh;
      if (fresh != 0) note_burst(burst, slot);
    end
    if (remaining == 0) return;

    foreach (open_slots[s]) begin
      bit [63:0] twice;
      if (!open_slots[s].expect_lines.exists(key)) continue;
      twice = open_slots[s].expect_lines[key] & remaining;
      if (twice == 0) continue;
      llr_repeat = 1;
      tb_error($sformatf(
               "slot of ring index %0d: byte %010h written again before its completion entry",
               open_slots[s].ring_index, first_address(twice, key)));
      remaining &= ~twice;
    end
    foreach (closed_slots[s]) begin
      bit [63:0] late;
      if (remaining == 0) break;
      if (!closed_slots[s].expect_lines.exists(key)) continue;
      late = closed_slots[s].expect_lines[key] & remaining;
      if (late == 0) continue;
      llr_late = 1;
      tb_error($sformatf("slot of ring index %0d: byte %010h written after its completion entry",
                         closed_slots[s].ring_index, first_address(late, key)));
      remaining &= ~late;
    end

    // Whatever is left belongs to no slot's table: only completion entries and the
    // remains of slots abandoned by a soft reset may be written there.
    foreach (abandoned_slots[s]) begin
      if (remaining == 0) break;
      if (abandoned_slots[s].expect_lines.exists(key))
        remaining &= ~abandoned_slots[s].expect_lines[key];
    end
    if (burst.entry)
    for (int i = 0; i < 64; i++) if (remaining[i] && in_queue((key << 6) + i)) remaining[i] = 1'b0;
    if (remaining == 0) return;
    write_stray = 1;
    stray_bytes += count_bits(remaining);
    tb_error($sformatf(
             "byte %010h written outside every LLR range, report and completion entry of the slot tables (%0d bytes of this line)",
             first_address(remaining, key), count_bits(remaining)));
  endfunction

  // Flag byte of each report as its own write carries it, before any later write can reach
  // the same address
  function automatic void note_report_flags(longint unsigned address,
                                            logic [8*ANTENNAS-1:0] data,
                                            logic [ANTENNAS-1:0] strobe);
    foreach (open_slots[s]) begin
      foreach (open_slots[s].reports[r]) begin
        longint unsigned flags = open_slots[s].reports[r] + 4;
        if (open_slots[s].report_flags_seen[r] || flags < address || flags >= address + BEAT_BYTES)
          continue;
        if (strobe[flags-address] !== 1'b1) continue;
        open_slots[s].report_flags[r] = data[(flags-address)*8+:8];
        open_slots[s].report_flags_seen[r] = 1'b1;
        return;
      end
    end
  endfunction

  // The abort cycle is the cycle in which the block's counter, as the CYCLE_LO reads show
  // it, equals the deadline. A report issued more than REPORT_ABORT_CYCLES after it is built
  // after the abort and has the aborted flag. One issued earlier was built before and has
  // it clear. The rule holds from the cycles in which the slot is compared, which have
  // begun once an LLR address of the slot was issued. A slot due in the same cycle as
  // another can be aborted one cycle later, so the next cycle is left open then.
  // Malformed allocations are skipped, because their reports never have the flag.
  function automatic void check_report_deadline(slot_track slot);
    longint signed due;
    int unsigned open_cycles = 0;
    if (slot.deadline == 0 || slot.refused) return;
    if (!counter_known || slot.llr_address_cycles.size() == 0) begin
      deadline_reports_unchecked += slot.reports.size();
      return;
    end
    due = longint'(slot.deadline) + counter_offset;
    if (due < longint'(slot.llr_address_cycles[0])) begin
      deadline_reports_unchecked += slot.reports.size();
      return;
    end
    foreach (open_slots[s])
    if (open_slots[s] != slot && !open_slots[s].refused && open_slots[s].deadline != 0
        && longint'(open_slots[s].deadline) + counter_offset <= due)
      open_cycles = 1;
    foreach (closed_slots[s])
    if (!closed_slots[s].refused && closed_slots[s].deadline != 0
        && longint'(closed_slots[s].deadline) + counter_offset <= due
        && longint'(closed_slots[s].close_cycle) >= due)
      open_cycles = 1;
    foreach (slot.reports[r]) begin
      longint signed lag;
      bit aborted;
      if (slot.report_reason[r] != 0 || !slot.report_flags_seen[r]) continue;
      lag = longint'(slot.report_issue[r]) - due;
      aborted = slot.report_flags[r][0];
      if (deadline_reports_built_before + deadline_reports_built_after + deadline_reports_either == 0
          || lag < deadline_lag_low)
        deadline_lag_low = lag;
      if (deadline_reports_built_before + deadline_reports_built_after + deadline_reports_either == 0
          || lag > deadline_lag_high)
        deadline_lag_high = lag;
      $display("MEASURE report_deadline ring %0d allocation %0d: issued %0d cycles after the deadline, aborted flag %0d",
                 slot.ring_index, slot.report_alloc[r], lag, aborted);
      deadline_lag_seen[lag] = 1'b1;
      if (lag > REPORT_ABORT_CYCLES && lag <= REPORT_ABORT_CYCLES + open_cycles) begin
        deadline_reports_either++;
        continue;
      end
      if (lag <= REPORT_ABORT_CYCLES) deadline_reports_built_before++;
      else deadline_reports_built_after++;
      if (aborted == (lag > REPORT_ABORT_CYCLES)) continue;
      report_deadline_wrong = 1;
      tb_error($sformatf(
               "slot of ring index %0d: report %010h of allocation %0d issued at cycle %0d, %0d cycles after the counter reached the deadline %0d, aborted flag %0d",
               slot.ring_index, slot.reports[r], slot.report_alloc[r], slot.report_issue[r], lag,
               slot.deadline, aborted));
    end
  endfunction

  function automatic void take_beat(burst_track burst, logic [8*ANTENNAS-1:0] data,
                                    logic [ANTENNAS-1:0] strobe);
    longint unsigned address = burst.address - (burst.address % BEAT_BYTES)
        + longint'(burst.beat) * BEAT_BYTES;
    longint unsigned key = address >> 6;
    int unsigned offset = int'(address & 63);
    bit [63:0] incoming = '0;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) incoming[offset+i] = strobe[i] === 1'b1;
    note_report_flags(address, data, strobe);
    // The entry is found by its strobes, because a beat-aligned address with strobes on
    // the upper half of the beat is a legal way to write it.
    if (burst.entry) begin
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        longint unsigned byte_address = address + i;
        if (strobe[i] !== 1'b1 || !in_queue(byte_address)) continue;
        if (!burst.entry_placed) begin
          burst.entry_placed = 1;
          burst.entry_address = byte_address & ~longint'(ENTRY_BYTES - 1);
        end
        if (byte_address >= burst.entry_address
            && byte_address < burst.entry_address + ENTRY_BYTES)
          burst.entry_bytes[byte_address-burst.entry_address] = data[i*8+:8];
      end
    end
    if (incoming != 0) take_bytes(burst, key, incoming);
  endfunction

  function automatic longint unsigned complete_cycle(slot_track slot);
    return slot.last_response_cycle > slot.start_cycle ? slot.last_response_cycle : slot.start_cycle;
  endfunction

  // Entries already written whose admitted slots completed after this one passed it.
  function automatic void check_completion_order(slot_track slot);
    int unsigned passed = 0;
    int unsigned waiting = 0;
    foreach (open_slots[s])
    if (open_slots[s] != slot && !open_slots[s].refused && open_slots[s].open_bursts == 0
        && open_slots[s].written_bytes == open_slots[s].expected_bytes)
      waiting++;
    if (waiting > completion_wait_peak) completion_wait_peak = waiting;
    foreach (closed_slots[s]) begin
      if (closed_slots[s].refused) continue;
      if (complete_cycle(closed_slots[s]) > complete_cycle(slot)) passed++;
    end
    completion_checks++;
    if (passed > completion_pass_peak) completion_pass_peak = passed;
    if (passed > COMPLETION_PASS_LIMIT) begin
      completion_overtaken = 1;
      tb_error($sformatf(
               "slot of ring index %0d: complete at cycle %0d, entry passed by %0d entries of slots that completed later",
               slot.ring_index, complete_cycle(slot), passed));
    end
  endfunction

  // A refused slot's entry is queued when its descriptor read ends. Once it is offered,
  // other sources may pass it WRITE_PASS_LIMIT times, and an entry ahead of it in the
  // window adds its own share. A full completion queue holds it back, so no check then.
  function automatic void check_entry_wait(slot_track slot, burst_track burst);
    longint unsigned start = slot.descriptor_end;
    int unsigned others = 0;
    int unsigned entries = 0;
    if (burst.entry_response_before > start) start = burst.entry_response_before;
    start += ENTRY_OFFER_CYCLES;
    if (cq_full_seen && cq_full_cycle >= slot.descriptor_end) return;
    foreach (grant_cycle[i]) begin
      if (grant_cycle[i] <= start || grant_cycle[i] >= burst.address_cycle) continue;
      if (grant_entry[i]) entries++;
      else others++;
    end
    entry_checks++;
    if (others > entry_grant_peak) entry_grant_peak = others;
    if (others > WRITE_PASS_LIMIT * (entries + 1)) begin
      entry_overtaken = 1;
      tb_error($sformatf(
               "slot of ring index %0d: refused slot's entry passed by %0d grants and %0d entries from cycle %0d",
               slot.ring_index, others, entries, start));
    end
  endfunction

  function automatic void close_slot(burst_track burst);
    int unsigned index = {burst.entry_bytes[5], burst.entry_bytes[4]};
    int unsigned status = burst.entry_bytes[2];
    slot_track slot = null;
    int position = -1;
    foreach (open_slots[s]) begin
      if (open_slots[s].ring_index[15:0] == index[15:0]) begin
        slot = open_slots[s];
        position = s;
        break;
      end
    end
    if (slot == null) begin
      foreach (abandoned_slots[s]) if (abandoned_slots[s].ring_index[15:0] == index[15:0]) return;
      entry_unknown = 1;
      tb_error($sformatf("completion entry of ring index %0d with no slot open", index));
      return;
    end

    // every byte once, every B response before the entry's address
    if (slot.written_bytes != slot.expected_bytes) begin
      longint unsigned shown = 0;
      llr_incomplete = 1;
      tb_error($sformatf(
               "slot of ring index %0d: %0d of %0d LLR and report bytes written by its completion entry",
               slot.ring_index, slot.written_bytes, slot.expected_bytes));
      foreach (slot.expect_lines[key]) begin
        bit [63:0] seen = slot.seen_lines.exists(key) ? slot.seen_lines[key] : '0;
        bit [63:0] missing = slot.expect_lines[key] & ~seen;
        if (missing == 0 || shown >= 4) continue;
        shown++;
        tb_error($sformatf("slot of ring index %0d: byte %010h not written",
                           slot.ring_index, first_address(missing, key)));
      end
    end
    if (slot.open_bursts != 0 || slot.last_response_cycle >= burst.address_cycle) begin
      entry_early = 1;
      tb_error($sformatf(
               "slot of ring index %0d: completion entry address at cycle %0d, %0d bursts without B, last B at %0d",
               slot.ring_index, burst.address_cycle, slot.open_bursts, slot.last_response_cycle));
    end
    if (slot.refused != (status == 2 || status == 3)) begin
      llr_incomplete = 1;
      tb_error($sformatf("slot of ring index %0d: completion status %0d, table says refused %0d",
                         slot.ring_index, status, slot.refused));
    end
    foreach (slot.reports[r]) if (slot.report_reason[r] != 0) check_malformed_report(slot, r);
    slot.close_cycle = cycle;
    check_report_deadline(slot);
    if (slot.aborted) begin
      aborts_checked++;
      foreach (slot.reports[r])
      $display("REPORT aborted slot, ring index %0d, report %010h issued at cycle %0d: word 0 %08h, flags %08h, %0d of %0d LLRs forced to zero",
               slot.ring_index, slot.reports[r], slot.report_issue[r], read_word(slot.reports[r], 4),
               read_word(slot.reports[r] + 4, 4), read_word(slot.reports[r] + 12, 4),
               read_word(slot.reports[r] + 8, 4));
      $display(
          "MEASURE abort_progress ring %0d: abort at cycle %0d, entry after %0d unstalled cycles (%0d in all), bound %0d",
          slot.ring_index, slot.abort_cycle, slot.progress, cycle - slot.abort_cycle, slot.bound);
    end
    if (!slot.refused) check_completion_order(slot);
    else if (slot.descriptor_end != 0) check_entry_wait(slot, burst);
    slots_checked++;
    open_slots.delete(position);
    closed_slots.push_back(slot);
  endfunction

  function automatic void take_response(logic [3:0] id);
    foreach (response_queue[i]) begin
      if (response_queue[i].id == id) begin
        burst_track burst = response_queue[i];
        burst.response_cycle = cycle;
        foreach (burst.slots[s]) begin
          burst.slots[s].open_bursts--;
          burst.slots[s].last_response_cycle = cycle;
        end
        foreach (burst.alloc_slots[a]) begin
          automatic slot_track slot = burst.alloc_slots[a];
          slot.alloc_open[burst.alloc_reports[a]]--;
          slot.alloc_last_response[burst.alloc_reports[a]] = cycle;
          slot.llr_open--;
          if (slot.llr_open == 0) slot.quiet_cycles.push_back(cycle);
        end
        if (burst.entry) entry_response_cycle = cycle;
        response_queue.delete(i);
        return;
      end
    end
  endfunction

  // MONITOR
  always @(posedge clk or negedge rst_n) begin
    abort_overdue = 0;
    llr_repeat = 0;
    llr_late = 0;
    llr_incomplete = 0;
    entry_early = 0;
    entry_unknown = 0;
    report_early = 0;
    report_unquiet = 0;
    write_stray = 0;
    malformed_report_wrong = 0;
    report_deadline_wrong = 0;
    completion_overtaken = 0;
    report_overtaken = 0;
    report_unanswered = 0;
    entry_overtaken = 0;
    if (rst_n !== 1'b1) begin
      hard_reset();
    end else begin
      automatic bit stalled;
      if (!reset_seen_high) begin
        reset_seen_high = 1;
        reset_release_cycle = cycle;
      end

      // register port
      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1)
        lite_write_address.push_back(s_axil_awaddr);
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1)
        lite_write_data.push_back({s_axil_wstrb, s_axil_wdata});
      while (lite_write_address.size() != 0 && lite_write_data.size() != 0) begin
        automatic logic [35:0] word = lite_write_data.pop_front();
        register_write(lite_write_address.pop_front(), word[31:0], word[35:32]);
      end
      if (s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1 && lite_read_address.size() != 0) begin
        automatic logic [11:0] offset = lite_read_address.pop_front();
        automatic longint unsigned when = lite_read_cycle.pop_front();
        if (offset == REG_CYCLE_LO && !counter_known) begin
          counter_known = 1;
          counter_offset = longint'(when) - longint'(s_axil_rdata);
        end
      end
      if (s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1) begin
        lite_read_address.push_back(s_axil_araddr);
        lite_read_cycle.push_back(cycle);
      end

      // a slot starts with its descriptor read
      if (m_axi_c_arvalid === 1'b1 && m_axi_c_arready === 1'b1) begin
        automatic longint unsigned size = ring_size == 0 ? 1 : longint'(ring_size);
        automatic longint unsigned entry = longint'(ring_base) + (longint'(next_ring_index) % size) * DESC_BYTES;
        if (longint'(m_axi_c_araddr) == entry) begin
          automatic slot_track slot = open_slot(entry);
          $display("SLOT ring index %0d: descriptor read at cycle %0d, block counter %0d, deadline %0d",
                   slot.ring_index, cycle, block_counter(), slot.deadline);
          open_slots.push_back(slot);
          descriptor_ids[m_axi_c_arid] = slot.ring_index;
          next_ring_index++;
          quiesce = 0;
        end
      end

      if (m_axi_c_rvalid === 1'b1 && m_axi_c_rready === 1'b1 && m_axi_c_rlast === 1'b1
          && descriptor_ids.exists(m_axi_c_rid)) begin
        foreach (open_slots[s])
        if (open_slots[s].ring_index == descriptor_ids[m_axi_c_rid])
          open_slots[s].descriptor_end = cycle;
        descriptor_ids.delete(m_axi_c_rid);
      end

      // write manager
      if (m_axi_w_awvalid === 1'b1 && !aw_waiting) begin
        aw_waiting = 1;
        aw_valid_cycle = cycle;
      end
      if (m_axi_w_awvalid === 1'b1 && m_axi_w_awready === 1'b1) begin
        automatic burst_track burst = new;
        burst.id = m_axi_w_awid;
        burst.address = m_axi_w_awaddr;
        burst.length = int'(m_axi_w_awlen) + 1;
        burst.beat = 0;
        burst.address_cycle = cycle;
        burst.valid_cycle = aw_valid_cycle;
        aw_waiting = 0;
        burst.entry = burst_in_queue(m_axi_w_awaddr, burst.length);
        burst.entry_response_before = entry_response_cycle;
        if (burst.entry) entries_issued++;
        else begin
          automatic longint unsigned low = burst.address - (burst.address % BEAT_BYTES);
          foreach (open_slots[s]) begin
            if (note_alloc(burst, open_slots[s], low, low + longint'(burst.length) * BEAT_BYTES))
            begin
              open_slots[s].llr_address_cycles.push_back(cycle);
              break;
            end
          end
        end
        address_queue.push_back(burst);
        grant_cycle.push_back(cycle);
        grant_entry.push_back(burst.entry);
        if (grant_cycle.size() > 8192) begin
          void'(grant_cycle.pop_front());
          void'(grant_entry.pop_front());
        end
      end
      if (m_axi_w_wvalid === 1'b1 && m_axi_w_wready === 1'b1 && address_queue.size() != 0) begin
        automatic burst_track burst = address_queue[0];
        take_beat(burst, m_axi_w_wdata, m_axi_w_wstrb);
        burst.beat++;
        if (burst.beat == burst.length) begin
          void'(address_queue.pop_front());
          response_queue.push_back(burst);
          if (burst.entry) close_slot(burst);
        end
      end
      if (m_axi_w_bvalid === 1'b1 && m_axi_w_bready === 1'b1) take_response(m_axi_w_bid);

      // deadline and progress
      if (16'(entries_issued) - cq_head >= 16'(cq_size)) begin
        cq_full_seen = 1;
        cq_full_cycle = cycle;
      end
      stalled = (m_axi_w_awvalid === 1'b1 && m_axi_w_awready !== 1'b1)
          || (m_axi_w_wvalid === 1'b1 && m_axi_w_wready !== 1'b1)
          || 16'(entries_issued) - cq_head >= 16'(cq_size);
      foreach (open_slots[s]) begin
        automatic slot_track slot = open_slots[s];
        if (!slot.aborted && slot.deadline != 0 && block_counter() >= slot.deadline) begin
          slot.aborted = 1;
          slot.abort_cycle = cycle;
          slot.bound = abort_bound(slot);
        end
        if (!slot.aborted) continue;
        if (!stalled) slot.progress++;
        if (slot.progress > slot.bound && !slot.overdue) begin
          slot.overdue = 1;
          abort_overdue = 1;
          tb_error($sformatf(
                   "slot of ring index %0d: no completion entry %0d unstalled cycles after its abort at cycle %0d",
                   slot.ring_index, slot.bound, slot.abort_cycle));
        end
      end
    end
  end

  // ASSERTIONS
  abort_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_overdue)
  else $error("abort progress: completion entry later than the bound after a deadline abort");

  llr_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(llr_repeat || llr_late))
  else $error("LLR uniqueness: a byte of a slot written twice or after its completion entry");

  llr_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !(llr_incomplete || entry_unknown))
  else $error("LLR uniqueness: a completion entry before every byte of its slot was written");

  entry_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) !entry_early)
  else $error("completion entry issued before every B response of its slot");

  report_after_llrs :
  assert property (@(posedge clk) disable iff (!rst_n) !report_early)
  else $error("report written before every LLR byte of its allocation");

  report_after_slot_responses :
  assert property (@(posedge clk) disable iff (!rst_n) !report_unquiet)
  else $error("report issued while an LLR or zero-fill write of its slot waits for B");

  write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !write_stray)
  else $error("write outside every range of the slot tables");

  malformed_report :
  assert property (@(posedge clk) disable iff (!rst_n) !malformed_report_wrong)
  else $error("malformed allocation's report with other flags, reason or counts");

  report_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) !report_deadline_wrong)
  else $error("report's aborted flag against its first burst's distance from the deadline");

  completion_order :
  assert property (@(posedge clk) disable iff (!rst_n) !completion_overtaken)
  else $error("completion order: entry passed by more entries of later-completing slots than the bound");

  report_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(report_overtaken || report_unanswered))
  else $error("report order: report before its LLR responses or passed by more reports than the bound");

  entry_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) !entry_overtaken)
  else $error("write port: refused slot's entry passed by more grants than the bound");

  // END OF TEST
  function automatic void final_check();
    foreach (open_slots[s]) begin
      if (open_slots[s].aborted)
        tb_error($sformatf("slot of ring index %0d: aborted at cycle %0d, no completion entry",
                           open_slots[s].ring_index, open_slots[s].abort_cycle));
    end
    $display("MEASURE slot_check_slots %0d", slots_checked);
    $display("MEASURE slot_check_bytes %0d", bytes_checked);
    $display("MEASURE slot_check_aborts %0d", aborts_checked);
    $display("MEASURE slot_check_reports %0d", reports_checked);
    $display("MEASURE slot_check_reports_before_llr_responses %0d", reports_before_responses);
    $display("MEASURE order_completion_checks %0d, most passing %0d of %0d, most other complete slots waiting %0d",
             completion_checks, completion_pass_peak, COMPLETION_PASS_LIMIT, completion_wait_peak);
    $display("MEASURE order_report_checks %0d, most passing %0d reports, %0d of them out of order",
             report_order_checks, report_pass_peak, report_out_of_order);
    $display("MEASURE order_reports_unchecked %0d, begun with LLR writes of their slot waiting for B",
             reports_not_quiet);
    $display("MEASURE order_reports_total_only %0d, of aborted slots", aborted_reports);
    $display("MEASURE slot_check_reports_after_slot_responses %0d", reports_quiet_checked);
    $display("MEASURE slot_check_malformed_reports %0d", malformed_reports_checked);
    $display("MEASURE slot_check_stray_bytes %0d", stray_bytes);
    $display("MEASURE order_entry_checks %0d, most passing %0d grants of %0d", entry_checks,
             entry_grant_peak, WRITE_PASS_LIMIT);
    $display("MEASURE report_deadline_checks %0d built before, %0d after, %0d open, %0d unchecked, lags %0d to %0d",
             deadline_reports_built_before, deadline_reports_built_after, deadline_reports_either,
             deadline_reports_unchecked, deadline_lag_low, deadline_lag_high);
    if (test_case.have_deadline_lags)
      for (longint signed lag = test_case.deadline_lag_low; lag <= test_case.deadline_lag_high; lag++)
      if (!deadline_lag_seen.exists(lag))
        tb_error($sformatf("E DEADLINE_LAGS: no report checked %0d cycles after its deadline", lag));
    if (test_case.have_deadline_reports
        && deadline_reports_built_before + deadline_reports_built_after < test_case.deadline_reports)
      tb_error($sformatf("E DEADLINE_REPORTS: %0d reports checked against the deadline, expected %0d or more",
                         deadline_reports_built_before + deadline_reports_built_after,
                         test_case.deadline_reports));
  endfunction

endmodule
