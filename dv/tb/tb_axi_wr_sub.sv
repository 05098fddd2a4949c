module tb_axi_wr_sub #(
    parameter integer DW = 512
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [          3:0] awid,
    input  logic [         39:0] awaddr,
    input  logic [          7:0] awlen,
    input  logic [          2:0] awsize,
    input  logic [          1:0] awburst,
    input  logic                 awvalid,
    output logic                 awready,
    input  logic [       DW-1:0] wdata,
    input  logic [     DW/8-1:0] wstrb,
    input  logic                 wlast,
    input  logic                 wvalid,
    output logic                 wready,
    output logic [          3:0] bid,
    output logic [          1:0] bresp,
    output logic                 bvalid,
    input  logic                 bready,
    output longint unsigned      beats,
    output longint unsigned      error_responses,
    output int unsigned          in_flight
);
  import tb_pkg::*;

  localparam integer BEAT_BYTES = DW / 8;

  tb_random random;
  tb_burst addresses[$];  // accepted, data not complete
  tb_burst responses[$];  // data complete, B not yet accepted
  tb_burst presented;

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    beats = 0;
    error_responses = 0;
    in_flight = 0;
  end

  function automatic void accept_address();
    tb_burst burst = new;
    longint unsigned first;
    burst.id = awid;
    burst.address = awaddr;
    burst.length = awlen + 1;
    burst.beat = 0;
    first = awaddr - (awaddr % BEAT_BYTES);
    burst.response = test_case.write_fault(first, first + burst.length * BEAT_BYTES) ? 2'b10 : 2'b00;
    addresses.push_back(burst);
  endfunction

  function automatic void accept_data();
    tb_burst burst;
    longint unsigned address;
    bit [63:0] strobe = '0;
    bit [511:0] data = '0;
    if (addresses.size() == 0) begin
      tb_error($sformatf("write beat accepted with no write address outstanding"));
      return;
    end
    burst = addresses[0];
    address = burst.address - (burst.address % BEAT_BYTES) + burst.beat * BEAT_BYTES;
    strobe[BEAT_BYTES-1:0] = wstrb;
    data[DW-1:0] = wdata;

    // lanes below an unaligned start address carry no data
    if (burst.beat == 0 && (burst.address % BEAT_BYTES) != 0) begin
      for (int unsigned i = 0; i < burst.address % BEAT_BYTES; i++) begin
        if (strobe[i]) begin
          tb_error($sformatf("write strobe below the start address %010h of its burst",
                             burst.address));
          strobe[i] = 1'b0;
        end
      end
    end

    memory.write_beat(address, data, strobe, BEAT_BYTES);
    scoreboard.write(address, strobe, BEAT_BYTES);
    burst.beat++;
    if (wlast != (burst.beat == burst.length))
      tb_error($sformatf("wlast %0d on beat %0d of a %0d-beat burst at %010h", wlast, burst.beat,
                         burst.length, burst.address));
    if (wlast || burst.beat == burst.length) begin
      void'(addresses.pop_front());
      burst.due = cycle + random.range(test_case.b_latency_min, test_case.b_latency_max);
      responses.push_back(burst);
    end
  endfunction

  function automatic tb_burst pick();
    tb_burst eligible[$];
    bit [15:0] id_seen = '0;
    foreach (responses[i]) begin
      if (!id_seen[responses[i].id] && responses[i].due <= cycle) eligible.push_back(responses[i]);
      id_seen[responses[i].id] = 1'b1;
    end
    if (eligible.size() == 0) return null;
    return eligible[random.range(0, eligible.size() - 1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses.delete();
      responses.delete();
      presented = null;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      in_flight <= 0;
      write_beats_sent = 0;
      if (test_case != null && test_case.reseed_at_reset) random = null;
    end else begin
      if (random == null) random = new(test_case.seed * 8 + 5);
      if (awvalid && awready) accept_address();
      if (wvalid && wready) begin
        beats <= beats + 1;
        accept_data();
      end

      if (bvalid && bready) begin
        automatic longint unsigned first = presented.address - (presented.address % BEAT_BYTES);
        scoreboard.response(first, presented.length * BEAT_BYTES, cycle);
        if (presented.response != 2'b00) error_responses <= error_responses + 1;
        foreach (responses[i]) begin
          if (responses[i] == presented) begin
            responses.delete(i);
            break;
          end
        end
        presented = null;
      end

      if (presented == null) begin
        automatic tb_burst burst = pick();
        if (burst != null) begin
          presented = burst;
          bid <= burst.id[3:0];
          bresp <= burst.response;
          bvalid <= 1'b1;
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= random.chance(test_case.awready_percent);
      // wready waits for an accepted address, which AXI allows a subordinate to do
      wready <= addresses.size() != 0 && random.chance(test_case.wready_percent);
      in_flight <= addresses.size() + responses.size();
      write_beats_sent = addresses.size() != 0 ? addresses[0].beat : 0;
    end
  end

endmodule
