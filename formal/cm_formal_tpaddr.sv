module cm_formal_tpaddr (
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
    grant,
    take
);

  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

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
  input wire grant;
  input wire take;

  // UNIT UNDER PROOF
  // The LLR data and the side counts do not reach the addresses, so they are tied off.
  wire dt_llr_ready;
  wire req_valid;

  cm_wr_tp #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_tp (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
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
      .req_len       (),
      .req_tag       (),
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

  // EXPECTED CHUNK AT THE HEAD
  // The record is picked by a compare chain of its own rather than the unit's indexed
  // part select.
  wire head_bank = dt_llr_chk[CM_CHK_BANK];
  wire [4:0] head_alloc = dt_llr_chk[CM_CHK_ALLOC_LO+:5];
  wire [3:0] head_j = dt_llr_chk[CM_CHK_J_LO+:4];
  wire [CM_BANK_W-1:0] bank_tab = head_bank ? ctl_tab[CM_BANK_W+:CM_BANK_W]
      : ctl_tab[0+:CM_BANK_W];
  wire take_head = u_tp.take_head;
  wire [2:0] state = u_tp.state_q;

  reg [CM_AR_W-1:0] rec;
  integer a;

  always @(*) begin
    rec = {CM_AR_W{1'b0}};
    for (a = 0; a < ALLOCS; a = a + 1) begin
      if (head_alloc == a[4:0]) rec = bank_tab[CM_SR_W+a*CM_AR_W+:CM_AR_W];
    end
  end

  // REFERENCE
  // The reference loads under the unit's own enables and starts equal to it, so the two
  // are equal in every cycle, as in wr_chunk_addr.
  reg [4:0] ref_alloc;
  reg [3:0] ref_j;
  reg [14:0] ref_chunk;
  reg [39:0] ref_base;
  reg [18:0] ref_off;

  always @(posedge clk) begin
    if (take_head) begin
      ref_alloc <= head_alloc;
      ref_j <= head_j;
      ref_chunk <= rec[CM_AR_CHUNK_LO+:15];
      ref_base <= rec[CM_AR_LLRBASE_LO+:40];
    end
    if (state == 3'd1) ref_off <= {15'd0, ref_j} * {4'd0, ref_chunk};
  end

  wire ref_equal = u_tp.alloc_q == ref_alloc && u_tp.j_q == ref_j && u_tp.chunk_q == ref_chunk
      && u_tp.base_q == ref_base && u_tp.off_q == ref_off;

  // ENVIRONMENT
  // A head names one of the table's allocations, and writes are granted only while
  // offered.
  always @(*) begin
    if (init_q) assume (!rst_n && ref_equal);
    else assume (rst_n);
    if (dt_llr_valid && dt_llr_kind == CM_KIND_HEAD) assume (head_alloc < ALLOCS);
    if (grant) assume (req_valid);
  end

  // HELPER INVARIANTS
  // Every register equals its reference in every cycle, and the offset is the product
  // once the first calculation cycle has passed.
  always @(*) begin
    assert (ref_equal);
    if (rst_n && !init_q && state == 3'd2) assert (ref_off == {15'd0, ref_j} * {4'd0, ref_chunk});
  end

  // PROPERTIES
  // A kept head's chunk is loaded into the planner at base + j x chunk with the chunk's
  // size, from the record as it stood when the head was taken.
  wire load = u_tp.u_burst.load;

  always @(*) begin
    if (rst_n && !init_q && !ctl_clear && load) begin
      assert (u_tp.u_burst.load_addr == ref_base + {21'd0, {15'd0, ref_j} * {4'd0, ref_chunk}});
      assert (u_tp.u_burst.load_bytes == ref_chunk);
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (load && ref_alloc == 5'd9 && ref_j == 4'd3 && ref_chunk == 15'd48);
  end
`endif

endmodule
