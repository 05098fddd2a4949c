// Twiddle factor of one butterfly output from the three table indices, five cycles after them.
module cm_tpd_twiddle #(
    parameter integer PRBS = 273
) (
    clk,
    t2,
    t3,
    t5,
    w
);

  // Shared constant file: some of its names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TW = CM_TPD_TW_W;

  // TABLE STEPS
  // The longest transform is 12 N for the largest N up to PRBS, so the index of each table
  // is a multiple of the table size over the largest power of its radix in such a length.
  localparam integer MAX_N = (PRBS < CM_TPD_MAX_PRBS) ? PRBS : CM_TPD_MAX_PRBS;

  function integer largest_power;
    input integer base;
    input integer limit;
    begin
      largest_power = 1;
      while (largest_power * base <= limit) begin
        largest_power = largest_power * base;
      end
    end
  endfunction

  localparam integer STEP_1024 = 1024 / (4 * largest_power(2, MAX_N));
  localparam integer STEP_729 = 729 / (3 * largest_power(3, MAX_N));
  localparam integer STEP_125 = 125 / largest_power(5, MAX_N);

  input wire clk;
  input wire [9:0] t2;
  input wire [9:0] t3;
  input wire [6:0] t5;
  output wire [2*TW-1:0] w;  // Q in the high half

  function automatic signed [TW-1:0] rhu16;
    input signed [35:0] x;
    input signed [35:0] y;
    input sub;
    reg signed [36:0] total;
    begin
      total = sub ? ({x[35], x} - {y[35], y}) : ({x[35], x} + {y[35], y});
      total = total + 37'sd32768;
      rhu16 = total[TW+15:16];
    end
  endfunction

  // TABLES
  wire [35:0] rom_t2;
  wire [35:0] rom_t3;
  wire [35:0] rom_t5;

  cm_tpd_twiddle_rom #(
      .STEP_1024(STEP_1024),
      .STEP_729 (STEP_729),
      .STEP_125 (STEP_125)
  ) u_rom (
      .clk (clk),
      .en  (1'b1),
      .t2  (t2),
      .t3  (t3),
      .t5  (t5),
      .t2_w(rom_t2),
      .t3_w(rom_t3),
      .t5_w(rom_t5)
  );

  // PRODUCTS
  reg signed [35:0] p1[0:3];
  reg signed [TW-1:0] a_i;
  reg signed [TW-1:0] a_q;
  reg signed [TW-1:0] t5_i;
  reg signed [TW-1:0] t5_q;
  reg signed [TW-1:0] t5d_i;
  reg signed [TW-1:0] t5d_q;
  reg signed [35:0] p2[0:3];
  reg signed [TW-1:0] w_i;
  reg signed [TW-1:0] w_q;

  always @(posedge clk) begin
    p1[0] <= $signed(rom_t2[17:0]) * $signed(rom_t3[17:0]);
    p1[1] <= $signed(rom_t2[35:18]) * $signed(rom_t3[35:18]);
    p1[2] <= $signed(rom_t2[17:0]) * $signed(rom_t3[35:18]);
    p1[3] <= $signed(rom_t2[35:18]) * $signed(rom_t3[17:0]);
    t5_i  <= rom_t5[17:0];
    t5_q  <= rom_t5[35:18];

    a_i   <= rhu16(p1[0], p1[1], 1'b1);
    a_q   <= rhu16(p1[2], p1[3], 1'b0);
    t5d_i <= t5_i;
    t5d_q <= t5_q;

    p2[0] <= a_i * t5d_i;
    p2[1] <= a_q * t5d_q;
    p2[2] <= a_i * t5d_q;
    p2[3] <= a_q * t5d_i;

    w_i   <= rhu16(p2[0], p2[1], 1'b1);
    w_q   <= rhu16(p2[2], p2[3], 1'b0);
  end

  // Each lane registers the twiddle once more, so the 26 multipliers of a component are
  // not driven from here.
  assign w = {w_q, w_i};

endmodule
