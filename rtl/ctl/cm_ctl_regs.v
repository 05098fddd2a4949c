// AXI4-Lite register file, cycle counter and soft reset sequencing of the control unit.
module cm_ctl_regs #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ALLOCS = 24
) (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE SUBORDINATE
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq,

    // CONFIGURATION
    output wire        cfg_enable,
    output wire [39:0] cfg_ring_base,
    output wire [ 8:0] cfg_ring_size,
    output wire [15:0] ring_head,
    output wire [15:0] ring_tail,
    output wire [39:0] cfg_cq_base,
    output wire [ 8:0] cfg_cq_size,
    output wire [15:0] cq_head,
    output wire [15:0] cq_tail,
    output wire [63:0] cycle,
    output wire [15:0] cfg_clip_thresh,
    output wire [31:0] cfg_dead_thresh,
    output wire [15:0] cfg_burst_thresh,
    output wire [15:0] cfg_noise_floor,
    output wire [15:0] cfg_rd_timeout,
    output wire [15:0] cfg_evm_thresh,

    // SOFT RESET
    output wire ctl_quiesce,
    output wire ctl_clear,
    input  wire fet_idle,
    input  wire wr_idle,

    // EVENTS AND STATUS
    input wire        ring_take,
    input wire        cq_post,
    input wire [31:0] cq_duration,
    input wire        slot_abort,
    input wire        status_busy,
    input wire        status_zfill,
    input wire        status_cq_wait
);

  // Most names of the shared constant files are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REGISTERS
  reg         enable_q;
  reg         soft_q;
  reg         irq_status_q;
  reg         irq_enable_q;
  reg  [31:0] ring_base_lo_q;
  reg  [ 7:0] ring_base_hi_q;
  reg  [ 8:0] ring_size_q;
  reg  [15:0] ring_head_q;
  reg  [15:0] ring_tail_q;
  reg  [31:0] cq_base_lo_q;
  reg  [ 7:0] cq_base_hi_q;
  reg  [ 8:0] cq_size_q;
  reg  [15:0] cq_head_q;
  reg  [15:0] cq_tail_q;
  reg  [15:0] clip_thresh_q;
  reg  [31:0] dead_thresh_q;
  reg  [15:0] burst_thresh_q;
  reg  [15:0] noise_floor_q;
  reg  [15:0] rd_timeout_q;
  reg  [15:0] evm_thresh_q;
  reg  [63:0] cycle_q;
  reg  [31:0] cycle_hi_q;  // captured by a CYCLE_LO read
  reg  [31:0] slots_done_q;
  reg  [31:0] slots_aborted_q;
  reg  [31:0] last_duration_q;
  reg         clear_q;
  reg         idle_seen_q;

  reg         bvalid_q;
  reg         rvalid_q;
  reg  [31:0] rdata_q;

  // HANDSHAKES
  // Ready is a function of valid, so an access in the first cycle out of reset is taken
  // at once. The reset gates it, so nothing is ready while in reset.
  wire        write_fire = rst_n && s_axil_awvalid && s_axil_wvalid && (!bvalid_q || s_axil_bready);
  wire        read_fire = rst_n && s_axil_arvalid && (!rvalid_q || s_axil_rready);

  assign s_axil_awready = write_fire;
  assign s_axil_wready  = write_fire;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = 2'b00;
  assign s_axil_arready = read_fire;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = 2'b00;

  wire [11:0] write_addr = {s_axil_awaddr[11:2], 2'b00};
  wire [11:0] read_addr = {s_axil_araddr[11:2], 2'b00};

  // BYTE STROBES
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8] :
            old_value[8*byte_index+:8];
      end
    end
  endfunction

  wire [31:0] ctrl_value = {30'd0, soft_q, enable_q};
  wire [31:0] status_value = {28'd0, status_cq_wait, status_zfill, status_busy, !soft_q};
  wire [31:0] ctrl_write = merge(ctrl_value, s_axil_wdata, s_axil_wstrb);
  wire [31:0] irq_status_write = merge({31'd0, irq_status_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] head_write = merge({16'd0, ring_head_q}, s_axil_wdata, s_axil_wstrb);
  wire [15:0] head_fill = head_write[15:0] - ring_tail_q;

  wire write_ctrl = write_fire && (write_addr == CM_REG_CTRL);
  wire write_head = write_fire && (write_addr == CM_REG_RING_HEAD) && !soft_q &&
      ({7'd0, ring_size_q} >= head_fill);
  wire write_cq_head = write_fire && (write_addr == CM_REG_CQ_HEAD) && !soft_q;
  wire write_irq_status = write_fire && (write_addr == CM_REG_IRQ_STATUS);

  // MERGED WRITE DATA
  wire [31:0] irq_enable_write = merge({31'd0, irq_enable_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] ring_base_lo_write = merge(ring_base_lo_q, s_axil_wdata, s_axil_wstrb);
  wire [31:0] ring_base_hi_write = merge({24'd0, ring_base_hi_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] ring_size_write = merge({23'd0, ring_size_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] cq_base_lo_write = merge(cq_base_lo_q, s_axil_wdata, s_axil_wstrb);
  wire [31:0] cq_base_hi_write = merge({24'd0, cq_base_hi_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] cq_size_write = merge({23'd0, cq_size_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] cq_head_write = merge({16'd0, cq_head_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] clip_thresh_write = merge({16'd0, clip_thresh_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] dead_thresh_write = merge(dead_thresh_q, s_axil_wdata, s_axil_wstrb);
  wire [31:0] burst_thresh_write = merge({16'd0, burst_thresh_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] noise_floor_write = merge({16'd0, noise_floor_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] rd_timeout_write = merge({16'd0, rd_timeout_q}, s_axil_wdata, s_axil_wstrb);
  wire [31:0] evm_thresh_write = merge({16'd0, evm_thresh_q}, s_axil_wdata, s_axil_wstrb);

  // Fields narrower than 32 bits ignore the rest of the written word.
  wire unused_write_bits = |{s_axil_awaddr[1:0], s_axil_araddr[1:0], ctrl_write[31:2],
      irq_status_write[31:1], head_write[31:16], irq_enable_write[31:1], ring_base_lo_write[9:0],
      ring_base_hi_write[31:8], ring_size_write[31:9], cq_base_lo_write[4:0],
      cq_base_hi_write[31:8], cq_size_write[31:9], cq_head_write[31:16], clip_thresh_write[31:16],
      burst_thresh_write[31:16], noise_floor_write[31:16], rd_timeout_write[31:16],
      evm_thresh_write[31:16]};

  // CONFIGURATION REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q       <= 1'b0;
      irq_enable_q   <= 1'b0;
      ring_base_lo_q <= 32'd0;
      ring_base_hi_q <= 8'd0;
      ring_size_q    <= 9'd1;
      cq_base_lo_q   <= 32'd0;
      cq_base_hi_q   <= 8'd0;
      cq_size_q      <= 9'd1;
      clip_thresh_q  <= 16'h0010;
      dead_thresh_q  <= 32'h0000_0100;
      burst_thresh_q <= 16'h2000;
      noise_floor_q  <= 16'h0001;
      rd_timeout_q   <= 16'h1000;
      evm_thresh_q   <= 16'h4000;
    end else if (write_fire) begin
      case (write_addr)
        CM_REG_CTRL: enable_q <= ctrl_write[0];
        CM_REG_IRQ_ENABLE: irq_enable_q <= irq_enable_write[0];
        CM_REG_RING_BASE_LO: ring_base_lo_q <= {ring_base_lo_write[31:10], 10'd0};
        CM_REG_RING_BASE_HI: ring_base_hi_q <= ring_base_hi_write[7:0];
        CM_REG_RING_SIZE: ring_size_q <= ring_size_write[8:0];
        CM_REG_CQ_BASE_LO: cq_base_lo_q <= {cq_base_lo_write[31:5], 5'd0};
        CM_REG_CQ_BASE_HI: cq_base_hi_q <= cq_base_hi_write[7:0];
        CM_REG_CQ_SIZE: cq_size_q <= cq_size_write[8:0];
        CM_REG_CLIP_THRESH: clip_thresh_q <= clip_thresh_write[15:0];
        CM_REG_DEAD_THRESH: dead_thresh_q <= dead_thresh_write;
        CM_REG_BURST_THRESH: burst_thresh_q <= burst_thresh_write[15:0];
        CM_REG_NOISE_FLOOR: noise_floor_q <= noise_floor_write[15:0];
        CM_REG_RD_TIMEOUT: rd_timeout_q <= rd_timeout_write[15:0];
        CM_REG_EVM_THRESH: evm_thresh_q <= evm_thresh_write[15:0];
        default: ;
      endcase
    end
  end

  // SOFT RESET
  // The clear waits for a second idle cycle, so that an address issued in the cycle
  // the quiesce request rose is seen as outstanding first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_q      <= 1'b0;
      clear_q     <= 1'b0;
      idle_seen_q <= 1'b0;
    end else begin
      idle_seen_q <= soft_q && !clear_q && fet_idle && wr_idle;
      clear_q     <= soft_q && !clear_q && idle_seen_q && fet_idle && wr_idle;
      if (clear_q) begin
        soft_q <= 1'b0;
      end else if (write_ctrl && ctrl_write[1]) begin
        soft_q <= 1'b1;
      end
    end
  end

  // RING AND QUEUE INDICES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q <= 16'd0;
      ring_tail_q <= 16'd0;
      cq_head_q   <= 16'd0;
      cq_tail_q   <= 16'd0;
    end else if (clear_q) begin
      ring_head_q <= 16'd0;
      ring_tail_q <= 16'd0;
      cq_head_q   <= 16'd0;
      cq_tail_q   <= 16'd0;
    end else begin
      if (write_head) begin
        ring_head_q <= head_write[15:0];
      end
      if (ring_take) begin
        ring_tail_q <= ring_tail_q + 16'd1;
      end
      if (write_cq_head) begin
        cq_head_q <= cq_head_write[15:0];
      end
      if (cq_post) begin
        cq_tail_q <= cq_tail_q + 16'd1;
      end
    end
  end

  // INTERRUPT AND SLOT COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q    <= 1'b0;
      slots_done_q    <= 32'd0;
      slots_aborted_q <= 32'd0;
      last_duration_q <= 32'd0;
    end else if (clear_q) begin
      irq_status_q    <= 1'b0;
      slots_done_q    <= 32'd0;
      slots_aborted_q <= 32'd0;
      last_duration_q <= 32'd0;
    end else begin
      if (cq_post) begin
        irq_status_q <= 1'b1;
      end else if (write_irq_status && irq_status_write[0] && s_axil_wstrb[0]) begin
        irq_status_q <= 1'b0;
      end
      if (cq_post) begin
        slots_done_q    <= slots_done_q + 32'd1;
        last_duration_q <= cq_duration;
      end
      if (slot_abort) begin
        slots_aborted_q <= slots_aborted_q + 32'd1;
      end
    end
  end

  // CYCLE COUNTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 64'd0;
    end else begin
      cycle_q <= cycle_q + 64'd1;
    end
  end

  // READ DATA
  reg [31:0] read_value;

  always @(*) begin
    case (read_addr)
      CM_REG_ID: read_value = CM_ID_VALUE;
      CM_REG_PARAM0: read_value = {PRBS[15:0], ANTENNAS[7:0], LAYERS[7:0]};
      CM_REG_PARAM1: read_value = {24'd0, ALLOCS[7:0]};
      CM_REG_CTRL: read_value = ctrl_value;
      CM_REG_STATUS: read_value = status_value;
      CM_REG_IRQ_STATUS: read_value = {31'd0, irq_status_q};
      CM_REG_IRQ_ENABLE: read_value = {31'd0, irq_enable_q};
      CM_REG_RING_BASE_LO: read_value = ring_base_lo_q;
      CM_REG_RING_BASE_HI: read_value = {24'd0, ring_base_hi_q};
      CM_REG_RING_SIZE: read_value = {23'd0, ring_size_q};
      CM_REG_RING_HEAD: read_value = {16'd0, ring_head_q};
      CM_REG_RING_TAIL: read_value = {16'd0, ring_tail_q};
      CM_REG_CQ_BASE_LO: read_value = cq_base_lo_q;
      CM_REG_CQ_BASE_HI: read_value = {24'd0, cq_base_hi_q};
      CM_REG_CQ_SIZE: read_value = {23'd0, cq_size_q};
      CM_REG_CQ_HEAD: read_value = {16'd0, cq_head_q};
      CM_REG_CQ_TAIL: read_value = {16'd0, cq_tail_q};
      CM_REG_CLIP_THRESH: read_value = {16'd0, clip_thresh_q};
      CM_REG_DEAD_THRESH: read_value = dead_thresh_q;
      CM_REG_BURST_THRESH: read_value = {16'd0, burst_thresh_q};
      CM_REG_NOISE_FLOOR: read_value = {16'd0, noise_floor_q};
      CM_REG_RD_TIMEOUT: read_value = {16'd0, rd_timeout_q};
      CM_REG_EVM_THRESH: read_value = {16'd0, evm_thresh_q};
      CM_REG_CYCLE_LO: read_value = cycle_q[31:0];
      CM_REG_CYCLE_HI: read_value = cycle_hi_q;
      CM_REG_SLOTS_DONE: read_value = slots_done_q;
      CM_REG_SLOTS_ABORTED: read_value = slots_aborted_q;
      CM_REG_LAST_DURATION: read_value = last_duration_q;
      default: read_value = 32'd0;
    endcase
  end

  // RESPONSE CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q   <= 1'b0;
      rvalid_q   <= 1'b0;
      rdata_q    <= 32'd0;
      cycle_hi_q <= 32'd0;
    end else begin
      if (write_fire) begin
        bvalid_q <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
      if (read_fire) begin
        rvalid_q <= 1'b1;
        rdata_q  <= read_value;
        if (read_addr == CM_REG_CYCLE_LO) begin
          cycle_hi_q <= cycle_q[63:32];
        end
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign irq = irq_status_q && irq_enable_q;
  assign cfg_enable = enable_q;
  assign cfg_ring_base = {ring_base_hi_q, ring_base_lo_q};
  assign cfg_ring_size = ring_size_q;
  assign ring_head = ring_head_q;
  assign ring_tail = ring_tail_q;
  assign cfg_cq_base = {cq_base_hi_q, cq_base_lo_q};
  assign cfg_cq_size = cq_size_q;
  assign cq_head = cq_head_q;
  assign cq_tail = cq_tail_q;
  assign cycle = cycle_q;
  assign cfg_clip_thresh = clip_thresh_q;
  assign cfg_dead_thresh = dead_thresh_q;
  assign cfg_burst_thresh = burst_thresh_q;
  assign cfg_noise_floor = noise_floor_q;
  assign cfg_rd_timeout = rd_timeout_q;
  assign cfg_evm_thresh = evm_thresh_q;
  assign ctl_quiesce = soft_q;
  assign ctl_clear = clear_q;

endmodule
