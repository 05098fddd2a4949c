module cm_formal_tpdrain (
    clk,
    rst_n,
    ctl_tab,
    ctl_abort,
    bank_ctx_valid,
    bank_ctx,
    dt_llr_valid,
    dt_llr_kind,
    dt_llr_chk,
    grant,
    take
);

  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;
  localparam integer PRBS = 6;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  input wire clk;
  input wire rst_n;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [1:0] bank_ctx_valid;
  input wire [2*WR_CTX_W-1:0] bank_ctx;
  input wire dt_llr_valid;
  input wire [1:0] dt_llr_kind;
  input wire [CM_CHK_W-1:0] dt_llr_chk;
  input wire grant;
  input wire take;

  // UNIT UNDER PROOF
  // The LLR data and the side counts do not reach the control, so they are tied off.
  wire dt_llr_ready;
  wire req_valid;
  wire [8:0] req_len;
  wire [WR_TAG_W-1:0] req_tag;

  cm_wr_tp #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_tp (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (1'b0),
      .ctl_tab       (ctl_tab),
      .ctl_abort     (ctl_abort),
      .bank_ctx_valid(bank_ctx_valid),
      .bank_ctx      (bank_ctx),
      .dt_llr_valid  (dt_llr_valid),
      .dt_llr_ready  (dt_llr_ready),
      .dt_llr_kind   (dt_llr_kind),
      .dt_llr_chk    (dt_llr_chk),
      .dt_llr_data   ({(CM_TP_LANES * 64) {1'b0}}),
      .dt_llr_sat    (16'd0),
      .dt_llr_zero   (16'd0),
      .dt_llr_flags  (8'd0),
      .ev_head_valid (),
      .ev_head_ctx   (),
      .ev_head_alloc (),
      .ev_head_j     (),
      .ev_side_valid (),
      .ev_side_ctx   (),
      .ev_side_alloc (),
      .ev_side_j     (),
      .ev_side_sat   (),
      .ev_side_zero  (),
      .ev_side_flags (),
      .req_valid     (req_valid),
      .req_addr      (),
      .req_len       (req_len),
      .req_tag       (req_tag),
      .grant         (grant),
      .take          (take),
      .beat_data     (),
      .beat_strb     (),
      .busy          ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // HEAD RECORD
  wire head_bank = dt_llr_chk[CM_CHK_BANK];
  wire [4:0] head_alloc = dt_llr_chk[CM_CHK_ALLOC_LO+:5];
  wire [CM_BANK_W-1:0] bank_tab = head_bank ? ctl_tab[CM_BANK_W+:CM_BANK_W]
      : ctl_tab[0+:CM_BANK_W];

  reg [CM_AR_W-1:0] rec;
  integer a;

  always @(*) begin
    rec = {CM_AR_W{1'b0}};
    for (a = 0; a < ALLOCS; a = a + 1) begin
      if (head_alloc == a[4:0]) rec = bank_tab[CM_SR_W+a*CM_AR_W+:CM_AR_W];
    end
  end

  wire [8:0] rec_nprb = rec[CM_AR_NPRB_LO+:9];
  wire [3:0] rec_qm = rec[CM_AR_QM_LO+:4];
  wire [14:0] rec_chunk = rec[CM_AR_CHUNK_LO+:15];

  // ENVIRONMENT
  // Heads name a validated allocation of 1 to PRBS PRBs, whose chunk is 12 N Qm bytes. The
  // demapper sends a chunk's data items while REs are left and then its side item. The
  // arbiter grants only an offered burst, once the beats of the previous one have gone or
  // with its last beat, and takes only a beat of a granted burst.
  wire [2:0] state = u_tp.state_q;
  wire [12:0] re_left = u_tp.re_left_q;
  wire [8:0] push_left = u_tp.u_burst.push_q;
  wire beat_valid = push_left != 9'd0;
  wire data_phase = state == 3'd3;

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (dt_llr_valid && dt_llr_kind == CM_KIND_HEAD) begin
      assume (head_alloc < ALLOCS);
      assume (rec_nprb != 9'd0 && rec_nprb <= PRBS);
      assume (rec_qm == 4'd1 || rec_qm == 4'd2 || rec_qm == 4'd4 || rec_qm == 4'd6
          || rec_qm == 4'd8);
      assume (rec_chunk == rec_nprb * 12 * rec_qm);
    end
    if (data_phase && dt_llr_valid) begin
      assume (dt_llr_kind == CM_KIND_DATA || dt_llr_kind == CM_KIND_EXP);
      if (dt_llr_kind == CM_KIND_DATA) assume (re_left != 13'd0);
      if (dt_llr_kind == CM_KIND_EXP) assume (re_left == 13'd0);
    end
    if (grant) assume (req_valid && (!beat_valid || (push_left == 9'd1 && take)));
    if (take) assume (beat_valid);
  end

  // OWN CYCLES OF A KEPT CHUNK
  // A cycle is the writer's own unless an item is taken, the demapper has no item for the
  // data phase, a burst is offered or a granted beat waits for the write port.
  localparam integer GAP = `TPDRAIN_GAP;

  wire kept = (state != 3'd0 && !u_tp.drop_q) || !u_tp.pl_idle || u_tp.bf_out_valid;
  wire moving = (dt_llr_valid && dt_llr_ready) || (data_phase && !dt_llr_valid) || req_valid
      || beat_valid;
  reg [4:0] own_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= 5'd0;
    end else begin
      own_q <= (kept && !moving) ? own_q + 5'd1 : 5'd0;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_q && rst_n) assert (own_q <= GAP);
  end

  // HELPER INVARIANTS
  // The beats that the planner still has to hand out are those in the FIFO and those the
  // window will emit from the bytes it holds and the REs still to come.
  wire [15:0] plan_beats = u_tp.u_burst.left_q + {7'd0, push_left};
  wire [2:0] fifo_beats = u_tp.bf_count;
  wire [3:0] qm = u_tp.qm_q;
  wire [6:0] fill = u_tp.fill_q;
  wire [19:0] future_bytes = {13'd0, fill} + {7'd0, re_left} * {16'd0, qm};
  wire [15:0] future_beats = future_bytes[18:3] + {15'd0, future_bytes[2:0] != 3'd0};
  wire calc = state == 3'd1 || state == 3'd2;

  always @(*) begin
    if (!init_q && rst_n) begin
      assert (state <= 3'd3);
      assert ({29'd0, fifo_beats} <= WR_TP_FIFO_DEPTH && push_left <= 9'd4);
      assert ({13'd0, fifo_beats} >= push_left[2:0] && push_left[8:3] == 6'd0);
      assert ({6'd0, u_tp.owed_q} == push_left);
      if (req_valid) assert ({13'd0, fifo_beats} >= {7'd0, req_len} + {7'd0, push_left});
      if (calc || u_tp.drop_q) assert (plan_beats == 16'd0 && fifo_beats == 3'd0);
      if (calc && !u_tp.drop_q) assert (u_tp.chunk_q == re_left * qm);
      if ((calc || data_phase) && !u_tp.drop_q) begin
        assert (qm == 4'd1 || qm == 4'd2 || qm == 4'd4 || qm == 4'd6 || qm == 4'd8);
        assert (re_left <= 13'd72);
      end
      if (data_phase && !u_tp.drop_q) begin
        assert (fill <= 7'd71);
        assert (plan_beats == {13'd0, fifo_beats} + future_beats);
      end
      if (state == 3'd0) assert (plan_beats == {13'd0, fifo_beats});
      if (!data_phase || u_tp.drop_q) assert (fill < 7'd8);
      if (state == 3'd0 && !u_tp.drop_q) assert (fill == 7'd0);
    end
  end

`ifdef COVER
  always @(*) begin
    if (!init_q && rst_n) cover (own_q == GAP && req_valid && req_tag[WR_TAG_END]);
  end
`endif

endmodule
