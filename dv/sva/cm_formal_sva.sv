// W SETS READ BY THE COMBINER
module cm_formal_comb_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_clear,
    input wire        sol_w_we,
    input wire        sol_w_set,
    input wire        sol_w_sc_we,
    input wire        sol_w_sc_set,
    input wire [15:0] sol_w_sc_tag_seq,
    input wire [15:0] sol_commit_count,
    input wire [15:0] comb_release_count,
    input wire        exp_accept,
    input wire        data_accept,
    input wire [15:0] next_seq_q
);

  // Sequence number each set holds, and whether it is intact since its commit
  reg [15:0] held_q[0:1];
  reg [1:0] intact_q;
  reg [15:0] seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intact_q <= 2'b00;
    end else if (ctl_clear) begin
      intact_q <= 2'b00;
    end else begin
      if (sol_w_we) intact_q[sol_w_set] <= 1'b0;
      if (sol_w_sc_we) begin
        intact_q[sol_w_sc_set] <= 1'b1;
        held_q[sol_w_sc_set]   <= sol_w_sc_tag_seq;
      end
    end
  end

  always @(posedge clk) begin
    if (exp_accept) seq_q <= next_seq_q;
  end

  wire [15:0] read_seq = exp_accept ? next_seq_q : seq_q;
  wire [15:0] read_ahead = sol_commit_count - read_seq;
  wire [15:0] read_held = read_seq - comb_release_count;

  // Counters jump back at a soft reset, so checks that look back skip the cycle after it.
  reg clear_late_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_late_q <= 1'b0;
    else clear_late_q <= ctl_clear;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || clear_late_q);

  a_read_committed :
  assert property (exp_accept || data_accept |-> read_ahead != 16'd0 && !read_ahead[15]);
  a_read_unreleased :
  assert property (exp_accept || data_accept |-> read_held < 16'd2);
  a_read_intact :
  assert property (exp_accept || data_accept |->
      intact_q[read_seq[0]] && held_q[read_seq[0]] == read_seq);

endmodule

// COLUMNS OF A COMMITTED W SET
module cm_formal_solve_sva #(
    parameter integer ANTENNAS = 64
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        ctl_clear,
    input wire                        sol_w_we,
    input wire [$clog2(ANTENNAS)-1:0] sol_w_ant,
    input wire                        sol_w_sc_we,
    input wire                        sol_w_sc_erase,
    input wire [                15:0] sol_commit_count,
    input wire [                15:0] comb_release_count
);

  reg [ANTENNAS-1:0] written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {ANTENNAS{1'b0}};
    end else if (ctl_clear || sol_w_sc_we) begin
      written_q <= {ANTENNAS{1'b0}};
    end else if (sol_w_we) begin
      written_q[sol_w_ant] <= 1'b1;
    end
  end

  wire [15:0] in_use = sol_commit_count - comb_release_count;

  // Counters jump back at a soft reset, so checks that look back skip the cycle after it.
  reg clear_late_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_late_q <= 1'b0;
    else clear_late_q <= ctl_clear;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || clear_late_q);

  // The last column may be written in the commit cycle.
  a_commit_after_columns :
  assert property (sol_w_sc_we && !sol_w_sc_erase |->
      &(written_q | ({{(ANTENNAS - 1) {1'b0}}, sol_w_we} << sol_w_ant)));
  a_write_free_set :
  assert property (sol_w_we || sol_w_sc_we |-> in_use < 16'd2);
  a_commit_step :
  assert property (##1 sol_commit_count == $past(sol_commit_count)
      || sol_commit_count == $past(sol_commit_count) + 16'd1);

endmodule

// RELEASE OF AN ABORTED BANK
module cm_formal_ctl_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire [1:0] ctl_abort,
    input wire       go_live,
    input wire       go_live_bank,
    input wire       live_bank,
    input wire       cmd_issued,
    input wire       wr_prb_retire,
    input wire       wr_prb_retire_bank,
    input wire [1:0] wr_abort_ack,
    input wire [1:0] tpd_bank_busy
);

  reg [15:0] open_q[0:1];
  reg [1:0] acked_q;
  wire [1:0] settled;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q[bank]  <= 16'd0;
          acked_q[bank] <= 1'b0;
        end else if (clear || (go_live && go_live_bank == bank)) begin
          open_q[bank]  <= 16'd0;
          acked_q[bank] <= 1'b0;
        end else begin
          open_q[bank] <= open_q[bank] + (cmd_issued && live_bank == bank)
              - (wr_prb_retire && wr_prb_retire_bank == bank);
          if (ctl_abort[bank] && wr_abort_ack[bank]) acked_q[bank] <= 1'b1;
        end
      end

      assign settled[bank] = ctl_abort[bank] && (acked_q[bank] || wr_abort_ack[bank])
          && open_q[bank] == 16'd0 && !tpd_bank_busy[bank];

      a_release_in_one :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          settled[bank] |=> !ctl_abort[bank]);
    end
  endgenerate

endmodule

// DEADLINE TO ABORT
// A running bank whose slot has been sent, whose deadline is set and reached, and whose
// done is not presented aborts after at most three such cycles.
module cm_formal_deadline_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire [1:0] late
);

  reg [2:0] late_q[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) late_q[bank] <= 3'd0;
        else if (clear || !late[bank]) late_q[bank] <= 3'd0;
        else if (late_q[bank] != 3'd7) late_q[bank] <= late_q[bank] + 3'd1;
      end

      a_abort_after_deadline :
      assert property (@(posedge clk) disable iff (!rst_n || clear) late_q[bank] <= 3'd3);
    end
  endgenerate

endmodule

// BYTES OF ONE PLANNED RANGE
module cm_formal_burst_sva #(
    parameter integer BEAT    = 64,
    parameter integer BYTES_W = 24,
    parameter integer IDX_W   = 16
) (
    input wire               clk,
    input wire               rst_n,
    input wire               clear,
    input wire               load,
    input wire [       39:0] load_addr,
    input wire [BYTES_W-1:0] load_bytes,
    input wire               grant,
    input wire               take,
    input wire               req_valid,
    input wire [       39:0] req_addr,
    input wire [        8:0] req_len,
    input wire [   BEAT-1:0] beat_strb,
    input wire               beat_end
);

  localparam integer BEAT_W = $clog2(BEAT);

  reg [39:0] start_q;
  reg [31:0] bytes_q;
  reg [31:0] granted_q;
  reg [31:0] taken_q;
  reg [31:0] sum_q;
  reg busy_q;

  wire [39:0] start_beat = {start_q[39:BEAT_W], {BEAT_W{1'b0}}};
  reg [31:0] strobe_count;
  reg [BEAT-1:0] strobe_want;
  integer lane;

  always @(*) begin
    strobe_count = 32'd0;
    for (lane = 0; lane < BEAT; lane = lane + 1) begin
      strobe_count = strobe_count + beat_strb[lane];
      strobe_want[lane] = (taken_q * BEAT + lane >= start_q[BEAT_W-1:0])
          && (taken_q * BEAT + lane < start_q[BEAT_W-1:0] + bytes_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (clear) begin
      busy_q <= 1'b0;
    end else if (load) begin
      busy_q    <= 1'b1;
      start_q   <= load_addr;
      bytes_q   <= load_bytes;
      granted_q <= 32'd0;
      taken_q   <= 32'd0;
      sum_q     <= 32'd0;
    end else begin
      if (grant) granted_q <= granted_q + req_len;
      if (take) begin
        taken_q <= taken_q + 32'd1;
        sum_q   <= sum_q + strobe_count;
        if (beat_end) busy_q <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear || !busy_q || load);

  a_burst_contiguous :
  assert property (grant |-> req_valid && req_addr == start_beat + granted_q * BEAT);
  a_burst_in_page :
  assert property (grant |-> req_addr[11:0] + req_len * BEAT <= 4096);
  a_strobe_exact :
  assert property (take |-> beat_strb == strobe_want);
  a_bytes_total :
  assert property (take && beat_end |-> sum_q + strobe_count == bytes_q);

endmodule

// ADDRESS OF EACH CHUNK
// The chunk of an allocation for the staged PRB and symbol sits at base + (j N + n) x
// chunk, where j counts the data symbols of its bitmap below the staged symbol and n is
// the PRB less the allocation's first PRB.
module cm_formal_chunk_addr_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_clear,
    input wire        load,
    input wire [39:0] load_addr,
    input wire [14:0] load_bytes,
    input wire [13:0] bitmap,
    input wire [ 8:0] prb0,
    input wire [ 8:0] n_prb,
    input wire [14:0] chunk,
    input wire [39:0] base,
    input wire [ 8:0] job_prb,
    input wire [ 3:0] job_sym
);

  wire [13:0] below = bitmap & ((14'd1 << job_sym) - 14'd1);
  wire [8:0] n = job_prb - prb0;
  reg [3:0] j;
  reg [3:0] syms;
  integer t;

  always @(*) begin
    j = 4'd0;
    syms = 4'd0;
    for (t = 0; t < 14; t = t + 1) begin
      j = j + {3'd0, below[t]};
      syms = syms + {3'd0, bitmap[t]};
    end
  end

  wire [47:0] offset = ({44'd0, j} * {39'd0, n_prb} + {39'd0, n}) * {33'd0, chunk};

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_chunk_addr :
  assert property (load |-> {8'd0, load_addr} == {8'd0, base} + offset);
  a_chunk_bytes :
  assert property (load |-> load_bytes == chunk);
  a_chunk_inside :
  assert property (load |-> n < n_prb && j < syms);

endmodule

// CHUNKS OF A STAGED SYMBOL
module cm_formal_chunk_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_clear,
    input wire [ 1:0] ctl_abort,
    input wire        job_bank,
    input wire        job_live,
    input wire [23:0] cand,
    input wire        start,
    input wire        finish,
    input wire        ev_chunk_valid,
    input wire [ 4:0] ev_chunk_alloc
);

  reg [23:0] issued_q;
  reg live_q;
  reg [4:0] lowest;
  integer a;

  always @(*) begin
    lowest = 5'd0;
    for (a = 23; a >= 0; a = a - 1) begin
      if (cand[a] && !issued_q[a]) lowest = a[4:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 24'd0;
      live_q   <= 1'b0;
    end else if (ctl_clear || start) begin
      issued_q <= 24'd0;
      live_q   <= job_live;
    end else begin
      if (!job_live) live_q <= 1'b0;
      if (ev_chunk_valid) issued_q[ev_chunk_alloc] <= 1'b1;
    end
  end

  // Counters jump back at a soft reset, so checks that look back skip the cycle after it.
  reg clear_late_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_late_q <= 1'b0;
    else clear_late_q <= ctl_clear;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || clear_late_q);

  a_chunk_not_aborted :
  assert property (ev_chunk_valid |-> !ctl_abort[job_bank]);
  a_chunk_once :
  assert property (ev_chunk_valid |-> cand[ev_chunk_alloc] && !issued_q[ev_chunk_alloc]);
  a_chunk_lowest_first :
  assert property (ev_chunk_valid |-> ev_chunk_alloc == lowest);
  a_chunk_all_issued :
  assert property (finish && live_q && job_live |-> issued_q == cand);

endmodule

// H~ BUFFER OWNERSHIP
module cm_formal_hbuf_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_clear,
    input wire [7:0] busy,
    input wire       alloc,
    input wire [2:0] alloc_idx,
    input wire       hwr_en,
    input wire [2:0] hwr_set,
    input wire       handover,
    input wire [2:0] handover_idx,
    input wire       gram_hrd_en,
    input wire [2:0] gram_hrd_set,
    input wire       sol_hrd_en,
    input wire [2:0] sol_hrd_set,
    input wire       free,
    input wire [2:0] free_idx
);

  reg [7:0] owner_cond;  // allocated, written by conditioning
  reg [7:0] owner_down;  // handed to the Gram array, until solve frees it

  // One-hot masks that stay known while an index is unknown and its strobe is low
  wire [7:0] alloc_bit = alloc ? (8'd1 << alloc_idx) : 8'd0;
  wire [7:0] handover_bit = handover ? (8'd1 << handover_idx) : 8'd0;
  wire [7:0] free_bit = free ? (8'd1 << free_idx) : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_cond <= 8'd0;
      owner_down <= 8'd0;
    end else if (ctl_clear) begin
      owner_cond <= 8'd0;
      owner_down <= 8'd0;
    end else begin
      owner_cond <= (owner_cond | alloc_bit) & ~handover_bit;
      owner_down <= (owner_down | handover_bit) & ~free_bit;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_hbuf_alloc_free :
  assert property (alloc |-> !owner_cond[alloc_idx] && !owner_down[alloc_idx]);
  a_hbuf_write_owned :
  assert property (hwr_en |-> owner_cond[hwr_set]);
  a_hbuf_handover_owned :
  assert property (handover |-> owner_cond[handover_idx]);
  a_hbuf_busy :
  assert property (busy == (owner_cond | owner_down));
  a_hbuf_gram_read_owned :
  assert property (gram_hrd_en |-> owner_down[gram_hrd_set]);
  a_hbuf_solve_read_owned :
  assert property (sol_hrd_en |-> owner_down[sol_hrd_set]);
  a_hbuf_free_owned :
  assert property (free |-> owner_down[free_idx]);

endmodule

// H~ ENTRIES HELD BY THE GRAM ARRAY
module cm_formal_gram_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_clear,
    input wire       take,
    input wire [2:0] take_idx,
    input wire       pass,
    input wire [2:0] pass_idx,
    input wire       hrd_en,
    input wire [2:0] hrd_set
);

  reg [7:0] held_q;

  // One-hot masks that stay known while an index is unknown and its strobe is low
  wire [7:0] take_bit = take ? (8'd1 << take_idx) : 8'd0;
  wire [7:0] pass_bit = pass ? (8'd1 << pass_idx) : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 8'd0;
    end else if (ctl_clear) begin
      held_q <= 8'd0;
    end else begin
      held_q <= (held_q | take_bit) & ~pass_bit;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_gram_take_new :
  assert property (take |-> !held_q[take_idx]);
  a_gram_read_held :
  assert property (hrd_en |-> held_q[hrd_set]);
  a_gram_pass_held :
  assert property (pass |-> held_q[pass_idx]);

endmodule

// H~ ENTRIES HELD BY THE SOLVER
module cm_formal_solve_hbuf_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_clear,
    input wire       head,
    input wire [2:0] head_idx,
    input wire       hrd_en,
    input wire [2:0] hrd_set,
    input wire       free,
    input wire [2:0] free_idx
);

  reg [7:0] held_q;

  // One-hot masks that stay known while an index is unknown and its strobe is low
  wire [7:0] head_bit = head ? (8'd1 << head_idx) : 8'd0;
  wire [7:0] free_bit = free ? (8'd1 << free_idx) : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 8'd0;
    end else if (ctl_clear) begin
      held_q <= 8'd0;
    end else begin
      held_q <= (held_q | head_bit) & ~free_bit;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_solve_head_new :
  assert property (head |-> !held_q[head_idx]);
  a_solve_read_held :
  assert property (hrd_en |-> held_q[hrd_set]);
  a_solve_free_held :
  assert property (free |-> held_q[free_idx]);

endmodule

// SETS THROUGH THE CHOLESKY ARRAY
module cm_formal_chol_order_sva #(
    parameter integer LAYERS = 16,
    parameter integer INFO_W = 135
) (
    input wire              clk,
    input wire              rst_n,
    input wire              ctl_clear,
    input wire              in_head,
    input wire [INFO_W-1:0] in_info,
    input wire              out_valid,
    input wire              out_take,
    input wire [       1:0] out_kind,
    input wire [INFO_W-1:0] out_info
);

  localparam [7:0] LAST_ITEM = LAYERS[7:0];
  localparam [1:0] KIND_HEAD = 2'd0;
  localparam [1:0] KIND_DATA = 2'd2;

  wire out_head = out_take && out_kind == KIND_HEAD;

  // Records of the heads taken and not yet sent, oldest first
  reg [INFO_W-1:0] held_q[0:7];
  reg [3:0] held_count_q;
  reg [7:0] out_item_q;
  integer h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= 4'd0;
      out_item_q   <= 8'd0;
    end else if (ctl_clear) begin
      held_count_q <= 4'd0;
      out_item_q   <= 8'd0;
    end else begin
      if (out_take) out_item_q <= (out_item_q == LAST_ITEM) ? 8'd0 : out_item_q + 8'd1;
      if (out_head) begin
        for (h = 0; h < 7; h = h + 1) held_q[h] <= held_q[h+1];
      end
      if (in_head) held_q[held_count_q[2:0]-{2'd0, out_head}] <= in_info;
      held_count_q <= held_count_q + {3'd0, in_head} - {3'd0, out_head};
    end
  end

  // Counters jump back at a soft reset, so checks that look back skip the cycle after it.
  reg clear_late_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_late_q <= 1'b0;
    else clear_late_q <= ctl_clear;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || clear_late_q);

  a_chol_set_order :
  assert property (out_head |-> held_count_q != 4'd0 && out_info == held_q[0]);
  a_chol_sets_held :
  assert property (held_count_q <= 4'd5);
  a_chol_out_frame :
  assert property (out_valid |-> out_kind == ((out_item_q == 8'd0) ? KIND_HEAD : KIND_DATA));

endmodule

// SOLVER HEADS, AND COMMITS AFTER THE H~ FREES
module cm_formal_solve_retire_sva (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire free,
    input wire commit,
    input wire head,
    input wire store_head
);

  reg [15:0] freed_q;
  reg [15:0] committed_q;
  wire [15:0] ahead = freed_q - committed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q     <= 16'd0;
      committed_q <= 16'd0;
    end else if (ctl_clear) begin
      freed_q     <= 16'd0;
      committed_q <= 16'd0;
    end else begin
      freed_q     <= freed_q + {15'd0, free};
      committed_q <= committed_q + {15'd0, commit};
    end
  end

  // Counters jump back at a soft reset, so checks that look back skip the cycle after it.
  reg clear_late_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_late_q <= 1'b0;
    else clear_late_q <= ctl_clear;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || clear_late_q);

  a_solve_retire_after_free :
  assert property (commit |-> ahead != 16'd0);
  a_solve_freed_ahead :
  assert property (ahead <= 16'd4);
  a_solve_store_head :
  assert property (store_head == head);

endmodule

// ZERO-FILL MARK OF AN ALLOCATION
module cm_formal_alloc_sva (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire start,
    input wire mark,
    input wire zf_done,
    input wire zf_pend,
    input wire rpt_ready
);

  // A soft reset clears the mark, so checks that look back skip the cycle after it.
  reg clear_late_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_late_q <= 1'b0;
    else clear_late_q <= ctl_clear;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || clear_late_q);

  a_zf_mark :
  assert property (mark && !start |=> zf_pend);
  a_zf_mark_kept :
  assert property (zf_pend && !zf_done && !start |=> zf_pend);
  a_rpt_after_zf :
  assert property (rpt_ready |-> !zf_pend);

endmodule

// READ GRANT OF THE REPORT SUMS
module cm_formal_sum_sva #(
    parameter integer ALLOCS = 24
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire rd_req,
    input wire rd_grant
);

  reg [15:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 16'd0;
    else if (ctl_clear || !rd_req || rd_grant) wait_q <= 16'd0;
    else wait_q <= wait_q + 16'd1;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_sum_read_grant :
  assert property (wait_q <= ALLOCS + 1);

endmodule

// OWN CYCLES OF A REPORT
module cm_formal_rpt_sva (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire idle,
    input wire reading,
    input wire busy,
    input wire done
);

  reg [6:0] own_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_q <= 7'd0;
    else if (ctl_clear || idle) own_q <= 7'd0;
    else if (!reading && !busy) own_q <= own_q + 7'd1;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_rpt_own_steps :
  assert property (done |-> own_q <= 7'd47);

endmodule

// CHUNK COUNTS OF ONE ALLOCATION
// Chunks arrive in staging order, so the k-th chunk since the start is symbol k mod S
// of PRB k div S, and the counts name exactly the chunks issued.
module cm_formal_counts_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_clear,
    input wire       start,
    input wire       active,
    input wire       tp,
    input wire [8:0] n_prb,
    input wire [3:0] n_sym,
    input wire       hit,
    input wire [3:0] hit_j,
    input wire [8:0] ndone,
    input wire [3:0] jdone
);

  reg [12:0] issued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued_q <= 13'd0;
    else if (ctl_clear || start) issued_q <= 13'd0;
    else if (hit) issued_q <= issued_q + 13'd1;
  end

  wire cp = active && !tp;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_chunk_order :
  assert property (hit && cp |-> hit_j == jdone && ndone < n_prb);
  a_counts_issued :
  assert property (cp |-> {4'd0, ndone} * {9'd0, n_sym} + {9'd0, jdone} == issued_q);
  a_counts_range :
  assert property (cp |-> ndone <= n_prb && jdone < n_sym && (ndone != n_prb || jdone == 4'd0));

endmodule

// DFT-S-OFDM CHUNK ADDRESS
// A kept head's chunk j is loaded into the planner at base + j x chunk with the chunk's
// size, and j is below the allocation's data symbols.
module cm_formal_tpaddr_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_clear,
    input wire        load,
    input wire [39:0] load_addr,
    input wire [14:0] load_bytes,
    input wire [ 3:0] j,
    input wire [14:0] chunk,
    input wire [39:0] base,
    input wire [ 3:0] n_sym
);

  wire [47:0] offset = {44'd0, j} * {33'd0, chunk};

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_tp_chunk_addr :
  assert property (load |-> {8'd0, load_addr} == {8'd0, base} + offset);
  a_tp_chunk_bytes :
  assert property (load |-> load_bytes == chunk);
  a_tp_chunk_inside :
  assert property (load |-> j < n_sym);

endmodule

// PRB ORDER OF A SLOT
// Commands carry strictly ascending PRBs, each with exactly the allocations that cover
// it, and no covered PRB lies between two commands or after the last.
module cm_formal_order_sva #(
    parameter integer ALLOCS = 24
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 clear,
    input wire                 go_live,
    input wire                 fire,
    input wire [          8:0] prb,
    input wire [   ALLOCS-1:0] amap,
    input wire                 first,
    input wire                 last,
    input wire [   ALLOCS-1:0] active,
    input wire [          8:0] first_prb[0:ALLOCS-1],
    input wire [          9:0] end_prb  [0:ALLOCS-1]
);

  reg seen_q;
  reg [8:0] last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_q <= 1'b0;
    else if (clear || go_live) seen_q <= 1'b0;
    else if (fire) seen_q <= 1'b1;
  end

  always @(posedge clk) begin
    if (fire) last_q <= prb;
  end

  reg [ALLOCS-1:0] covers;
  reg [ALLOCS-1:0] gap_free;
  reg [ALLOCS-1:0] none_above;
  reg [9:0] gap_lo;
  reg [9:0] gap_hi;
  wire [9:0] low = seen_q ? {1'b0, last_q} + 10'd1 : 10'd0;
  integer a;

  always @(*) begin
    for (a = 0; a < ALLOCS; a = a + 1) begin
      covers[a] = active[a] && first_prb[a] <= prb && {1'b0, prb} < end_prb[a];
      gap_lo = {1'b0, first_prb[a]} > low ? {1'b0, first_prb[a]} : low;
      gap_hi = end_prb[a] < {1'b0, prb} ? end_prb[a] : {1'b0, prb};
      gap_free[a] = !active[a] || gap_lo >= gap_hi;
      none_above[a] = !active[a] || end_prb[a] <= {1'b0, prb} + 10'd1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  a_order_first :
  assert property (fire |-> first == !seen_q);
  a_order_ascending :
  assert property (fire && seen_q |-> prb > last_q);
  a_order_amap :
  assert property (fire |-> amap == covers && amap != {ALLOCS{1'b0}});
  a_order_no_gap :
  assert property (fire |-> &gap_free);
  a_order_last :
  assert property (fire && last |-> &none_above);

endmodule

// STAGED JOBS
// The reader sees a job exactly while one is staged and not released, the oldest one,
// and a job is staged only into a free buffer.
module cm_formal_stage_sva #(
    parameter integer JOB_W = 122
) (
    input wire             clk,
    input wire             rst_n,
    input wire             ctl_clear,
    input wire             staged,
    input wire [JOB_W-1:0] job_next,
    input wire             rd_release,
    input wire             rd_full,
    input wire [JOB_W-1:0] rd_job
);

  reg [2:0] staged_q;
  reg [2:0] released_q;
  reg [JOB_W-1:0] ref_q[0:1];
  wire [2:0] held = staged_q - released_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q   <= 3'd0;
      released_q <= 3'd0;
    end else if (ctl_clear) begin
      staged_q   <= 3'd0;
      released_q <= 3'd0;
    end else begin
      if (staged) staged_q <= staged_q + 3'd1;
      if (rd_release) released_q <= released_q + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (staged) ref_q[staged_q[0]] <= job_next;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_stage_presented :
  assert property (rd_full == (held != 3'd0));
  a_stage_order :
  assert property (rd_full |-> rd_job == ref_q[released_q[0]]);
  a_stage_free :
  assert property (staged |-> held != 3'd2);

endmodule

// ZERO-FILL RANGES AND OWN CYCLES OF ONE ALLOCATION
// Symbol j of a CP-OFDM allocation holds PRBs 0 to N - 1 of chunk bytes each, and the
// chunk path has written the PRBs below ndone, plus PRB ndone on symbols below jdone.
module cm_formal_zfaddr_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_clear,
    input wire [ 2:0] state,
    input wire        load,
    input wire        done,
    input wire        busy,
    input wire        zfill,
    input wire        tp,
    input wire [ 8:0] n_prb,
    input wire [ 3:0] n_sym,
    input wire [14:0] chunk,
    input wire [31:0] count,
    input wire [39:0] base,
    input wire [ 8:0] ndone,
    input wire [ 3:0] jdone,
    input wire [ 3:0] sym,
    input wire [39:0] load_addr,
    input wire [23:0] load_bytes
);

  localparam [2:0] ST_IDLE = 3'd0;

  wire [8:0] first = ndone + {8'd0, sym < jdone};
  wire [47:0] sym_start = zfill ? 48'd0 : tp ? {44'd0, sym} * {33'd0, chunk}
      : ({44'd0, sym} * {39'd0, n_prb} + {39'd0, first}) * {33'd0, chunk};
  wire [47:0] sym_end = zfill ? {16'd0, count} : tp ? ({44'd0, sym} + 48'd1) * {33'd0, chunk}
      : ({44'd0, sym} + 48'd1) * {39'd0, n_prb} * {33'd0, chunk};
  wire [47:0] start = {8'd0, load_addr} - {8'd0, base};
  wire [47:0] finish = start + {24'd0, load_bytes};

  reg [7:0] own_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_q <= 8'd0;
    else if (ctl_clear || state == ST_IDLE) own_q <= 8'd0;
    else if (!busy) own_q <= own_q + 8'd1;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_zf_range_start :
  assert property (load |-> start == sym_start);
  a_zf_range_end :
  assert property (load |-> finish == sym_end && finish <= {16'd0, count});
  a_zf_own_steps :
  assert property (done |-> own_q <= 8'd5 * (zfill ? 8'd1 : {4'd0, n_sym}));

endmodule

// ZERO-FILL WAIT AT THE WRITE ARBITER
// The bounds hold only while the subordinate keeps to the proof's assumptions, so each
// check is armed only while it has.
module cm_formal_zfwait_sva #(
    parameter integer GAP       = 4,
    parameter integer MAX_LEN   = 48,
    parameter integer PUSH_GAP  = 12,
    parameter integer GRANT_GAP = 64,
    parameter integer BOUND     = 4 * (MAX_LEN * PUSH_GAP + GRANT_GAP)
) (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_clear,
    input wire       ctl_quiesce,
    input wire [4:0] src_req_valid,
    input wire [4:0] src_grant,
    input wire [8:0] grant_len,
    input wire       pushing,
    input wire       push_now,
    input wire       awready,
    input wire       wready,
    input wire       w_end,
    input wire       bvalid
);

  localparam integer ZF = 4;
  localparam integer RR = 4;  // rotating sources below zero-fill
  localparam integer RR_BOUND = MAX_LEN * PUSH_GAP + 3 * (GRANT_GAP + MAX_LEN * PUSH_GAP)
      + 4 * (GRANT_GAP + 16 * PUSH_GAP) + GRANT_GAP;

  reg [15:0] wait_q;
  reg [15:0] push_wait_q;
  reg [15:0] grant_wait_q;
  reg [15:0] due_q;
  reg [15:0] aw_gap_q;
  reg [15:0] w_gap_q;
  reg [15:0] b_gap_q;
  reg kept_q;  // assumptions held since the zero-fill wait began
  reg push_kept_q;  // since the beat wait began
  reg grant_kept_q;  // since the grant wait began

  wire zf_waiting = src_req_valid[ZF] && !src_grant[ZF];
  wire [RR-1:0] rr_waiting = src_req_valid[RR-1:0] & ~src_grant[RR-1:0];
  wire push_waiting = pushing && !push_now;
  wire grant_waiting = |src_req_valid && !pushing && !(|src_grant);
  wire port_kept = (aw_gap_q < GAP - 1 || awready) && (w_gap_q < GAP - 1 || wready);
  wire b_kept = b_gap_q < GAP - 1 || due_q == 16'd0 || bvalid;
  wire len_kept = !(|(src_grant & ~(5'd1 << ZF)) && grant_len > MAX_LEN);
  wire all_kept = port_kept && b_kept && len_kept && !ctl_quiesce;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q       <= 16'd0;
      push_wait_q  <= 16'd0;
      grant_wait_q <= 16'd0;
      due_q        <= 16'd0;
      aw_gap_q     <= 16'd0;
      w_gap_q      <= 16'd0;
      b_gap_q      <= 16'd0;
      kept_q       <= 1'b1;
      push_kept_q  <= 1'b1;
      grant_kept_q <= 1'b1;
    end else if (ctl_clear) begin
      wait_q       <= 16'd0;
      push_wait_q  <= 16'd0;
      grant_wait_q <= 16'd0;
      due_q        <= 16'd0;
      aw_gap_q     <= 16'd0;
      w_gap_q      <= 16'd0;
      b_gap_q      <= 16'd0;
      kept_q       <= 1'b1;
      push_kept_q  <= 1'b1;
      grant_kept_q <= 1'b1;
    end else begin
      wait_q       <= zf_waiting ? wait_q + 16'd1 : 16'd0;
      push_wait_q  <= push_waiting ? push_wait_q + 16'd1 : 16'd0;
      grant_wait_q <= grant_waiting ? grant_wait_q + 16'd1 : 16'd0;
      kept_q       <= zf_waiting ? (kept_q && all_kept) : 1'b1;
      push_kept_q  <= push_waiting ? (push_kept_q && port_kept) : 1'b1;
      grant_kept_q <= grant_waiting ? (grant_kept_q && all_kept) : 1'b1;
      due_q        <= due_q + {15'd0, w_end} - {15'd0, bvalid && due_q != 16'd0};
      aw_gap_q     <= awready ? 16'd0 : aw_gap_q + 16'd1;
      w_gap_q      <= wready ? 16'd0 : w_gap_q + 16'd1;
      b_gap_q      <= (bvalid || due_q == 16'd0) ? 16'd0 : b_gap_q + 16'd1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_zf_push_gap :
  assert property (push_kept_q && port_kept |-> push_wait_q < PUSH_GAP);
  a_zf_grant_gap :
  assert property (grant_kept_q && all_kept |-> grant_wait_q < GRANT_GAP);
  a_zf_wait_bound :
  assert property (kept_q && all_kept |-> wait_q < BOUND);

  // ROTATING SOURCES
  genvar gs;
  generate
    for (gs = 0; gs < RR; gs = gs + 1) begin : g_rr
      reg [15:0] rr_wait_q;
      reg [RR-1:0] rr_passed_q;  // rotating sources granted while this one waits
      reg [7:0] rr_zf_q;  // zero-fill grants while this one waits
      reg rr_kept_q;  // assumptions held since the wait began

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rr_wait_q <= 16'd0;
          rr_passed_q <= {RR{1'b0}};
          rr_zf_q <= 8'd0;
          rr_kept_q <= 1'b1;
        end else if (ctl_clear || !rr_waiting[gs]) begin
          rr_wait_q <= 16'd0;
          rr_passed_q <= {RR{1'b0}};
          rr_zf_q <= 8'd0;
          rr_kept_q <= 1'b1;
        end else begin
          rr_wait_q <= rr_wait_q + 16'd1;
          rr_passed_q <= rr_passed_q | src_grant[RR-1:0];
          rr_zf_q <= rr_zf_q + {7'd0, src_grant[ZF]};
          rr_kept_q <= rr_kept_q && all_kept;
        end
      end

      a_rr_passed_once :
      assert property (rr_waiting[gs] |-> !(|(src_grant[RR-1:0] & rr_passed_q)));
      a_rr_zf_passed :
      assert property (rr_zf_q <= 8'd4);
      a_rr_wait_bound :
      assert property (rr_kept_q && all_kept |-> rr_wait_q < RR_BOUND);
    end
  endgenerate

endmodule

bind cm_comb cm_formal_comb_sva u_cm_formal_comb_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_clear         (ctl_clear),
    .sol_w_we          (sol_w_we),
    .sol_w_set         (sol_w_set),
    .sol_w_sc_we       (sol_w_sc_we),
    .sol_w_sc_set      (sol_w_sc_set),
    .sol_w_sc_tag_seq  (sol_w_sc_tag[15:0]),
    .sol_commit_count  (sol_commit_count),
    .comb_release_count(comb_release_count),
    .exp_accept        (exp_accept),
    .data_accept       (data_accept),
    .next_seq_q        (next_seq_q)
);

bind cm_solve cm_formal_solve_sva #(
    .ANTENNAS(ANTENNAS)
) u_cm_formal_solve_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_clear         (ctl_clear),
    .sol_w_we          (sol_w_we),
    .sol_w_ant         (sol_w_ant),
    .sol_w_sc_we       (sol_w_sc_we),
    .sol_w_sc_erase    (sol_w_sc_tag[27]),
    .sol_commit_count  (sol_commit_count),
    .comb_release_count(comb_release_count)
);

bind cm_ctl_bank cm_formal_ctl_sva u_cm_formal_ctl_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear             (clear),
    .ctl_abort         (ctl_abort),
    .go_live           (go_live),
    .go_live_bank      (go_live_bank),
    .live_bank         (live_bank),
    .cmd_issued        (cmd_issued),
    .wr_prb_retire     (wr_prb_retire),
    .wr_prb_retire_bank(wr_prb_retire_bank),
    .wr_abort_ack      (wr_abort_ack),
    .tpd_bank_busy     (tpd_bank_busy)
);

bind cm_wr_burst cm_formal_burst_sva #(
    .BEAT   (BEAT),
    .BYTES_W(BYTES_W),
    .IDX_W  (IDX_W)
) u_cm_formal_burst_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .load      (load),
    .load_addr (load_addr),
    .load_bytes(load_bytes),
    .grant     (grant),
    .take      (take),
    .req_valid (req_valid),
    .req_addr  (req_addr),
    .req_len   (req_len),
    .beat_strb (beat_strb),
    .beat_end  (beat_end)
);

bind cm_wr_sched cm_formal_chunk_sva u_cm_formal_chunk_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_clear     (ctl_clear),
    .ctl_abort     (ctl_abort),
    .job_bank      (job_bank),
    .job_live      (job_live),
    .cand          (cand),
    .start         (start),
    .finish        (finish),
    .ev_chunk_valid(ev_chunk_valid),
    .ev_chunk_alloc(ev_chunk_alloc)
);

bind cm_cond cm_formal_hbuf_sva u_cm_formal_hbuf_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_clear   (ctl_clear),
    .busy        (hset_busy),
    .alloc       (hset_alloc),
    .alloc_idx   (hset_alloc_idx),
    .hwr_en      (hwr_en),
    .hwr_set     (hwr_set),
    .handover    (cond_hset_valid && cond_hset_ready),
    .handover_idx(cond_hset_info[2:0]),
    .gram_hrd_en (gram_hrd_en),
    .gram_hrd_set(gram_hrd_set),
    .sol_hrd_en  (sol_hrd_en),
    .sol_hrd_set (sol_hrd_set),
    .free        (sol_hset_free),
    .free_idx    (sol_hset_free_idx)
);

bind cm_wr_axi cm_formal_zfwait_sva u_cm_formal_zfwait_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_clear    (ctl_clear),
    .ctl_quiesce  (ctl_quiesce),
    .src_req_valid(src_req_valid),
    .src_grant    (src_grant),
    .grant_len    (grant_len),
    .pushing      (pushing_q),
    .push_now     (push_now),
    .awready      (m_axi_w_awready),
    .wready       (m_axi_w_wready),
    .w_end        (m_axi_w_wvalid && m_axi_w_wready && m_axi_w_wlast),
    .bvalid       (m_axi_w_bvalid)
);

bind cm_gram cm_formal_gram_sva u_cm_formal_gram_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .take     (cond_hset_valid && cond_hset_ready),
    .take_idx (cond_hset_info[CM_INFO_IDX_LO+:3]),
    .pass     (gram_a_valid && gram_a_ready && sol_adv && gram_a_kind == CM_KIND_HEAD),
    .pass_idx (gram_a_info[CM_INFO_IDX_LO+:3]),
    .hrd_en   (gram_hrd_en),
    .hrd_set  (gram_hrd_set)
);

bind cm_solve cm_formal_solve_hbuf_sva u_cm_formal_solve_hbuf_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .head     (u_store.rx_head),
    .head_idx (chol_l_info[CM_INFO_IDX_LO+:3]),
    .hrd_en   (sol_hrd_en),
    .hrd_set  (sol_hrd_set),
    .free     (sol_hset_free),
    .free_idx (sol_hset_free_idx)
);

bind cm_chol cm_formal_chol_order_sva #(
    .LAYERS(LAYERS),
    .INFO_W(CM_INFO_W)
) u_cm_formal_chol_order_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .in_head  (gram_a_valid && gram_a_ready && sol_adv && gram_a_kind == CM_KIND_HEAD),
    .in_info  (gram_a_info),
    .out_valid(chol_l_valid),
    .out_take (chol_l_valid && chol_l_ready && sol_adv),
    .out_kind (chol_l_kind),
    .out_info (chol_l_info)
);

bind cm_solve cm_formal_solve_retire_sva u_cm_formal_solve_retire_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .free      (sol_hset_free),
    .commit    (sol_w_sc_we),
    .head      (chol_l_valid && chol_l_ready && chol_l_kind == CM_KIND_HEAD),
    .store_head(u_store.rx_head)
);

bind cm_wr_zf cm_formal_zfaddr_sva u_cm_formal_zfaddr_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .state     (state_q),
    .load      (pl_load),
    .done      (state_q == ST_DONE),
    .busy      (req_valid || pl_beat_valid),
    .zfill     (rec_zfill),
    .tp        (rec_tp),
    .n_prb     (rec_n),
    .n_sym     (rec_s),
    .chunk     (rec_chunk),
    .count     (rec_count),
    .base      (rec_base),
    .ndone     (ndone_q),
    .jdone     (jdone_q),
    .sym       (j_q),
    .load_addr (rec_base + {12'd0, off_q}),
    .load_bytes(bytes_q)
);

bind cm_wr_sched cm_formal_chunk_addr_sva u_cm_formal_chunk_addr_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .load      (s4_v_q && !img_full),
    .load_addr (s4_addr_q),
    .load_bytes(s4_chunk_q),
    .bitmap    (bank_recs[s4_alloc_q*CM_AR_W+CM_AR_BITMAP_LO+:14]),
    .prb0      (bank_recs[s4_alloc_q*CM_AR_W+CM_AR_PRB0_LO+:9]),
    .n_prb     (bank_recs[s4_alloc_q*CM_AR_W+CM_AR_NPRB_LO+:9]),
    .chunk     (bank_recs[s4_alloc_q*CM_AR_W+CM_AR_CHUNK_LO+:15]),
    .base      (bank_recs[s4_alloc_q*CM_AR_W+CM_AR_LLRBASE_LO+:40]),
    .job_prb   (job_prb),
    .job_sym   (job_sym)
);

bind cm_ctl_bank cm_formal_deadline_sva u_cm_formal_deadline_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .late ({
      g_bank[1].running && g_bank[1].sent_q && g_bank[1].deadline_on
          && cycle >= g_bank[1].deadline_q && !(done_valid && g_bank[1].done_match),
      g_bank[0].running && g_bank[0].sent_q && g_bank[0].deadline_on
          && cycle >= g_bank[0].deadline_q && !(done_valid && g_bank[0].done_match)
    })
);

bind cm_wr_alloc cm_formal_alloc_sva u_cm_formal_alloc_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .start    (start),
    .mark     (capture && active && in_slot && !rpt_done_q),
    .zf_done  (hit_zfd),
    .zf_pend  (zf_pend_q),
    .rpt_ready(rpt_ready)
);

bind cm_wr_rpt cm_formal_rpt_sva u_cm_formal_rpt_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .idle     (state_q == ST_IDLE),
    .reading  (state_q == ST_READ),
    .busy     (pl_req_valid || pl_beat_valid),
    .done     (state_q == ST_DONE)
);

bind cm_wr_sum cm_formal_sum_sva #(
    .ALLOCS(ALLOCS)
) u_cm_formal_sum_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .rd_req   (rd_req),
    .rd_grant (rd_grant)
);

// ABORT CAPTURE IN THE SLOT CONTEXTS
module cm_formal_ctx_sva #(
    parameter integer CTX = 3,
    parameter integer CTX_W = 2,
    parameter integer DONE_GAP = 26
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire [1:0] ctl_abort,
    input wire [1:0] bank_ctx_valid,
    input wire [2*CTX_W-1:0] bank_ctx,
    input wire [1:0] wr_abort_ack,
    input wire [CTX-1:0] live,
    input wire [CTX-1:0] aborted,
    input wire [CTX-1:0] finished,  // aborted, reports done, no mark, chunk or burst left
    input wire [CTX-1:0] named,  // an event of the cycle names the context
    input wire [CTX-1:0] done_ok,
    input wire done_hs,
    input wire [CTX_W-1:0] done_pick,
    input wire done_ready
);

  reg clear_late_q;
  reg [CTX-1:0] kept_q;  // no event has named the context since it finished
  reg [7:0] wait_q[0:CTX-1];
  reg [7:0] passed_q[0:CTX-1];  // other contexts taken while it offers
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_late_q <= 1'b0;
      kept_q <= {CTX{1'b1}};
      for (c = 0; c < CTX; c = c + 1) begin
        wait_q[c] <= 8'd0;
        passed_q[c] <= 8'd0;
      end
    end else begin
      clear_late_q <= ctl_clear;
      for (c = 0; c < CTX; c = c + 1) begin
        if (ctl_clear || !(finished[c] && done_ok[c]) || (done_hs && done_pick == c)) begin
          passed_q[c] <= 8'd0;
        end else begin
          passed_q[c] <= passed_q[c] + {7'd0, done_ready};
        end
        if (ctl_clear || !finished[c] || done_ok[c]) begin
          wait_q[c] <= 8'd0;
          kept_q[c] <= 1'b1;
        end else begin
          wait_q[c] <= wait_q[c] + 8'd1;
          kept_q[c] <= kept_q[c] && !named[c];
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || clear_late_q);

  genvar gb, gc;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      a_abort_mapped :
      assert property ($rose(ctl_abort[gb]) |-> bank_ctx_valid[gb]);
      a_abort_captured :
      assert property (ctl_abort[gb] && bank_ctx_valid[gb] |=> wr_abort_ack[gb]
          && aborted[$past(bank_ctx[gb*CTX_W+:CTX_W])]);
    end
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx
      a_abort_kept :
      assert property (live[gc] && aborted[gc] && !(done_hs && done_pick == gc)
          |=> live[gc] && aborted[gc]);
      a_done_gap :
      assert property (kept_q[gc] && !named[gc] |-> wait_q[gc] < DONE_GAP);
      a_done_passed :
      assert property (finished[gc] && done_ok[gc] |-> passed_q[gc] <= CTX - 1);
      a_done_kept :
      assert property (finished[gc] && done_ok[gc] && !named[gc] && !(done_hs && done_pick == gc)
          |=> done_ok[gc]);
    end
  endgenerate

endmodule

// B RESPONSES DRAINING
module cm_formal_bresp_sva #(
    parameter integer GAP   = 4,
    parameter integer B_GAP = 33
) (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_clear,
    input wire       waiting,  // the B tracker holds a burst that is not being pushed
    input wire       popped,
    input wire       awready,
    input wire       wready,
    input wire       w_end,
    input wire       bvalid
);

  reg [15:0] drain_wait_q;
  reg [15:0] due_q;
  reg [15:0] aw_gap_q;
  reg [15:0] w_gap_q;
  reg [15:0] b_gap_q;
  reg kept_q;  // the subordinate has kept to its gaps since the wait began

  wire port_kept = (aw_gap_q < GAP - 1 || awready) && (w_gap_q < GAP - 1 || wready)
      && (b_gap_q < GAP - 1 || due_q == 16'd0 || bvalid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait_q <= 16'd0;
      due_q <= 16'd0;
      aw_gap_q <= 16'd0;
      w_gap_q <= 16'd0;
      b_gap_q <= 16'd0;
      kept_q <= 1'b1;
    end else if (ctl_clear) begin
      drain_wait_q <= 16'd0;
      due_q <= 16'd0;
      aw_gap_q <= 16'd0;
      w_gap_q <= 16'd0;
      b_gap_q <= 16'd0;
      kept_q <= 1'b1;
    end else begin
      drain_wait_q <= (waiting && !popped) ? drain_wait_q + 16'd1 : 16'd0;
      kept_q <= (waiting && !popped) ? (kept_q && port_kept) : 1'b1;
      due_q <= due_q + {15'd0, w_end} - {15'd0, bvalid && due_q != 16'd0};
      aw_gap_q <= awready ? 16'd0 : aw_gap_q + 16'd1;
      w_gap_q <= wready ? 16'd0 : w_gap_q + 16'd1;
      b_gap_q <= (bvalid || due_q == 16'd0) ? 16'd0 : b_gap_q + 16'd1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_b_drain_gap :
  assert property (kept_q && port_kept |-> drain_wait_q < B_GAP);

endmodule

// COMPLETION ENTRY AFTER WR_DONE
module cm_formal_cq_sva #(
    parameter integer ENTRY_W = 2,
    parameter integer OWN_GAP = 14
) (
    input wire               clk,
    input wire               rst_n,
    input wire               clear,
    input wire               wr_done_valid,
    input wire               wr_done_ready,
    input wire               run,
    input wire               refuse,
    input wire [ENTRY_W-1:0] done_entry,
    input wire               pop,
    input wire [ENTRY_W-1:0] pop_entry,
    input wire               send,  // the completion entry handshake
    input wire [ENTRY_W-1:0] current,
    input wire               other_wait  // queue full, or an entry waiting for its response
);

  localparam integer ENTRIES = 1 << ENTRY_W;

  reg [ENTRIES-1:0] armed_q;
  reg [7:0] own_q[0:ENTRIES-1];
  reg [3:0] ahead_q[0:ENTRIES-1];
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= {ENTRIES{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        own_q[e] <= 8'd0;
        ahead_q[e] <= 4'd0;
      end
    end else if (clear) begin
      armed_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (wr_done_valid && wr_done_ready && done_entry == e) begin
          armed_q[e] <= 1'b1;
          own_q[e] <= 8'd0;
          ahead_q[e] <= 4'd0;
        end else if (send && current == e) begin
          armed_q[e] <= 1'b0;
        end else if (armed_q[e]) begin
          own_q[e] <= own_q[e] + {7'd0, !other_wait};
          ahead_q[e] <= ahead_q[e] + {3'd0, pop && pop_entry != e};
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  a_done_taken :
  assert property (wr_done_valid && run && !refuse |-> wr_done_ready);

  genvar ge;
  generate
    for (ge = 0; ge < ENTRIES; ge = ge + 1) begin : g_entry
      a_cqe_own_gap :
      assert property (armed_q[ge] |-> own_q[ge] <= OWN_GAP);
      a_cqe_ahead :
      assert property (armed_q[ge] |-> ahead_q[ge] < ENTRIES);
    end
  endgenerate

endmodule

// COMPLETION ENTRY REQUEST
module cm_formal_cqe_sva (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire load,
    input wire req_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_cqe_request :
  assert property (load |=> req_valid);

endmodule

bind cm_wr_ctx cm_formal_ctx_sva #(
    .CTX     (WR_CTX),
    .CTX_W   (WR_CTX_W),
    .DONE_GAP(ALLOCS + 2)
) u_cm_formal_ctx_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_clear     (ctl_clear),
    .ctl_abort     (ctl_abort),
    .bank_ctx_valid(bank_ctx_valid),
    .bank_ctx      (bank_ctx),
    .wr_abort_ack  (wr_abort_ack),
    .live          (live),
    .aborted       (aborted),
    .finished      ({
      g_ctx[2].live_q && g_ctx[2].aborted_q && (&g_ctx[2].rpt_done) && !(|g_ctx[2].zf_pend)
          && g_ctx[2].pend_q == 6'd0 && g_ctx[2].outst_q == 7'd0,
      g_ctx[1].live_q && g_ctx[1].aborted_q && (&g_ctx[1].rpt_done) && !(|g_ctx[1].zf_pend)
          && g_ctx[1].pend_q == 6'd0 && g_ctx[1].outst_q == 7'd0,
      g_ctx[0].live_q && g_ctx[0].aborted_q && (&g_ctx[0].rpt_done) && !(|g_ctx[0].zf_pend)
          && g_ctx[0].pend_q == 6'd0 && g_ctx[0].outst_q == 7'd0
    }),
    .named         ({
      g_ctx[2].pend_up != 2'd0 || g_ctx[2].outst_up || g_ctx[2].outst_down
          || (ev_rpd_valid && ev_rpd_ctx == 2'd2) || (ev_zfd_valid && ev_zfd_ctx == 2'd2),
      g_ctx[1].pend_up != 2'd0 || g_ctx[1].outst_up || g_ctx[1].outst_down
          || (ev_rpd_valid && ev_rpd_ctx == 2'd1) || (ev_zfd_valid && ev_zfd_ctx == 2'd1),
      g_ctx[0].pend_up != 2'd0 || g_ctx[0].outst_up || g_ctx[0].outst_down
          || (ev_rpd_valid && ev_rpd_ctx == 2'd0) || (ev_zfd_valid && ev_zfd_ctx == 2'd0)
    }),
    .done_ok       (done_ok),
    .done_hs       (done_hs),
    .done_pick     (done_pick),
    .done_ready    (wr_done_ready)
);

bind cm_wr_axi cm_formal_bresp_sva u_cm_formal_bresp_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .waiting  ({1'b0, bt_count} > {6'd0, pushing_q}),
    .popped   (resp_valid),
    .awready  (m_axi_w_awready),
    .wready   (m_axi_w_wready),
    .w_end    (m_axi_w_wvalid && m_axi_w_wready && m_axi_w_wlast),
    .bvalid   (m_axi_w_bvalid)
);

bind cm_ctl_cq cm_formal_cq_sva #(
    .ENTRY_W(ENTRY_W)
) u_cm_formal_cq_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .wr_done_valid(wr_done_valid),
    .wr_done_ready(wr_done_ready),
    .run          (run_q),
    .refuse       (refuse),
    .done_entry   (wr_done_slot),
    .pop          (order_pop),
    .pop_entry    (order_out),
    .send         (ctl_cqe_valid && ctl_cqe_ready),
    .current      (current_q),
    .other_wait   (cq_wait || state_q == C_RESPONSE)
);

bind cm_wr_cqe cm_formal_cqe_sva u_cm_formal_cqe_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .load     (cqe_hs),
    .req_valid(req_valid)
);

bind cm_wr_alloc cm_formal_counts_sva u_cm_formal_counts_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .start    (start),
    .active   (active),
    .tp       (tp),
    .n_prb    (n_prb),
    .n_sym    (n_sym),
    .hit      (hit_chunk),
    .hit_j    (ev_chunk_j),
    .ndone    (ndone_q),
    .jdone    (jdone_q)
);

bind cm_wr_tp cm_formal_tpaddr_sva u_cm_formal_tpaddr_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .load      (pl_load),
    .load_addr (base_q + {21'd0, off_q}),
    .load_bytes(chunk_q),
    .j         (j_q),
    .chunk     (ctl_tab[bank_q*CM_BANK_W+CM_SR_W+alloc_q*CM_AR_W+CM_AR_CHUNK_LO+:15]),
    .base      (ctl_tab[bank_q*CM_BANK_W+CM_SR_W+alloc_q*CM_AR_W+CM_AR_LLRBASE_LO+:40]),
    .n_sym     (ctl_tab[bank_q*CM_BANK_W+CM_SR_W+alloc_q*CM_AR_W+CM_AR_NSYM_LO+:4])
);

bind cm_ctl_sched cm_formal_order_sva #(
    .ALLOCS(ALLOCS)
) u_cm_formal_order_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .go_live  (go_live),
    .fire     (cmd_fire),
    .prb      (hdr_q[CM_HDR_PRB_LO+:9]),
    .amap     (hdr_q[CM_HDR_AMAP_LO+:ALLOCS]),
    .first    (hdr_q[CM_HDR_FIRST]),
    .last     (hdr_q[CM_HDR_LAST]),
    .active   (active_q),
    .first_prb(first_prb_q),
    .end_prb  (end_prb_q)
);

bind cm_wr_stage cm_formal_stage_sva #(
    .JOB_W(JOB_W)
) u_cm_formal_stage_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .staged    (take_side),
    .job_next  (job_next),
    .rd_release(rd_release),
    .rd_full   (rd_full),
    .rd_job    (rd_job)
);

// CP-OFDM CHUNKS IN FLIGHT
// A chunk is in flight from its issue to the grant of its last burst. Beats owed are the
// beats granted to the source and not yet taken.
module cm_formal_flight_sva #(
    parameter integer FLIGHT_MAX = 8,
    parameter integer OWN_GAP    = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_clear,
    input wire       issue,
    input wire       req_valid,
    input wire [8:0] req_len,
    input wire       req_end,
    input wire       grant,
    input wire       take
);

  reg [7:0] flight_q;
  reg [9:0] owed_q;
  reg [7:0] own_q;
  reg mid_q;  // the current chunk has had a burst that was not its last

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= 8'd0;
      owed_q <= 10'd0;
      own_q <= 8'd0;
      mid_q <= 1'b0;
    end else if (ctl_clear) begin
      flight_q <= 8'd0;
      owed_q <= 10'd0;
      own_q <= 8'd0;
      mid_q <= 1'b0;
    end else begin
      if (grant) mid_q <= !req_end;
      flight_q <= flight_q + {7'd0, issue} - {7'd0, grant && req_end};
      owed_q <= owed_q + (grant ? {1'b0, req_len} : 10'd0) - {9'd0, take};
      own_q <= (flight_q != 8'd0 && !req_valid && owed_q == 10'd0) ? own_q + 8'd1 : 8'd0;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_cp_flight_max :
  assert property (flight_q <= FLIGHT_MAX);
  a_cp_own_gap :
  assert property (own_q <= OWN_GAP);
  a_cp_two_bursts :
  assert property (grant && !req_end |-> !mid_q);

endmodule

bind cm_wr_chunk cm_formal_flight_sva u_cm_formal_flight_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .issue    (ev_chunk_valid),
    .req_valid(req_valid),
    .req_len  (req_len),
    .req_end  (req_tag[WR_TAG_END]),
    .grant    (grant),
    .take     (take)
);

// REPORTS BEHIND THEIR SUMS
// The kinds an allocation uses are worked out here from its data symbols and the slot's
// update symbols, rather than taken from the context.
module cm_formal_land_sva #(
    parameter integer CTX    = 3,
    parameter integer CTX_W  = 2,
    parameter integer ALLOCS = 24
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       ctl_clear,
    input wire                       slot_start,
    input wire [          CTX_W-1:0] start_ctx,
    input wire                       sol_take,
    input wire [            CTX-1:0] sol_ctx_hit,
    input wire [                8:0] sol_prb,
    input wire                       sol_upd,
    input wire [     CTX*ALLOCS-1:0] sol_hits,
    input wire                       cond_take,
    input wire [            CTX-1:0] cond_ctx_hit,
    input wire [                8:0] cond_prb,
    input wire [     CTX*ALLOCS-1:0] cond_hits,
    input wire                       upd_write,
    input wire [                6:0] upd_entry,
    input wire [     CTX*ALLOCS-1:0] rpt_ready,
    input wire [            CTX-1:0] aborted,
    input wire [CTX*ALLOCS*212-1:0] ar,
    input wire [        CTX*264-1:0] sr,
    input wire                       rpt_done,
    input wire [          CTX_W-1:0] rpt_done_ctx,
    input wire [                4:0] rpt_done_alloc
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  genvar gc, ga;
  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx
      wire [1:0] nupd = sr[gc*CM_SR_W+CM_SR_NUPD_LO+:2];
      wire [4:0] usym_sum = {1'b0, sr[gc*CM_SR_W+CM_SR_USYM0_LO+:4]}
          + {1'b0, sr[gc*CM_SR_W+CM_SR_USYM1_LO+:4]};
      wire start = slot_start && start_ctx == gc;
      wire sol_mine = sol_take && sol_ctx_hit[gc];
      wire cond_mine = cond_take && cond_ctx_hit[gc];

      for (ga = 0; ga < ALLOCS; ga = ga + 1) begin : g_alloc
        localparam integer E = gc * ALLOCS + ga;
        wire [CM_AR_W-1:0] rec = ar[E*CM_AR_W+:CM_AR_W];
        wire [13:0] bitmap = rec[CM_AR_BITMAP_LO+:14];
        wire [9:0] prb_end = {1'b0, rec[CM_AR_PRB0_LO+:9]} + {1'b0, rec[CM_AR_NPRB_LO+:9]};
        wire [8:0] last_prb = prb_end[8:0] - 9'd1;
        reg use0, use1;
        reg [2:0] seen_last_q;
        reg write_open_q;
        reg reported_q;  // its report's done event has come in this slot
        integer l;

        always @* begin
          use0 = 1'b0;
          use1 = 1'b0;
          for (l = 0; l < 14; l = l + 1) begin
            if (bitmap[l]) begin
              if (nupd != 2'd2 || 2 * l <= usym_sum) use0 = 1'b1;
              else use1 = 1'b1;
            end
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            seen_last_q <= 3'd0;
            write_open_q <= 1'b0;
            reported_q <= 1'b0;
          end else if (ctl_clear || start) begin
            seen_last_q <= 3'd0;
            write_open_q <= 1'b0;
            reported_q <= 1'b0;
          end else begin
            if (rpt_done && rpt_done_ctx == gc && rpt_done_alloc == ga) reported_q <= 1'b1;
            if (sol_mine && sol_prb == last_prb) seen_last_q[{1'b0, sol_upd}] <= 1'b1;
            if (cond_mine && cond_prb == last_prb) seen_last_q[2] <= 1'b1;
            if ((sol_take && sol_hits[E]) || (cond_take && cond_hits[E])) write_open_q <= 1'b1;
            else if (upd_write && upd_entry == E) write_open_q <= 1'b0;
          end
        end

        a_rpt_sums_landed :
        assert property (rpt_ready[E] && !aborted[gc] && rec[CM_AR_ACTIVE] && !rec[CM_AR_ZFILL]
            |-> seen_last_q[2] && (!use0 || seen_last_q[0]) && (!use1 || seen_last_q[1])
            && !write_open_q);
        a_rpt_once :
        assert property (reported_q |-> !rpt_ready[E]);
      end
    end
  endgenerate

endmodule

bind cm_wr_ctx cm_formal_land_sva #(
    .CTX   (WR_CTX),
    .CTX_W (WR_CTX_W),
    .ALLOCS(ALLOCS)
) u_cm_formal_land_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_clear   (ctl_clear),
    .slot_start  (slot_hs),
    .start_ctx   (free_pick),
    .sol_take    (sol_rpt_valid && sol_rpt_ready),
    .sol_ctx_hit (sol_ctx_hit),
    .sol_prb     (sol_tag[CM_TAG_PRB_LO+:9]),
    .sol_upd     (sol_upd),
    .sol_hits    (sol_hits),
    .cond_take   (cond_rpt_valid && cond_rpt_ready),
    .cond_ctx_hit(cond_ctx_hit),
    .cond_prb    (cond_rpt_hdr[CM_HDR_PRB_LO+:9]),
    .cond_hits   (cond_hits),
    .upd_write   (u_sum.upd_valid_q),
    .upd_entry   (u_sum.upd_entry_q),
    .rpt_ready   (ctx_rpt_ready),
    .aborted     (ctx_aborted),
    .ar          (ctx_ar),
    .sr          (ctx_sr),
    .rpt_done      (ev_rpd_valid),
    .rpt_done_ctx  (ev_rpd_ctx),
    .rpt_done_alloc(ev_rpd_alloc)
);

// START ORDER OF THE CONTEXTS AND THE REPORT PICK
module cm_formal_older_sva #(
    parameter integer CTX   = 3,
    parameter integer CTX_W = 2
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 ctl_clear,
    input wire                 slot_start,
    input wire [    CTX_W-1:0] start_ctx,
    input wire [      CTX-1:0] live,
    input wire [CTX*CTX-1:0] older
);

  reg [CTX*CTX-1:0] ahead_q;  // live at the other's start and not restarted since
  integer x;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= {(CTX * CTX) {1'b0}};
    end else if (ctl_clear) begin
      ahead_q <= {(CTX * CTX) {1'b0}};
    end else if (slot_start) begin
      for (x = 0; x < CTX; x = x + 1) begin
        ahead_q[x*CTX+start_ctx] <= live[x] && x != start_ctx;
        ahead_q[start_ctx*CTX+x] <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  genvar gx, gy;
  generate
    for (gx = 0; gx < CTX; gx = gx + 1) begin : g_x
      for (gy = 0; gy < CTX; gy = gy + 1) begin : g_y
        if (gx == gy) begin : g_self
          a_older_irreflexive :
          assert property (!older[gx*CTX+gy]);
        end else begin : g_pair
          a_older_transitive :
          assert property (live[gx] && live[gy] && older[gx*CTX+gy]
              |-> !(|(live & older[gy*CTX+:CTX] & ~older[gx*CTX+:CTX])));
          a_older_started_before :
          assert property (live[gx] && live[gy] && older[gx*CTX+gy] |-> ahead_q[gx*CTX+gy]);
          a_older_antisymmetric :
          assert property (live[gx] && live[gy] |-> older[gx*CTX+gy] != older[gy*CTX+gx]);
        end
      end
    end
  endgenerate

endmodule

bind cm_wr_ctx cm_formal_older_sva #(
    .CTX  (WR_CTX),
    .CTX_W(WR_CTX_W)
) u_cm_formal_older_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .slot_start(slot_hs),
    .start_ctx (free_pick),
    .live      (live),
    .older     (older_q)
);

module cm_formal_rpt_order_sva #(
    parameter integer CTX    = 3,
    parameter integer ALLOCS = 24
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  ctl_clear,
    input wire                  picking,
    input wire [           1:0] pick_ctx,
    input wire [           4:0] pick_alloc,
    input wire [CTX*ALLOCS-1:0] ready,
    input wire [   CTX*CTX-1:0] older,
    input wire                  done,
    input wire [           1:0] done_ctx,
    input wire [           4:0] done_alloc
);

  reg [1:0] picked_ctx_q;
  reg [4:0] picked_alloc_q;

  always @(posedge clk) begin
    if (picking) begin
      picked_ctx_q <= pick_ctx;
      picked_alloc_q <= pick_alloc;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_rpt_done_names_pick :
  assert property (done |-> done_ctx == picked_ctx_q && done_alloc == picked_alloc_q);
  a_rpt_pick_ready :
  assert property (picking |-> ready[pick_ctx*ALLOCS+pick_alloc]);

  genvar gc, ga;
  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx
      for (ga = 0; ga < ALLOCS; ga = ga + 1) begin : g_alloc
        a_rpt_pick_order :
        assert property (picking && ready[gc*ALLOCS+ga]
            |-> (pick_ctx == gc && pick_alloc <= ga) || older[pick_ctx*CTX+gc]);
      end
    end
  endgenerate

endmodule

bind cm_wr_rpt cm_formal_rpt_order_sva #(
    .CTX   (WR_CTX),
    .ALLOCS(ALLOCS)
) u_cm_formal_rpt_order_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .picking   (state_q == ST_IDLE && pick_valid),
    .pick_ctx  (pick_ctx),
    .pick_alloc(pick_alloc),
    .ready     (ctx_rpt_ready),
    .older     (ctx_older),
    .done      (ev_done_valid),
    .done_ctx  (ev_done_ctx),
    .done_alloc(ev_done_alloc)
);

// DFT-S-OFDM CHUNK AFTER ITS HEAD
// Readout: once a chunk's head is issued, the deprecoder output is never empty for more
// than READOUT_GAP cycles while items of the chunk are owed, and a chunk issues at most
// ceil(3 N / 2) data items.
module cm_formal_readout_sva #(
    parameter integer READOUT_GAP = 5
) (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_clear,
    input wire        owed,
    input wire        out_valid,
    input wire        data_phase,
    input wire [ 9:0] group,
    input wire [10:0] nprb_three
);

  reg [7:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 8'd0;
    end else if (ctl_clear) begin
      wait_q <= 8'd0;
    end else begin
      wait_q <= (owed && !out_valid) ? wait_q + 8'd1 : 8'd0;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_tpd_readout_gap :
  assert property (wait_q <= READOUT_GAP);
  a_tpd_readout_items :
  assert property (data_phase |-> {group, 1'b0} < nprb_three);

endmodule

// Demapper: while an item is offered to it or held inside, its output is empty for at most
// DEMAP_GAP cycles in a row.
module cm_formal_demap_tp_sva #(
    parameter integer DEMAP_GAP = 15
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire in_valid,
    input wire holding,
    input wire out_valid
);

  reg [7:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 8'd0;
    end else if (ctl_clear) begin
      wait_q <= 8'd0;
    end else begin
      wait_q <= (!out_valid && (in_valid || holding)) ? wait_q + 8'd1 : 8'd0;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_dtp_gap :
  assert property (wait_q <= DEMAP_GAP);

endmodule

// Writer: a kept chunk spends at most OWN_GAP cycles in a row without taking an item,
// waiting on the demapper, offering a burst or holding a granted beat. The write port
// never takes a beat that has not been packed, which the writer's early offer can break.
module cm_formal_tp_drain_sva #(
    parameter integer OWN_GAP = 4
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,
    input wire kept,
    input wire moving,
    input wire take,
    input wire fifo_valid
);

  reg [7:0] own_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= 8'd0;
    end else if (ctl_clear) begin
      own_q <= 8'd0;
    end else begin
      own_q <= (kept && !moving) ? own_q + 8'd1 : 8'd0;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  a_tp_own_gap :
  assert property (own_q <= OWN_GAP);
  a_tp_take_packed :
  assert property (take |-> fifo_valid);

endmodule

bind cm_tpd cm_formal_readout_sva u_cm_formal_readout_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .owed      (u_seq.st_q == 4'd11 || ro_valid || (|u_out.v_q)),
    .out_valid (tpd_x_valid),
    .data_phase(u_seq.st_q == 4'd11),
    .group     (u_seq.u_rdout.grp_q),
    .nprb_three(u_seq.nprb_three)
);

bind cm_demap_tp cm_formal_demap_tp_sva u_cm_formal_demap_tp_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_clear(ctl_clear),
    .in_valid (tpd_x_valid),
    .holding  ((|tok_valid_q) || side_pending_q),
    .out_valid(dt_llr_valid)
);

bind cm_wr_tp cm_formal_tp_drain_sva u_cm_formal_tp_drain_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctl_clear (ctl_clear),
    .kept      ((state_q != 3'd0 && !drop_q) || !pl_idle || bf_out_valid),
    .moving    ((dt_llr_valid && dt_llr_ready) || (state_q == 3'd3 && !dt_llr_valid) || req_valid
        || pl_beat_valid),
    .take      (take),
    .fifo_valid(bf_out_valid)
);
