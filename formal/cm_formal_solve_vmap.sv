module cm_formal_solve_vmap (
    clk,
    rst_in_n,
    ctl_clear,
    ctl_tab,
    chol_l_valid,
    chol_l_kind,
    chol_l_info,
    chol_l_dexp,
    chol_l_load,
    chol_l_drop,
    comb_release,
    sol_rpt_ready
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_solve.vh"

  localparam integer NL = LAYERS;
  localparam integer S = SV_SLOTS;

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_solve.rst_n;  // the unit's staged reset
  input wire ctl_clear;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire chol_l_valid;
  input wire [1:0] chol_l_kind;
  input wire [CM_INFO_IRC_W-1:0] chol_l_info;
  input wire [NL*CM_DEXP_W-1:0] chol_l_dexp;
  input wire [NL*CM_A_W-1:0] chol_l_load;
  input wire [NL-1:0] chol_l_drop;
  input wire comb_release;
  input wire sol_rpt_ready;

  // CONSUMER MODEL
  reg [15:0] release_q;
  wire [15:0] sol_commit_count;
  wire [15:0] in_use = sol_commit_count - release_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= 16'd0;
    else if (ctl_clear) release_q <= 16'd0;
    else if (comb_release) release_q <= release_q + 16'd1;
  end

  // UNIT UNDER PROOF
  wire sol_rpt_valid;
  wire [CM_INFO_IRC_W-1:0] sol_rpt_info;
  wire [CM_VDROP_W-1:0] sol_rpt_vdrop;

  cm_solve #(
      .LAYERS  (NL),
      .ANTENNAS(ANTENNAS)
  ) u_solve (
      .clk               (clk),
      .rst_in_n          (rst_in_n),
      .ctl_clear         (ctl_clear),
      .ctl_tab           (ctl_tab),
      .chol_l_valid      (chol_l_valid),
      .chol_l_ready      (),
      .chol_l_kind       (chol_l_kind),
      .chol_l_info       (chol_l_info),
      .chol_l_dexp       (chol_l_dexp),
      .chol_l_load       (chol_l_load),
      .chol_l_drop       (chol_l_drop),
      .chol_l_data       ({(NL * 2 * CM_A_W) {1'b0}}),
      .sol_hrd_en        (),
      .sol_hrd_set       (),
      .sol_hrd_ant       (),
      .cond_hrd2_data    ({(NL * 32) {1'b0}}),
      .sol_hset_free     (),
      .sol_hset_free_idx (),
      .sol_adv           (),
      .sol_w_we          (),
      .sol_w_set         (),
      .sol_w_ant         (),
      .sol_w_data        (),
      .sol_w_sc_we       (),
      .sol_w_sc_set      (),
      .sol_w_sc_tag      (),
      .sol_w_sc_data     (),
      .sol_commit_count  (sol_commit_count),
      .comb_release_count(release_q),
      .sol_rpt_valid     (sol_rpt_valid),
      .sol_rpt_ready     (sol_rpt_ready),
      .sol_rpt_info      (sol_rpt_info),
      .sol_rpt_sinr      (),
      .sol_rpt_mu        (),
      .sol_rpt_drop      (),
      .sol_rpt_vdrop     (sol_rpt_vdrop)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_in_n);
    else assume (rst_in_n);
    assume (!comb_release || in_use != 16'd0);
  end

  // REFERENCE POSITION MAP
  // Taken from the set record alone: with virtual columns the layers of the mask hold the
  // first positions in ascending index and the virtual columns the next kv, cut at NL.
  function automatic [2*NL+NL*SV_IDX_W-1:0] spec_map;
    input [CM_INFO_IRC_W-1:0] info;
    reg [NL-1:0] lmask;
    reg [CM_KP_W-1:0] kv;
    reg [4:0] rank;
    reg [NL-1:0] outside;
    reg [NL-1:0] virt;
    reg [NL*SV_IDX_W-1:0] place;
    integer i;
    begin
      lmask = info[CM_INFO_LMASK_LO+:NL];
      kv = info[CM_INFO_KV_LO+:CM_KP_W];
      rank = 5'd0;
      outside = {NL{1'b0}};
      virt = {NL{1'b0}};
      place = {(NL * SV_IDX_W) {1'b0}};
      for (i = 0; i < NL; i = i + 1) begin
        if (kv == 0) begin
          place[SV_IDX_W*i+:SV_IDX_W] = i[SV_IDX_W-1:0];
        end else if (lmask[i]) begin
          place[SV_IDX_W*i+:SV_IDX_W] = rank[SV_IDX_W-1:0];
        end else begin
          outside[i] = 1'b1;
        end
        rank = rank + {4'd0, lmask[i]};
      end
      for (i = 0; i < NL; i = i + 1) begin
        virt[i] = (kv != 0) && (i >= rank) && (i < rank + kv);
      end
      spec_map = {virt, outside, place};
    end
  endfunction

  function automatic [CM_VDROP_W-1:0] count_of;
    input [NL-1:0] flags;
    integer i;
    begin
      count_of = {CM_VDROP_W{1'b0}};
      for (i = 0; i < NL; i = i + 1) count_of = count_of + {{(CM_VDROP_W - 1) {1'b0}}, flags[i]};
    end
  endfunction

  function automatic [CM_KP_W-1:0] kv_of;
    input [CM_INFO_IRC_W-1:0] info;
    begin
      kv_of = info[CM_INFO_KV_LO+:CM_KP_W];
    end
  endfunction

  function automatic erase_of;
    input [CM_INFO_IRC_W-1:0] info;
    begin
      erase_of = info[CM_INFO_TAG_LO+CM_TAG_ERASE];
    end
  endfunction

  // SLOT RECORDS
  // Each record's map must be the reference map of its own set record. The records have no
  // reset, so the first state is assumed to hold maps of that form as well.
  wire [S-1:0] slot_ok;

  genvar gs;
  generate
    for (gs = 0; gs < S; gs = gs + 1) begin : g_slot
      wire [CM_INFO_IRC_W-1:0] info = u_solve.u_store.g_slot[gs].info_q;
      wire [2*NL+NL*SV_IDX_W-1:0] ref_map = spec_map(info);
      wire [NL*SV_IDX_W-1:0] ref_place = ref_map[0+:NL*SV_IDX_W];
      wire [NL-1:0] ref_outside = ref_map[NL*SV_IDX_W+:NL];
      wire [NL-1:0] ref_virtual = ref_map[NL*SV_IDX_W+NL+:NL];
      wire [NL*SV_IDX_W-1:0] place = u_solve.u_store.g_slot[gs].place_q;
      reg place_ok;
      reg layer_clear;
      integer i;

      // Only the places of layers inside the mask are read.
      always @(*) begin
        place_ok = 1'b1;
        layer_clear = 1'b1;
        for (i = 0; i < NL; i = i + 1) begin
          if (!ref_outside[i]) begin
            if (place[SV_IDX_W*i+:SV_IDX_W] != ref_place[SV_IDX_W*i+:SV_IDX_W]) place_ok = 1'b0;
            if (ref_virtual[place[SV_IDX_W*i+:SV_IDX_W]]) layer_clear = 1'b0;
          end
        end
      end

      assign slot_ok[gs] = place_ok && (u_solve.u_store.g_slot[gs].outside_q == ref_outside)
          && (u_solve.u_store.g_slot[gs].virtual_q == ref_virtual)
          && (u_solve.u_store.g_slot[gs].erase_q == erase_of(info));

      always @(*) begin
        if (init_q) assume (slot_ok[gs]);
        else if (rst_n) begin
          assert (slot_ok[gs]);
          assert (layer_clear);  // no layer reads the drop flag of a virtual position
        end
      end
    end
  endgenerate

  // REPORT PATH
  wire [CM_INFO_IRC_W-1:0] o1_info = u_solve.o1_info;
  wire [CM_VDROP_W-1:0] o1_vdrop = u_solve.o1_vdrop;
  localparam integer RPT_W = CM_INFO_IRC_W + NL * (CM_SINR_W + CM_MU_W + 1) + CM_VDROP_W;
  wire [RPT_W-1:0] out_entry = u_solve.rpt_out;
  wire [RPT_W-1:0] spare_entry = u_solve.rpt_spare_q;

  function automatic vdrop_ok;
    input [CM_INFO_IRC_W-1:0] info;
    input [CM_VDROP_W-1:0] vdrop;
    begin
      vdrop_ok = (vdrop <= kv_of(info))
          && ((kv_of(info) != 0 && !erase_of(info)) || vdrop == {CM_VDROP_W{1'b0}});
    end
  endfunction

  wire o1_ok = vdrop_ok(o1_info, o1_vdrop);
  wire out_ok = vdrop_ok(out_entry[CM_INFO_IRC_W-1:0], out_entry[RPT_W-1-:CM_VDROP_W]);
  wire spare_ok = vdrop_ok(spare_entry[CM_INFO_IRC_W-1:0], spare_entry[RPT_W-1-:CM_VDROP_W]);

  // The count taken at the output stage is that of the guard flags on virtual positions.
  wire [SV_SLOT_W-1:0] o0_slot = u_solve.o0_slot;
  wire [CM_INFO_IRC_W-1:0] o0_info = u_solve.record_info[o0_slot];
  wire [2*NL+NL*SV_IDX_W-1:0] o0_map = spec_map(o0_info);
  wire [NL-1:0] o0_flags = erase_of(o0_info) ? {NL{1'b0}} : u_solve.record_drop[o0_slot];

  always @(*) begin
    if (init_q) begin
      assume (o1_ok && out_ok && spare_ok);
    end else if (rst_n) begin
      assert (o1_ok);
      assert (!u_solve.rpt_valid_q || out_ok);
      assert (u_solve.port_rpt_valid_q == u_solve.rpt_valid_q);
      assert (!u_solve.rpt_spare_valid_q || spare_ok);
      assert (u_solve.o0_vdrop == count_of(o0_flags & o0_map[NL*SV_IDX_W+NL+:NL]));
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_q && rst_n && sol_rpt_valid) begin
      assert (sol_rpt_vdrop <= kv_of(sol_rpt_info));
      if (kv_of(sol_rpt_info) == 0 || erase_of(sol_rpt_info)) assert (sol_rpt_vdrop == 0);
    end
  end

endmodule
