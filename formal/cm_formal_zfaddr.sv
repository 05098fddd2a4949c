module cm_formal_zfaddr (
    clk,
    rst_n,
    ctl_clear,
    ctx_ar,
    ctx_ndone,
    ctx_jdone,
    ctx_tpmask,
    ctx_zf_pend,
    grant,
    take,
    track_sym,
    track_prb,
    track_byte
);

  localparam integer ANTENNAS = 8;
  localparam integer ALLOCS = 24;
  localparam integer PRBS = 6;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"

  localparam integer SLOTS = WR_CTX * ALLOCS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [SLOTS*CM_AR_W-1:0] ctx_ar;
  input wire [SLOTS*9-1:0] ctx_ndone;
  input wire [SLOTS*4-1:0] ctx_jdone;
  input wire [SLOTS*13-1:0] ctx_tpmask;
  input wire [SLOTS-1:0] ctx_zf_pend;
  input wire grant;
  input wire take;

  // One byte of the allocation, chosen when its pass starts
  input wire [3:0] track_sym;
  input wire [8:0] track_prb;
  input wire [31:0] track_byte;

  // UNIT UNDER PROOF
  wire ev_add_valid;
  wire ev_done_valid;
  wire req_valid;

  cm_wr_zf #(
      .ANTENNAS(ANTENNAS),
      .ALLOCS  (ALLOCS)
  ) u_zf (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_clear    (ctl_clear),
      .ctx_ar       (ctx_ar),
      .ctx_ndone    (ctx_ndone),
      .ctx_jdone    (ctx_jdone),
      .ctx_tpmask   (ctx_tpmask),
      .ctx_zf_pend  (ctx_zf_pend),
      .ev_add_valid (ev_add_valid),
      .ev_add_ctx   (),
      .ev_add_alloc (),
      .ev_add_bytes (),
      .ev_add_layer (),
      .ev_done_valid(ev_done_valid),
      .ev_done_ctx  (),
      .ev_done_alloc(),
      .pending      (),
      .req_valid    (req_valid),
      .req_addr     (),
      .req_len      (),
      .req_tag      (),
      .grant        (grant),
      .take         (take),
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
    assume (!ctl_clear);
  end

  // PASS AND TRACKED BYTE
  // Every pass of the unit is checked, each with a byte of its allocation chosen freely
  // when the pass starts. The record and progress are those the unit took in its last
  // idle cycle, and they are those of a validated allocation: N from 1 to PRBS, S from 1
  // to 13, the chunk path done with PRBs below ndone on every symbol and with symbols
  // below jdone of PRB ndone (or with the symbols set in tpmask), and a zero-filled
  // allocation's byte count below 2^24. The chunk size is free.
  wire [2:0] state = u_zf.state_q;
  wire in_pass = state != 3'd0;
  wire pass_start = state == 3'd0 && ctx_zf_pend != {SLOTS{1'b0}};
  reg [3:0] sym_q;
  reg [8:0] prb_q;
  reg [31:0] byte_q;

  always @(posedge clk) begin
    if (pass_start) begin
      sym_q  <= track_sym;
      prb_q  <= track_prb;
      byte_q <= track_byte;
    end
  end

  wire [CM_AR_W-1:0] rec = u_zf.rec_q;
  wire [8:0] track_ndone = u_zf.ndone_q;
  wire [3:0] track_jdone = u_zf.jdone_q;
  wire [12:0] track_tpmask = u_zf.tpmask_q;
  wire rec_zfill = rec[CM_AR_ZFILL];
  wire rec_tp = rec[CM_AR_TP];
  wire [8:0] rec_n = rec[CM_AR_NPRB_LO+:9];
  wire [3:0] rec_s = rec[CM_AR_NSYM_LO+:4];
  wire [14:0] rec_chunk = rec[CM_AR_CHUNK_LO+:15];
  wire [31:0] rec_count = rec[CM_AR_COUNT_LO+:32];


  always @(*) begin
    if (!init_q && in_pass) begin
      if (rec_zfill) begin
        assume (rec_count[31:WR_BYTES_W] == 0);
        assume (byte_q < rec_count);
      end else begin
        assume (rec_n >= 9'd1 && rec_n <= PRBS);
        assume (rec_s >= 4'd1 && rec_s <= 4'd13);
`ifndef STEPS
        assume (track_ndone <= rec_n && track_jdone <= rec_s);
        assume (track_ndone != rec_n || track_jdone == 4'd0);
        assume (sym_q < rec_s);
        assume (rec_tp || prb_q < rec_n);
`endif
      end
    end
  end

  // Whether the chunk path has written the tracked byte. A CP-OFDM allocation is laid out
  // symbol-major, chunk j N + n holding PRB n of data symbol j, a DFT-s-OFDM allocation
  // has one chunk per symbol, and a zero-filled allocation is one range of bytes.
  wire written = rec_zfill ? 1'b0 : rec_tp ? track_tpmask[sym_q]
      : (prb_q < track_ndone) || (prb_q == track_ndone && sym_q < track_jdone);

  // LOADS OF THE PASS
  // A range covers the tracked byte when it holds the byte's chunk: the chunks j N + first
  // to j N + N - 1 of symbol j hold PRBs first to N - 1 of that symbol.
  wire load = ev_add_valid;
  wire [3:0] load_sym = u_zf.j_q;
  wire [8:0] load_prb = track_ndone + {8'd0, load_sym < track_jdone};  // first PRB
  wire load_covers = rec_zfill ? byte_q < {8'd0, u_zf.bytes_q}
      : rec_tp ? sym_q == load_sym : sym_q == load_sym && prb_q >= load_prb;
  reg loaded_q;  // the current symbol has been loaded
  reg [3:0] cover_q;  // loads that covered the tracked byte

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q  <= 1'b0;
      cover_q   <= 4'd0;
    end else begin
      if (pass_start) cover_q <= 4'd0;
      if (state == 3'd0) loaded_q <= 1'b0;
      else if (state == 3'd5 && !(u_zf.rec_zfill || u_zf.j_q + 4'd1 >= u_zf.rec_s)) begin
        loaded_q <= 1'b0;
      end
      else if (load) loaded_q <= 1'b1;
      if (in_pass && load && load_covers) begin
        cover_q <= cover_q + 4'd1;
      end
    end
  end

  // Range arithmetic of the current symbol
  wire [3:0] j = u_zf.j_q;
  wire [8:0] first = track_ndone + {8'd0, j < track_jdone};
  wire skip = rec_zfill ? rec_count == 32'd0 : rec_tp ? track_tpmask[j] : first >= rec_n;
  wire [12:0] jn = rec_zfill ? 13'd0 : rec_tp ? {9'd0, j}
      : {9'd0, j} * {4'd0, rec_n} + {4'd0, first};
  wire [8:0] nrem = rec_zfill ? 9'd0 : rec_tp ? 9'd1 : rec_n - first;

`ifdef STEPS
  // OWN CYCLES OF A PASS
  // The arbiter grants only an offered burst, once the beats of the previous one have
  // gone or with its last beat, and takes only a waiting beat. A cycle of the pass with
  // no request up and no beat waiting is the unit's own, and a pass spends at most five
  // of them per data symbol (one for a zero-filled allocation). The count needs neither the
  // range arithmetic nor the record's sizes beyond N and S, so their rules are left out.
  wire beat_valid = u_zf.pl_beat_valid;
  wire [8:0] beats_left = u_zf.u_burst.push_q;
  reg [6:0] own_q;

  always @(*) begin
    if (!init_q) begin
      if (grant) assume (req_valid && (beats_left == 9'd0 || (beats_left == 9'd1 && take)));
      if (take) assume (beat_valid);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_q <= 7'd0;
    else if (pass_start) own_q <= 7'd0;
    else if (in_pass && !req_valid && !beat_valid) own_q <= own_q + 7'd1;
  end

  wire [3:0] syms = rec_zfill ? 4'd1 : rec_s;
  wire [6:0] own_base = 7'd5 * {3'd0, j};
  wire [6:0] own_step = state == 3'd1 ? 7'd0 : state == 3'd2 ? 7'd1 : state == 3'd3 ? 7'd2
      : state == 3'd4 ? 7'd3 : 7'd4;

  always @(*) begin
    if (!init_q) begin
      if (state != 3'd4) assert (u_zf.planner_idle);
      if (in_pass) begin
        assert (rec_zfill ? j == 4'd0 : j < rec_s);
        assert (state <= 3'd6);
        if (state == 3'd6) assert (own_q <= 7'd5 * {3'd0, syms});
        else assert (own_q <= own_base + own_step);
      end
    end
  end

`ifdef COVER
  // A one-symbol pass that writes a range and spends the whole bound
  always @(*) begin
    if (!init_q) cover (state == 3'd6 && !rec_zfill && rec_s == 4'd1 && !skip && own_q == 7'd5);
  end
`endif
`else
  // HELPER INVARIANTS
  // While a pass runs, its symbol counter is in range, and each register of the range
  // arithmetic in chunks holds its value for the current symbol once the step that writes
  // it has passed. The tracked byte has been covered once for each loaded symbol that is
  // its own and unwritten.
  wire own = rec_zfill ? loaded_q : (sym_q < j) || (sym_q == j && loaded_q);

  always @(*) begin
    if (!init_q) begin
      if (in_pass) begin
        assert (rec_zfill ? j == 4'd0 : j < rec_s);
        assert (state <= 3'd6);
        if (state >= 3'd2) begin
          assert (u_zf.skip_q == skip);
          assert (u_zf.jn_q == jn && u_zf.nrem_q == nrem);
        end
        if (state <= 3'd3) assert (!loaded_q);
        else assert (loaded_q == !skip);
        assert (cover_q == {3'd0, own && !written});
      end
    end
  end

  // PROPERTIES
  // Every range of the pass is whole chunks of the allocation: for symbol j of a CP-OFDM
  // allocation chunks j N + first to j N + N - 1, with first below N, for a DFT-s-OFDM
  // one chunk j of an unwritten symbol, and for a zero-filled allocation all its bytes
  // from the base. When the pass ends the tracked byte was covered exactly once if the
  // chunk path had not written it, and never if it had. The step from chunks to bytes
  // (offset and size times the chunk size) is left to the unit's two products, because
  // matching them against copies here made the induction too slow.
  always @(*) begin
    if (!init_q) begin
      if (in_pass && load) begin
        if (rec_zfill) begin
          assert (u_zf.off_q == 28'd0 && {8'd0, u_zf.bytes_q} == rec_count);
        end else begin
          assert (load_sym < rec_s);
          if (rec_tp) begin
            assert (!track_tpmask[load_sym]);
            assert (u_zf.jn_q == {9'd0, load_sym} && u_zf.nrem_q == 9'd1);
          end else begin
            assert (load_prb < rec_n);
            assert (u_zf.jn_q == {9'd0, load_sym} * {4'd0, rec_n} + {4'd0, load_prb});
            assert (u_zf.nrem_q == rec_n - load_prb);
          end
        end
      end
      if (in_pass && ev_done_valid) begin
        assert (cover_q == (written ? 4'd0 : 4'd1));
      end
    end
  end

`endif

endmodule
