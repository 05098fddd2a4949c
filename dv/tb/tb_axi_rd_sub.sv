module tb_axi_rd_sub #(
    parameter integer DW = 512,
    parameter string PORT = "a"
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [          4:0] arid,
    input  logic [         39:0] araddr,
    input  logic [          7:0] arlen,
    input  logic [          2:0] arsize,
    input  logic [          1:0] arburst,
    input  logic                 arvalid,
    output logic                 arready,
    output logic [          4:0] rid,
    output logic [       DW-1:0] rdata,
    output logic [          1:0] rresp,
    output logic                 rlast,
    output logic                 rvalid,
    input  logic                 rready,
    output longint unsigned      beats,
    output int unsigned          outstanding,
    output int unsigned          peak_outstanding
);
  import tb_pkg::*;

  localparam integer BEAT_BYTES = DW / 8;
  localparam integer GAP_PERCENT = 10;

  tb_random random;
  tb_burst pending[$];
  tb_burst presented;

  initial begin
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    beats = 0;
    outstanding = 0;
    peak_outstanding = 0;
  end

  function automatic void accept();
    tb_burst burst = new;
    longint unsigned high;
    burst.id = arid;
    burst.address = araddr;
    burst.length = arlen + 1;
    burst.beat = 0;
    burst.due = cycle + random.range(test_case.latency_min, test_case.latency_max);
    high = araddr + burst.length * BEAT_BYTES;
    test_case.read_fault(PORT, araddr, high, burst.response, burst.hang);
    pending.push_back(burst);
  endfunction

  // Beats of one ID come back in order, beats of different IDs in any order.
  function automatic tb_burst pick();
    tb_burst eligible[$];
    bit [31:0] id_seen = '0;
    foreach (pending[i]) begin
      tb_burst burst = pending[i];
      if (!id_seen[burst.id] && !burst.hang && burst.due <= cycle) eligible.push_back(burst);
      id_seen[burst.id] = 1'b1;
    end
    if (eligible.size() == 0) return null;
    return eligible[random.range(0, eligible.size() - 1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      presented = null;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      outstanding <= 0;
      reads_in_flight[PORT] = 0;
      if (test_case != null && test_case.reseed_at_reset) random = null;
    end else begin
      if (random == null) random = new(test_case.seed * 8 + longint'(PORT.getc(0)));
      if (arvalid && arready) accept();

      if (rvalid && rready) begin
        beats <= beats + 1;
        presented.beat++;
        if (presented.beat == presented.length) begin
          foreach (pending[i]) begin
            if (pending[i] == presented) begin
              pending.delete(i);
              break;
            end
          end
        end
        presented = null;
      end

      if (presented == null) begin
        automatic tb_burst burst = random.chance(GAP_PERCENT) ? null : pick();
        if (burst != null) begin
          automatic longint unsigned address = burst.address + burst.beat * BEAT_BYTES;
          automatic bit [511:0] line = memory.read_beat(address);
          presented = burst;
          rid <= burst.id[4:0];
          rdata <= line[DW-1:0];
          rresp <= burst.response;
          rlast <= (burst.beat + 1 == burst.length);
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
          rlast <= 1'b0;
        end
      end

      arready <= random.chance(test_case.arready_percent);
      outstanding <= pending.size();
      reads_in_flight[PORT] = pending.size();
      if (pending.size() > peak_outstanding) peak_outstanding <= pending.size();
    end
  end

endmodule
