module cm_formal_burst (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire load,
    input wire [39:0] load_addr,
    input wire [14:0] load_bytes,
    input wire grant,
    input wire take
);

  localparam integer BEAT = 8;  // bytes per beat at ANTENNAS = 8
  localparam integer MAX_BYTES = 384;  // 12 REs of four layers at 8 bits per LLR

  // UNIT UNDER PROOF
  wire idle;
  wire req_valid;
  wire [39:0] req_addr;
  wire [8:0] req_len;
  wire req_last;
  wire beat_valid;
  wire [5:0] beat_idx;
  wire [BEAT-1:0] beat_strb;
  wire beat_end;

  cm_wr_burst #(
      .BEAT   (BEAT),
      .MAXLEN (256),
      .BYTES_W(15),
      .IDX_W  (6)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .load      (load),
      .load_addr (load_addr),
      .load_bytes(load_bytes),
      .grant     (grant),
      .take      (take),
      .idle      (idle),
      .req_valid (req_valid),
      .req_addr  (req_addr),
      .req_len   (req_len),
      .req_last  (req_last),
      .beat_valid(beat_valid),
      .beat_idx  (beat_idx),
      .beat_strb (beat_strb),
      .beat_end  (beat_end)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // REFERENCE OF THE LOADED RANGE
  reg busy_q;
  reg [39:0] start_q;  // first byte
  reg [14:0] bytes_q;
  reg [6:0] total_q;  // beats of the range
  reg [6:0] granted_q;  // beats granted so far
  reg [6:0] taken_q;  // beats taken so far
  reg [8:0] pending_q;  // granted beats not yet taken
  reg [15:0] sum_q;  // strobed bytes so far

  wire [39:0] start_beat = {start_q[39:3], 3'b000};
  wire [15:0] span = {13'd0, start_q[2:0]} + {1'b0, bytes_q} + 16'd7;
  reg [3:0] strobe_count;
  reg [BEAT-1:0] strobe_want;
  integer lane;

  always @(*) begin
    strobe_count = 4'd0;
    for (lane = 0; lane < BEAT; lane = lane + 1) begin
      strobe_count = strobe_count + {3'd0, beat_strb[lane]};
      strobe_want[lane] = ({taken_q, 3'b000} + lane >= {13'd0, start_q[2:0]})
          && ({taken_q, 3'b000} + lane < {13'd0, start_q[2:0]} + {1'b0, bytes_q});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      granted_q <= 7'd0;
      taken_q   <= 7'd0;
      pending_q <= 9'd0;
      sum_q     <= 16'd0;
    end else if (clear) begin
      busy_q    <= 1'b0;
      granted_q <= 7'd0;
      taken_q   <= 7'd0;
      pending_q <= 9'd0;
      sum_q     <= 16'd0;
    end else if (load) begin
      busy_q    <= 1'b1;
      start_q   <= load_addr;
      bytes_q   <= load_bytes;
      total_q   <= 7'(({13'd0, load_addr[2:0]} + {1'b0, load_bytes} + 16'd7) >> 3);
      granted_q <= 7'd0;
      taken_q   <= 7'd0;
      pending_q <= 9'd0;
      sum_q     <= 16'd0;
    end else begin
      if (grant) granted_q <= granted_q + req_len[6:0];
      if (take) begin
        taken_q <= taken_q + 7'd1;
        sum_q   <= sum_q + {12'd0, strobe_count};
        if (beat_end) busy_q <= 1'b0;
      end
      pending_q <= pending_q + (grant ? req_len : 9'd0) - (take ? 9'd1 : 9'd0);
    end
  end

  // ENVIRONMENT
  // The chunk scheduler loads an idle planner with a legal chunk, the arbiter grants an
  // offered burst once the previous one has pushed its beats, and beats are taken in order.
  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (rst_n && !init_q) begin
      if (load) begin
        assume (idle && !busy_q && !clear);
        assume (load_bytes != 15'd0 && load_bytes <= MAX_BYTES[14:0]);
        assume (!grant && !take);
      end
      if (grant) assume (req_valid && (pending_q == 9'd0 || (pending_q == 9'd1 && take)));
      if (take) assume (pending_q != 9'd0);
    end
  end

  // HELPER INVARIANTS
  // They tie the planner's own registers to the reference, so that induction closes.
  wire [15:0] covered = ({9'd0, taken_q} << 3) < span - 16'd7 ? ({9'd0, taken_q} << 3) : span - 16'd7;
  wire [15:0] end_byte = span - 16'd8;

  always @(*) begin
    if (rst_n && !init_q && !clear) begin
      if (busy_q) begin
        assert (u_burst.total_q == {9'd0, total_q});
        assert (u_burst.left_q == {9'd0, total_q - granted_q});
        assert (u_burst.addr_q == start_beat + {30'd0, granted_q, 3'b000});
        assert (u_burst.idx_q == taken_q[5:0]);
        assert (u_burst.push_q == pending_q);
        assert (u_burst.first_strb_q == 8'hff << start_q[2:0]);
        assert (u_burst.last_strb_q == 8'hff >> (3'd7 - end_byte[2:0]));
        assert ({2'd0, taken_q} + pending_q == {2'd0, granted_q} && granted_q <= total_q);
        assert (total_q != 7'd0 && total_q <= 7'd49 && bytes_q != 15'd0 && bytes_q <= MAX_BYTES[14:0]);
        assert (pending_q <= 9'd49);
        assert (total_q == 7'(span >> 3));
        assert (sum_q == (taken_q == 7'd0 ? 16'd0 : covered - {13'd0, start_q[2:0]}));
      end else begin
        assert (u_burst.left_q == 16'd0 && u_burst.push_q == 9'd0);
        assert (pending_q == 9'd0);
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q && !clear && busy_q) begin
      assert (beat_valid == (pending_q != 9'd0));
      if (req_valid) begin
        assert (req_addr == start_beat + {30'd0, granted_q, 3'b000});  // contiguous bursts
        assert ({1'b0, req_addr[11:0]} + {1'b0, req_len, 3'b000} <= 13'd4096);  // inside a page
        assert (req_len != 9'd0 && {2'd0, granted_q} + req_len <= {2'd0, total_q});
        assert (req_last == ({2'd0, granted_q} + req_len == {2'd0, total_q}));
      end
      assert (req_valid == (granted_q != total_q));
      if (take) begin
        assert (beat_idx == taken_q[5:0]);
        assert (beat_strb == strobe_want);  // exactly the bytes of the range
        assert (beat_end == (taken_q + 7'd1 == total_q));
        if (beat_end) begin
          assert (sum_q + {12'd0, strobe_count} == {1'b0, bytes_q});  // chunk size in total
        end
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (take && beat_end && start_q[11:3] == 9'h1f0 && bytes_q == 15'd200);
  end
`endif

endmodule
