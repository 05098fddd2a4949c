module cm_formal_cq (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire [39:5] cfg_cq_base,
    input wire [ 8:0] cfg_cq_size,
    input wire [15:0] cq_head,
    input wire [15:0] cq_tail,
    input wire        take,
    input wire [ 1:0] take_entry,
    input wire        header,
    input wire        refuse,
    input wire [ 1:0] header_entry,
    input wire        abort,
    input wire [ 1:0] abort_entry,
    input wire        wr_done_valid,
    input wire [ 1:0] wr_done_slot,
    input wire        grant,
    input wire        take_beat,
    input wire        resp_valid,
    input wire        resp_err,
    input wire        watch
);

  localparam integer ANTENNAS = 8;
  localparam integer ENTRY_W = 2;
  localparam integer ENTRIES = 1 << ENTRY_W;
  localparam integer OWN_GAP = 14;  // cycles of its own from wr_done to the entry's request

  `include "cm_defs.vh"
  `include "cm_wr.vh"

  // UNITS UNDER PROOF
  wire entry_free;
  wire wr_done_ready;
  wire ctl_cqe_valid;
  wire ctl_cqe_ready;
  wire [39:0] ctl_cqe_addr;
  wire [255:0] ctl_cqe_data;
  wire wr_cqe_done;
  wire wr_cqe_err;
  wire cq_wait;
  wire req_valid;

  cm_ctl_cq #(
      .ENTRY_W(ENTRY_W)
  ) u_cq (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .cycle          (32'd0),
      .cfg_cq_base    (cfg_cq_base),
      .cfg_cq_size    (cfg_cq_size),
      .cq_head        (cq_head),
      .cq_tail        (cq_tail),
      .take           (take),
      .take_entry     (take_entry),
      .take_cycle     (32'd0),
      .take_ring_index(16'd0),
      .entry_free     (entry_free),
      .header         (header),
      .refuse         (refuse),
      .header_entry   (header_entry),
      .header_slot_id (16'd0),
      .header_alloc_count(5'd0),
      .header_status  (8'd0),
      .header_flags   (8'd0),
      .abort          (abort),
      .abort_entry    (abort_entry),
      .wr_done_valid  (wr_done_valid),
      .wr_done_ready  (wr_done_ready),
      .wr_done_slot   (wr_done_slot),
      .wr_done_wrerr  (16'd0),
      .wr_done_erased (16'd0),
      .wr_done_flags  (8'd0),
      .ctl_cqe_valid  (ctl_cqe_valid),
      .ctl_cqe_ready  (ctl_cqe_ready),
      .ctl_cqe_addr   (ctl_cqe_addr),
      .ctl_cqe_data   (ctl_cqe_data),
      .wr_cqe_done    (wr_cqe_done),
      .wr_cqe_err     (wr_cqe_err),
      .cq_post        (),
      .cq_duration    (),
      .slot_busy      (),
      .zfill_busy     (),
      .cq_wait        (cq_wait)
  );

  cm_wr_cqe #(
      .ANTENNAS(ANTENNAS)
  ) u_cqe (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (clear),
      .ctl_cqe_valid(ctl_cqe_valid),
      .ctl_cqe_ready(ctl_cqe_ready),
      .ctl_cqe_addr (ctl_cqe_addr),
      .ctl_cqe_data (ctl_cqe_data),
      .wr_cqe_done  (wr_cqe_done),
      .wr_cqe_err   (wr_cqe_err),
      .resp_valid   (resp_valid),
      .resp_tag     ({1'b0, WR_SRC_CQE[2:0], {WR_CTX_W{1'b0}}, 5'd0}),
      .resp_err     (resp_err),
      .req_valid    (req_valid),
      .req_addr     (),
      .req_len      (),
      .req_tag      (),
      .grant        (grant),
      .take         (take_beat),
      .beat_data    (),
      .beat_strb    ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // CONTROL SIDE
  // A slot is taken only into a free entry, and its refusal or its wr_done names a taken
  // entry that has not finished. wr_done holds its slot until the handshake, and a refusal
  // never names the slot that wr_done offers.
  wire [ENTRIES-1:0] valid = u_cq.valid_q;
  wire [ENTRIES-1:0] done = u_cq.done_q;
  reg done_held_q;
  reg [ENTRY_W-1:0] done_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_held_q <= 1'b0;
      done_slot_q <= {ENTRY_W{1'b0}};
    end else begin
      done_held_q <= wr_done_valid && !wr_done_ready;
      done_slot_q <= wr_done_slot;
    end
  end

  always @(*) begin
    if (!init_q) begin
      assume (!clear);
      if (take) assume (entry_free);
      if (refuse) assume (valid[header_entry] && !done[header_entry]);
      if (refuse) assume (!(wr_done_valid && header_entry == wr_done_slot));
      if (refuse) assume (!(take && header_entry == take_entry));
      if (wr_done_valid) assume (valid[wr_done_slot] && !done[wr_done_slot]);
      if (wr_done_valid) assume (!(take && take_entry == wr_done_slot));
      if (done_held_q) assume (wr_done_valid && wr_done_slot == done_slot_q);
    end
  end

  // WRITE PORT
  // Grants go only to an offered burst once the previous one has pushed its beats, a beat
  // is taken only while one is pending, and the entry's response follows its last beat.
  always @(*) begin
    if (!init_q) begin
      if (grant) assume (req_valid && u_cqe.u_burst.push_q == 9'd0);
      if (take_beat) assume (u_cqe.u_burst.push_q != 9'd0);
      if (resp_valid) assume (u_cq.state_q == 2'd3 && !u_cqe.cqe_busy_q && !u_cqe.cqe_done_q);
    end
  end

  // PROPERTIES
  // The done handshake waits only on a refusal in the same cycle. From it to the watched
  // entry's write request at most OWN_GAP cycles pass that are neither spent with the
  // queue full nor spent waiting for the response of an earlier entry, and at most
  // ENTRIES - 1 earlier entries are written first.
  reg armed_q;
  reg [ENTRY_W-1:0] armed_entry_q;
  reg [5:0] own_q;
  reg [2:0] ahead_q;

  wire watch_now = wr_done_valid && wr_done_ready && watch && !armed_q;
  wire reached = armed_q && req_valid && u_cq.current_q == armed_entry_q;
  wire other_wait = (cq_wait) || (u_cq.state_q == 2'd3);
  wire passed = armed_q && u_cq.order_pop && u_cq.order_out != armed_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      armed_entry_q <= {ENTRY_W{1'b0}};
      own_q <= 6'd0;
      ahead_q <= 3'd0;
    end else if (watch_now) begin
      armed_q <= 1'b1;
      armed_entry_q <= wr_done_slot;
      own_q <= 6'd0;
      ahead_q <= 3'd0;
    end else if (reached) begin
      armed_q <= 1'b0;
    end else if (armed_q) begin
      own_q <= own_q + {5'd0, !other_wait};
      ahead_q <= ahead_q + {2'd0, passed};
    end
  end

  // Helpers: each finished entry sits exactly once in the order FIFO or is the one being
  // written, and the watched entry's cost to go is three own cycles for every entry up to
  // and including it, plus what is left of the entry in hand.
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_WAIT = 2'd1;
  localparam [1:0] C_SEND = 2'd2;

  wire [2:0] order_count = u_cq.u_order.count_q;
  wire [1:0] order_rd = u_cq.u_order.rd_ptr_q;
  wire in_hand = u_cq.state_q != C_IDLE;
  reg [2:0] held[0:ENTRIES-1];
  reg [2:0] watched_at;  // FIFO position of the watched entry, 4 when not in the FIFO
  reg [4:0] cost;
  integer e, k;

  always @(*) begin
    watched_at = 3'd4;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      held[e] = {2'd0, in_hand && u_cq.current_q == e};
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (k < order_count && u_cq.u_order.mem_q[(order_rd+k)%ENTRIES] == e) begin
          held[e] = held[e] + 3'd1;
        end
      end
    end
    for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
      if (k < order_count && u_cq.u_order.mem_q[(order_rd+k)%ENTRIES] == armed_entry_q) begin
        watched_at = k[2:0];
      end
    end
    case (u_cq.state_q)
      C_WAIT: cost = 5'd2;
      C_SEND: cost = 5'd1;
      default: cost = 5'd0;
    endcase
    if (watched_at != 3'd4) cost = cost + 5'd3 * {2'd0, watched_at} + 5'd3;
  end

  always @(*) begin
    if (!init_q) begin
`ifndef COVER
      assert (order_count <= ENTRIES);
      assert (u_cq.u_order.wr_ptr_q == (order_rd + order_count) % ENTRIES);
      for (e = 0; e < ENTRIES; e = e + 1) begin
        assert (held[e] == {2'd0, valid[e] && done[e]});
      end
      if (u_cq.state_q != 2'd3) assert (!u_cqe.cqe_busy_q && u_cqe.cqe_idle);
      assert (u_cqe.cqe_busy_q || u_cqe.cqe_idle);
      assert (u_cqe.u_burst.push_q <= 9'd4 && u_cqe.u_burst.left_q <= 7'd4);
      if (armed_q) begin
        assert (held[armed_entry_q] == 3'd1);
        assert (watched_at != 3'd4 || (in_hand && u_cq.current_q == armed_entry_q));
        if (watched_at == 3'd4) assert (u_cq.state_q == C_WAIT || u_cq.state_q == C_SEND || req_valid);
        assert ({2'd0, own_q} + {3'd0, cost} <= OWN_GAP);
        assert ({2'd0, ahead_q} + {3'd0, watched_at == 3'd4 ? 3'd0 : watched_at} <= ENTRIES - 1);
      end
`endif
    end
  end

  always @(*) begin
    if (!init_q) begin
      if (wr_done_valid && u_cq.run_q && !refuse) assert (wr_done_ready);
      if (armed_q) begin
`ifdef COVER
        cover (reached && ahead_q == 3'd1);
`else
        assert (own_q <= OWN_GAP);
        assert (ahead_q <= ENTRIES - 1);
`endif
      end
    end
  end

endmodule
