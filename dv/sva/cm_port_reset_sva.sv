module cm_port_reset_sva #(
    // Edges after rst_n rises, counting the first edge that samples it high as 1
    parameter integer RELEASE_EDGE = 4  // first edge that can sample a valid or ready high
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
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,

    input wire m_axi_a_arvalid,
    input wire m_axi_a_arready,
    input wire m_axi_a_rlast,
    input wire m_axi_a_rvalid,
    input wire m_axi_a_rready,
    input wire m_axi_b_arvalid,
    input wire m_axi_b_arready,
    input wire m_axi_b_rlast,
    input wire m_axi_b_rvalid,
    input wire m_axi_b_rready,
    input wire m_axi_c_arvalid,
    input wire m_axi_c_arready,
    input wire m_axi_c_rlast,
    input wire m_axi_c_rvalid,
    input wire m_axi_c_rready,

    input wire m_axi_w_awvalid,
    input wire m_axi_w_awready,
    input wire m_axi_w_wlast,
    input wire m_axi_w_wvalid,
    input wire m_axi_w_wready,
    input wire m_axi_w_bvalid,
    input wire m_axi_w_bready
);
  import tb_pkg::*;

  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam integer OUTPUTS = 14;

  // OUTPUTS OF THE BLOCK, IN THE ORDER OF THE NAMES BELOW
  wire [OUTPUTS-1:0] outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_a_arvalid,
    m_axi_a_rready,
    m_axi_b_arvalid,
    m_axi_b_rready,
    m_axi_c_arvalid,
    m_axi_c_rready,
    m_axi_w_awvalid,
    m_axi_w_wvalid,
    m_axi_w_bready
  };
  string output_names[OUTPUTS] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "m_axi_a_arvalid",
      "m_axi_a_rready",
      "m_axi_b_arvalid",
      "m_axi_b_rready",
      "m_axi_c_arvalid",
      "m_axi_c_rready",
      "m_axi_w_awvalid",
      "m_axi_w_wvalid",
      "m_axi_w_bready"
  };

  // HARD RESET RELEASE
  int unsigned high_edges;  // edges that sampled rst_n high since it was last low
  longint signed first_high[OUTPUTS];  // edge number at which each output was first high
  bit [2:0] first_access;  // AR, AW, W presented at the first edge
  bit [2:0] first_pending;  // of those, not taken before the release edge
  bit early_output;
  bit access_late;

  int unsigned releases;
  int unsigned first_access_checks;
  int unsigned first_access_missing;

  // SOFT RESET
  logic [11:0] write_address[$];
  logic [35:0] write_data[$];
  logic [11:0] read_address[$];
  longint unsigned read_cycle[$];
  int unsigned read_open[$];  // bursts and waiting addresses when each read was taken
  string read_open_text[$];
  bit soft_requested;  // CTRL.SOFT_RESET written, no STATUS read since has shown READY low
  longint unsigned soft_request_cycle;  // the request's W handshake
  bit soft_active;  // a STATUS read after the request has shown READY low
  longint unsigned soft_in_cycle;  // AR of that read
  longint unsigned issue_cycles[$];  // manager addresses issued since the request
  string issue_ports[$];
  int unsigned open_reads[3];  // bursts whose address was taken and last beat not yet
  int unsigned open_writes;  // bursts whose address was taken and B not yet
  bit [3:0] address_held;  // valid high and not taken at the last edge, per manager
  bit soft_issue;
  bit soft_open;
  int unsigned soft_resets_checked;
  int unsigned soft_issues_checked;
  int unsigned soft_resets_unseen;

  function automatic string named_outputs(logic [OUTPUTS-1:0] value);
    string text = "";
    for (int i = 0; i < OUTPUTS; i++)
    if (value[OUTPUTS-1-i] === 1'b1) text = {text, text == "" ? "" : " ", output_names[i]};
    return text;
  endfunction

  // An address is issued in the first cycle it is presented, which after a handshake can
  // be the very next cycle. Issues are judged when a STATUS read shows where the reset
  // stood, so a doorbell taken with the read that ends the reset can start a slot at once.
  function automatic void note_issue(int unsigned port, logic valid, string name);
    if (valid !== 1'b1 || address_held[port]) return;
    if (!soft_requested && !soft_active) return;
    issue_cycles.push_back(cycle);
    issue_ports.push_back(name);
  endfunction

  // Addresses issued after the reset was seen at READY low and before `limit`
  function automatic void check_issues(longint unsigned limit, string seen);
    while (issue_cycles.size() != 0 && issue_cycles[0] < limit) begin
      longint unsigned when = issue_cycles.pop_front();
      string port = issue_ports.pop_front();
      if (when <= soft_in_cycle) continue;
      soft_issue = 1;
      tb_error($sformatf(
               "soft reset: %s address issued at cycle %0d, after STATUS.READY read low at cycle %0d and %s",
               port, when, soft_in_cycle, seen));
    end
  endfunction

  // STATUS read accepted at cycle `when`, with READY as given, and what was open then. A
  // read accepted with the request or before it shows the state before the request. A
  // reset of an idle block can end before the first read after it, which then leaves
  // nothing to check.
  function automatic void status_seen(longint unsigned when, logic ready, int unsigned open,
                                      string open_text);
    if (!soft_active && (!soft_requested || when <= soft_request_cycle)) return;
    if (ready === 1'b1 && !soft_active) begin
      soft_requested = 0;
      soft_resets_unseen++;
      issue_cycles.delete();
      issue_ports.delete();
      return;
    end
    if (ready === 1'b0) begin
      if (!soft_active) begin
        soft_active = 1;
        soft_in_cycle = when;
      end
      check_issues(when + 1, $sformatf("READY low again at cycle %0d", when));
      return;
    end
    if (ready !== 1'b1) return;

    // done: no address since, every outstanding R and B beat taken, every address taken
    check_issues(when, $sformatf("before READY read set at cycle %0d", when));
    if (open != 0) begin
      soft_open = 1;
      tb_error($sformatf("soft reset: READY read set at cycle %0d with %s", when, open_text));
    end
    soft_resets_checked++;
    soft_active = 0;
    soft_requested = 0;
    issue_cycles.delete();
    issue_ports.delete();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    early_output = 0;
    access_late = 0;
    soft_issue = 0;
    soft_open = 0;
    if (rst_n !== 1'b1) begin
      high_edges = 0;
      first_access = '0;
      first_pending = '0;
      foreach (first_high[i]) first_high[i] = -1;
      write_address.delete();
      write_data.delete();
      read_address.delete();
      read_cycle.delete();
      read_open.delete();
      read_open_text.delete();
      soft_requested = 0;
      soft_active = 0;
      issue_cycles.delete();
      issue_ports.delete();
      open_reads = '{0, 0, 0};
      open_writes = 0;
      address_held = '0;
    end else begin
      automatic int unsigned edge_number = high_edges + 1;
      high_edges = edge_number;

      // release: nothing before RELEASE_EDGE, the first access exactly then
      for (int i = 0; i < OUTPUTS; i++)
      if (outputs[OUTPUTS-1-i] === 1'b1 && first_high[i] < 0) first_high[i] = edge_number;
      if (edge_number < RELEASE_EDGE && outputs != '0) begin
        early_output = 1;
        tb_error($sformatf("reset release: %s high at edge %0d after rst_n rose, first allowed at edge %0d",
                           named_outputs(outputs), edge_number, RELEASE_EDGE));
      end
      if (edge_number == 1) begin
        first_access = {s_axil_arvalid === 1'b1, s_axil_awvalid === 1'b1, s_axil_wvalid === 1'b1};
        first_pending = first_access;
      end
      if (edge_number == RELEASE_EDGE) begin
        releases++;
        if (first_access != 3'b111) first_access_missing++;
        else first_access_checks++;
        if ((first_pending[2] && s_axil_arready !== 1'b1) || (first_pending[1] && s_axil_awready !== 1'b1)
            || (first_pending[0] && s_axil_wready !== 1'b1)) begin
          access_late = 1;
          tb_error($sformatf(
                   "reset release: access presented at edge 1 not taken at edge %0d (arready %b, awready %b, wready %b)",
                   RELEASE_EDGE, s_axil_arready, s_axil_awready, s_axil_wready));
        end
      end
      if (edge_number < RELEASE_EDGE)
        first_pending &= ~{s_axil_arready === 1'b1, s_axil_awready === 1'b1, s_axil_wready === 1'b1};
      if (edge_number == RELEASE_EDGE + 16) begin
        automatic string text = "";
        for (int i = 0; i < OUTPUTS; i++)
        if (first_high[i] >= 0) text = {text, $sformatf(" %s %0d", output_names[i], first_high[i])};
        $display("MEASURE reset_release_first_edges%s", text);
      end

      // manager traffic
      note_issue(0, m_axi_a_arvalid, "read manager A");
      note_issue(1, m_axi_b_arvalid, "read manager B");
      note_issue(2, m_axi_c_arvalid, "read manager C");
      note_issue(3, m_axi_w_awvalid, "write manager");
      address_held = {
        m_axi_w_awvalid === 1'b1 && m_axi_w_awready !== 1'b1,
        m_axi_c_arvalid === 1'b1 && m_axi_c_arready !== 1'b1,
        m_axi_b_arvalid === 1'b1 && m_axi_b_arready !== 1'b1,
        m_axi_a_arvalid === 1'b1 && m_axi_a_arready !== 1'b1
      };
      if (m_axi_a_arvalid === 1'b1 && m_axi_a_arready === 1'b1) open_reads[0]++;
      if (m_axi_b_arvalid === 1'b1 && m_axi_b_arready === 1'b1) open_reads[1]++;
      if (m_axi_c_arvalid === 1'b1 && m_axi_c_arready === 1'b1) open_reads[2]++;
      if (m_axi_a_rvalid === 1'b1 && m_axi_a_rready === 1'b1 && m_axi_a_rlast === 1'b1)
        open_reads[0]--;
      if (m_axi_b_rvalid === 1'b1 && m_axi_b_rready === 1'b1 && m_axi_b_rlast === 1'b1)
        open_reads[1]--;
      if (m_axi_c_rvalid === 1'b1 && m_axi_c_rready === 1'b1 && m_axi_c_rlast === 1'b1)
        open_reads[2]--;
      if (m_axi_w_awvalid === 1'b1 && m_axi_w_awready === 1'b1) open_writes++;
      if (m_axi_w_bvalid === 1'b1 && m_axi_w_bready === 1'b1) open_writes--;

      // register port, with what is open after this edge's handshakes
      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) write_address.push_back(s_axil_awaddr);
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1)
        write_data.push_back({s_axil_wstrb, s_axil_wdata});
      while (write_address.size() != 0 && write_data.size() != 0) begin
        automatic logic [11:0] offset = write_address.pop_front();
        automatic logic [35:0] word = write_data.pop_front();
        if (offset == REG_CTRL && word[32] && word[1] && !soft_active) begin
          soft_requested = 1;
          soft_request_cycle = cycle;
          issue_cycles.delete();
          issue_ports.delete();
        end
      end
      if (s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1 && read_address.size() != 0) begin
        automatic logic [11:0] offset = read_address.pop_front();
        automatic longint unsigned when = read_cycle.pop_front();
        automatic int unsigned open = read_open.pop_front();
        automatic string open_text = read_open_text.pop_front();
        if (offset == REG_STATUS) status_seen(when, s_axil_rdata[0], open, open_text);
      end
      if (s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1) begin
        read_address.push_back(s_axil_araddr);
        read_cycle.push_back(cycle);
        read_open.push_back(open_reads[0] + open_reads[1] + open_reads[2] + open_writes
                            + address_held[0] + address_held[1] + address_held[2] + address_held[3]);
        read_open_text.push_back($sformatf(
                                 "read bursts A %0d, B %0d, C %0d and %0d write bursts open, addresses waiting %04b",
                                 open_reads[0], open_reads[1], open_reads[2], open_writes,
                                 address_held));
      end
      if (soft_active) soft_issues_checked++;
    end
  end

  // ASSERTIONS
  release_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !early_output)
  else $error("reset release: a valid or ready output high before the release edge");

  release_first_access :
  assert property (@(posedge clk) disable iff (!rst_n) !access_late)
  else $error("reset release: the first register access not taken at the release edge");

  soft_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !soft_issue)
  else $error("soft reset: an address issued while the block is in soft reset");

  soft_reset_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !soft_open)
  else $error("soft reset: done with a burst open");

  // END OF TEST
  function automatic void final_check();
    if (first_access_missing != 0)
      tb_error($sformatf("reset release: %0d of %0d releases without a register read and write presented at edge 1",
                         first_access_missing, releases));
    if (soft_active || soft_requested)
      tb_error("soft reset: still in progress at the end, or its STATUS.READY never read low");
    $display("MEASURE reset_release_checks %0d of %0d releases", first_access_checks, releases);
    $display("MEASURE soft_reset_checks %0d, %0d cycles watched for new addresses, %0d done before STATUS was read",
             soft_resets_checked, soft_issues_checked, soft_resets_unseen);
  endfunction

endmodule
