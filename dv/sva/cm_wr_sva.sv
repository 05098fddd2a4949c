module cm_wr_sva #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ALLOCS = 24,
    parameter integer AR_W = 212,
    parameter integer SR_W = 264,
    parameter integer INFO_W = 208
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic ctl_quiesce,
    input logic wr_idle,
    input logic [39:0] m_axi_w_awaddr,
    input logic [7:0] m_axi_w_awlen,
    input logic [2:0] m_axi_w_awsize,
    input logic [1:0] m_axi_w_awburst,
    input logic m_axi_w_awvalid,
    input logic m_axi_w_awready,
    input logic [8*ANTENNAS-1:0] m_axi_w_wdata,
    input logic [ANTENNAS-1:0] m_axi_w_wstrb,
    input logic m_axi_w_wlast,
    input logic m_axi_w_wvalid,
    input logic m_axi_w_wready,
    input logic m_axi_w_bvalid,
    input logic m_axi_w_bready,
    input logic [1:0] ctl_abort,
    input logic ctl_slot_valid,
    input logic ctl_slot_ready,
    input logic wr_prb_retire,
    input logic wr_prb_retire_bank,
    input logic [1:0] wr_abort_ack,
    input logic wr_done_valid,
    input logic wr_done_ready,
    input logic [7:0] wr_done_slot,
    input logic ctl_cqe_valid,
    input logic ctl_cqe_ready,
    input logic dm_llr_valid,
    input logic dm_llr_ready,
    input logic [1:0] dm_llr_kind,
    input logic [255:0] dm_llr_hdr,
    input logic [3:0] dm_llr_sym,
    input logic dt_llr_valid,
    input logic dt_llr_ready,
    input logic [1:0] dt_llr_kind,
    input logic dt_slice_ready,
    // internal events of the chunk scheduler and zero-fill engine
    input logic ev_chunk_valid,
    input logic [1:0] ev_chunk_ctx,
    input logic [4:0] ev_chunk_alloc,
    input logic [3:0] ev_chunk_j,
    input logic [8:0] ev_chunk_prb,
    input logic slot_start,
    input logic [1:0] slot_ctx,
    input logic zf_grant,
    input logic other_grant,
    input logic zf_waiting,
    input logic [1:0] bank_live,
    // chunk bookkeeping of the slot contexts
    input logic ev_tph_valid,
    input logic [1:0] ev_tph_ctx,
    // DFT-s-OFDM write source
    input logic tp_take,
    input logic tp_beat_valid,
    input logic grant_chunk_end,
    input logic [1:0] grant_ctx,
    input logic [3*6-1:0] ctx_pend,
    // report sums intake and RAM read port
    input logic sol_rpt_valid,
    input logic sol_rpt_ready,
    input logic cond_rpt_valid,
    input logic cond_rpt_ready,
    input logic [3*ALLOCS-1:0] sol_hits,
    input logic [3*ALLOCS-1:0] cond_hits,
    input logic sum_issue,
    input logic sum_update,
    input logic [6:0] sum_entry,
    input logic sum_rd_req,
    input logic sum_rd_grant,
    // ordering of the write port, reports and completions
    input logic [4:0] src_req_valid,
    input logic [4:0] src_grant,
    input logic [2:0] done_ok,
    input logic [1:0] done_pick,
    input logic rpt_take,
    input logic [1:0] rpt_ctx,
    input logic [4:0] rpt_alloc,
    input logic rpt_restart,  // the report in the builder gives way or is built again
    input logic rpt_done,
    input logic rpt_first_grant,
    input logic [1:0] rpt_cur_ctx,  // report in the builder
    input logic [4:0] rpt_cur_alloc,
    input logic rpt_cur_aborted,
    input logic [5:0] rpt_cur_offset,  // report address within its 64-byte line
    input logic rpt_cur_flagged,  // aborted flag in the report image
    input logic rpt_cur_written,  // record of an admitted or zero-filled allocation
    input logic [3*ALLOCS-1:0] ctx_rpt_ready,
    // report sums ahead of the report
    input logic [INFO_W-1:0] sol_rpt_info,
    input logic [3:0] sol_rpt_vdrop,
    input logic [255:0] cond_rpt_hdr,
    input logic [2:0] ctx_live,
    input logic [2:0] ctx_aborted,
    input logic [2:0] ctx_bank,
    input logic [3*8-1:0] ctx_slotnum,
    input logic [3*ALLOCS*AR_W-1:0] ctx_ar,
    input logic [3*SR_W-1:0] ctx_sr,
    input logic [1:0] sum_rd_ctx,
    input logic [4:0] sum_rd_alloc,
    input logic [3*27-1:0] sum_landed
);

  `include "cm_defs.vh"
  `include "cm_tab.vh"

  localparam integer BEAT = ANTENNAS;
  localparam int SIZE = $clog2(BEAT);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear);

  // AW CHANNEL
  a_aw_stable :
  assert property (m_axi_w_awvalid && !m_axi_w_awready |=> m_axi_w_awvalid
      && $stable(m_axi_w_awaddr) && $stable(m_axi_w_awlen));
  a_aw_shape :
  assert property (m_axi_w_awvalid |-> m_axi_w_awsize == SIZE && m_axi_w_awburst == 2'b01
      && m_axi_w_awaddr[SIZE-1:0] == '0);
  a_aw_4k :
  assert property (m_axi_w_awvalid |-> ({1'b0, m_axi_w_awaddr[11:0]} + (m_axi_w_awlen + 13'd1) * BEAT) <= 13'd4096);

  // W CHANNEL
  a_w_stable :
  assert property (m_axi_w_wvalid && !m_axi_w_wready |=> m_axi_w_wvalid
      && $stable(m_axi_w_wdata) && $stable(m_axi_w_wstrb) && $stable(m_axi_w_wlast));

  // Beats per burst and data behind its address. Checks on these counters are immediate
  // assertions at the handshake, so every simulator and the formal build read the values
  // from before the update.
  int unsigned aw_done;
  int unsigned w_done;
  int unsigned b_done;
  int unsigned beat;
  int unsigned len_q[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      aw_done <= 0;
      w_done <= 0;
      b_done <= 0;
      beat <= 0;
      len_q.delete();
    end else begin
      if (m_axi_w_awvalid && m_axi_w_awready) begin
        aw_done <= aw_done + 1;
        len_q.push_back(m_axi_w_awlen + 1);
      end
      if (m_axi_w_wvalid) begin
        a_w_after_aw :
        assert (aw_done != w_done)
        else $error("wvalid for a burst whose address has not been accepted");
      end
      if (m_axi_w_wvalid && m_axi_w_wready) begin
        a_wlast :
        assert (len_q.size() > 0 && m_axi_w_wlast == (beat + 1 == len_q[0]))
        else $error("wlast on beat %0d of a %0d-beat burst", beat + 1, len_q.size() ? len_q[0] : 0);
        if (m_axi_w_wlast) begin
          beat <= 0;
          w_done <= w_done + 1;
          void'(len_q.pop_front());
        end else begin
          beat <= beat + 1;
        end
      end
      if (m_axi_w_bvalid && m_axi_w_bready) begin
        a_b_after_w :
        assert (b_done < w_done)
        else $error("write response without a finished burst");
        b_done <= b_done + 1;
      end
      if (wr_idle) begin
        a_idle :
        assert (aw_done == w_done && w_done == b_done && !m_axi_w_awvalid)
        else $error("wr_idle with bursts outstanding");
      end
    end
  end

  a_strobe_any :
  assert property (m_axi_w_wvalid |-> m_axi_w_wstrb != '0 || ctl_quiesce);

  // QUIESCE AND IDLE
  a_quiesce_no_aw :
  assert property (ctl_quiesce && !m_axi_w_awvalid |=> !m_axi_w_awvalid);

  // LLR STREAM FRAMING
  logic [13:0] syms_left;
  int unsigned items;
  int unsigned heads[2];
  int unsigned retired[2];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      syms_left <= '0;
      items <= 0;
      heads <= '{0, 0};
      retired <= '{0, 0};
    end else begin
      if (dm_llr_valid && dm_llr_ready) begin
        a_dm_framing :
        assert (dm_llr_kind == 2'd0 ? syms_left == '0
            : dm_llr_kind == 2'd2 ? items < 12 && syms_left[dm_llr_sym]
            : dm_llr_kind == 2'd1 ? items == 12 && syms_left[dm_llr_sym] : 1'b0)
        else $error("dm_llr item of kind %0d out of frame (item %0d)", dm_llr_kind, items);
        if (dm_llr_kind == 2'd0) begin
          syms_left <= dm_llr_hdr[17+:14];
          items <= 0;
          heads[dm_llr_hdr[0]] <= heads[dm_llr_hdr[0]] + 1;
        end else if (dm_llr_kind == 2'd2) begin
          items <= items + 1;
        end else begin
          items <= 0;
          syms_left[dm_llr_sym] <= 1'b0;
        end
      end
      if (wr_prb_retire) begin
        a_retire_once :
        assert (retired[wr_prb_retire_bank] < heads[wr_prb_retire_bank])
        else $error("retire on bank %0d without a PRB head", wr_prb_retire_bank);
        retired[wr_prb_retire_bank] <= retired[wr_prb_retire_bank] + 1;
      end
    end
  end

  a_dm_kind :
  assert property (dm_llr_valid |-> dm_llr_kind != 2'd3);
  a_dt_kind :
  assert property (dt_llr_valid |-> dt_llr_kind != 2'd3);
  // The ready flop of the DFT-s-OFDM input slice equals the slice's own not-full state.
  a_dt_ready_flop :
  assert property (dt_llr_ready == dt_slice_ready);

  // RETIRE, ABORT AND COMPLETION PULSES
  a_ack_needs_abort :
  assert property (wr_abort_ack[0] |-> ctl_abort[0]);
  a_ack_needs_abort_1 :
  assert property (wr_abort_ack[1] |-> ctl_abort[1]);
  a_ack_pulse :
  assert property (wr_abort_ack[0] |=> !wr_abort_ack[0]);
  a_ack_pulse_1 :
  assert property (wr_abort_ack[1] |=> !wr_abort_ack[1]);
  a_done_stable :
  assert property (wr_done_valid && !wr_done_ready |=> wr_done_valid && $stable(wr_done_slot));

  // Abort is acknowledged within a bounded number of cycles
  a_ack_bound :
  assert property (ctl_abort[0] && bank_live[0] |-> ##[0:2] wr_abort_ack[0]);
  a_ack_bound_1 :
  assert property (ctl_abort[1] && bank_live[1] |-> ##[0:2] wr_abort_ack[1]);

  // EVERY CHUNK ISSUED AT MOST ONCE PER SLOT
  bit issued[int];
  always_ff @(posedge clk) begin
    if (!rst_n || ctl_clear) begin
      issued.delete();
    end else begin
      if (slot_start) begin
        foreach (issued[k]) if (k / (32 * 16 * 512) == slot_ctx) issued.delete(k);
      end
      if (ev_chunk_valid) begin
        int key;
        key = ((ev_chunk_ctx * 32 + ev_chunk_alloc) * 16 + ev_chunk_j) * 512 + ev_chunk_prb;
        a_chunk_once :
        assert (!issued.exists(key))
        else $error("chunk ctx %0d alloc %0d j %0d prb %0d issued twice", ev_chunk_ctx,
                    ev_chunk_alloc, ev_chunk_j, ev_chunk_prb);
        issued[key] = 1'b1;
      end
    end
  end

  // CHUNKS BETWEEN SCHEDULER AND ARBITER
  // Each context's count must follow every chunk, including a CP-OFDM chunk and a
  // DFT-s-OFDM head taken in the same cycle, or its reports wait forever.
  int pend_model[3];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      foreach (pend_model[c]) pend_model[c] <= 0;
    end else begin
      for (int c = 0; c < 3; c++) begin
        int tally;
        tally = pend_model[c];
        a_pend_count :
        assert (ctx_pend[c*6+:6] == tally[5:0])
        else begin
          $error("context %0d counts %0d chunks in flight, expected %0d", c, ctx_pend[c*6+:6], tally);
          tally = int'(ctx_pend[c*6+:6]);  // follow the design so that one slip reports once
        end
        if (slot_start && slot_ctx == c) begin
          pend_model[c] <= 0;
        end else begin
          pend_model[c] <= tally + int'(ev_chunk_valid && ev_chunk_ctx == c)
              + int'(ev_tph_valid && ev_tph_ctx == c) - int'(grant_chunk_end && grant_ctx == c);
        end
      end
    end
  end

  // REPORT SUMS
  // A taken record hits allocations of one context only, the walk and the report never
  // share the RAM's read port, and a report read waits at most for one record's walk.
  function automatic int contexts_hit(logic [3*ALLOCS-1:0] hits);
    int n = 0;
    for (int c = 0; c < 3; c++) n += (hits[c*ALLOCS+:ALLOCS] != '0);
    return n;
  endfunction

  a_sol_one_ctx :
  assert property (sol_rpt_valid && sol_rpt_ready |-> contexts_hit(sol_hits) <= 1);
  a_cond_one_ctx :
  assert property (cond_rpt_valid && cond_rpt_ready |-> contexts_hit(cond_hits) <= 1);
  a_sum_one_reader :
  assert property (sum_rd_grant |-> !sum_issue);
  a_sum_intake_idle :
  assert property ((sol_rpt_ready || cond_rpt_ready) |-> !sum_issue && !sum_update && !sum_rd_req);
  // The RAM gives the old word on a read of the entry written in the same cycle, and the
  // update stage has no forwarding, so one entry is never updated in two cycles in a row.
  a_sum_no_repeat :
  assert property (sum_update ##1 sum_update |-> sum_entry != $past(sum_entry));
  a_sum_read_bound :
  assert property (sum_rd_req |-> ##[0:ALLOCS+2] sum_rd_grant);
  // Only the stream that holds the turn sees ready.
  a_rpt_ready_one :
  assert property (!(sol_rpt_ready && cond_rpt_ready));
  a_sol_hold :
  assert property (sol_rpt_valid && !sol_rpt_ready |=> sol_rpt_valid);
  a_cond_hold :
  assert property (cond_rpt_valid && !cond_rpt_ready |=> cond_rpt_valid);

  // MMSE-IRC FIELDS OF THE RECORDS
  a_vdrop_in_set :
  assert property (sol_rpt_valid |-> sol_rpt_vdrop <= sol_rpt_info[CM_INFO_KV_LO+:4]);
  a_kp_range :
  assert property (cond_rpt_valid |-> cond_rpt_hdr[CM_HDR_KP_LO+:4] <= CM_KP_MAX);
  a_fallback_kp :
  assert property (cond_rpt_valid && cond_rpt_hdr[CM_HDR_FALLBACK]
                   |-> cond_rpt_hdr[CM_HDR_KP_LO+:4] != 4'd0);

  // ZERO-FILL SHARE
  // Zero-fill waits for at most a few bursts of other traffic.
  int unsigned zf_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) zf_wait <= 0;
    else if (zf_grant || !zf_waiting) zf_wait <= 0;
    else if (other_grant) zf_wait <= zf_wait + 1;
  end
  always_ff @(posedge clk) begin
    if (rst_n && !ctl_clear && other_grant) begin
      a_zf_share :
      assert (zf_wait < 3 || !zf_waiting)
      else $error("zero-fill passed over for a fourth burst");
    end
  end

  // WRITE PORT ROTATION
  // While one of the four rotating sources waits, each other one is granted at most once,
  // and no more than seven grants pass it, zero-fill included.
  int unsigned rr_passed[4];
  bit [3:0] rr_seen[4];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      foreach (rr_passed[k]) begin
        rr_passed[k] <= 0;
        rr_seen[k] <= '0;
      end
    end else begin
      for (int k = 0; k < 4; k++) begin
        if (!src_req_valid[k] || src_grant[k]) begin
          rr_passed[k] <= 0;
          rr_seen[k] <= '0;
        end else if (src_grant != '0) begin
          a_rr_once :
          assert ((rr_seen[k] & src_grant[3:0]) == '0)
          else $error("write source %0d passed twice by source mask %b", k, src_grant);
          a_rr_bound :
          assert (rr_passed[k] < 7)
          else $error("write source %0d passed by an eighth grant", k);
          rr_passed[k] <= rr_passed[k] + 1;
          rr_seen[k] <= rr_seen[k] | src_grant[3:0];
        end
      end
    end
  end

  // COMPLETION ROTATION
  // A complete context is passed by at most two completions of other contexts.
  int unsigned done_passed[3];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      foreach (done_passed[c]) done_passed[c] <= 0;
    end else begin
      for (int c = 0; c < 3; c++) begin
        if (!done_ok[c] || (wr_done_valid && wr_done_ready && done_pick == c)) begin
          done_passed[c] <= 0;
        end else if (wr_done_valid && wr_done_ready) begin
          a_done_bound :
          assert (done_passed[c] < 2)
          else $error("complete context %0d passed by a third completion", c);
          done_passed[c] <= done_passed[c] + 1;
        end
      end
    end
  end

  // REPORTS OLDEST SLOT FIRST
  // A ready report is passed by at most 3 x ALLOCS - 1 other reports. A report passes it
  // when it is written, having been taken while the ready one waited. A report that gives
  // way is not written then, so it counts only when it is taken again and written.
  int unsigned rpt_passed[3*ALLOCS];
  bit [3*ALLOCS-1:0] rpt_ahead;  // the report in the builder was taken while this one waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      foreach (rpt_passed[k]) rpt_passed[k] <= 0;
      rpt_ahead <= '0;
    end else begin
      for (int k = 0; k < 3 * ALLOCS; k++) begin
        if (!ctx_rpt_ready[k] || (rpt_take && rpt_ctx * ALLOCS + rpt_alloc == k)) begin
          rpt_passed[k] <= 0;
          rpt_ahead[k] <= 1'b0;
        end else if (rpt_take) begin
          rpt_ahead[k] <= 1'b1;
        end else if (rpt_restart) begin
          rpt_ahead[k] <= 1'b0;
        end else if (rpt_done && rpt_ahead[k]) begin
          a_rpt_bound :
          assert (rpt_passed[k] < 3 * ALLOCS - 1)
          else $error("ready report %0d passed by %0d reports", k, rpt_passed[k] + 1);
          rpt_passed[k] <= rpt_passed[k] + 1;
          rpt_ahead[k] <= 1'b0;
        end
      end
    end
  end

  // REPORT STILL READY AT ITS FIRST BURST
  // The conditions of the interface specification hold when the first burst of a report is
  // granted, and its image carries the abort state of its slot at that grant. An
  // allocation whose report address is off its 64-byte line gets no report, and the
  // report of a malformed allocation never has the aborted flag.
  a_rpt_grant_ready :
  assert property (rpt_first_grant |-> ctx_rpt_ready[rpt_cur_ctx*ALLOCS+rpt_cur_alloc]);
  a_rpt_grant_aborted :
  assert property (rpt_first_grant |-> rpt_cur_aborted == ctx_aborted[rpt_cur_ctx]);
  a_rpt_grant_aligned :
  assert property (rpt_first_grant |-> rpt_cur_offset == 6'd0);
  a_rpt_grant_flag :
  assert property (rpt_first_grant && rpt_cur_flagged |-> rpt_cur_written);

  // REPORT AFTER ITS SUMS
  // Kept from the record handshakes: one more than the PRB of the last set of each update
  // and of the last antenna record taken for each context's slot. The report's read of the
  // sums waits for the record walk, so every record taken before the read has landed.
  logic [8:0] taken_mark[3][3];  // [context][update 0, update 1, antenna record]
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      foreach (taken_mark[c, k]) taken_mark[c][k] <= '0;
    end else begin
      for (int c = 0; c < 3; c++) begin
        if (slot_start && slot_ctx == c) begin
          for (int k = 0; k < 3; k++) taken_mark[c][k] <= '0;
        end else if (ctx_live[c] && !ctx_aborted[c]) begin
          if (sol_rpt_valid && sol_rpt_ready
              && sol_rpt_info[CM_INFO_TAG_LO+CM_TAG_BANK] == ctx_bank[c]
              && sol_rpt_info[CM_INFO_TAG_LO+CM_TAG_SLOT_LO+:8] == ctx_slotnum[c*8+:8]) begin
            taken_mark[c][sol_rpt_info[CM_INFO_TAG_LO+CM_TAG_UPD]] <=
                sol_rpt_info[CM_INFO_TAG_LO+CM_TAG_PRB_LO+:9] + 9'd1;
          end
          if (cond_rpt_valid && cond_rpt_ready && cond_rpt_hdr[CM_HDR_BANK] == ctx_bank[c]
              && cond_rpt_hdr[CM_HDR_SLOT_LO+:8] == ctx_slotnum[c*8+:8]) begin
            taken_mark[c][2] <= cond_rpt_hdr[CM_HDR_PRB_LO+:9] + 9'd1;
          end
        end
      end
    end
  end

  function automatic logic sums_covered(logic [AR_W-1:0] rec, logic [SR_W-1:0] sr,
                                        logic [8:0] set0, logic [8:0] set1, logic [8:0] flags);
    int prb_end = int'(rec[CM_AR_PRB0_LO+:9]) + int'(rec[CM_AR_NPRB_LO+:9]);
    int mid2 = int'(sr[CM_SR_USYM0_LO+:4]) + int'(sr[CM_SR_USYM1_LO+:4]);
    bit two = (sr[CM_SR_NUPD_LO+:2] == 2'd2);
    bit use0 = 1'b0, use1 = 1'b0;
    for (int l = 0; l < 14; l++) begin
      if (rec[CM_AR_BITMAP_LO+l]) begin
        if (!two || 2 * l <= mid2) use0 = 1'b1;
        else use1 = 1'b1;
      end
    end
    return (!use0 || int'(set0) >= prb_end) && (!use1 || int'(set1) >= prb_end)
        && int'(flags) >= prb_end;
  endfunction

  logic [AR_W-1:0] rd_rec;
  logic rd_sums_in;
  always_comb begin
    rd_rec = ctx_ar[(sum_rd_ctx*ALLOCS+sum_rd_alloc)*AR_W+:AR_W];
    rd_sums_in = sums_covered(rd_rec, ctx_sr[sum_rd_ctx*SR_W+:SR_W],
                              taken_mark[sum_rd_ctx][0], taken_mark[sum_rd_ctx][1],
                              taken_mark[sum_rd_ctx][2]);
  end

  // The design's own marks only rise while a context keeps its slot. The clear is in the
  // antecedent because the attempt that starts with it ends after it.
  for (genvar gc = 0; gc < 3; gc++) begin : g_landed
    for (genvar gk = 0; gk < 3; gk++) begin : g_kind
      a_landed_rise :
      assert property (!ctl_clear && !(slot_start && slot_ctx == gc)
          |=> sum_landed[gc*27+gk*9+:9] >= $past(sum_landed[gc*27+gk*9+:9]));
    end
  end

  a_rpt_after_sums :
  assert property (sum_rd_grant && rd_rec[CM_AR_ACTIVE] && !ctx_aborted[sum_rd_ctx] |-> rd_sums_in);

  // The write port takes a DFT-s-OFDM beat with no wait, so the beat must already be packed.
  a_tp_take_beat :
  assert property (tp_take |-> tp_beat_valid);

  // COVERAGE
  c_chunk :
  cover property (ev_chunk_valid);
  c_abort_ack :
  cover property (wr_abort_ack != 2'b00);
  c_zf_grant :
  cover property (zf_grant);
  c_page_split :
  cover property (m_axi_w_awvalid && m_axi_w_awready
      && ({1'b0, m_axi_w_awaddr[11:0]} + (m_axi_w_awlen + 13'd1) * BEAT) == 13'd4096);
  c_done :
  cover property (wr_done_valid && wr_done_ready);
  c_rpt_restart :
  cover property (rpt_restart);
  c_cqe :
  cover property (ctl_cqe_valid && ctl_cqe_ready);

endmodule

bind cm_wr cm_wr_sva #(
    .LAYERS  (LAYERS),
    .ANTENNAS(ANTENNAS),
    .PRBS    (PRBS),
    .ALLOCS  (ALLOCS),
    .AR_W    (CM_AR_W),
    .SR_W    (CM_SR_W),
    .INFO_W  (CM_INFO_IRC_W)
) u_cm_wr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_clear       (ctl_clear),
    .ctl_quiesce     (ctl_quiesce),
    .wr_idle         (wr_idle),
    .m_axi_w_awaddr  (m_axi_w_awaddr),
    .m_axi_w_awlen   (m_axi_w_awlen),
    .m_axi_w_awsize  (m_axi_w_awsize),
    .m_axi_w_awburst (m_axi_w_awburst),
    .m_axi_w_awvalid (m_axi_w_awvalid),
    .m_axi_w_awready (m_axi_w_awready),
    .m_axi_w_wdata   (m_axi_w_wdata),
    .m_axi_w_wstrb   (m_axi_w_wstrb),
    .m_axi_w_wlast   (m_axi_w_wlast),
    .m_axi_w_wvalid  (m_axi_w_wvalid),
    .m_axi_w_wready  (m_axi_w_wready),
    .m_axi_w_bvalid  (m_axi_w_bvalid),
    .m_axi_w_bready  (m_axi_w_bready),
    .ctl_abort       (ctl_abort),
    .ctl_slot_valid  (ctl_slot_valid),
    .ctl_slot_ready  (ctl_slot_ready),
    .wr_prb_retire   (wr_prb_retire),
    .wr_prb_retire_bank(wr_prb_retire_bank),
    .wr_abort_ack    (wr_abort_ack),
    .wr_done_valid   (wr_done_valid),
    .wr_done_ready   (wr_done_ready),
    .wr_done_slot    (wr_done_slot),
    .ctl_cqe_valid   (ctl_cqe_valid),
    .ctl_cqe_ready   (ctl_cqe_ready),
    .dm_llr_valid    (dm_llr_valid),
    .dm_llr_ready    (dm_llr_ready),
    .dm_llr_kind     (dm_llr_kind),
    .dm_llr_hdr      (dm_llr_hdr),
    .dm_llr_sym      (dm_llr_sym),
    .dt_llr_valid    (dt_llr_valid),
    .dt_llr_ready    (dt_llr_ready),
    .dt_llr_kind     (dt_llr_kind),
    .dt_slice_ready  (u_dt_slice.in_ready),
    .ev_chunk_valid  (ev_chunk_valid),
    .ev_chunk_ctx    (ev_chunk_ctx),
    .ev_chunk_alloc  (ev_chunk_alloc),
    .ev_chunk_j      (ev_chunk_j),
    .ev_chunk_prb    (u_chunk.u_sched.job_prb),
    .slot_start      (ctl_slot_valid && ctl_slot_ready),
    .slot_ctx        (u_ctx.free_pick),
    .zf_grant        (u_axi.grant && u_axi.pick == 3'd4),
    .other_grant     (u_axi.grant && u_axi.pick != 3'd4),
    .zf_waiting      (src_req_valid[4]),
    .bank_live       (bank_ctx_valid),
    .ev_tph_valid    (ev_tph_valid),
    .ev_tph_ctx      (ev_tph_ctx),
    .tp_take         (u_tp.take),
    .tp_beat_valid   (u_tp.bf_out_valid),
    .grant_chunk_end (u_ctx.grant_chunk_end),
    .grant_ctx       (u_ctx.grant_ctx),
    .ctx_pend        ({u_ctx.g_ctx[2].pend_q, u_ctx.g_ctx[1].pend_q, u_ctx.g_ctx[0].pend_q}),
    .sol_rpt_valid   (sol_rpt_valid),
    .sol_rpt_ready   (sol_rpt_ready),
    .cond_rpt_valid  (cond_rpt_valid),
    .cond_rpt_ready  (cond_rpt_ready),
    .sol_hits        (u_ctx.sol_hits),
    .cond_hits       (u_ctx.cond_hits),
    .sum_issue       (u_ctx.u_sum.issue),
    .sum_update      (u_ctx.u_sum.upd_valid_q),
    .sum_entry       (7'(u_ctx.u_sum.upd_entry_q)),
    .sum_rd_req      (u_ctx.u_sum.rd_req),
    .sum_rd_grant    (u_ctx.u_sum.rd_grant),
    .src_req_valid   (src_req_valid),
    .src_grant       (src_grant),
    .done_ok         (u_ctx.done_ok),
    .done_pick       (u_ctx.done_pick),
    .rpt_take        (u_rpt.state_q == 3'd0 && u_rpt.pick_valid),
    .rpt_ctx         (u_rpt.pick_ctx),
    .rpt_alloc       (u_rpt.pick_alloc),
    .rpt_restart     (u_rpt.restart),
    .rpt_done        (u_rpt.ev_done_valid),
    .rpt_first_grant (src_grant[1] && !u_rpt.issued_q),
    .rpt_cur_ctx     (u_rpt.ctx_q),
    .rpt_cur_alloc   (u_rpt.alloc_q),
    .rpt_cur_aborted (u_rpt.aborted_q),
    .rpt_cur_offset  (u_rpt.rec_q[CM_AR_REPORT_LO+:6]),
    .rpt_cur_flagged (u_rpt.img_q[32]),
    .rpt_cur_written (u_rpt.rec_active || u_rpt.rec_zfill),
    .ctx_rpt_ready   (ctx_rpt_ready),
    .sol_rpt_info    (sol_rpt_info),
    .sol_rpt_vdrop   (sol_rpt_vdrop),
    .cond_rpt_hdr    (cond_rpt_hdr),
    .ctx_live        (u_ctx.live),
    .ctx_aborted     (u_ctx.aborted),
    .ctx_bank        (u_ctx.bank),
    .ctx_slotnum     (u_ctx.slotnum_flat),
    .ctx_ar          (ctx_ar),
    .ctx_sr          (ctx_sr),
    .sum_rd_ctx      (u_ctx.u_sum.rd_ctx),
    .sum_rd_alloc    (u_ctx.u_sum.rd_alloc),
    .sum_landed      (u_ctx.u_sum.landed_q)
);
