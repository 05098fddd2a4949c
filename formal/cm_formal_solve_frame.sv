module cm_formal_solve_frame (
    clk,
    rst_n,
    clear,
    adv,
    ctl_tab,
    chol_l_valid,
    chol_l_kind,
    chol_l_info,
    chol_l_dexp,
    chol_l_load,
    chol_l_drop,
    chol_l_data,
    retire
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_solve.vh"

  localparam integer NL = LAYERS;
  localparam [3:0] LAST_ITEM = LAYERS;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire adv;
  input wire [2*CM_BANK_W-1:0] ctl_tab;
  input wire chol_l_valid;
  input wire [1:0] chol_l_kind;
  input wire [CM_INFO_IRC_W-1:0] chol_l_info;
  input wire [NL*CM_DEXP_W-1:0] chol_l_dexp;
  input wire [NL*CM_A_W-1:0] chol_l_load;
  input wire [NL-1:0] chol_l_drop;
  input wire [NL*2*CM_A_W-1:0] chol_l_data;
  input wire retire;

  // UNIT UNDER PROOF
  wire chol_l_ready;

  cm_solve_store #(
      .LAYERS  (NL),
      .ANTENNAS(ANTENNAS)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .adv         (adv),
      .ctl_tab     (ctl_tab),
      .chol_l_valid(chol_l_valid),
      .chol_l_ready(chol_l_ready),
      .chol_l_kind (chol_l_kind),
      .chol_l_info (chol_l_info),
      .chol_l_dexp (chol_l_dexp),
      .chol_l_load (chol_l_load),
      .chol_l_drop (chol_l_drop),
      .chol_l_data (chol_l_data),
      .retire      (retire),
      .fill_ptr    (),
      .slot_info   (),
      .slot_dexp   (),
      .slot_drop   (),
      .slot_erase  (),
      .slot_shift  (),
      .slot_kappa  (),
      .slot_lambda (),
      .slot_omega  (),
      .slot_mod    (),
      .stage_r     (),
      .fwd_l       (),
      .bwd_l       ()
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

  // INPUT FRAMES
  // The Cholesky array sends a head and then one row per layer, as chol_order proves.
  wire take = chol_l_valid && chol_l_ready;
  reg [3:0] item_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) item_q <= 4'd0;
    else if (clear) item_q <= 4'd0;
    else if (take) item_q <= (item_q == LAST_ITEM) ? 4'd0 : item_q + 4'd1;
  end

  always @(*) begin
    if (!init_q && chol_l_valid)
      assume (chol_l_kind == ((item_q == 4'd0) ? CM_KIND_HEAD : CM_KIND_DATA));
  end

  // PROPERTY
  // The store starts a factor exactly on each head that it takes.
  always @(*) begin
    if (!init_q && !clear) begin
      assert (u_store.rx_head == (take && chol_l_kind == CM_KIND_HEAD));
      assert (u_store.rx_busy == (item_q != 4'd0));
      assert (item_q <= LAST_ITEM);
      if (u_store.rx_busy) assert (item_q == {1'b0, u_store.rx_row} + 4'd1);
    end
  end

endmodule
