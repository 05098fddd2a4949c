module cm_miter_wr_tp (
    clk,
    rst_n,
    ctl_clear,
    ctl_tab,
    ctl_abort,
    bank_ctx_valid,
    bank_ctx,
    dt_llr_valid,
    dt_llr_kind,
    dt_llr_chk,
    dt_llr_data,
    dt_llr_sat,
    dt_llr_zero,
    dt_llr_flags,
    grant,
    take
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;
  localparam integer BEAT = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer EV_W = 1 + WR_CTX_W + 5 + 4 + 1 + WR_CTX_W + 5 + 4 + 16 + 16 + 8;
  localparam integer REQ_W = 1 + 40 + 9 + WR_TAG_W + DW + BEAT + 1;
  localparam [2:0] ST_DATA = 3'd3;
  localparam [2:0] ST_IDLE = 3'd0;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire [1:0] bank_ctx_valid;
  input wire [2*WR_CTX_W-1:0] bank_ctx;
  input wire dt_llr_valid;
  input wire [1:0] dt_llr_kind;
  input wire [CM_CHK_W-1:0] dt_llr_chk;
  input wire [CM_TP_LANES*64-1:0] dt_llr_data;
  input wire [15:0] dt_llr_sat;
  input wire [15:0] dt_llr_zero;
  input wire [7:0] dt_llr_flags;
  input wire grant;
  input wire take;

  // OUTPUTS OF BOTH COPIES
  wire gold_ready;
  wire gate_ready;
  wire [EV_W-1:0] gold_ev;
  wire [EV_W-1:0] gate_ev;
  wire [REQ_W-1:0] gold_req;
  wire [REQ_W-1:0] gate_req;

  cm_wr_tp #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
      .ctl_tab       (ctl_tab),
      .ctl_abort     (ctl_abort),
      .bank_ctx_valid(bank_ctx_valid),
      .bank_ctx      (bank_ctx),
      .dt_llr_valid  (dt_llr_valid),
      .dt_llr_ready  (gold_ready),
      .dt_llr_kind   (dt_llr_kind),
      .dt_llr_chk    (dt_llr_chk),
      .dt_llr_data   (dt_llr_data),
      .dt_llr_sat    (dt_llr_sat),
      .dt_llr_zero   (dt_llr_zero),
      .dt_llr_flags  (dt_llr_flags),
      .ev_head_valid (gold_ev[0]),
      .ev_head_ctx   (gold_ev[1+:WR_CTX_W]),
      .ev_head_alloc (gold_ev[1+WR_CTX_W+:5]),
      .ev_head_j     (gold_ev[6+WR_CTX_W+:4]),
      .ev_side_valid (gold_ev[10+WR_CTX_W]),
      .ev_side_ctx   (gold_ev[11+WR_CTX_W+:WR_CTX_W]),
      .ev_side_alloc (gold_ev[11+2*WR_CTX_W+:5]),
      .ev_side_j     (gold_ev[16+2*WR_CTX_W+:4]),
      .ev_side_sat   (gold_ev[20+2*WR_CTX_W+:16]),
      .ev_side_zero  (gold_ev[36+2*WR_CTX_W+:16]),
      .ev_side_flags (gold_ev[52+2*WR_CTX_W+:8]),
      .req_valid     (gold_req[0]),
      .req_addr      (gold_req[1+:40]),
      .req_len       (gold_req[41+:9]),
      .req_tag       (gold_req[50+:WR_TAG_W]),
      .grant         (grant),
      .take          (take),
      .beat_data     (gold_req[50+WR_TAG_W+:DW]),
      .beat_strb     (gold_req[50+WR_TAG_W+DW+:BEAT]),
      .busy          (gold_req[50+WR_TAG_W+DW+BEAT])
  );

  cm_wr_tp_mutant #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
      .ctl_tab       (ctl_tab),
      .ctl_abort     (ctl_abort),
      .bank_ctx_valid(bank_ctx_valid),
      .bank_ctx      (bank_ctx),
      .dt_llr_valid  (dt_llr_valid),
      .dt_llr_ready  (gate_ready),
      .dt_llr_kind   (dt_llr_kind),
      .dt_llr_chk    (dt_llr_chk),
      .dt_llr_data   (dt_llr_data),
      .dt_llr_sat    (dt_llr_sat),
      .dt_llr_zero   (dt_llr_zero),
      .dt_llr_flags  (dt_llr_flags),
      .ev_head_valid (gate_ev[0]),
      .ev_head_ctx   (gate_ev[1+:WR_CTX_W]),
      .ev_head_alloc (gate_ev[1+WR_CTX_W+:5]),
      .ev_head_j     (gate_ev[6+WR_CTX_W+:4]),
      .ev_side_valid (gate_ev[10+WR_CTX_W]),
      .ev_side_ctx   (gate_ev[11+WR_CTX_W+:WR_CTX_W]),
      .ev_side_alloc (gate_ev[11+2*WR_CTX_W+:5]),
      .ev_side_j     (gate_ev[16+2*WR_CTX_W+:4]),
      .ev_side_sat   (gate_ev[20+2*WR_CTX_W+:16]),
      .ev_side_zero  (gate_ev[36+2*WR_CTX_W+:16]),
      .ev_side_flags (gate_ev[52+2*WR_CTX_W+:8]),
      .req_valid     (gate_req[0]),
      .req_addr      (gate_req[1+:40]),
      .req_len       (gate_req[41+:9]),
      .req_tag       (gate_req[50+:WR_TAG_W]),
      .grant         (grant),
      .take          (take),
      .beat_data     (gate_req[50+WR_TAG_W+:DW]),
      .beat_strb     (gate_req[50+WR_TAG_W+DW+:BEAT]),
      .busy          (gate_req[50+WR_TAG_W+DW+BEAT])
  );

  // RESET IN THE FIRST CYCLE
  // Registers without a reset start at any value, the same in both copies.
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
      assume (u_gold.bank_q == u_gate.bank_q);
      assume (u_gold.ctx_q == u_gate.ctx_q);
      assume (u_gold.alloc_q == u_gate.alloc_q);
      assume (u_gold.j_q == u_gate.j_q);
      assume (u_gold.qm_q == u_gate.qm_q);
      assume (u_gold.chunk_q == u_gate.chunk_q);
      assume (u_gold.base_q == u_gate.base_q);
      assume (u_gold.off_q == u_gate.off_q);
      assume (u_gold.win_q == u_gate.win_q);
      assume (u_gold.u_beats.mem_q[0] == u_gate.u_beats.mem_q[0]);
      assume (u_gold.u_beats.mem_q[1] == u_gate.u_beats.mem_q[1]);
      assume (u_gold.u_beats.mem_q[2] == u_gate.u_beats.mem_q[2]);
      assume (u_gold.u_beats.mem_q[3] == u_gate.u_beats.mem_q[3]);
      assume (u_gold.u_beats.mem_q[4] == u_gate.u_beats.mem_q[4]);
      assume (u_gold.u_beats.mem_q[5] == u_gate.u_beats.mem_q[5]);
    end
  end

  // EQUAL OUTPUTS
  // Every output is compared in every cycle after the reset.
  always @(*) begin
    if (!init_q) begin
      assert (gold_ready == gate_ready);
      assert (gold_ev == gate_ev);
      assert (gold_req == gate_req);
    end
  end

  // STRENGTHENING
  // The copies hold the same state but for drop_q, which may differ only while the writer
  // waits for a head with fewer bytes than a beat in its window. Outside the data phase,
  // and in a dropped chunk, the window holds fewer bytes than a beat, so it emits nothing.
  always @(*) begin
    if (!init_q) begin
      assert (u_gold.state_q == u_gate.state_q);
      assert (u_gold.fill_q == u_gate.fill_q);
      assert (u_gold.mask_q == u_gate.mask_q);
      assert (u_gold.re_left_q == u_gate.re_left_q);
      assert (u_gold.bank_q == u_gate.bank_q);
      assert (u_gold.ctx_q == u_gate.ctx_q);
      assert (u_gold.alloc_q == u_gate.alloc_q);
      assert (u_gold.j_q == u_gate.j_q);
      assert (u_gold.qm_q == u_gate.qm_q);
      assert (u_gold.chunk_q == u_gate.chunk_q);
      assert (u_gold.base_q == u_gate.base_q);
      assert (u_gold.off_q == u_gate.off_q);
      assert (u_gold.win_q == u_gate.win_q);
      assert (u_gold.owed_q == u_gate.owed_q);
      assert (u_gold.u_burst.addr_q == u_gate.u_burst.addr_q);
      assert (u_gold.u_burst.left_q == u_gate.u_burst.left_q);
      assert (u_gold.u_burst.total_q == u_gate.u_burst.total_q);
      assert (u_gold.u_burst.push_q == u_gate.u_burst.push_q);
      assert (u_gold.u_burst.idx_q == u_gate.u_burst.idx_q);
      assert (u_gold.u_burst.first_strb_q == u_gate.u_burst.first_strb_q);
      assert (u_gold.u_burst.last_strb_q == u_gate.u_burst.last_strb_q);
      assert (u_gold.u_beats.wr_ptr_q == u_gate.u_beats.wr_ptr_q);
      assert (u_gold.u_beats.rd_ptr_q == u_gate.u_beats.rd_ptr_q);
      assert (u_gold.u_beats.count_q == u_gate.u_beats.count_q);
      assert (u_gold.u_beats.mem_q[0] == u_gate.u_beats.mem_q[0]);
      assert (u_gold.u_beats.mem_q[1] == u_gate.u_beats.mem_q[1]);
      assert (u_gold.u_beats.mem_q[2] == u_gate.u_beats.mem_q[2]);
      assert (u_gold.u_beats.mem_q[3] == u_gate.u_beats.mem_q[3]);
      assert (u_gold.u_beats.mem_q[4] == u_gate.u_beats.mem_q[4]);
      assert (u_gold.u_beats.mem_q[5] == u_gate.u_beats.mem_q[5]);
      assert ((u_gold.drop_q == u_gate.drop_q)
          || ((u_gold.state_q == ST_IDLE) && (u_gold.fill_q < BEAT)));
      assert ((u_gold.state_q == ST_DATA) && !u_gold.drop_q || (u_gold.fill_q < BEAT));
      assert ((u_gate.state_q == ST_DATA) && !u_gate.drop_q || (u_gate.fill_q < BEAT));
    end
  end

endmodule
