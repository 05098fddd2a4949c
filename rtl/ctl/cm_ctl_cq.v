// Slot bookkeeping from descriptor read to completion entry, and the completion queue writer.
module cm_ctl_cq #(
    parameter integer ENTRY_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire [31:0] cycle,

    // QUEUE REGISTERS
    input wire [39:5] cfg_cq_base,
    input wire [ 8:0] cfg_cq_size,
    input wire [15:0] cq_head,
    input wire [15:0] cq_tail,

    // SLOT TAKEN FROM THE RING
    input  wire               take,
    input  wire [ENTRY_W-1:0] take_entry,
    input  wire [       31:0] take_cycle,
    input  wire [       15:0] take_ring_index,
    output wire               entry_free,

    // HEADER KNOWN, OR SLOT REFUSED
    input wire               header,
    input wire               refuse,
    input wire [ENTRY_W-1:0] header_entry,
    input wire [       15:0] header_slot_id,
    input wire [        4:0] header_alloc_count,
    input wire [        7:0] header_status,
    input wire [        7:0] header_flags,

    // ABORT
    input wire               abort,
    input wire [ENTRY_W-1:0] abort_entry,

    // SLOT DONE FROM THE WRITER
    input  wire               wr_done_valid,
    output wire               wr_done_ready,
    input  wire [ENTRY_W-1:0] wr_done_slot,
    input  wire [       15:0] wr_done_wrerr,
    input  wire [       15:0] wr_done_erased,
    input  wire [        7:0] wr_done_flags,

    // COMPLETION ENTRY WRITE
    output wire         ctl_cqe_valid,
    input  wire         ctl_cqe_ready,
    output wire [ 39:0] ctl_cqe_addr,
    output wire [255:0] ctl_cqe_data,
    input  wire         wr_cqe_done,
    input  wire         wr_cqe_err,

    // EVENTS AND STATUS
    output wire        cq_post,
    output wire [31:0] cq_duration,
    output wire        slot_busy,
    output wire        zfill_busy,
    output wire        cq_wait
);

  // Most names of the shared constant files are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 1 << ENTRY_W;

  // STATES
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_WAIT = 2'd1;  // queue full
  localparam [1:0] C_SEND = 2'd2;
  localparam [1:0] C_RESPONSE = 2'd3;

  // SLOT ENTRIES
  reg [ENTRIES-1:0] valid_q;
  reg [ENTRIES-1:0] done_q;
  reg [31:0] start_q[0:ENTRIES-1];
  reg [31:0] end_q[0:ENTRIES-1];
  reg [15:0] ring_index_q[0:ENTRIES-1];
  reg [15:0] slot_id_q[0:ENTRIES-1];
  reg [4:0] alloc_count_q[0:ENTRIES-1];
  reg [7:0] status_q[0:ENTRIES-1];
  reg [7:0] flags_q[0:ENTRIES-1];
  reg [15:0] wrerr_q[0:ENTRIES-1];
  reg [15:0] erased_q[0:ENTRIES-1];

  reg [1:0] state_q;
  reg [ENTRY_W-1:0] current_q;
  reg [31:0] current_start_q;  // start cycle of the entry being written
  reg [39:0] addr_q;
  reg [255:0] data_q;

  // COMPLETION ORDER
  // A refused slot is pushed in the one cycle it is reported, so a writer completion
  // waits in that cycle.
  wire done_fire = wr_done_valid && wr_done_ready;
  wire [ENTRY_W-1:0] done_entry = wr_done_slot;
  wire order_push = done_fire || refuse;
  wire [ENTRY_W-1:0] order_in = refuse ? header_entry : done_entry;
  wire order_in_ready;
  wire order_valid;
  wire [ENTRY_W-1:0] order_out;
  wire order_pop = (state_q == C_IDLE) && order_valid;
  wire [ENTRY_W:0] unused_order_count;

  // Nothing is accepted before the first cycle out of reset.
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign wr_done_ready = run_q && !refuse && order_in_ready;

  cm_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (order_push),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_out),
      .count    (unused_order_count)
  );

  // ENTRY FIELDS
  reg [7:0] done_flags;

  always @(*) begin
    done_flags = wr_done_flags;
    done_flags[CM_CF_WRERR] = wr_done_flags[CM_CF_WRERR] || (wr_done_wrerr != 16'd0);
    done_flags[CM_CF_ERASED] = wr_done_flags[CM_CF_ERASED] || (wr_done_erased != 16'd0);
  end

  wire posted = (state_q == C_RESPONSE) && wr_cqe_done;
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {ENTRIES{1'b0}};
      done_q  <= {ENTRIES{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        start_q[entry]       <= 32'd0;
        end_q[entry]         <= 32'd0;
        ring_index_q[entry]  <= 16'd0;
        slot_id_q[entry]     <= 16'd0;
        alloc_count_q[entry] <= 5'd0;
        status_q[entry]      <= 8'd0;
        flags_q[entry]       <= 8'd0;
        wrerr_q[entry]       <= 16'd0;
        erased_q[entry]      <= 16'd0;
      end
    end else if (clear) begin
      valid_q <= {ENTRIES{1'b0}};
      done_q  <= {ENTRIES{1'b0}};
    end else begin
      if (take) begin
        valid_q[take_entry]      <= 1'b1;
        done_q[take_entry]       <= 1'b0;
        start_q[take_entry]      <= take_cycle;
        ring_index_q[take_entry] <= take_ring_index;
        flags_q[take_entry]      <= 8'd0;
        wrerr_q[take_entry]      <= 16'd0;
        erased_q[take_entry]     <= 16'd0;
      end
      if (header) begin
        slot_id_q[header_entry]     <= header_slot_id;
        alloc_count_q[header_entry] <= header_alloc_count;
        status_q[header_entry]      <= header_status;
        flags_q[header_entry]       <= header_flags;
      end
      if (refuse) begin
        done_q[header_entry] <= 1'b1;
        end_q[header_entry]  <= cycle;
      end
      if (abort) begin
        status_q[abort_entry] <= CM_ST_ABORTED;
        flags_q[abort_entry]  <= flags_q[abort_entry] | (8'd1 << CM_CF_ABORTED);
      end
      if (done_fire) begin
        done_q[done_entry] <= 1'b1;
        end_q[done_entry] <= cycle;
        wrerr_q[done_entry] <= wr_done_wrerr;
        erased_q[done_entry] <= wr_done_erased;
        flags_q[done_entry]  <= flags_q[done_entry] | done_flags |
            ((abort && (abort_entry == done_entry)) ? (8'd1 << CM_CF_ABORTED) : 8'd0);
      end
      if (posted) begin
        valid_q[current_q] <= 1'b0;
      end
    end
  end

  // QUEUE SPACE
  wire [15:0] queue_fill = cq_tail - cq_head;
  wire queue_space = queue_fill < {7'd0, cfg_cq_size};
  wire [8:0] queue_slot = cq_tail[8:0] & (cfg_cq_size - 9'd1);

  // ENTRY IMAGE
  reg [255:0] image;

  always @(*) begin
    image = 256'd0;
    image[15:0] = slot_id_q[current_q];
    image[23:16] = status_q[current_q];
    image[28:24] = alloc_count_q[current_q];
    image[47:32] = ring_index_q[current_q];
    image[71:64] = flags_q[current_q];
    image[111:96] = wrerr_q[current_q];
    image[143:128] = erased_q[current_q];
    image[191:160] = start_q[current_q];
    image[223:192] = end_q[current_q];
  end

  // WRITER HANDSHAKE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= C_IDLE;
      current_q <= {ENTRY_W{1'b0}};
      current_start_q <= 32'd0;
      addr_q    <= 40'd0;
      data_q    <= 256'd0;
    end else if (clear) begin
      state_q <= C_IDLE;
    end else begin
      case (state_q)
        C_IDLE: begin
          if (order_valid) begin
            current_q <= order_out;
            current_start_q <= start_q[order_out];
            state_q <= C_WAIT;
          end
        end
        C_WAIT: begin
          if (queue_space) begin
            addr_q  <= {cfg_cq_base[39:5] + {26'd0, queue_slot}, 5'd0};
            data_q  <= image;
            state_q <= C_SEND;
          end
        end
        C_SEND: begin
          if (ctl_cqe_ready) begin
            state_q <= C_RESPONSE;
          end
        end
        C_RESPONSE: begin
          if (wr_cqe_done) begin
            state_q <= C_IDLE;
          end
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  // ABORTED SLOTS STILL ZERO-FILLING
  reg [ENTRIES-1:0] aborted;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      aborted[entry] = flags_q[entry][CM_CF_ABORTED];
    end
  end

  // OUTPUTS
  // A completion entry whose own write fails is still counted, and nothing is retried.
  wire unused_cqe_err = wr_cqe_err;

  assign entry_free = !valid_q[take_entry];
  assign ctl_cqe_valid = (state_q == C_SEND);
  assign ctl_cqe_addr = addr_q;
  assign ctl_cqe_data = data_q;
  assign cq_post = posted;
  assign cq_duration = cycle - current_start_q;
  assign slot_busy = |valid_q;
  assign zfill_busy = |(valid_q & ~done_q & aborted);
  assign cq_wait = (state_q == C_WAIT) && !queue_space;

endmodule
