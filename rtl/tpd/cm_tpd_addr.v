// Store address of a combiner RE: digits of its frequency index, then its bank and row.
module cm_tpd_addr #(
    parameter integer PRBS = 273
) (
    clk,
    rst_in_n,
    ctl_clear,
    re_valid,
    re_ready,
    re_tab,
    re_lane,
    re_addr,
    re_nprb,
    re_off,
    re_data,
    fence,
    fenced,
    in_req,
    in_we,
    in_bank,
    in_row,
    in_data,
    wr_en_next,
    busy
);

  // Shared constant file: some of its names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = CM_TPD_ADDR_W;
  localparam integer RW = CM_TPD_ROW_W;
  localparam integer UW = CM_TPD_U_IDX_W;
  localparam integer ZW = CM_TPD_Z_W;
  localparam integer JW = CM_TPD_J_W;
  localparam integer NP = CM_TPD_PASSES;
  localparam integer PSW = CM_TPD_PASS_W;
  localparam integer STAGES = NP + 2;  // plan, first product, one per upper digit, result
  localparam integer PRODUCT_W = AW + 14;

  input wire clk;
  input wire rst_in_n;
  input wire ctl_clear;
  input wire re_valid;
  output wire re_ready;
  input wire re_tab;
  input wire [JW-1:0] re_lane;
  input wire [AW-1:0] re_addr;
  input wire [8:0] re_nprb;
  input wire [AW-1:0] re_off;
  input wire [2*ZW-1:0] re_data;
  input wire fence;
  output wire fenced;
  output reg in_req;
  output wire [CM_TPD_LANES-1:0] in_we;
  output reg [CM_TPD_BANK_W-1:0] in_bank;
  output reg [RW-1:0] in_row;
  output reg [2*ZW-1:0] in_data;
  input wire [CM_TPD_BANKS-1:0] wr_en_next;
  output wire [1:0] busy;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  // The pipeline moves unless the store write waits for its bank. The stall is registered
  // from the sequencer's next write enables, so ready leaves a register.
  reg  advance;
  wire in_ack = in_req && advance;

  assign re_ready = advance;

  function automatic [13:0] inverse;
    input [1:0] code;
    begin
      case (code)
        CM_TPD_R2: inverse = CM_TPD_INV2;
        CM_TPD_R3: inverse = CM_TPD_INV3;
        CM_TPD_R4: inverse = CM_TPD_INV4;
        default:   inverse = CM_TPD_INV5;
      endcase
    end
  endfunction

  function automatic [AW-1:0] times_radix;
    input [AW-1:0] value;
    input [1:0] code;
    begin
      case (code)
        CM_TPD_R2: times_radix = value << 1;
        CM_TPD_R3: times_radix = (value << 1) + value;
        CM_TPD_R4: times_radix = value << 2;
        default:   times_radix = (value << 2) + value;
      endcase
    end
  endfunction

  // STAGE 1: PLAN OF THE ALLOCATION
  // Only the radices and the pass count of the plan are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_TPD_PLAN_W-1:0] plan;
  /* verilator lint_on UNUSEDSIGNAL */

  cm_tpd_plan_rom #(
      .PRBS(PRBS)
  ) u_plan (
      .clk (clk),
      .en  (advance),
      .nprb(re_nprb),
      .plan(plan)
  );

  reg [STAGES-1:1] v_q;
  reg [  STAGES:1] tab_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q <= {(STAGES - 1) {1'b0}};
    end else if (ctl_clear) begin
      v_q <= {(STAGES - 1) {1'b0}};
    end else if (advance) begin
      v_q <= {v_q[STAGES-2:1], re_valid};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      tab_q <= {tab_q[STAGES-1:1], re_tab};
    end
  end

  reg [JW-1:0] lane_q[1:STAGES-1];
  reg [2*ZW-1:0] data_q[1:STAGES-1];
  reg [AW-1:0] a1_q;
  reg [8:0] nprb1_q;
  // Offsets are multiples of 4, so bits 1:0 are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AW-1:0] off1_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (advance) begin
      a1_q      <= re_addr;
      nprb1_q   <= re_nprb;
      off1_q    <= re_off;
      lane_q[1] <= re_lane;
      data_q[1] <= re_data;
    end
  end

  wire [2*NP-1:0] plan_codes;
  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_codes
      assign plan_codes[2*g+:2] = plan[g*PSW+CM_TPD_PS_RADIX+:2];
    end
  endgenerate

  // STAGE 2: ROW BASE AND FIRST PRODUCT
  // Digit slots at or above the pass count have radix one and leave the value as it is.
  reg [2*NP-1:0] codes_q[2:NP];
  reg [2:0] npass_q[2:NP];
  reg [PRODUCT_W-1:0] prod_q[2:NP];
  reg [UW-1:0] last_u_q[2:STAGES-1];
  reg [RW-1:0] row_lo_q[2:STAGES-1];
  reg [RW-1:0] row_hi_q[2:STAGES-1];
  reg wrap_q[2:STAGES-1];
  reg flip_q[2:STAGES-1];
  reg [AW-1:0] x_q[2:STAGES-1];
  reg [UW-1:0] h_q[2:STAGES-1];
  reg [1:0] s_q[2:STAGES-1];
  reg b_q[2:STAGES-1];

  wire [2:0] plan_npass = plan[CM_TPD_PL_NPASS+:3];
  reg last_parity;
  integer k;

  // B of the allocation's last t / 4 group: the parity of its even radices past the first
  always @* begin
    last_parity = 1'b0;
    for (k = 1; k < NP; k = k + 1) begin
      if ((k < plan_npass) && !plan_codes[2*k]) begin
        last_parity = ~last_parity;
      end
    end
  end

  wire top_active = (plan_npass == NP[2:0]);
  wire [UW-1:0] nprb_three = nprb1_q + {nprb1_q, 1'b0};

  always @(posedge clk) begin
    if (advance) begin
      codes_q[2]  <= plan_codes;
      npass_q[2]  <= plan_npass;
      last_u_q[2] <= nprb_three - {{(UW - 1) {1'b0}}, 1'b1};
      row_lo_q[2] <= off1_q[AW-1:3];
      row_hi_q[2] <= off1_q[AW-1:3] + {{(RW - 1) {1'b0}}, off1_q[2]};
      wrap_q[2]   <= off1_q[2];
      flip_q[2]   <= off1_q[2] && !last_parity;
      x_q[2]      <= a1_q;
      prod_q[2]   <= top_active ? a1_q * inverse(plan_codes[2*(NP-1)+:2]) : {PRODUCT_W{1'b0}};
      h_q[2]      <= {UW{1'b0}};
      s_q[2]      <= 2'd0;
      b_q[2]      <= 1'b0;
      lane_q[2]   <= lane_q[1];
      data_q[2]   <= data_q[1];
    end
  end

  // STAGES 3 TO 8: ONE DIGIT EACH, FROM THE LAST PASS DOWN TO THE SECOND
  generate
    for (g = 3; g <= NP + 1; g = g + 1) begin : g_digit
      localparam integer SLOT = NP + 2 - g;
      wire active = (SLOT < npass_q[g-1]);
      wire [1:0] code = codes_q[g-1][2*SLOT+:2];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PRODUCT_W-1:0] product = prod_q[g-1];
      wire [AW-1:0] quotient = active ? product[PRODUCT_W-1:14] : x_q[g-1];
      wire [AW-1:0] remainder = x_q[g-1] - times_radix(quotient, code);
      wire [2:0] digit = active ? remainder[2:0] : 3'd0;
      wire [AW-1:0] h_next = times_radix(
          {{(AW - UW) {1'b0}}, h_q[g-1]}, code
      ) + {{(AW - 3) {1'b0}}, digit};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (advance) begin
          x_q[g]      <= quotient;
          h_q[g]      <= active ? h_next[UW-1:0] : h_q[g-1];
          s_q[g]      <= s_q[g-1] + digit[2:1];
          b_q[g]      <= b_q[g-1] ^ digit[0];
          last_u_q[g] <= last_u_q[g-1];
          row_lo_q[g] <= row_lo_q[g-1];
          row_hi_q[g] <= row_hi_q[g-1];
          wrap_q[g]   <= wrap_q[g-1];
          flip_q[g]   <= flip_q[g-1];
          lane_q[g]   <= lane_q[g-1];
          data_q[g]   <= data_q[g-1];
        end
      end

      // the product for the next lower digit, from the quotient register alone
      if (g <= NP) begin : g_next
        wire next_active = (SLOT - 1 < npass_q[g-1]);
        wire [1:0] next_code = codes_q[g-1][2*(SLOT-1)+:2];

        always @(posedge clk) begin
          if (advance) begin
            codes_q[g] <= codes_q[g-1];
            npass_q[g] <= npass_q[g-1];
            prod_q[g]  <= next_active ? quotient * inverse(next_code) : {PRODUCT_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // STAGE 9: BANK AND ROW
  // The first digit is what is left after the upper digits, below four.
  wire [1:0] first_digit = x_q[STAGES-1][1:0];
  wire [1:0] bank_low = first_digit + s_q[STAGES-1];
  wire wrapped = wrap_q[STAGES-1] && (h_q[STAGES-1] == last_u_q[STAGES-1]);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UW-1:0] group_u = h_q[STAGES-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-1:0] row = wrapped ? row_lo_q[STAGES-1] : row_hi_q[STAGES-1] + group_u[UW-1:1];
  wire [CM_TPD_BANK_W-1:0] bank = {b_q[STAGES-1] ^ flip_q[STAGES-1], bank_low};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_req <= 1'b0;
    end else if (ctl_clear) begin
      in_req <= 1'b0;
    end else if (advance) begin
      in_req <= v_q[STAGES-1];
    end
  end

  reg [JW-1:0] in_lane;

  always @(posedge clk) begin
    if (advance) begin
      in_lane <= lane_q[STAGES-1];
      in_bank <= bank;
      in_row  <= row;
      in_data <= data_q[STAGES-1];
    end
  end

  // STALL OF THE NEXT CYCLE
  wire next_req = advance ? v_q[STAGES-1] : in_req;
  wire [CM_TPD_BANK_W-1:0] next_bank = advance ? bank : in_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance <= 1'b1;
    end else if (ctl_clear) begin
      advance <= 1'b1;
    end else begin
      advance <= !next_req || !wr_en_next[next_bank];
    end
  end

  // LANE WRITE ENABLES
  genvar j;
  generate
    for (j = 0; j < CM_TPD_LANES; j = j + 1) begin : g_lane
      assign in_we[j] = in_ack && (in_lane == j);
    end
  endgenerate

  // TABLE BANKS IN FLIGHT
  reg [1:0] flight;
  integer f;

  always @* begin
    flight = 2'b00;
    for (f = 1; f < STAGES; f = f + 1) begin
      if (v_q[f]) begin
        flight[tab_q[f]] = 1'b1;
      end
    end
    if (in_req) begin
      flight[tab_q[STAGES]] = 1'b1;
    end
  end

  assign busy = flight;

  // FENCE
  // A fence marks every write in flight, and fenced stays high until the marked ones are taken.
  reg [STAGES-1:1] mark_q;
  reg out_mark_q;
  wire [STAGES-1:1] marked = mark_q | (v_q & {(STAGES - 1) {fence}});
  wire out_marked = out_mark_q || (fence && in_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q     <= {(STAGES - 1) {1'b0}};
      out_mark_q <= 1'b0;
    end else if (ctl_clear) begin
      mark_q     <= {(STAGES - 1) {1'b0}};
      out_mark_q <= 1'b0;
    end else if (advance) begin
      mark_q     <= {marked[STAGES-2:1], fence && re_valid};
      out_mark_q <= marked[STAGES-1];
    end else begin
      mark_q     <= marked;
      out_mark_q <= out_marked;
    end
  end

  assign fenced = (|mark_q) || out_mark_q;

endmodule
