module cm_formal_hbuf (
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
    free,
    free_idx,
    rd1_en,
    rd1_set,
    rd1_ant,
    rd2_en,
    rd2_set,
    rd2_ant,
    irc_flat,
    res_vexp_flat,
    res_vlive,
    res_pres_flat,
    res_pa_flat,
    res_copy,
    vc_out_data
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
  input wire free;
  input wire [2:0] free_idx;
  input wire rd1_en;
  input wire [2:0] rd1_set;
  input wire [2:0] rd1_ant;
  input wire rd2_en;
  input wire [2:0] rd2_set;
  input wire [2:0] rd2_ant;
  input wire [SLOTS*IRC_W-1:0] irc_flat;
  input wire [SLOTS*CM_KP_MAX*8-1:0] res_vexp_flat;
  input wire [SLOTS-1:0] res_vlive;
  input wire [SLOTS*32-1:0] res_pres_flat;
  input wire [SLOTS*32-1:0] res_pa_flat;
  input wire [SLOTS-1:0] res_copy;
  input wire [DW-1:0] vc_out_data;

  // SECOND PASS, BUFFER AND SET FIFO, WIRED AS IN CM_COND
  wire [7:0] busy;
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
  wire [SET_W-1:0] set_push_data;
  wire [SET_IRC_W-1:0] set_push_wide;  // the MMSE-IRC fields are not checked here
  wire hset_valid;
  wire [SET_W-1:0] set_out;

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
      .par_valid        (),
      .par_ready        (par_ready),
      .par_data         (),
      .rpt_valid        (),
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

  assign set_push_data = set_push_wide[SET_W-1:0];

  cm_cond_hbuf #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_hbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .alloc       (alloc),
      .alloc_idx   (alloc_idx),
      .alloc_erased(alloc_erased),
      .free        (free),
      .free_idx    (free_idx),
      .busy        (busy),
      .wr_en       (hwr_en),
      .wr_set      (hwr_set),
      .wr_layer    (hwr_layer),
      .wr_qtr      (hwr_qtr),
      .wr_data     (hwr_data),
      .rd1_en      (rd1_en),
      .rd1_set     (rd1_set),
      .rd1_ant     (rd1_ant),
      .rd1_data    (),
      .rd2_en      (rd2_en),
      .rd2_set     (rd2_set),
      .rd2_ant     (rd2_ant),
      .rd2_data    ()
  );

  cm_fifo #(
      .WIDTH(SET_W),
      .DEPTH(2)
  ) u_set_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (set_push),
      .in_ready (set_space),
      .in_data  (set_push_data),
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
  // A slot stays ready, with its meta record unchanged, until the second pass is done with
  // it, as the first pass guarantees.
  reg [SLOTS-1:0] ready_q;
  reg [SLOTS*CM_COND_SM_W-1:0] meta_q;
  integer slot;

  always @(posedge clk) begin
    ready_q <= slot_ready & ~({{(SLOTS - 1) {1'b0}}, slot_done} << slot_done_idx);
    meta_q  <= meta_flat;
  end

  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (ready_q[slot]) begin
          assume (slot_ready[slot]);
          assume (meta_flat[slot*CM_COND_SM_W+:CM_COND_SM_W]
              == meta_q[slot*CM_COND_SM_W+:CM_COND_SM_W]);
        end
      end
    end
  end

  // OWNERSHIP
  wire handover = hset_valid && hset_ready;
  wire [2:0] handover_idx = set_out[CM_INFO_IDX_LO+:3];
  reg [7:0] owner_cond;  // allocated, written by conditioning
  reg [7:0] owner_down;  // handed to the Gram array, until solve frees it

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_cond <= 8'd0;
      owner_down <= 8'd0;
    end else if (clear) begin
      owner_cond <= 8'd0;
      owner_down <= 8'd0;
    end else begin
      owner_cond <= (owner_cond | ({7'd0, alloc} << alloc_idx)) & ~({7'd0, handover} << handover_idx);
      owner_down <= (owner_down | ({7'd0, handover} << handover_idx)) & ~({7'd0, free} << free_idx);
    end
  end

  // The Gram and solve side frees only an entry that it holds.
  always @(*) begin
    if (!init_q && free) assume (owner_down[free_idx]);
  end

  // PROPERTIES
  always @(*) begin
    if (!init_q && !clear) begin
      if (alloc) assert (!owner_cond[alloc_idx] && !owner_down[alloc_idx]);
      if (hwr_en) assert (owner_cond[hwr_set]);
      if (handover) assert (owner_cond[handover_idx]);
      assert (busy == (owner_cond | owner_down));
    end
  end

`ifdef COVER
  // An entry written, handed over and freed
  reg [2:0] seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 3'd0;
    end else if (clear) begin
      seen_q <= 3'd0;
    end else begin
      if (hwr_en && hwr_set == 3'd0) seen_q[0] <= 1'b1;
      if (seen_q[0] && handover && handover_idx == 3'd0) seen_q[1] <= 1'b1;
      if (seen_q[1] && free && free_idx == 3'd0) seen_q[2] <= 1'b1;
    end
  end

  always @(*) begin
    if (!init_q) cover (seen_q[2]);
  end
`endif

endmodule
