module cm_formal_rcopy (
    clk,
    rst_n,
    clear,
    fill,
    fill_slot,
    p2_done,
    p2_done_slot,
    meta_flat,
    factor_flat,
    shift_flat,
    dead_thresh,
    raw_rdata,
    exp_rdata,
    irc_flat,
    res_in,
    rraw_rdata,
    acc_vexp_flat,
    acc_vlive,
    pow_valid,
    pow_pres,
    pow_pa
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  `include "cm_defs.vh"
  `include "cm_cond.vh"

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer SLOTS = CM_COND_SLOTS;
  localparam integer SM_W = CM_COND_SM_W;
  localparam integer IRC_W = NA * 4 + 2 * CM_KP_W + 1 + CM_GM_W + CM_GEXP_W;
  localparam integer IRC_KV_LO = NA * 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire fill;
  input wire [1:0] fill_slot;
  input wire p2_done;
  input wire [1:0] p2_done_slot;
  input wire [SLOTS*SM_W-1:0] meta_flat;
  input wire [SLOTS*NA*16-1:0] factor_flat;
  input wire [SLOTS*NA*CM_COND_C_W-1:0] shift_flat;
  input wire [31:0] dead_thresh;
  input wire [DW-1:0] raw_rdata;
  input wire [DW-1:0] exp_rdata;
  input wire [SLOTS*IRC_W-1:0] irc_flat;
  input wire [SLOTS-1:0] res_in;
  input wire [DW-1:0] rraw_rdata;
  input wire [CM_KP_MAX*8-1:0] acc_vexp_flat;
  input wire acc_vlive;
  input wire pow_valid;
  input wire [CM_COND_PRES_W-1:0] pow_pres;
  input wire [31:0] pow_pa;

  // SLOT STATES, AS IN CM_COND
  // The receive side is one fill event per slot, from free to filled.
  localparam [1:0] SL_FREE = 2'd0;
  localparam [1:0] SL_FILLED = 2'd2;
  localparam [1:0] SL_P1DONE = 2'd3;

  wire done;
  wire [1:0] done_slot;
  wire rdone;
  wire [1:0] rdone_slot;
  wire acc_start;
  wire acc_buf;
  wire [SLOTS-1:0] res_copy;
  reg [1:0] state_q[0:SLOTS-1];
  wire [SLOTS-1:0] slot_filled;

  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[gs] <= SL_FREE;
        end else if (clear) begin
          state_q[gs] <= SL_FREE;
        end else if (fill && fill_slot == gs) begin
          state_q[gs] <= SL_FILLED;
        end else if ((done && done_slot == gs) || (rdone && rdone_slot == gs)) begin
          state_q[gs] <= SL_P1DONE;
        end else if (p2_done && p2_done_slot == gs) begin
          state_q[gs] <= SL_FREE;
        end
      end
      assign slot_filled[gs] = state_q[gs] == SL_FILLED;
    end
  endgenerate

  // UNIT UNDER PROOF
`ifdef REAL_RES
  wire [CM_KP_W-1:0] acc_kv;
  wire [CM_GM_W-1:0] acc_gm;
  wire [CM_GEXP_W-1:0] acc_gexp;
  wire [NA*16-1:0] acc_factor;
  wire [NA*CM_COND_C_W-1:0] acc_shift;
  wire [NA*4-1:0] acc_exp;
  wire [NA-1:0] acc_live;
  wire acc_valid;
  wire [DW-1:0] acc_data;
  wire res_pow_valid;
`endif

  cm_cond_p1 #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_p1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .slot_filled  (slot_filled),
      .done         (done),
      .done_slot    (done_slot),
      .rdone        (rdone),
      .rdone_slot   (rdone_slot),
      .meta_flat    (meta_flat),
      .factor_flat  (factor_flat),
      .shift_flat   (shift_flat),
      .dead_thresh  (dead_thresh),
      .raw_re       (),
      .raw_addr     (),
      .raw_rdata    (raw_rdata),
      .exp_re       (),
      .exp_addr     (),
      .exp_rdata    (exp_rdata),
      .res_dexp_flat(),
      .res_live_flat(),
      .res_dead_flat(),
      .res_nq_flat  (),
      .irc_flat     (irc_flat),
      .res_in       (res_in),
      .p2_done      (p2_done),
      .p2_done_slot (p2_done_slot),
      .rraw_re      (),
      .rraw_addr    (),
      .rraw_rdata   (rraw_rdata),
      .acc_start    (acc_start),
      .acc_buf      (acc_buf),
`ifdef REAL_RES
      .acc_kv       (acc_kv),
`else
      .acc_kv       (),
`endif
`ifdef REAL_RES
      .acc_gm       (acc_gm),
`else
      .acc_gm       (),
`endif
`ifdef REAL_RES
      .acc_gexp     (acc_gexp),
`else
      .acc_gexp     (),
`endif
`ifdef REAL_RES
      .acc_factor   (acc_factor),
`else
      .acc_factor   (),
`endif
`ifdef REAL_RES
      .acc_shift    (acc_shift),
`else
      .acc_shift    (),
`endif
`ifdef REAL_RES
      .acc_exp      (acc_exp),
`else
      .acc_exp      (),
`endif
`ifdef REAL_RES
      .acc_live     (acc_live),
`else
      .acc_live     (),
`endif
`ifdef REAL_RES
      .acc_valid    (acc_valid),
`else
      .acc_valid    (),
`endif
`ifdef REAL_RES
      .acc_data     (acc_data),
`else
      .acc_data     (),
`endif
      .acc_vexp_flat(acc_vexp_flat),
      .acc_vlive    (acc_vlive),
      .pow_valid    (pow_valid),
      .pow_pres     (pow_pres),
      .pow_pa       (pow_pa),
      .res_vexp_flat(),
      .res_vlive    (),
      .res_pres_flat(),
      .res_pa_flat  (),
      .res_copy     (res_copy)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

`ifdef REAL_RES
  // RESIDUAL UNIT

  cm_cond_res #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .acc_start    (acc_start),
      .acc_buf      (acc_buf),
      .acc_kv       (acc_kv),
      .acc_gm       (acc_gm),
      .acc_gexp     (acc_gexp),
      .acc_factor   (acc_factor),
      .acc_shift    (acc_shift),
      .acc_exp      (acc_exp),
      .acc_live     (acc_live),
      .acc_valid    (acc_valid),
      .acc_data     (acc_data),
      .acc_done     (),
      .acc_vexp_flat(),
      .acc_vlive    (),
      .pow_valid    (res_pow_valid),
      .pow_pres     (),
      .pow_pa       (),
      .vc_buf       (1'b0),
      .vc_gm        (16'd0),
      .vc_gexp      (6'd0),
      .vc_factor    ({(NA * 16) {1'b0}}),
      .vc_shift     ({(NA * CM_COND_C_W) {1'b0}}),
      .vc_exp       ({(NA * 4) {1'b0}}),
      .vc_live      ({NA{1'b0}}),
      .vc_valid     (1'b0),
      .vc_group     (4'd0),
      .vc_qtr       (2'd0),
      .vc_dexp      (8'd0),
      .vc_out_valid (),
      .vc_out_group (),
      .vc_out_qtr   (),
      .vc_out_data  ()
  );

  always @(*) begin
    assume (pow_valid == res_pow_valid);
  end

`endif

  // RESIDUAL WINDOW
  // The residual unit answers each start with exactly one result, after the window's last
  // residual read.
  reg win_q;
  reg read_q;
  reg win_copy_q;
  reg [1:0] win_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= 1'b0;
    end else if (clear) begin
      win_q <= 1'b0;
    end else if (acc_start) begin
      win_q <= 1'b1;
    end else if (pow_valid) begin
      win_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else if (clear || acc_start) begin
      read_q <= 1'b0;
    end else if (u_p1.state_q == 3'd6) begin
      read_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (acc_start) begin
      win_copy_q <= acc_buf;
      win_slot_q <= u_p1.ptr_q;
    end
  end

  // ENVIRONMENT
  // A slot is filled only when free, the second pass finishes only a slot that the first
  // pass is done with, and a slot's records hold still from its fill until it is free.
  reg [SLOTS*SM_W-1:0] meta_q;
  reg [SLOTS*IRC_W-1:0] irc_q;
  reg [SLOTS-1:0] res_in_q;
  reg [SLOTS-1:0] kept_q;
  integer s;

  always @(posedge clk) begin
    meta_q   <= meta_flat;
    irc_q    <= irc_flat;
    res_in_q <= res_in;
    for (s = 0; s < SLOTS; s = s + 1) begin
      kept_q[s] <= (state_q[s] != SL_FREE) && !(p2_done && p2_done_slot == s);
    end
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    assume (fill_slot < SLOTS && p2_done_slot < SLOTS);
    if (fill) assume (state_q[fill_slot] == SL_FREE);
    if (p2_done) assume (state_q[p2_done_slot] == SL_P1DONE);
    if (pow_valid) assume (win_q && read_q);
    if (!init_q && rst_n && !clear) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (kept_q[s]) begin
          assume (meta_flat[s*SM_W+:SM_W] == meta_q[s*SM_W+:SM_W]);
          assume (irc_flat[s*IRC_W+:IRC_W] == irc_q[s*IRC_W+:IRC_W]);
          if (res_in_q[s]) assume (res_in[s]);
        end
      end
    end
  end

  // COPIES HELD FOR THE SECOND PASS
  // A slot whose residual result has come holds the copy it was summed into until the
  // second pass is done with it.
  reg [SLOTS-1:0] held_q;
  reg [SLOTS-1:0] copy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {SLOTS{1'b0}};
    end else if (clear) begin
      held_q <= {SLOTS{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (pow_valid && win_slot_q == s) held_q[s] <= 1'b1;
        else if (p2_done && p2_done_slot == s) held_q[s] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (pow_valid && win_slot_q == s) copy_q[s] <= win_copy_q;
    end
  end

  wire [SLOTS-1:0] filled_kv;
  wire [SLOTS-1:0] slot_skip;

  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_kv
      assign filled_kv[gs] = irc_flat[gs*IRC_W+IRC_KV_LO+:CM_KP_W] != {CM_KP_W{1'b0}};
      assign slot_skip[gs] = meta_flat[gs*SM_W+CM_COND_SM_ERASE] || meta_flat[gs*SM_W+CM_COND_SM_NONE];
    end
  endgenerate

  reg [1:0] held_count;

  always @(*) begin
    held_count = 2'd0;
    for (s = 0; s < SLOTS; s = s + 1) held_count = held_count + {1'b0, held_q[s]};
  end

  // HELPER INVARIANTS
  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      assert (u_p1.rbusy_q == win_q);
      assert (u_p1.ptr_q < SLOTS && (!win_q || win_slot_q < SLOTS));
      for (s = 0; s < SLOTS; s = s + 1) assert (state_q[s] != 2'd1);
      if (win_q) begin
        assert (u_p1.copy_q == win_copy_q);
        assert (u_p1.rslot_q == win_slot_q);
        assert (state_q[win_slot_q] == SL_FILLED);
        assert (!held_q[win_slot_q]);
        if (u_p1.ptr_q == win_slot_q) begin
          assert (u_p1.state_q == 3'd5 || u_p1.state_q == 3'd6 || u_p1.state_q == 3'd3
              || u_p1.state_q == 3'd0);
        end
      end
      for (s = 0; s < SLOTS; s = s + 1) begin
        assert (u_p1.slot_held_q[s] == held_q[s]);
        if (held_q[s]) begin
          assert (state_q[s] == SL_P1DONE);
          assert (u_p1.copy_held_q[copy_q[s]]);
        end
      end
      assert (u_p1.slot_held_q[3] == 1'b0);
      assert (!held_q[0] || !held_q[1] || copy_q[0] != copy_q[1]);
      assert (!held_q[0] || !held_q[2] || copy_q[0] != copy_q[2]);
      assert (!held_q[1] || !held_q[2] || copy_q[1] != copy_q[2]);
      if (u_p1.state_q == 3'd5 || u_p1.state_q == 3'd6) assert (win_q);
      assert (u_p1.copy_held_q[0] == ((held_q[0] && copy_q[0] == 1'b0)
          || (held_q[1] && copy_q[1] == 1'b0) || (held_q[2] && copy_q[2] == 1'b0)));
      assert (u_p1.copy_held_q[1] == ((held_q[0] && copy_q[0] == 1'b1)
          || (held_q[1] && copy_q[1] == 1'b1) || (held_q[2] && copy_q[2] == 1'b1)));
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_q && rst_n && !clear) begin
      // the intake never starts on a copy that a slot still holds for the second pass
      if (acc_start) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (held_q[s]) assert (acc_buf != copy_q[s]);
        end
      end

      // the copy stays the same through a window, and no held copy is written in it
      if (win_q) begin
        assert (acc_buf == win_copy_q);
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (held_q[s]) assert (win_copy_q != copy_q[s]);
        end
      end

      // the second pass is pointed at the copy its slot was summed into
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (held_q[s]) assert (res_copy[s] == copy_q[s]);
      end

      // a slot with virtual columns leaves the first pass only with its residual result
      if (done) assert (!filled_kv[done_slot] || slot_skip[done_slot]);
      if (rdone) assert (win_q && rdone_slot == win_slot_q);
    end
  end

  // A slot is not started again while its residual result is still to come.
  always @(*) begin
    if (!init_q && rst_n && !clear) assert (!(u_p1.start && win_q && u_p1.ptr_q == win_slot_q));
  end

`ifdef COVER
  always @(*) begin
    if (!init_q) cover (acc_start && held_count == 2'd1 && p2_done);
  end
`endif

endmodule
