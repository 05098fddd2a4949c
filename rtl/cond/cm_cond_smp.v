// Sample path: whitening, masking and one block exponent per PRB-symbol.
module cm_cond_smp #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64,
    parameter integer ALLOCS   = 24
) (
    clk,
    rst_n,
    clear,
    ctl_tab,
    fet_smp_valid,
    fet_smp_ready,
    fet_smp_kind,
    fet_smp_hdr,
    fet_smp_data,
    par_valid,
    par_pop,
    par_count,
    par_data,
    cond_smp_valid,
    cond_smp_ready,
    cond_smp_kind,
    cond_smp_hdr,
    cond_smp_sexp,
    cond_smp_epow,
    cond_smp_data
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer Q = ANTENNAS / 4;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer LANE_W = ANT_W - 2;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer C_W = CM_COND_C_W;
  localparam integer NQ_W = CM_COND_NQ_W;
  localparam integer PRES_W = CM_COND_PRES_W;
  localparam integer VAL_W = CM_COND_FL_VAL_W;
  localparam integer PE_W = CM_COND_PE_W + 2 * PRES_W;  // with P_res of both updates
  localparam integer PE_PRES0 = CM_COND_PE_W;
  localparam integer TAB_W = 2 * CM_BANK_W;
  localparam integer CNT_W = $clog2(CM_COND_PFIFO_DEPTH + 1);
  localparam integer GROUPS = (NA >= 8) ? NA / 8 : 1;
  localparam integer GROUP = NA / GROUPS;
  localparam integer OUT_W = 2 + CM_HDR_W + CM_SEXP_W + CM_POW_W + DW;
  localparam integer LIVE_W = ($clog2(NA + 1) > 5) ? $clog2(NA + 1) : 5;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [TAB_W-1:0] ctl_tab;

  // SAMPLES IN
  input wire fet_smp_valid;
  output wire fet_smp_ready;
  input wire [1:0] fet_smp_kind;
  input wire [CM_HDR_W-1:0] fet_smp_hdr;
  input wire [DW-1:0] fet_smp_data;

  // PRB PARAMETER SETS
  input wire par_valid;
  output wire par_pop;
  input wire [CNT_W-1:0] par_count;
  input wire [PE_W-1:0] par_data;

  // SAMPLES OUT
  output wire cond_smp_valid;
  input wire cond_smp_ready;
  output wire [1:0] cond_smp_kind;
  output wire [CM_HDR_W-1:0] cond_smp_hdr;
  output wire [CM_SEXP_W-1:0] cond_smp_sexp;
  output wire [CM_POW_W-1:0] cond_smp_epow;
  output wire [DW-1:0] cond_smp_data;

  genvar g;
  integer i;

  wire adv;

  // INPUT FRAMING
  localparam [1:0] IN_HEAD = 2'd0;
  localparam [1:0] IN_EXP = 2'd1;
  localparam [1:0] IN_DATA = 2'd2;

  reg [1:0] in_state_q;
  reg [13:0] remain_q;
  reg [5:0] beat_q;
  reg [1:0] nupd_q;
  reg [4:0] usum_q;  // s0 + s1
  reg [NL*14-1:0] layer_map_q;  // data-symbol bitmap of each layer's owner
  reg [CM_HDR_W-1:0] hdr_q;

  wire s1_pop;
  wire head_ok = par_count > (s1_pop ? {{(CNT_W - 1) {1'b0}}, 1'b1} : {CNT_W{1'b0}});
  assign fet_smp_ready = adv && ((in_state_q != IN_HEAD) || head_ok);
  wire take = fet_smp_valid && fet_smp_ready;

  // Slot record and owner bitmaps of the arriving head
  wire head_bank = fet_smp_hdr[CM_HDR_BANK];
  wire [CM_BANK_W-1:0] bank = ctl_tab[head_bank*CM_BANK_W+:CM_BANK_W];
  wire [13:0] head_syms = fet_smp_hdr[CM_HDR_SYM_LO+:14];
  wire [NL*14-1:0] head_map;

  generate
    for (g = 0; g < NL; g = g + 1) begin : g_map
      wire [4:0] owner = fet_smp_hdr[CM_HDR_OWNER_LO+5*g+:5];
      wire in_range = owner < ALLOCS[4:0];
      reg [13:0] bitmap;
      integer alloc;
      always @(*) begin
        bitmap = 14'd0;
        for (alloc = 0; alloc < ALLOCS; alloc = alloc + 1) begin
          if (owner == alloc[4:0]) bitmap = bank[CM_SR_W+alloc*CM_AR_W+CM_AR_BITMAP_LO+:14];
        end
      end
      assign head_map[g*14+:14] = (in_range && fet_smp_hdr[CM_HDR_LMASK_LO+g]) ? bitmap : 14'd0;
    end
  endgenerate

  // Lowest remaining symbol
  reg [3:0] sym_l;
  always @(*) begin
    sym_l = 4'd0;
    for (i = 13; i >= 0; i = i - 1) begin
      if (remain_q[i]) sym_l = i[3:0];
    end
  end

  wire sym_upd = (nupd_q == 2'd2) && ({sym_l, 1'b0} > usum_q);
  wire last_beat = beat_q == 6'd47;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state_q <= IN_HEAD;
      remain_q   <= 14'd0;
      beat_q     <= 6'd0;
    end else if (clear) begin
      in_state_q <= IN_HEAD;
      remain_q   <= 14'd0;
      beat_q     <= 6'd0;
    end else if (take) begin
      case (in_state_q)
        IN_HEAD: begin
          remain_q   <= head_syms;
          in_state_q <= (head_syms == 14'd0) ? IN_HEAD : IN_EXP;
        end
        IN_EXP: begin
          remain_q[sym_l] <= 1'b0;
          beat_q          <= 6'd0;
          in_state_q      <= IN_DATA;
        end
        default: begin
          beat_q <= beat_q + 6'd1;
          if (last_beat) begin
            in_state_q <= (remain_q == 14'd0) ? IN_HEAD : IN_EXP;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (take && (in_state_q == IN_HEAD)) begin
      nupd_q      <= bank[CM_SR_NUPD_LO+:2];
      usum_q      <= {1'b0, bank[CM_SR_USYM0_LO+:4]} + {1'b0, bank[CM_SR_USYM1_LO+:4]};
      layer_map_q <= head_map;
      hdr_q       <= fet_smp_hdr;
    end
  end

  // STAGE 1: ITEM
  reg s1_valid_q;
  reg [1:0] s1_kind_q;
  reg [CM_HDR_W-1:0] s1_hdr_q;
  reg [DW-1:0] s1_data_q;
  reg s1_upd_q;
  reg [1:0] s1_qtr_q;
  reg [NL-1:0] s1_sel_q;
  reg s1_last_q;  // last item of the PRB

  wire [NL-1:0] sym_sel;
  generate
    for (g = 0; g < NL; g = g + 1) begin : g_sel
      wire [15:0] map16 = {2'b00, layer_map_q[g*14+:14]};
      assign sym_sel[g] = map16[sym_l];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (clear) begin
      s1_valid_q <= 1'b0;
    end else if (adv) begin
      s1_valid_q <= take;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      s1_kind_q <= (in_state_q == IN_HEAD) ? CM_KIND_HEAD :
                   (in_state_q == IN_EXP) ? CM_KIND_EXP : CM_KIND_DATA;
      s1_hdr_q <= (in_state_q == IN_HEAD) ? fet_smp_hdr : hdr_q;
      s1_data_q <= fet_smp_data;
      if (in_state_q == IN_EXP) begin
        s1_upd_q <= sym_upd;
        s1_sel_q <= sym_sel;
      end
      s1_qtr_q <= beat_q[1:0];
      s1_last_q <= (in_state_q == IN_HEAD) ? (head_syms == 14'd0) :
                   ((in_state_q == IN_DATA) && last_beat && (remain_q == 14'd0));
    end
  end

  assign s1_pop  = adv && s1_valid_q && s1_last_q;
  assign par_pop = s1_pop;

  // STAGE 2: PARAMETERS OF THE SYMBOL'S UPDATE
  wire par_erase = par_data[CM_COND_PE_ERASE];
  wire [NA*16-1:0] par_factor = s1_upd_q ? par_data[CM_COND_PE_R1+:NA*16] : par_data[CM_COND_PE_R0+:NA*16];
  wire [NA*C_W-1:0] par_shift = s1_upd_q ? par_data[CM_COND_PE_C1+:NA*C_W] : par_data[CM_COND_PE_C0+:NA*C_W];
  wire [NA-1:0] par_live = s1_upd_q ? par_data[CM_COND_PE_L1+:NA] : par_data[CM_COND_PE_L0+:NA];
  wire [NL*NQ_W-1:0] par_nq = s1_upd_q ? par_data[CM_COND_PE_N1+:NL*NQ_W] : par_data[CM_COND_PE_N0+:NL*NQ_W];
  wire [PRES_W-1:0] par_pres = par_data[PE_PRES0+s1_upd_q*PRES_W+:PRES_W];

  // Norms and residual powers arrive as a mantissa and an exponent
  function automatic [VAL_W-1:0] fl_value(input [NQ_W-1:0] fl);
    begin
      fl_value = {{(VAL_W - CM_COND_FL_MAN_W) {1'b0}}, fl[CM_COND_FL_MAN_W-1:0]} <<
          fl[NQ_W-1:CM_COND_FL_MAN_W];
    end
  endfunction

  reg s2_valid_q;
  reg [1:0] s2_kind_q;
  reg [CM_HDR_W-1:0] s2_hdr_q;
  reg [DW-1:0] s2_data_q;
  reg [Q*16-1:0] s2_factor_q;
  reg [Q-1:0] s2_keep_q;
  reg [NA*C_W-1:0] s2_shift_q;
  reg [NA-1:0] s2_live_q;
  reg [NL*VAL_W-1:0] s2_nq_q;
  reg [VAL_W-1:0] s2_pres_q;  // residual power of the symbol's update

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (clear) begin
      s2_valid_q <= 1'b0;
    end else if (adv) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      s2_kind_q <= s1_kind_q;
      s2_hdr_q  <= s1_hdr_q;
      if (s1_valid_q && par_valid && par_erase) begin
        s2_hdr_q[CM_HDR_ERASE] <= 1'b1;
        s2_hdr_q[CM_HDR_ABORT] <= s1_hdr_q[CM_HDR_ABORT] | par_data[CM_COND_PE_HDR+CM_HDR_ABORT];
      end
      s2_data_q   <= s1_data_q;
      s2_factor_q <= par_factor[s1_qtr_q*Q*16+:Q*16];
      s2_keep_q   <= par_erase ? {Q{1'b0}} : par_live[s1_qtr_q*Q+:Q];
      s2_shift_q  <= par_shift;
      s2_live_q   <= par_erase ? {NA{1'b0}} : par_live;
      s2_pres_q   <= par_erase ? {VAL_W{1'b0}} : fl_value(par_pres);
      for (i = 0; i < NL; i = i + 1) begin
        s2_nq_q[i*VAL_W+:VAL_W] <= (s1_sel_q[i] && !par_erase && (s1_kind_q == CM_KIND_EXP)) ?
            fl_value(par_nq[i*NQ_W+:NQ_W]) : {VAL_W{1'b0}};
      end
    end
  end

  // STAGE 3: ANTENNA SHIFTS
  reg s3_valid_q;
  reg [1:0] s3_kind_q;
  reg [CM_HDR_W-1:0] s3_hdr_q;
  reg [DW-1:0] s3_data_q;
  reg [Q*16-1:0] s3_factor_q;
  reg [Q-1:0] s3_keep_q;
  reg [NA*8-1:0] s3_y_q;
  reg [NA-1:0] s3_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else if (clear) begin
      s3_valid_q <= 1'b0;
    end else if (adv) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      s3_kind_q   <= s2_kind_q;
      s3_hdr_q    <= s2_hdr_q;
      s3_data_q   <= s2_data_q;
      s3_factor_q <= s2_factor_q;
      s3_keep_q   <= s2_keep_q;
      s3_live_q   <= s2_live_q;
      for (i = 0; i < NA; i = i + 1) begin
        s3_y_q[i*8+:8] <= {4'b0000, s2_data_q[4*i+:4]} +
            {{(8 - C_W) {s2_shift_q[i*C_W+C_W-1]}}, s2_shift_q[i*C_W+:C_W]};
      end
    end
  end

  // STAGE 4: GROUP MAXIMA AND COUNTS
  reg [GROUPS*8-1:0] group_max;
  reg [  GROUPS-1:0] group_any;
  reg [GROUPS*4-1:0] group_count;

  always @(*) begin
    group_max   = {(GROUPS * 8) {1'b0}};
    group_any   = {GROUPS{1'b0}};
    group_count = {(GROUPS * 4) {1'b0}};
    for (i = 0; i < NA; i = i + 1) begin
      if (s3_live_q[i]) begin
        if (!group_any[i/GROUP] || ($signed(
                s3_y_q[i*8+:8]
            ) > $signed(
                group_max[(i/GROUP)*8+:8]
            ))) begin
          group_max[(i/GROUP)*8+:8] = s3_y_q[i*8+:8];
        end
        group_any[i/GROUP] = 1'b1;
        group_count[(i/GROUP)*4+:4] = group_count[(i/GROUP)*4+:4] + 4'd1;
      end
    end
  end

  reg s4_valid_q;
  reg [1:0] s4_kind_q;
  reg [CM_HDR_W-1:0] s4_hdr_q;
  reg [DW-1:0] s4_data_q;
  reg [Q*16-1:0] s4_factor_q;
  reg [Q-1:0] s4_keep_q;
  reg [NA*8-1:0] s4_y_q;
  reg [GROUPS*8-1:0] s4_max_q;
  reg [GROUPS-1:0] s4_any_q;
  reg [GROUPS*4-1:0] s4_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else if (clear) begin
      s4_valid_q <= 1'b0;
    end else if (adv) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      s4_kind_q   <= s3_kind_q;
      s4_hdr_q    <= s3_hdr_q;
      s4_data_q   <= s3_data_q;
      s4_factor_q <= s3_factor_q;
      s4_keep_q   <= s3_keep_q;
      s4_y_q      <= s3_y_q;
      s4_max_q    <= group_max;
      s4_any_q    <= group_any;
      s4_count_q  <= group_count;
    end
  end

  // STAGE 5: BLOCK EXPONENT
  reg signed [7:0] all_max;
  reg all_any;
  reg [LIVE_W-1:0] all_count;

  always @(*) begin
    all_max   = 8'sd0;
    all_any   = 1'b0;
    all_count = {LIVE_W{1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      if (s4_any_q[i]) begin
        if (!all_any || ($signed(s4_max_q[i*8+:8]) > all_max)) begin
          all_max = s4_max_q[i*8+:8];
        end
        all_any = 1'b1;
      end
      all_count = all_count + {{(LIVE_W - 4) {1'b0}}, s4_count_q[i*4+:4]};
    end
  end

  reg s5_valid_q;
  reg [1:0] s5_kind_q;
  reg [CM_HDR_W-1:0] s5_hdr_q;
  reg [DW-1:0] s5_data_q;
  reg [Q*16-1:0] s5_factor_q;
  reg [Q-1:0] s5_keep_q;
  reg [NA*8-1:0] s5_y_q;
  reg [7:0] s5_sexp_q;
  reg [LIVE_W-1:0] s5_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else if (clear) begin
      s5_valid_q <= 1'b0;
    end else if (adv) begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      s5_kind_q   <= s4_kind_q;
      s5_hdr_q    <= s4_hdr_q;
      s5_data_q   <= s4_data_q;
      s5_factor_q <= s4_factor_q;
      s5_keep_q   <= s4_keep_q;
      s5_y_q      <= s4_y_q;
      s5_sexp_q   <= all_any ? (all_max + CM_COND_SEXP_HEAD[7:0]) : 8'd0;
      s5_count_q  <= all_count;
    end
  end

  // ANTENNA SHIFTS OF THE CURRENT SYMBOL
  // Taken when the exponent item leaves stage 5, so the beats behind it see them in
  // stage 5 and the beats ahead of it have already passed.
  reg [NA*8-1:0] nsh_q;

  always @(posedge clk) begin
    if (adv && s5_valid_q && (s5_kind_q == CM_KIND_EXP)) begin
      for (i = 0; i < NA; i = i + 1) begin
        nsh_q[i*8+:8] <= s5_sexp_q - s5_y_q[i*8+:8];
      end
    end
  end

  // STAGES 6 TO 8: SCALE LANES
  reg [1:0] s5_qtr_q;
  reg [1:0] s4_qtr_q;
  reg [1:0] s3_qtr_q;
  reg [1:0] s2_qtr_q;

  always @(posedge clk) begin
    if (adv) begin
      s2_qtr_q <= s1_qtr_q;
      s3_qtr_q <= s2_qtr_q;
      s4_qtr_q <= s3_qtr_q;
      s5_qtr_q <= s4_qtr_q;
    end
  end

  wire [DW-1:0] lane_out;

  generate
    for (g = 0; g < Q; g = g + 1) begin : g_lane
      wire [LANE_W-1:0] lane = g;
      wire [ANT_W-1:0] ant_index = {s5_qtr_q, lane};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [5:0] blen;
      wire [31:0] energy;
      wire [4:0] energy_shift;
      /* verilator lint_on UNUSEDSIGNAL */

      cm_cond_scale #(
          .LEFT_MAX(1)
      ) u_scale (
          .clk     (clk),
          .adv     (adv),
          .in_m    (s5_data_q[32*g+:32]),
          .in_r    (s5_factor_q[16*g+:16]),
          .in_n    (nsh_q[ant_index*8+:8]),
          .in_keep (s5_keep_q[g] && (s5_kind_q == CM_KIND_DATA)),
          .out_s   (lane_out[32*g+:32]),
          .out_blen(blen),
          .out_e   (energy),
          .out_f   (energy_shift)
      );
    end
  endgenerate

  // Items other than data beats ride alongside the scale lanes
  reg [2:0] s6_valid_q;
  reg [1:0] side_kind_q[0:2];
  reg [CM_HDR_W-1:0] side_hdr_q[0:2];
  reg [7:0] side_sexp_q[0:2];
  wire [CM_POW_W-1:0] side_epow;

  // Expected power
  cm_cond_epow #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_epow (
      .clk     (clk),
      .adv     (adv),
      .in_norms(s2_nq_q),
      .in_pres (s2_pres_q),
      .in_count(s5_count_q),
      .out_epow(side_epow)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid_q <= 3'd0;
    end else if (clear) begin
      s6_valid_q <= 3'd0;
    end else if (adv) begin
      s6_valid_q <= {s6_valid_q[1:0], s5_valid_q};
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      side_kind_q[0] <= s5_kind_q;
      side_hdr_q[0]  <= s5_hdr_q;
      side_sexp_q[0] <= s5_sexp_q;
      side_kind_q[1] <= side_kind_q[0];
      side_hdr_q[1]  <= side_hdr_q[0];
      side_sexp_q[1] <= side_sexp_q[0];
      side_kind_q[2] <= side_kind_q[1];
      side_hdr_q[2]  <= side_hdr_q[1];
      side_sexp_q[2] <= side_sexp_q[1];
    end
  end

  // OUTPUT
  wire out_valid;
  wire [OUT_W-1:0] out_data;
  wire is_exp = side_kind_q[2] == CM_KIND_EXP;

  cm_skid #(
      .WIDTH(OUT_W)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(s6_valid_q[2]),
      .in_ready(adv),
      .in_data({
        side_kind_q[2],
        side_hdr_q[2],
        is_exp ? side_sexp_q[2] : 8'd0,
        is_exp ? side_epow : {CM_POW_W{1'b0}},
        lane_out
      }),
      .out_valid(out_valid),
      .out_ready(cond_smp_ready),
      .out_data(out_data)
  );

  assign cond_smp_valid = out_valid;
  assign {cond_smp_kind, cond_smp_hdr, cond_smp_sexp, cond_smp_epow, cond_smp_data} = out_data;

  // Item kinds follow from the header counts; the checker compares them
  wire unused = &{1'b0, fet_smp_kind};

endmodule
