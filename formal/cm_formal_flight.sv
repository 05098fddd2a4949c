module cm_formal_flight (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    bank_ctx_valid,
    bank_ctx,
    rd_full,
    rd_job,
    grant,
    take
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;
  localparam integer FLIGHT_MAX = 8;  // four address stages and four image slots
  localparam integer OWN_GAP = 4;  // own cycles in a row while a chunk is in flight

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  localparam integer JOB_W = 58 + 16 * LAYERS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [1:0] bank_ctx_valid;
  input wire [2*WR_CTX_W-1:0] bank_ctx;
  input wire rd_full;
  input wire [JOB_W-1:0] rd_job;
  input wire grant;
  input wire take;

  // UNITS UNDER PROOF
  wire ev_chunk_valid;
  wire img_valid;
  wire img_full;
  wire [39:0] img_addr;
  wire [14:0] img_bytes;
  wire [WR_CTX_W-1:0] img_ctx;
  wire [4:0] img_alloc;
  wire req_valid;
  wire [WR_TAG_W-1:0] req_tag;

  cm_wr_sched #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .ctl_abort         (ctl_abort),
      .bank_ctx_valid    (bank_ctx_valid),
      .bank_ctx          (bank_ctx),
      .rd_buf            (),
      .rd_release        (),
      .rd_full           (rd_full),
      .rd_data           ({(12 * LAYERS * 64) {1'b0}}),
      .rd_job            (rd_job),
      .wr_prb_retire     (),
      .wr_prb_retire_bank(),
      .ev_chunk_valid    (ev_chunk_valid),
      .ev_chunk_ctx      (),
      .ev_chunk_alloc    (),
      .ev_chunk_j        (),
      .ev_chunk_erase    (),
      .ev_chunk_flags    (),
      .ev_chunk_sat      (),
      .ev_chunk_zero     (),
      .ev_tp_prb_valid   (),
      .ev_prb_valid      (),
      .ev_prb_ctx        (),
      .ev_last_valid     (),
      .ev_last_ctx       (),
      .img_valid         (img_valid),
      .img_full          (img_full),
      .img_addr          (img_addr),
      .img_bytes         (img_bytes),
      .img_ctx           (img_ctx),
      .img_alloc         (img_alloc),
      .img_data          (),
      .busy              ()
  );

  cm_wr_img #(
      .ANTENNAS(ANTENNAS)
  ) u_img (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl_clear(ctl_clear),
      .img_valid(img_valid),
      .img_full (img_full),
      .img_addr (img_addr),
      .img_bytes(img_bytes),
      .img_ctx  (img_ctx),
      .img_alloc(img_alloc),
      .img_data ({((384 + ANTENNAS) * 8) {1'b0}}),
      .req_valid(req_valid),
      .req_addr (),
      .req_len  (),
      .req_tag  (req_tag),
      .grant    (grant),
      .take     (take),
      .beat_data(),
      .beat_strb(),
      .busy     ()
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

  // ENVIRONMENT
  // Validated chunks are 1 to 384 bytes. The arbiter grants only an offered burst, once
  // the beats of the previous one have gone or with its last beat, and takes only a
  // waiting beat.
  wire [1:0] rd_slot = u_img.img_rd_q;
  wire [8:0] push_left[0:WR_IMG_SLOTS-1];
  wire beat_valid = u_img.pl_beat_valid[rd_slot];
  wire [8:0] beats_left = push_left[rd_slot];

  genvar g;
  generate
    for (g = 0; g < WR_IMG_SLOTS; g = g + 1) begin : g_slot
      assign push_left[g] = u_img.g_plan[g].u_burst.push_q;
    end
  endgenerate

  always @(*) begin
    if (!init_q) begin
      assume (!ctl_clear);
      if (img_valid) assume (img_bytes != 15'd0 && img_bytes <= 15'd384);
      if (grant) assume (req_valid && (!beat_valid || (beats_left == 9'd1 && take)));
      if (take) assume (beat_valid);
    end
  end

  // CHUNKS IN FLIGHT
  // A chunk is in flight from its issue to the grant of its last burst, which is where
  // the context's count of chunks waiting for the write port steps down.
  wire last_grant = grant && req_tag[WR_TAG_END];
  reg [4:0] flight_q;
  reg [2:0] own_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= 5'd0;
      own_q <= 3'd0;
    end else begin
      flight_q <= flight_q + {4'd0, ev_chunk_valid} - {4'd0, last_grant};
      own_q <= (flight_q != 5'd0 && !req_valid && !beat_valid) ? own_q + 3'd1 : 3'd0;
    end
  end

  // BURSTS PER CHUNK
  // A chunk of at most 384 bytes is cut only at a 4 KB page, so it takes one burst or two.
  reg [1:0] bursts_q[0:WR_IMG_SLOTS-1];
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < WR_IMG_SLOTS; b = b + 1) bursts_q[b] <= 2'd0;
    end else begin
      for (b = 0; b < WR_IMG_SLOTS; b = b + 1) begin
        if (u_img.img_load && u_img.img_wr_q == b) bursts_q[b] <= 2'd0;
        else if (grant && u_img.img_gr_q == b && bursts_q[b] != 2'd3) bursts_q[b] <= bursts_q[b] + 2'd1;
      end
    end
  end

  always @(*) begin
    if (!init_q) begin
      assert (flight_q <= FLIGHT_MAX);
      assert (own_q <= OWN_GAP);
      for (b = 0; b < WR_IMG_SLOTS; b = b + 1) assert (bursts_q[b] <= 2'd2);
    end
  end

`ifdef HELP
  // HELPERS
  // The image slots hold a run of chunks from the read pointer to the write pointer. The
  // slot at the grant pointer and every later full slot have all their beats still to
  // grant, and only the slot being read can have beats granted and not pushed. A chunk
  // leaves the count when its last burst is granted, which moves the grant pointer one
  // slot past the read pointer until the last beat is pushed.
  wire [1:0] wr_slot = u_img.img_wr_q;
  wire [1:0] gr_slot = u_img.img_gr_q;
  wire [WR_IMG_SLOTS-1:0] full = u_img.img_full_q;
  wire [2:0] stages = {2'd0, u_sched.s1_v_q} + {2'd0, u_sched.s2_v_q} + {2'd0, u_sched.s3_v_q}
      + {2'd0, u_sched.s4_v_q};
  wire [2:0] slots = {2'd0, full[0]} + {2'd0, full[1]} + {2'd0, full[2]} + {2'd0, full[3]};
  wire [1:0] granted = gr_slot - rd_slot;
  wire [2:0] top_stage = u_sched.s4_v_q ? 3'd4 : u_sched.s3_v_q ? 3'd3 : u_sched.s2_v_q ? 3'd2
      : u_sched.s1_v_q ? 3'd1 : 3'd0;
  wire [15:0] left[0:WR_IMG_SLOTS-1];
  wire [15:0] total[0:WR_IMG_SLOTS-1];
  wire [5:0] index[0:WR_IMG_SLOTS-1];
  wire [8:0] page_off[0:WR_IMG_SLOTS-1];  // beat offset of the next burst in its 4 KB page

  generate
    for (g = 0; g < WR_IMG_SLOTS; g = g + 1) begin : g_help
      assign left[g]  = u_img.g_plan[g].u_burst.left_q;
      assign total[g] = u_img.g_plan[g].u_burst.total_q;
      assign index[g] = u_img.g_plan[g].u_burst.idx_q;
      assign page_off[g] = u_img.g_plan[g].u_burst.addr_q[11:3];
    end
  endgenerate

  integer h;
  reg [1:0] from_rd;

  always @(*) begin
    if (!init_q) begin
      assert ({2'd0, flight_q} == {2'd0, stages} + {2'd0, slots} - {3'd0, granted});
      assert (wr_slot == rd_slot + slots[1:0]);
      assert (granted <= 2'd1);
      if (granted == 2'd1) assert (full[rd_slot] && left[rd_slot] == 16'd0);
      if (full[gr_slot]) assert (left[gr_slot] != 16'd0);
      if (slots == 3'd0) assert (own_q + 3'd1 <= top_stage || (own_q == 3'd0 && stages == 3'd0));
      for (h = 0; h < WR_IMG_SLOTS; h = h + 1) begin
        from_rd = h[1:0] - rd_slot;
        assert (full[h] == ({1'b0, from_rd} < slots));
        if (!full[h]) assert (left[h] == 16'd0 && push_left[h] == 9'd0);
        if (full[h]) begin
          assert (left[h] <= total[h] && total[h] != 16'd0 && total[h] <= 16'd49);
          assert ({10'd0, index[h]} + {7'd0, push_left[h]} + left[h] == total[h]);
        end
        if (full[h] && h[1:0] != rd_slot) begin
          assert (left[h] == total[h] && push_left[h] == 9'd0 && index[h] == 6'd0);
        end
        if (full[h] && h[1:0] == rd_slot) assert (left[h] != 16'd0 || push_left[h] != 9'd0);
        if (full[h] && bursts_q[h] == 2'd0) assert (left[h] == total[h]);
        if (full[h] && bursts_q[h] == 2'd1 && left[h] != 16'd0) assert (page_off[h] == 9'd0);
        if (full[h] && bursts_q[h] == 2'd2) assert (left[h] == 16'd0);
      end
    end
  end
`endif

`ifdef COVER
  always @(*) begin
    if (!init_q) begin
      cover (flight_q == FLIGHT_MAX && grant);
      cover (own_q == OWN_GAP);
    end
  end
`endif

endmodule
