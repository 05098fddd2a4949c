module cm_formal_rdout (
    clk,
    rst_in_n,
    ctl_tab,
    ctl_abort,
    done_valid,
    done_alloc,
    owner_bank,
    sum_mu,
    sum_sq,
    sym_burst,
    sym_erased,
    store_fenced,
    in_req,
    in_bank,
    lane_data,
    tpd_x_ready
);

  localparam integer PRBS = 6;
  localparam integer ALLOCS = 24;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_tpd.vh"

  localparam integer NJ = CM_TPD_LANES;
  localparam integer NB = CM_TPD_BANKS;
  localparam integer ZW = CM_TPD_Z_W;

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_seq.rst_n;  // the unit's staged reset
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire [1:0] ctl_abort;
  input wire done_valid;
  input wire [CM_ALLOC_IDX_W-1:0] done_alloc;
  input wire owner_bank;
  input wire [ALLOCS*2*CM_TPD_SM_W-1:0] sum_mu;
  input wire [ALLOCS*2*CM_TPD_SQ_W-1:0] sum_sq;
  input wire [ALLOCS*NJ-1:0] sym_burst;
  input wire [ALLOCS*NJ-1:0] sym_erased;
  input wire store_fenced;
  input wire in_req;
  input wire [CM_TPD_BANK_W-1:0] in_bank;
  input wire [NJ*NB*2*ZW-1:0] lane_data;
  input wire tpd_x_ready;

  // UNITS UNDER PROOF
  // The sequencer and the output stage are wired as in cm_tpd. The lanes are left out,
  // so their read data is free.
  wire ro_valid;
  wire ro_head;
  wire ro_half;
  wire [CM_TPD_J_W-1:0] ro_lane;
  wire ro_swap;
  wire [3:0] ro_rot;
  wire [16:0] ro_f;
  wire [3:0] ro_e;
  wire [CM_CHK_W-1:0] ro_chk;
  wire out_room;
  wire out_idle;
  wire tpd_x_valid;
  wire [1:0] tpd_x_kind;

  cm_tpd_seq #(
      .PRBS  (PRBS),
      .ALLOCS(ALLOCS)
  ) u_seq (
      .clk         (clk),
      .rst_in_n    (rst_in_n),
      .ctl_clear   (1'b0),
      .ctl_tab     (ctl_tab),
      .ctl_abort   (ctl_abort),
      .done_valid  (done_valid),
      .done_alloc  (done_alloc),
      .owner_bank  (owner_bank),
      .sum_mu      (sum_mu),
      .sum_sq      (sum_sq),
      .sym_burst   (sym_burst),
      .sym_erased  (sym_erased),
      .engine_held (),
      .engine_busy (),
      .store_fence (),
      .store_fenced(store_fenced),
      .in_req      (in_req),
      .in_bank     (in_bank),
      .radix       (),
      .shift       (),
      .rd_en       (),
      .rd_row      (),
      .leg_bank    (),
      .tw          (),
      .wr_en       (),
      .wr_en_next  (),
      .wr_row      (),
      .wr_leg      (),
      .ro_valid    (ro_valid),
      .ro_head     (ro_head),
      .ro_half     (ro_half),
      .ro_lane     (ro_lane),
      .ro_swap     (ro_swap),
      .ro_rot      (ro_rot),
      .ro_f        (ro_f),
      .ro_e        (ro_e),
      .ro_chk      (ro_chk),
      .out_room    (out_room),
      .out_idle    (out_idle)
  );

  cm_tpd_out u_out (
      .clk        (clk),
      .rst_in_n   (rst_in_n),
      .ctl_clear  (1'b0),
      .ro_valid   (ro_valid),
      .ro_head    (ro_head),
      .ro_half    (ro_half),
      .ro_lane    (ro_lane),
      .ro_swap    (ro_swap),
      .ro_rot     (ro_rot),
      .ro_f       (ro_f),
      .ro_e       (ro_e),
      .ro_chk     (ro_chk),
      .lane_data  (lane_data),
      .out_room   (out_room),
      .out_idle   (out_idle),
      .tpd_x_valid(tpd_x_valid),
      .tpd_x_ready(tpd_x_ready),
      .tpd_x_kind (tpd_x_kind),
      .tpd_x_chk  (),
      .tpd_x_data ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ENVIRONMENT
  // The record of the running allocation holds still while the engine has it, because its
  // bank stays busy and a busy bank is not released. Validated allocations have 1 to PRBS
  // PRBs.
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_RO_DATA = 4'd11;

  wire [3:0] state = u_seq.st_q;
  wire [8:0] nprb = u_seq.rec_nprb;
  wire [10:0] nprb_three = u_seq.nprb_three;
  wire [9:0] group = u_seq.u_rdout.grp_q;
  reg [3:0] state_q;
  reg [8:0] nprb_q;

  always @(posedge clk) begin
    state_q <= state;
    nprb_q  <= nprb;
  end

  always @(*) begin
    if (init_q) assume (!rst_in_n);
    else assume (rst_in_n);
    if (!init_q && state != S_IDLE) begin
      assume (nprb != 9'd0 && nprb <= PRBS);
      if (state_q != S_IDLE) assume (nprb == nprb_q);
    end
  end

  // ITEMS OWED
  // From the head of a chunk until its last data item has been issued, and while issued
  // items are in the output stage, the output must not stay empty for long.
  localparam integer GAP = `RDOUT_GAP;

  wire owed = (state == S_RO_DATA) || ro_valid || (|u_out.v_q);
  reg [3:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 4'd0;
    end else begin
      wait_q <= (owed && !tpd_x_valid) ? wait_q + 4'd1 : 4'd0;
    end
  end

  // PROPERTIES
  // A chunk has ceil(3 N / 2) data items, so while they are issued the group index stays
  // below that.
  always @(*) begin
    if (!init_q && rst_n) begin
      assert (wait_q <= GAP);
      if (state == S_RO_DATA) assert ({group, 1'b0} < nprb_three);
      assert ({1'b0, u_out.fifo_count} + {2'd0, u_out.v_q[1]} + {2'd0, u_out.v_q[2]}
          + {2'd0, u_out.v_q[3]} + {2'd0, u_out.v_q[4]} + {2'd0, ro_valid} <= 4'd8);
    end
  end

`ifdef COVER
  always @(*) begin
    if (!init_q && rst_n) cover (wait_q == GAP && state == S_RO_DATA && ctl_abort[u_seq.eng_bank_q]);
  end
`endif

endmodule
