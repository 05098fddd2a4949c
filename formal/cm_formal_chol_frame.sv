module cm_formal_chol_frame (
    clk,
    rst_in_n,
    ctl_clear,
    sol_adv,
    cond_hset_valid,
    cond_hset_info,
    cond_hset_dexp,
    cond_hrd_data,
    gram_a_ready
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;

  `include "cm_defs.vh"

  localparam [3:0] LAST_ITEM = LAYERS;

  input wire clk;
  input wire rst_in_n;
  wire rst_n = u_gram.rst_n;  // the unit's staged reset
  input wire ctl_clear;
  input wire sol_adv;
  input wire cond_hset_valid;
  input wire [CM_INFO_IRC_W-1:0] cond_hset_info;
  input wire [LAYERS*CM_DEXP_W-1:0] cond_hset_dexp;
  input wire [LAYERS*32-1:0] cond_hrd_data;
  input wire gram_a_ready;

  // UNIT UNDER PROOF
  wire gram_a_valid;
  wire [1:0] gram_a_kind;

  cm_gram #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_gram (
      .clk            (clk),
      .rst_in_n       (rst_in_n),
      .ctl_clear      (ctl_clear),
      .sol_adv        (sol_adv),
      .cond_hset_valid(cond_hset_valid),
      .cond_hset_ready(),
      .cond_hset_info (cond_hset_info),
      .cond_hset_dexp (cond_hset_dexp),
      .gram_hrd_en    (),
      .gram_hrd_set   (),
      .gram_hrd_ant   (),
      .cond_hrd_data  (cond_hrd_data),
      .gram_a_valid   (gram_a_valid),
      .gram_a_ready   (gram_a_ready),
      .gram_a_kind    (gram_a_kind),
      .gram_a_info    (),
      .gram_a_dexp    (),
      .gram_a_load    (),
      .gram_a_data    ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_in_n);
    else assume (rst_in_n);
  end

  // ITEMS OF THE FRAME
  wire take = gram_a_valid && gram_a_ready && sol_adv;
  reg [3:0] item_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) item_q <= 4'd0;
    else if (ctl_clear) item_q <= 4'd0;
    else if (take) item_q <= (item_q == LAST_ITEM) ? 4'd0 : item_q + 4'd1;
  end

  // PROPERTY
  // Every set leaves as a head and then one row per layer.
  always @(*) begin
    if (!init_q && !ctl_clear && gram_a_valid)
      assert (gram_a_kind == ((item_q == 4'd0) ? CM_KIND_HEAD : CM_KIND_DATA));
  end

endmodule
