module cm_formal_gram (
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
  wire cond_hset_ready;
  wire gram_hrd_en;
  wire [2:0] gram_hrd_set;
  wire gram_a_valid;
  wire [1:0] gram_a_kind;
  wire [CM_INFO_IRC_W-1:0] gram_a_info;

  cm_gram #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_gram (
      .clk            (clk),
      .rst_in_n       (rst_in_n),
      .ctl_clear      (ctl_clear),
      .sol_adv        (sol_adv),
      .cond_hset_valid(cond_hset_valid),
      .cond_hset_ready(cond_hset_ready),
      .cond_hset_info (cond_hset_info),
      .cond_hset_dexp (cond_hset_dexp),
      .gram_hrd_en    (gram_hrd_en),
      .gram_hrd_set   (gram_hrd_set),
      .gram_hrd_ant   (),
      .cond_hrd_data  (cond_hrd_data),
      .gram_a_valid   (gram_a_valid),
      .gram_a_ready   (gram_a_ready),
      .gram_a_kind    (gram_a_kind),
      .gram_a_info    (gram_a_info),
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

  // ENTRIES HELD BY THE GRAM ARRAY
  // An entry is held from its hand-over until the array passes its head record on.
  wire take = cond_hset_valid && cond_hset_ready;
  wire [2:0] take_idx = cond_hset_info[CM_INFO_IDX_LO+:3];
  wire pass = gram_a_valid && gram_a_ready && sol_adv && gram_a_kind == CM_KIND_HEAD;
  wire [2:0] pass_idx = gram_a_info[CM_INFO_IDX_LO+:3];
  reg [7:0] held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 8'd0;
    end else if (ctl_clear) begin
      held_q <= 8'd0;
    end else begin
      held_q <= (held_q | (take ? 8'd1 << take_idx : 8'd0)) & ~(pass ? 8'd1 << pass_idx : 8'd0);
    end
  end

  // Conditioning hands over only an entry that it owns, never one held downstream.
  always @(*) begin
    if (!init_q && take) assume (!held_q[take_idx]);
  end

  // PROPERTIES
  // The array reads only a held entry and passes on only a held entry.
  always @(*) begin
    if (!init_q && !ctl_clear) begin
      if (gram_hrd_en) assert (held_q[gram_hrd_set]);
      if (pass) assert (held_q[pass_idx]);
    end
  end

`ifdef COVER
  reg passed_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) passed_q <= 1'b0;
    else if (pass) passed_q <= 1'b1;
  end
  always @(*) begin
    if (!init_q) cover (passed_q && gram_hrd_en && held_q != 8'd0);
  end
`endif

endmodule
