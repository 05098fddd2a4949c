module cm_formal_cond_counts (
    clk,
    rst_n,
    clear,
    slot_ready,
    meta_flat,
    factor_flat,
    shift_flat,
    nfloor_flat,
    res_dexp_flat,
    res_live_flat,
    res_dead_flat,
    res_nq_flat,
    raw_rdata,
    exp_rdata,
    par_ready,
    rpt_ready,
    hset_ready,
    irc_flat,
    res_vexp_flat,
    res_vlive,
    res_pres_flat,
    res_pa_flat,
    res_copy,
    vc_out_data,
    hset_busy
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  `include "cm_defs.vh"
  `include "cm_cond.vh"

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer SLOTS = CM_COND_SLOTS;
  localparam integer SET_W = NL * CM_DEXP_W + CM_INFO_W;
  localparam integer SET_IRC_W = SET_W + CM_INFO_IRC_W - CM_INFO_W;
  localparam integer IRC_W = NA * 4 + 2 * CM_KP_W + 1 + CM_GM_W + CM_GEXP_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [SLOTS-1:0] slot_ready;
  input wire [SLOTS*CM_COND_SM_W-1:0] meta_flat;
  input wire [SLOTS*NA*16-1:0] factor_flat;
  input wire [SLOTS*NA*CM_COND_C_W-1:0] shift_flat;
  input wire [SLOTS*NA-1:0] nfloor_flat;
  input wire [SLOTS*NL*8-1:0] res_dexp_flat;
  input wire [SLOTS*NA-1:0] res_live_flat;
  input wire [SLOTS*NA-1:0] res_dead_flat;
  input wire [SLOTS*NL*CM_COND_NQ_W-1:0] res_nq_flat;
  input wire [DW-1:0] raw_rdata;
  input wire [DW-1:0] exp_rdata;
  input wire par_ready;
  input wire rpt_ready;
  input wire hset_ready;
  input wire [SLOTS*IRC_W-1:0] irc_flat;
  input wire [SLOTS*CM_KP_MAX*8-1:0] res_vexp_flat;
  input wire [SLOTS-1:0] res_vlive;
  input wire [SLOTS*32-1:0] res_pres_flat;
  input wire [SLOTS*32-1:0] res_pa_flat;
  input wire [SLOTS-1:0] res_copy;
  input wire [DW-1:0] vc_out_data;
  input wire [7:0] hset_busy;

  // SECOND PASS, BUFFER AND SET FIFO, WIRED AS IN CM_COND
  wire [7:0] busy = hset_busy;
  wire slot_done;
  wire [1:0] slot_done_idx;
  wire alloc;
  wire [2:0] alloc_idx;
  wire alloc_erased;
  wire hwr_en;
  wire [2:0] hwr_set;
  wire [1:0] hwr_layer;
  wire [1:0] hwr_qtr;
  wire [DW-1:0] hwr_data;
  wire set_push;
  wire set_space;
  wire [SET_IRC_W-1:0] set_push_wide;
  wire hset_valid;
  wire [SET_IRC_W-1:0] set_out;
  wire par_push;
  wire rpt_push;

  cm_cond_p2 #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_p2 (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .slot_ready       (slot_ready),
      .done             (slot_done),
      .done_slot        (slot_done_idx),
      .meta_flat        (meta_flat),
      .factor_flat      (factor_flat),
      .shift_flat       (shift_flat),
      .nfloor_flat      (nfloor_flat),
      .res_dexp_flat    (res_dexp_flat),
      .res_live_flat    (res_live_flat),
      .res_dead_flat    (res_dead_flat),
      .res_nq_flat      (res_nq_flat),
      .raw_re           (),
      .raw_addr         (),
      .raw_rdata        (raw_rdata),
      .exp_re           (),
      .exp_addr         (),
      .exp_rdata        (exp_rdata),
      .hset_busy        (busy),
      .hset_alloc       (alloc),
      .hset_alloc_idx   (alloc_idx),
      .hset_alloc_erased(alloc_erased),
      .hwr_en           (hwr_en),
      .hwr_set          (hwr_set),
      .hwr_layer        (hwr_layer),
      .hwr_qtr          (hwr_qtr),
      .hwr_data         (hwr_data),
      .set_valid        (set_push),
      .set_ready        (set_space),
      .set_data         (set_push_wide),
      .par_valid        (par_push),
      .par_ready        (par_ready),
      .par_data         (),
      .rpt_valid        (rpt_push),
      .rpt_ready        (rpt_ready),
      .rpt_data         (),
      .irc_flat         (irc_flat),
      .res_vexp_flat    (res_vexp_flat),
      .res_vlive        (res_vlive),
      .res_pres_flat    (res_pres_flat),
      .res_pa_flat      (res_pa_flat),
      .res_copy         (res_copy),
      .vc_buf           (),
      .vc_gm            (),
      .vc_gexp          (),
      .vc_factor        (),
      .vc_shift         (),
      .vc_exp           (),
      .vc_live          (),
      .vc_valid         (),
      .vc_group         (),
      .vc_qtr           (),
      .vc_dexp          (),
      .vc_out_data      (vc_out_data)
  );


  cm_fifo #(
      .WIDTH(SET_IRC_W),
      .DEPTH(2)
  ) u_set_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (set_push),
      .in_ready (set_space),
      .in_data  (set_push_wide),
      .out_valid(hset_valid),
      .out_ready(hset_ready),
      .out_data (set_out),
      .count    ()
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

  // RECORD SLOTS
  // A slot stays ready, with its records unchanged, until the second pass is done with it.
  // Its MMSE-IRC record follows the receive stage: kv is the header's K_p, or zero on an
  // erased or fallen-back PRB, and K_p leaves room for the PRB's layers.
  localparam integer IRC_KV_LO = NA * 4;
  localparam integer IRC_KP_LO = IRC_KV_LO + CM_KP_W;
  localparam integer IRC_FB = IRC_KP_LO + CM_KP_W;
  localparam integer SM_W = CM_COND_SM_W;

  function automatic [4:0] count_of;
    input [NL-1:0] mask;
    integer i;
    begin
      count_of = 5'd0;
      for (i = 0; i < NL; i = i + 1) count_of = count_of + {4'd0, mask[i]};
    end
  endfunction

  reg [SLOTS-1:0] ready_q;
  reg [SLOTS*SM_W-1:0] meta_q;
  reg [SLOTS*IRC_W-1:0] irc_q;
  reg [SLOTS-1:0] vlive_q;
  integer slot;

  always @(posedge clk) begin
    ready_q <= slot_ready & ~({{(SLOTS - 1) {1'b0}}, slot_done} << slot_done_idx);
    meta_q  <= meta_flat;
    irc_q   <= irc_flat;
    vlive_q <= res_vlive;
  end

  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (ready_q[slot]) begin
          assume (slot_ready[slot]);
          assume (meta_flat[slot*SM_W+:SM_W] == meta_q[slot*SM_W+:SM_W]);
          assume (irc_flat[slot*IRC_W+:IRC_W] == irc_q[slot*IRC_W+:IRC_W]);
          assume (res_vlive[slot] == vlive_q[slot]);
        end
      end
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot_ready[slot]) begin
        assume (irc_flat[slot*IRC_W+IRC_KP_LO+:CM_KP_W]
            == meta_flat[slot*SM_W+CM_COND_SM_HDR+CM_HDR_KP_LO+:CM_KP_W]);
        assume (irc_flat[slot*IRC_W+IRC_FB]
            == meta_flat[slot*SM_W+CM_COND_SM_HDR+CM_HDR_FALLBACK]);
        assume (irc_flat[slot*IRC_W+IRC_KV_LO+:CM_KP_W]
            == ((meta_flat[slot*SM_W+CM_COND_SM_ERASE] || irc_flat[slot*IRC_W+IRC_FB]) ?
            4'd0 : irc_flat[slot*IRC_W+IRC_KP_LO+:CM_KP_W]));
        assume ({1'b0, irc_flat[slot*IRC_W+IRC_KP_LO+:CM_KP_W]}
            + count_of(meta_flat[slot*SM_W+CM_COND_SM_HDR+CM_HDR_LMASK_LO+:NL]) <= NL);
      end
    end
  end

  // The report and parameter FIFOs lose space only by a push of the second pass.
  reg par_ready_q;
  reg rpt_ready_q;
  reg par_push_q;
  reg rpt_push_q;

  always @(posedge clk) begin
    par_ready_q <= par_ready;
    rpt_ready_q <= rpt_ready;
    par_push_q  <= par_push;
    rpt_push_q  <= rpt_push;
  end

  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      if (par_ready_q && !par_push_q) assume (par_ready);
      if (rpt_ready_q && !rpt_push_q) assume (rpt_ready);
    end
  end

  // REFERENCE SET RECORD
  // Layers of the mask first in ascending index, then the virtual columns, then zeros.
  function automatic [63:0] cmap_of;
    input [NL-1:0] mask;
    input [CM_KP_W-1:0] kv;
    integer i;
    reg [4:0] rank;
    begin
      cmap_of = 64'd0;
      rank = 5'd0;
      for (i = 0; i < NL; i = i + 1) begin
        if (kv == 0) begin
          cmap_of[4*i+:4] = i[3:0];
        end else if (mask[i]) begin
          cmap_of[4*rank+:4] = i[3:0];
        end
        rank = rank + {4'd0, mask[i]};
      end
    end
  endfunction

  wire [1:0] ptr = u_p2.ptr_q;
  wire [1:0] state = u_p2.state_q;
  wire [SM_W-1:0] cur_meta = meta_flat[ptr*SM_W+:SM_W];
  wire [IRC_W-1:0] cur_irc = irc_flat[ptr*IRC_W+:IRC_W];
  wire [CM_HDR_W-1:0] cur_hdr = cur_meta[CM_COND_SM_HDR+:CM_HDR_W];
  wire [NL-1:0] cur_mask = cur_hdr[CM_HDR_LMASK_LO+:NL];
  wire cur_erase = cur_meta[CM_COND_SM_ERASE];
  wire cur_none = cur_meta[CM_COND_SM_NONE];
  wire cur_last = cur_meta[CM_COND_SM_LAST];
  wire cur_vlive = res_vlive[ptr];
  wire [CM_KP_W-1:0] cur_kv = cur_vlive ? cur_irc[IRC_KV_LO+:CM_KP_W] : 4'd0;

  localparam integer XINFO_LO = SET_W;
  wire [63:0] set_cmap = set_push_wide[XINFO_LO+:64];
  wire [CM_KP_W-1:0] set_kv = set_push_wide[XINFO_LO+64+:CM_KP_W];
  wire [CM_KP_W-1:0] set_kp = set_push_wide[XINFO_LO+68+:CM_KP_W];
  wire set_fb = set_push_wide[XINFO_LO+72];
  wire [NL*CM_DEXP_W-1:0] set_dexp = set_push_wide[CM_INFO_W+:NL*CM_DEXP_W];
  wire [4:0] cur_layers = count_of(cur_mask);
  integer i;

  // PUSHES PER SLOT
  reg [1:0] sets_q;
  reg [1:0] rpts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_q <= 2'd0;
      rpts_q <= 2'd0;
    end else if (clear || slot_done) begin
      sets_q <= 2'd0;
      rpts_q <= 2'd0;
    end else begin
      sets_q <= sets_q + {1'b0, set_push};
      rpts_q <= rpts_q + {1'b0, rpt_push};
    end
  end

  // HELPER INVARIANTS
  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      assert (ptr < SLOTS);
      assert (u_set_fifo.count_q <= 2);
    end
    if (!init_q && rst_n && !clear && state != 2'd0) begin
      assert (ready_q[ptr]);
      assert (u_p2.kv_q == cur_kv);
      assert (u_p2.lp_q == cur_layers);
      assert (u_p2.virt_on_q == (cur_kv != 0 && !cur_erase));
      if (cur_kv != 0) assert (u_p2.cmap_q[0+:4*NL] == cmap_of(cur_mask, cur_kv));
      assert (sets_q == 2'd0 && rpts_q == 2'd0);
      if (cur_last) assert (par_ready && rpt_ready);
      if (!cur_none) assert (set_space);
    end
    if (!init_q && rst_n && !clear && state == 2'd0) assert (sets_q == 2'd0 && rpts_q == 2'd0);
  end

  // PROPERTIES
  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      // nothing is pushed into a full FIFO
      if (set_push) assert (set_space);
      if (par_push) assert (par_ready);
      if (rpt_push) assert (rpt_ready);

      // one set per used update and one report per PRB
      if (slot_done) begin
        assert (sets_q + {1'b0, set_push} == (cur_none ? 2'd0 : 2'd1));
        assert (rpts_q + {1'b0, rpt_push} == (cur_last ? 2'd1 : 2'd0));
      end

      // MMSE-IRC fields of the set record
      if (set_push) begin
        assert (set_kp == cur_hdr[CM_HDR_KP_LO+:CM_KP_W]);
        assert (set_fb == cur_hdr[CM_HDR_FALLBACK]);
        assert (set_kv == 4'd0 || set_kv == set_kp);
        assert (set_kv == cur_kv);  // zero when every virtual column of the slot vanished
        if (cur_erase || set_fb) assert (set_kv == 4'd0);
        assert ({1'b0, set_kv} + cur_layers <= NL);
        assert (set_cmap == cmap_of(cur_mask, set_kv));
        if (set_kv != 0 && !cur_erase) begin
          for (i = 0; i < NL; i = i + 1) begin
            if (i >= cur_layers + set_kv) assert (set_dexp[CM_DEXP_W*i+:CM_DEXP_W] == 0);
          end
        end
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (!init_q && rst_n && !clear) cover (set_push && set_kv == 4'd2 && cur_layers == 5'd1 && rpt_push);
  end
`endif

endmodule
