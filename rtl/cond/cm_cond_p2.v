// Second pass over a slot: H~ mantissas into the buffer, then the set and PRB records.
module cm_cond_p2 #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    slot_ready,
    done,
    done_slot,
    meta_flat,
    factor_flat,
    shift_flat,
    nfloor_flat,
    res_dexp_flat,
    res_live_flat,
    res_dead_flat,
    res_nq_flat,
    raw_re,
    raw_addr,
    raw_rdata,
    exp_re,
    exp_addr,
    exp_rdata,
    hset_busy,
    hset_alloc,
    hset_alloc_idx,
    hset_alloc_erased,
    hwr_en,
    hwr_set,
    hwr_layer,
    hwr_qtr,
    hwr_data,
    set_valid,
    set_ready,
    set_data,
    par_valid,
    par_ready,
    par_data,
    rpt_valid,
    rpt_ready,
    rpt_data,
    irc_flat,
    res_vexp_flat,
    res_vlive,
    res_pres_flat,
    res_pa_flat,
    res_copy,
    vc_buf,
    vc_gm,
    vc_gexp,
    vc_factor,
    vc_shift,
    vc_exp,
    vc_live,
    vc_valid,
    vc_group,
    vc_qtr,
    vc_dexp,
    vc_out_data
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer Q = ANTENNAS / 4;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer LANE_W = ANT_W - 2;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer H_BEATS = 4 * NL;
  localparam integer J_W = $clog2(H_BEATS);
  localparam integer K_W = J_W - 2;
  localparam integer RAW_A_W = 2 + J_W;
  localparam integer EXP_A_W = 2 + ((NL / 2 > 1) ? $clog2(NL / 2) : 1);
  localparam integer SLOTS = CM_COND_SLOTS;
  localparam integer SM_W = CM_COND_SM_W;
  localparam integer C_W = CM_COND_C_W;
  localparam integer NQ_W = CM_COND_NQ_W;
  localparam integer SET_W = NL * CM_DEXP_W + CM_INFO_W;
  localparam integer PE_W = CM_COND_PE_W;
  localparam integer RP_W = CM_COND_RP_W;
  localparam integer PIPE = 5;  // read, inputs and three scale stages
  localparam integer IRC_W = NA * 4 + 2 * CM_KP_W + 1 + CM_GM_W + CM_GEXP_W;
  localparam integer IRC_KV_LO = NA * 4;
  localparam integer IRC_KP_LO = IRC_KV_LO + CM_KP_W;
  localparam integer IRC_FB = IRC_KP_LO + CM_KP_W;
  localparam integer IRC_GM_LO = IRC_FB + 1;
  localparam integer GROUPS = CM_KP_MAX;
  localparam integer XINFO_W = CM_INFO_IRC_W - CM_INFO_W;  // set record fields of MMSE-IRC
  localparam integer SET_IRC_W = SET_W + XINFO_W;
  localparam integer PRES_W = CM_COND_PRES_W;
  localparam integer PE_IRC_W = PE_W + 2 * PRES_W;  // with P_res of both updates
  localparam integer RP_IRC_W = RP_W + 64;  // with pa of both updates

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [SLOTS-1:0] slot_ready;
  output wire done;
  output wire [1:0] done_slot;

  input wire [SLOTS*SM_W-1:0] meta_flat;
  input wire [SLOTS*NA*16-1:0] factor_flat;
  input wire [SLOTS*NA*C_W-1:0] shift_flat;
  input wire [SLOTS*NA-1:0] nfloor_flat;
  input wire [SLOTS*NL*8-1:0] res_dexp_flat;
  input wire [SLOTS*NA-1:0] res_live_flat;
  input wire [SLOTS*NA-1:0] res_dead_flat;
  input wire [SLOTS*NL*NQ_W-1:0] res_nq_flat;

  // RECORD STORE, SECOND COPY
  output wire raw_re;
  output wire [RAW_A_W-1:0] raw_addr;
  input wire [DW-1:0] raw_rdata;
  output wire exp_re;
  output wire [EXP_A_W-1:0] exp_addr;
  input wire [DW-1:0] exp_rdata;

  // H~ BUFFER
  input wire [7:0] hset_busy;
  output wire hset_alloc;
  output wire [2:0] hset_alloc_idx;
  output wire hset_alloc_erased;
  output wire hwr_en;
  output wire [2:0] hwr_set;
  output wire [$clog2(LAYERS)-1:0] hwr_layer;
  output wire [1:0] hwr_qtr;
  output wire [DW-1:0] hwr_data;

  // RECORDS
  output wire set_valid;
  input wire set_ready;
  output wire [SET_IRC_W-1:0] set_data;
  output wire par_valid;
  input wire par_ready;
  output wire [PE_IRC_W-1:0] par_data;
  output wire rpt_valid;
  input wire rpt_ready;
  output wire [RP_IRC_W-1:0] rpt_data;

  // RESIDUAL RESULTS
  input wire [SLOTS*IRC_W-1:0] irc_flat;
  input wire [SLOTS*GROUPS*8-1:0] res_vexp_flat;
  input wire [SLOTS-1:0] res_vlive;
  input wire [SLOTS*PRES_W-1:0] res_pres_flat;
  input wire [SLOTS*32-1:0] res_pa_flat;
  input wire [SLOTS-1:0] res_copy;

  // VIRTUAL COLUMNS
  output wire vc_buf;
  output wire [CM_GM_W-1:0] vc_gm;
  output wire [CM_GEXP_W-1:0] vc_gexp;
  output wire [NA*16-1:0] vc_factor;
  output wire [NA*C_W-1:0] vc_shift;
  output wire [NA*4-1:0] vc_exp;
  output wire [NA-1:0] vc_live;
  output wire vc_valid;
  output wire [3:0] vc_group;
  output wire [1:0] vc_qtr;
  output wire [7:0] vc_dexp;
  input wire [DW-1:0] vc_out_data;

  genvar g;
  integer i;
  integer j;

  // STATES
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_PUSH = 2'd3;

  reg [1:0] state_q;
  reg [1:0] ptr_q;
  reg [2:0] alloc_ptr_q;
  reg [2:0] set_idx_q;
  reg [J_W-1:0] beat_q;
  reg [PIPE-1:0] pipe_v_q;
  reg [J_W-1:0] pipe_j_q[0:PIPE-1];

  // SLOT IN WORK
  reg [SM_W-1:0] meta;
  reg [NA*16-1:0] slot_factor;
  reg [NA*C_W-1:0] slot_shift;
  reg [NA-1:0] slot_nfloor_raw;
  reg [NL*8-1:0] dexp;
  reg [NA-1:0] live;
  reg [NA-1:0] slot_dead_raw;
  reg [NL*NQ_W-1:0] slot_nq;
  reg [IRC_W-1:0] irc;
  reg [GROUPS*8-1:0] vexp;
  reg vlive;
  reg [PRES_W-1:0] slot_pres;
  reg [31:0] slot_pa;
  reg copy;

  always @(*) begin
    case (ptr_q)
      2'd1: begin
        meta            = meta_flat[SM_W+:SM_W];
        slot_factor     = factor_flat[NA*16+:NA*16];
        slot_shift      = shift_flat[NA*C_W+:NA*C_W];
        slot_nfloor_raw = nfloor_flat[NA+:NA];
        dexp            = res_dexp_flat[NL*8+:NL*8];
        live            = res_live_flat[NA+:NA];
        slot_dead_raw   = res_dead_flat[NA+:NA];
        slot_nq         = res_nq_flat[NL*NQ_W+:NL*NQ_W];
        irc             = irc_flat[IRC_W+:IRC_W];
        vexp            = res_vexp_flat[GROUPS*8+:GROUPS*8];
        vlive           = res_vlive[1];
        slot_pres       = res_pres_flat[PRES_W+:PRES_W];
        slot_pa         = res_pa_flat[32+:32];
        copy            = res_copy[1];
      end
      2'd2: begin
        meta            = meta_flat[2*SM_W+:SM_W];
        slot_factor     = factor_flat[2*NA*16+:NA*16];
        slot_shift      = shift_flat[2*NA*C_W+:NA*C_W];
        slot_nfloor_raw = nfloor_flat[2*NA+:NA];
        dexp            = res_dexp_flat[2*NL*8+:NL*8];
        live            = res_live_flat[2*NA+:NA];
        slot_dead_raw   = res_dead_flat[2*NA+:NA];
        slot_nq         = res_nq_flat[2*NL*NQ_W+:NL*NQ_W];
        irc             = irc_flat[2*IRC_W+:IRC_W];
        vexp            = res_vexp_flat[2*GROUPS*8+:GROUPS*8];
        vlive           = res_vlive[2];
        slot_pres       = res_pres_flat[2*PRES_W+:PRES_W];
        slot_pa         = res_pa_flat[64+:32];
        copy            = res_copy[2];
      end
      default: begin
        meta            = meta_flat[0+:SM_W];
        slot_factor     = factor_flat[0+:NA*16];
        slot_shift      = shift_flat[0+:NA*C_W];
        slot_nfloor_raw = nfloor_flat[0+:NA];
        dexp            = res_dexp_flat[0+:NL*8];
        live            = res_live_flat[0+:NA];
        slot_dead_raw   = res_dead_flat[0+:NA];
        slot_nq         = res_nq_flat[0+:NL*NQ_W];
        irc             = irc_flat[0+:IRC_W];
        vexp            = res_vexp_flat[0+:GROUPS*8];
        vlive           = res_vlive[0];
        slot_pres       = res_pres_flat[0+:PRES_W];
        slot_pa         = res_pa_flat[0+:32];
        copy            = res_copy[0];
      end
    endcase
  end

  wire [3:0] ready4 = {1'b0, slot_ready};
  wire [CM_HDR_W-1:0] hdr = meta[CM_COND_SM_HDR+:CM_HDR_W];
  wire erase = meta[CM_COND_SM_ERASE];
  wire none = meta[CM_COND_SM_NONE];
  wire last = meta[CM_COND_SM_LAST];
  wire upd = meta[CM_COND_SM_UPD];
  wire uidx = meta[CM_COND_SM_UIDX];
  wire [NL-1:0] act = hdr[CM_HDR_LMASK_LO+:NL];

  wire set_ok = none || (set_ready && !hset_busy[alloc_ptr_q]);
  wire prb_ok = !last || (par_ready && rpt_ready);
  wire start = (state_q == ST_IDLE) && ready4[ptr_q] && set_ok && prb_ok;
  wire issue = state_q == ST_RUN;
  wire last_issue = beat_q == H_BEATS[J_W-1:0] - 1'b1;
  wire push = state_q == ST_PUSH;

  // POSITIONS
  // With virtual columns the layers of the mask take the first positions in ascending
  // index, the virtual columns follow, and the rest are zero columns.
  // A set whose virtual columns all vanish after scale and alignment is sent as the set of
  // MMSE-IRC off, so that zero residuals give the base result bit for bit.
  wire [CM_KP_W-1:0] kv = vlive ? irc[IRC_KV_LO+:CM_KP_W] : {CM_KP_W{1'b0}};
  wire [16*8-1:0] vexp_pad = {{((16 - GROUPS) * 8) {1'b0}}, vexp};  // every 4-bit index inside
  // Position p takes the layer whose rank among the mask's layers is p. Every index is a
  // loop constant, so no bit of cmap depends on an index that can leave the vector.
  reg [4:0] layer_count;
  reg [NL*5-1:0] rank;
  reg [NL*4-1:0] cmap_next;

  always @(*) begin
    layer_count = 5'd0;
    for (i = 0; i < NL; i = i + 1) begin
      rank[i*5+:5] = layer_count;
      layer_count  = layer_count + {4'd0, act[i]};
    end
    cmap_next = {(NL * 4) {1'b0}};
    for (i = 0; i < NL; i = i + 1) begin
      for (j = 0; j < NL; j = j + 1) begin
        if (act[j] && (rank[j*5+:5] == i[4:0])) begin
          cmap_next[i*4+:4] = j[3:0];
        end
      end
    end
  end

  reg [NL*4-1:0] cmap_q;
  reg [4:0] lp_q;
  reg [CM_KP_W-1:0] kv_q;
  reg virt_on_q;

  always @(posedge clk) begin
    if (start) begin
      cmap_q    <= cmap_next;
      lp_q      <= layer_count;
      kv_q      <= kv;
      virt_on_q <= (kv != {CM_KP_W{1'b0}}) && !erase;
    end
  end

  wire [K_W-1:0] pos = beat_q[J_W-1:2];
  wire [4:0] pos_wide = {{(5 - K_W) {1'b0}}, pos};
  wire [4:0] virt_end = lp_q + {1'b0, kv_q};
  wire pos_layer = virt_on_q ? (pos_wide < lp_q) : act[pos];
  wire pos_virt = virt_on_q && (pos_wide >= lp_q) && (pos_wide < virt_end);
  wire [K_W-1:0] pos_src = virt_on_q ? cmap_q[pos*4+:K_W] : pos;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] pos_group = pos_wide - lp_q;  // below 12 where it is used
  /* verilator lint_on UNUSEDSIGNAL */

  assign hset_alloc = start && !none;
  assign hset_alloc_idx = alloc_ptr_q;
  assign hset_alloc_erased = erase;
  assign done = push;
  assign done_slot = ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      ptr_q       <= 2'd0;
      alloc_ptr_q <= 3'd0;
      beat_q      <= {J_W{1'b0}};
      pipe_v_q    <= {PIPE{1'b0}};
    end else if (clear) begin
      state_q     <= ST_IDLE;
      ptr_q       <= 2'd0;
      alloc_ptr_q <= 3'd0;
      beat_q      <= {J_W{1'b0}};
      pipe_v_q    <= {PIPE{1'b0}};
    end else begin
      pipe_v_q <= {pipe_v_q[PIPE-2:0], issue};
      case (state_q)
        ST_IDLE: begin
          beat_q <= {J_W{1'b0}};
          if (start) begin
            if (!none) begin
              alloc_ptr_q <= alloc_ptr_q + 3'd1;
            end
            state_q <= (erase || none) ? ST_PUSH : ST_RUN;
          end
        end
        ST_RUN: begin
          beat_q <= beat_q + 1'b1;
          if (last_issue) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (pipe_v_q == {PIPE{1'b0}}) begin
            state_q <= ST_PUSH;
          end
        end
        default: begin
          state_q <= ST_IDLE;
          ptr_q   <= (ptr_q == 2'd2) ? 2'd0 : ptr_q + 2'd1;
        end
      endcase
    end
  end

  reg [K_W-1:0] pipe_src_q;
  reg pipe_layer_q;
  reg [PIPE-1:0] pipe_virt_q;

  always @(posedge clk) begin
    if (start) begin
      set_idx_q <= alloc_ptr_q;
    end
    pipe_j_q[0]  <= beat_q;
    pipe_src_q   <= pos_src;
    pipe_layer_q <= pos_layer;
    pipe_virt_q  <= {pipe_virt_q[PIPE-2:0], pos_virt};
    for (i = 1; i < PIPE; i = i + 1) begin
      pipe_j_q[i] <= pipe_j_q[i-1];
    end
  end

  // READS
  assign raw_re   = issue;
  assign raw_addr = {ptr_q, pos_src, beat_q[1:0]};
  assign exp_re   = issue;
  // A row of eight beats or fewer has one exponent group
  generate
    if (J_W > 3) begin : g_exp_group
      assign exp_addr = {ptr_q, pos_src[K_W-1:1]};
    end else begin : g_exp_single
      assign exp_addr = {ptr_q, 1'b0};
    end
  endgenerate

  // LANES
  /* verilator lint_off UNUSEDSIGNAL */
  wire [J_W-1:0] rd_j = pipe_j_q[0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] rd_qtr = rd_j[1:0];
  wire [K_W-1:0] rd_k = pipe_src_q;
  wire signed [7:0] rd_dexp = dexp[rd_k*8+:8];
  wire [DW-1:0] lane_out;

  generate
    for (g = 0; g < Q; g = g + 1) begin : g_lane
      wire [LANE_W-1:0] lane = g;
      wire [ANT_W-1:0] ant_index = {rd_qtr, lane};
      wire [3:0] e = exp_rdata[{rd_k[0], ant_index}*4+:4];
      wire [15:0] factor = slot_factor[ant_index*16+:16];
      wire signed [7:0] c = {
        {(8 - C_W) {slot_shift[ant_index*C_W+C_W-1]}}, slot_shift[ant_index*C_W+:C_W]
      };
      wire signed [7:0] x = $signed({4'b0000, e}) + c;

      // STAGE 1: INPUTS
      reg [31:0] m_q;
      reg [15:0] r_q;
      reg [7:0] n_q;
      reg keep_q;

      always @(posedge clk) begin
        m_q    <= raw_rdata[32*g+:32];
        r_q    <= factor;
        n_q    <= rd_dexp - x - 8'sd15;
        keep_q <= pipe_layer_q && live[ant_index];
      end

      // STAGES 2 TO 4: Q1.15 MANTISSA
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ 5:0] blen;
      wire [31:0] energy;
      wire [ 4:0] energy_shift;
      /* verilator lint_on UNUSEDSIGNAL */

      cm_cond_scale #(
          .LEFT_MAX(19)
      ) u_scale (
          .clk     (clk),
          .adv     (1'b1),
          .in_m    (m_q),
          .in_r    (r_q),
          .in_n    (n_q),
          .in_keep (keep_q),
          .out_s   (lane_out[32*g+:32]),
          .out_blen(blen),
          .out_e   (energy),
          .out_f   (energy_shift)
      );
    end
  endgenerate

  // BUFFER WRITE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [J_W-1:0] wr_j = pipe_j_q[PIPE-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // The virtual column path has the latency of the scale lanes
  assign hwr_en    = pipe_v_q[PIPE-1];
  assign hwr_data  = pipe_virt_q[PIPE-1] ? vc_out_data : lane_out;
  assign hwr_set   = set_idx_q;
  assign hwr_layer = wr_j[J_W-1:2];
  assign hwr_qtr   = wr_j[1:0];

  // SET RECORD
  wire [CM_TAG_W-1:0] tag;
  assign tag[CM_TAG_SEQ_LO+:16] = hdr[CM_HDR_WSEQ_LO+:16] + {15'd0, uidx};
  assign tag[CM_TAG_PRB_LO+:9] = hdr[CM_HDR_PRB_LO+:9];
  assign tag[CM_TAG_UPD] = upd;
  assign tag[CM_TAG_BANK] = hdr[CM_HDR_BANK];
  assign tag[CM_TAG_ERASE] = erase;
  assign tag[CM_TAG_SLOT_LO+:8] = hdr[CM_HDR_SLOT_LO+:8];

  wire [CM_INFO_W-1:0] info = {hdr[CM_HDR_OWNER_LO+:80], hdr[CM_HDR_LMASK_LO+:16], tag, set_idx_q};

  reg [NL*8-1:0] pos_dexp;
  reg [63:0] cmap_field;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [4:0] group_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    cmap_field  = 64'd0;
    group_index = 5'd0;
    for (i = 0; i < NL; i = i + 1) begin
      group_index = i[4:0] - lp_q;
      if (!virt_on_q) begin
        pos_dexp[i*8+:8]   = dexp[i*8+:8];
        cmap_field[i*4+:4] = i[3:0];
      end else begin
        cmap_field[i*4+:4] = cmap_q[i*4+:4];
        if (i[4:0] < lp_q) begin
          pos_dexp[i*8+:8] = dexp[cmap_q[i*4+:K_W]*8+:8];
        end else if (i[4:0] < virt_end) begin
          pos_dexp[i*8+:8] = vexp_pad[group_index[3:0]*8+:8];
        end else begin
          pos_dexp[i*8+:8] = 8'd0;
        end
      end
    end
  end

  wire [XINFO_W-1:0] xinfo = {irc[IRC_FB], irc[IRC_KP_LO+:CM_KP_W], kv_q, cmap_field};

  assign set_valid = push && !none;
  assign set_data  = {xinfo, (erase ? {(NL * 8) {1'b0}} : pos_dexp), info};

  // VIRTUAL COLUMN REQUESTS
  assign vc_buf    = copy;
  assign vc_gm     = irc[IRC_GM_LO+:CM_GM_W];
  assign vc_gexp   = irc[IRC_GM_LO+CM_GM_W+:CM_GEXP_W];
  assign vc_factor = slot_factor;
  assign vc_shift  = slot_shift;
  assign vc_exp    = irc[0+:NA*4];
  assign vc_live   = live;
  assign vc_valid  = issue && pos_virt;
  assign vc_group  = pos_group[3:0];
  assign vc_qtr    = beat_q[1:0];
  assign vc_dexp   = vexp_pad[pos_group[3:0]*8+:8];

  // PRB ASSEMBLY
  wire [NA-1:0] slot_dead = erase ? {NA{1'b0}} : slot_dead_raw;
  // Erased and empty slots never ran the noise lanes
  wire [NA-1:0] slot_nfloor = (erase || none) ? {NA{1'b0}} : slot_nfloor_raw;

  reg [NA*16-1:0] asm_factor_q[0:1];
  reg [NA*C_W-1:0] asm_shift_q[0:1];
  reg [NA-1:0] asm_live_q[0:1];
  reg [NL*NQ_W-1:0] asm_nq_q[0:1];
  reg [NA-1:0] asm_dead_q;
  reg [NA-1:0] asm_nfloor_q;
  reg [PRES_W-1:0] asm_pres_q[0:1];
  reg [31:0] asm_pa0_q;

  wire [NA*16-1:0] next_factor0 = (!upd) ? slot_factor : asm_factor_q[0];
  wire [NA*16-1:0] next_factor1 = upd ? slot_factor : asm_factor_q[1];
  wire [NA*C_W-1:0] next_shift0 = (!upd) ? slot_shift : asm_shift_q[0];
  wire [NA*C_W-1:0] next_shift1 = upd ? slot_shift : asm_shift_q[1];
  wire [NA-1:0] next_live0 = (!upd) ? live : asm_live_q[0];
  wire [NA-1:0] next_live1 = upd ? live : asm_live_q[1];
  wire [NL*NQ_W-1:0] next_nq0 = (!upd) ? slot_nq : asm_nq_q[0];
  wire [NL*NQ_W-1:0] next_nq1 = upd ? slot_nq : asm_nq_q[1];
  wire [NA-1:0] next_dead = (uidx ? asm_dead_q : {NA{1'b0}}) | slot_dead;
  wire [NA-1:0] next_nfloor = (uidx ? asm_nfloor_q : {NA{1'b0}}) | slot_nfloor;
  wire [PRES_W-1:0] next_pres0 = (!upd) ? slot_pres : asm_pres_q[0];
  wire [PRES_W-1:0] next_pres1 = upd ? slot_pres : asm_pres_q[1];
  // The report wants zero for an update that the PRB does not use
  wire [31:0] next_pa0 = (!upd) ? slot_pa : (uidx ? asm_pa0_q : 32'd0);
  wire [31:0] next_pa1 = upd ? slot_pa : 32'd0;

  always @(posedge clk) begin
    if (push) begin
      asm_factor_q[0] <= next_factor0;
      asm_factor_q[1] <= next_factor1;
      asm_shift_q[0]  <= next_shift0;
      asm_shift_q[1]  <= next_shift1;
      asm_live_q[0]   <= next_live0;
      asm_live_q[1]   <= next_live1;
      asm_nq_q[0]     <= next_nq0;
      asm_nq_q[1]     <= next_nq1;
      asm_dead_q      <= next_dead;
      asm_nfloor_q    <= next_nfloor;
      asm_pres_q[0]   <= next_pres0;
      asm_pres_q[1]   <= next_pres1;
      asm_pa0_q       <= next_pa0;
    end
  end

  wire [63:0] pad_dead;
  wire [63:0] pad_nfloor;

  generate
    if (NA < 64) begin : g_pad
      assign pad_dead   = {{(64 - NA) {1'b0}}, next_dead};
      assign pad_nfloor = {{(64 - NA) {1'b0}}, next_nfloor};
    end else begin : g_full
      assign pad_dead   = next_dead;
      assign pad_nfloor = next_nfloor;
    end
  endgenerate
  wire [63:0] rpt_clip = erase ? 64'd0 : meta[CM_COND_SM_CLIP+:64];

  assign par_valid = push && last;
  assign par_data = {
    next_pres1,
    next_pres0,
    next_nq1,
    next_nq0,
    next_live1,
    next_live0,
    next_shift1,
    next_shift0,
    next_factor1,
    next_factor0,
    erase,
    hdr
  };

  assign rpt_valid = push && last;
  assign rpt_data = {next_pa1, next_pa0, pad_nfloor, pad_dead, rpt_clip, hdr};

  wire unused = &{1'b0, meta[CM_COND_SM_HC+:64]};

endmodule
