// One radix lane of the deprecoder: a banked symbol memory and its butterfly pipeline.
module cm_tpd_lane #(
    parameter integer ROWS = 512
) (
    clk,
    rst_in_n,
    radix,
    shift,
    rd_en,
    rd_row,
    rd_data,
    leg_bank,
    tw,
    wr_en,
    wr_row,
    wr_leg,
    in_we,
    in_bank,
    in_row,
    in_data
);

  // Shared constant file: some of its names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ZW = CM_TPD_Z_W;
  localparam integer UW = CM_TPD_U_W;
  localparam integer RW = CM_TPD_ROW_W;
  localparam integer RAM_AW = $clog2(ROWS);
  localparam integer TW = CM_TPD_TW_W;
  localparam integer NB = CM_TPD_BANKS;
  localparam integer BW = CM_TPD_BANK_W;
  localparam integer NL = CM_TPD_LEGS;
  localparam integer NT = CM_TPD_TWIDDLES;
  localparam integer NO = CM_TPD_OUTS;
  localparam integer PW = 27;  // butterfly sums
  localparam integer MW = PW + 18;  // constant products
  localparam integer XW = UW + TW;  // twiddle products

  input wire clk;
  input wire rst_in_n;
  input wire [1:0] radix;
  input wire [1:0] shift;
  input wire [NB-1:0] rd_en;
  // Rows past the store size never occur, so a small build uses the low row bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NB*RW-1:0] rd_row;
  output wire [NB*2*ZW-1:0] rd_data;
  input wire [NL*BW-1:0] leg_bank;
  input wire [NT*2*TW-1:0] tw;
  input wire [NB-1:0] wr_en;
  input wire [NB*RW-1:0] wr_row;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NB*3-1:0] wr_leg;
  input wire in_we;
  input wire [BW-1:0] in_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RW-1:0] in_row;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*ZW-1:0] in_data;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  // PASS CONTROLS
  // The radix and the scaling shift hold for a whole pass, and a pass starts with the
  // pipeline empty, so each lane keeps its own copy to spare the fan-out from the sequencer.
  reg [1:0] radix_q;
  reg [1:0] shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      radix_q <= CM_TPD_R2;
      shift_q <= 2'd0;
    end else begin
      radix_q <= radix;
      shift_q <= shift;
    end
  end

  // SYMBOL MEMORY
  // A butterfly reads and writes each of its legs in its own bank, and a store write takes a
  // bank that the butterflies leave free in that cycle.
  reg [2*ZW-1:0] wr_data[0:NO-1];

  genvar b;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank
      wire [2:0] leg = wr_leg[b*3+:3];
      wire store_here = in_we && (in_bank == b);
      reg [2*ZW-1:0] leg_data;

      always @* begin
        case (leg)
          3'd1: leg_data = wr_data[1];
          3'd2: leg_data = wr_data[2];
          3'd3: leg_data = wr_data[3];
          3'd4: leg_data = wr_data[4];
          3'd5: leg_data = wr_data[5];
          default: leg_data = wr_data[0];
        endcase
      end

      // Tiles of 64 words only: the 128-word register file has signal pins too close to its
      // supply rails for the router to reach without a spacing fault.
      cm_ram_2p #(
          .WIDTH         (2 * ZW),
          .DEPTH         (ROWS),
          .TILE_DEPTH_MAX(64),
          .ADDR_W        (RAM_AW)
      ) u_store (
          .clk  (clk),
          .we   (wr_en[b] || store_here),
          .waddr(wr_en[b] ? wr_row[b*RW+:RAM_AW] : in_row[RAM_AW-1:0]),
          .wdata(wr_en[b] ? leg_data : in_data),
          .re   (rd_en[b]),
          .raddr(rd_row[b*RW+:RAM_AW]),
          .rdata(rd_data[b*2*ZW+:2*ZW])
      );
    end
  endgenerate

  // STAGE A: BUTTERFLY INPUTS
  reg signed [ZW-1:0] a_i[0:NL-1];
  reg signed [ZW-1:0] a_q[0:NL-1];
  integer m;

  always @(posedge clk) begin
    for (m = 0; m < NL; m = m + 1) begin
      a_i[m] <= rd_data[leg_bank[m*BW+:BW]*2*ZW+:ZW];
      a_q[m] <= rd_data[leg_bank[m*BW+:BW]*2*ZW+ZW+:ZW];
    end
  end

  // STAGE B: FIRST SUMS
  reg signed [PW-1:0] p_i[0:NL-1];
  reg signed [PW-1:0] p_q[0:NL-1];

  function automatic signed [PW-1:0] ext;
    input signed [ZW-1:0] value;
    begin
      ext = {{(PW - ZW) {value[ZW-1]}}, value};
    end
  endfunction

  // Radix 2 and 3 also form the twin butterfly of legs r to 2 r - 1, which a paired pass
  // writes back and an unpaired one drops.
  function automatic [NL*PW-1:0] first_sums;
    input [1:0] r;
    input signed [ZW-1:0] x0;
    input signed [ZW-1:0] x1;
    input signed [ZW-1:0] x2;
    input signed [ZW-1:0] x3;
    input signed [ZW-1:0] x4;
    input signed [ZW-1:0] x5;
    reg signed [PW-1:0] y0;
    reg signed [PW-1:0] y1;
    reg signed [PW-1:0] y2;
    reg signed [PW-1:0] y3;
    reg signed [PW-1:0] y4;
    reg signed [PW-1:0] y5;
    begin
      y0 = ext(x0);
      y1 = {PW{1'b0}};
      y2 = {PW{1'b0}};
      y3 = {PW{1'b0}};
      y4 = {PW{1'b0}};
      y5 = {PW{1'b0}};
      case (r)
        CM_TPD_R2: begin
          y0 = ext(x0) + ext(x1);
          y1 = ext(x0) - ext(x1);
          y2 = ext(x2) + ext(x3);
          y3 = ext(x2) - ext(x3);
        end
        CM_TPD_R4: begin
          y0 = ext(x0) + ext(x2);
          y1 = ext(x0) - ext(x2);
          y2 = ext(x1) + ext(x3);
          y3 = ext(x1) - ext(x3);
        end
        CM_TPD_R3: begin
          y1 = ext(x1) + ext(x2);
          y2 = ext(x1) - ext(x2);
          y3 = ext(x3);
          y4 = ext(x4) + ext(x5);
          y5 = ext(x4) - ext(x5);
        end
        default: begin
          y1 = ext(x1) + ext(x4);
          y2 = ext(x2) + ext(x3);
          y3 = ext(x1) - ext(x4);
          y4 = ext(x2) - ext(x3);
        end
      endcase
      first_sums = {y5, y4, y3, y2, y1, y0};
    end
  endfunction

  wire [NL*PW-1:0] sums_i = first_sums(radix_q, a_i[0], a_i[1], a_i[2], a_i[3], a_i[4], a_i[5]);
  wire [NL*PW-1:0] sums_q = first_sums(radix_q, a_q[0], a_q[1], a_q[2], a_q[3], a_q[4], a_q[5]);

  always @(posedge clk) begin
    for (m = 0; m < NL; m = m + 1) begin
      p_i[m] <= sums_i[m*PW+:PW];
      p_q[m] <= sums_q[m*PW+:PW];
    end
  end

  // STAGE C: CONSTANT PRODUCTS AND EXACT OUTPUTS
  // Products k = 0 .. 7 are Kc1 S1, Kc2 S2, Kc2 S1, Kc1 S2, Ks1 D1, Ks2 D2, Ks2 D1, Ks1 D2;
  // radix 3 uses k = 4 as K3 D and k = 6 as K3 D of the twin.
  reg signed [MW-1:0] c_i[0:7];
  reg signed [MW-1:0] c_q[0:7];
  reg signed [UW-1:0] h_i[0:3];
  reg signed [UW-1:0] h_q[0:3];

  wire r5 = (radix_q == CM_TPD_R5);
  wire r3 = (radix_q == CM_TPD_R3);
  wire r4 = (radix_q == CM_TPD_R4);
  wire r2 = (radix_q == CM_TPD_R2);

  function automatic signed [MW-1:0] cmul;
    input signed [17:0] k;
    input signed [PW-1:0] value;
    begin
      cmul = k * value;
    end
  endfunction

  function automatic signed [UW-1:0] wide;
    input signed [PW-1:0] value;
    begin
      wide = {{(UW - PW) {value[PW-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    c_i[0] <= r5 ? cmul(CM_TPD_KC1, p_i[1]) : {MW{1'b0}};
    c_q[0] <= r5 ? cmul(CM_TPD_KC1, p_q[1]) : {MW{1'b0}};
    c_i[1] <= r5 ? cmul(CM_TPD_KC2, p_i[2]) : {MW{1'b0}};
    c_q[1] <= r5 ? cmul(CM_TPD_KC2, p_q[2]) : {MW{1'b0}};
    c_i[2] <= r5 ? cmul(CM_TPD_KC2, p_i[1]) : {MW{1'b0}};
    c_q[2] <= r5 ? cmul(CM_TPD_KC2, p_q[1]) : {MW{1'b0}};
    c_i[3] <= r5 ? cmul(CM_TPD_KC1, p_i[2]) : {MW{1'b0}};
    c_q[3] <= r5 ? cmul(CM_TPD_KC1, p_q[2]) : {MW{1'b0}};
    c_i[4] <= r5 ? cmul(CM_TPD_KS1, p_i[3]) : (r3 ? cmul(CM_TPD_K3, p_i[2]) : {MW{1'b0}});
    c_q[4] <= r5 ? cmul(CM_TPD_KS1, p_q[3]) : (r3 ? cmul(CM_TPD_K3, p_q[2]) : {MW{1'b0}});
    c_i[5] <= r5 ? cmul(CM_TPD_KS2, p_i[4]) : {MW{1'b0}};
    c_q[5] <= r5 ? cmul(CM_TPD_KS2, p_q[4]) : {MW{1'b0}};
    c_i[6] <= r5 ? cmul(CM_TPD_KS2, p_i[3]) : (r3 ? cmul(CM_TPD_K3, p_i[5]) : {MW{1'b0}});
    c_q[6] <= r5 ? cmul(CM_TPD_KS2, p_q[3]) : (r3 ? cmul(CM_TPD_K3, p_q[5]) : {MW{1'b0}});
    c_i[7] <= r5 ? cmul(CM_TPD_KS1, p_i[4]) : {MW{1'b0}};
    c_q[7] <= r5 ? cmul(CM_TPD_KS1, p_q[4]) : {MW{1'b0}};

    // h0 is u0 on every radix, h1 is u1 (radix 2, 4), T (radix 3) or 4 a0 (radix 5), and
    // h2, h3 are the twin's u0 and u1 (radix 2) or u0 and T (radix 3)
    if (r2) begin
      h_i[0] <= wide(p_i[0]) <<< 2;
      h_q[0] <= wide(p_q[0]) <<< 2;
      h_i[1] <= wide(p_i[1]) <<< 2;
      h_q[1] <= wide(p_q[1]) <<< 2;
      h_i[2] <= wide(p_i[2]) <<< 2;
      h_q[2] <= wide(p_q[2]) <<< 2;
      h_i[3] <= wide(p_i[3]) <<< 2;
      h_q[3] <= wide(p_q[3]) <<< 2;
    end else if (r4) begin
      h_i[0] <= (wide(p_i[0]) + wide(p_i[2])) <<< 2;
      h_q[0] <= (wide(p_q[0]) + wide(p_q[2])) <<< 2;
      h_i[1] <= (wide(p_i[1]) - wide(p_q[3])) <<< 2;
      h_q[1] <= (wide(p_q[1]) + wide(p_i[3])) <<< 2;
      h_i[2] <= (wide(p_i[0]) - wide(p_i[2])) <<< 2;
      h_q[2] <= (wide(p_q[0]) - wide(p_q[2])) <<< 2;
      h_i[3] <= (wide(p_i[1]) + wide(p_q[3])) <<< 2;
      h_q[3] <= (wide(p_q[1]) - wide(p_i[3])) <<< 2;
    end else if (r3) begin
      h_i[0] <= (wide(p_i[0]) + wide(p_i[1])) <<< 2;
      h_q[0] <= (wide(p_q[0]) + wide(p_q[1])) <<< 2;
      h_i[1] <= (wide(p_i[0]) <<< 2) - (wide(p_i[1]) <<< 1);
      h_q[1] <= (wide(p_q[0]) <<< 2) - (wide(p_q[1]) <<< 1);
      h_i[2] <= (wide(p_i[3]) + wide(p_i[4])) <<< 2;
      h_q[2] <= (wide(p_q[3]) + wide(p_q[4])) <<< 2;
      h_i[3] <= (wide(p_i[3]) <<< 2) - (wide(p_i[4]) <<< 1);
      h_q[3] <= (wide(p_q[3]) <<< 2) - (wide(p_q[4]) <<< 1);
    end else begin
      h_i[0] <= (wide(p_i[0]) + wide(p_i[1]) + wide(p_i[2])) <<< 2;
      h_q[0] <= (wide(p_q[0]) + wide(p_q[1]) + wide(p_q[2])) <<< 2;
      h_i[1] <= wide(p_i[0]) <<< 2;
      h_q[1] <= wide(p_q[0]) <<< 2;
      h_i[2] <= {UW{1'b0}};
      h_q[2] <= {UW{1'b0}};
      h_i[3] <= {UW{1'b0}};
      h_q[3] <= {UW{1'b0}};
    end
  end

  // STAGE D: ROUNDED PRODUCT SUMS
  reg signed [UW-1:0] d_i[0:3];  // A1, A2, B1, B2
  reg signed [UW-1:0] d_q[0:3];
  reg signed [UW-1:0] g_i[0:3];
  reg signed [UW-1:0] g_q[0:3];

  function automatic signed [UW-1:0] rsum;
    input signed [MW-1:0] x;
    input signed [MW-1:0] y;
    input sub;
    reg signed [MW:0] total;
    begin
      total = sub ? ({x[MW-1], x} - {y[MW-1], y}) : ({x[MW-1], x} + {y[MW-1], y});
      total = total + {{(MW - 13) {1'b0}}, 14'h2000};
      rsum  = total[UW+13:14];
    end
  endfunction

  integer n;

  always @(posedge clk) begin
    d_i[0] <= rsum(c_i[0], c_i[1], 1'b0);
    d_q[0] <= rsum(c_q[0], c_q[1], 1'b0);
    d_i[1] <= rsum(c_i[2], c_i[3], 1'b0);
    d_q[1] <= rsum(c_q[2], c_q[3], 1'b0);
    d_i[2] <= rsum(c_i[4], c_i[5], 1'b0);
    d_q[2] <= rsum(c_q[4], c_q[5], 1'b0);
    d_i[3] <= rsum(c_i[6], c_i[7], 1'b1);
    d_q[3] <= rsum(c_q[6], c_q[7], 1'b1);
    for (n = 0; n < 4; n = n + 1) begin
      g_i[n] <= h_i[n];
      g_q[n] <= h_q[n];
    end
  end

  // STAGE E: BUTTERFLY OUTPUTS
  // Slot 0 and slot 5 take no twiddle, slots 1 to 4 take twiddles 1 to 4.
  reg signed [UW-1:0] u_i[0:NO-1];
  reg signed [UW-1:0] u_q[0:NO-1];

  wire signed [UW-1:0] plus1_i = g_i[1] + d_i[0] - d_q[2];
  wire signed [UW-1:0] plus1_q = g_q[1] + d_q[0] + d_i[2];
  wire signed [UW-1:0] minus1_i = g_i[1] + d_i[0] + d_q[2];
  wire signed [UW-1:0] minus1_q = g_q[1] + d_q[0] - d_i[2];
  wire signed [UW-1:0] plus2_i = g_i[1] + d_i[1] - d_q[3];
  wire signed [UW-1:0] plus2_q = g_q[1] + d_q[1] + d_i[3];
  wire signed [UW-1:0] minus2_i = g_i[1] + d_i[1] + d_q[3];
  wire signed [UW-1:0] minus2_q = g_q[1] + d_q[1] - d_i[3];
  wire signed [UW-1:0] twin_plus_i = g_i[3] - d_q[3];
  wire signed [UW-1:0] twin_plus_q = g_q[3] + d_i[3];
  wire signed [UW-1:0] twin_minus_i = g_i[3] + d_q[3];
  wire signed [UW-1:0] twin_minus_q = g_q[3] - d_i[3];

  always @(posedge clk) begin
    u_i[0] <= g_i[0];
    u_q[0] <= g_q[0];
    u_i[5] <= g_i[2];
    u_q[5] <= g_q[2];
    case (radix_q)
      CM_TPD_R2: begin
        u_i[1] <= g_i[1];
        u_q[1] <= g_q[1];
        u_i[2] <= g_i[3];
        u_q[2] <= g_q[3];
        u_i[3] <= g_i[3];
        u_q[3] <= g_q[3];
        u_i[4] <= g_i[3];
        u_q[4] <= g_q[3];
      end
      CM_TPD_R3: begin
        u_i[1] <= plus1_i;
        u_q[1] <= plus1_q;
        u_i[2] <= minus1_i;
        u_q[2] <= minus1_q;
        u_i[3] <= twin_plus_i;
        u_q[3] <= twin_plus_q;
        u_i[4] <= twin_minus_i;
        u_q[4] <= twin_minus_q;
      end
      CM_TPD_R5: begin
        u_i[1] <= plus1_i;
        u_q[1] <= plus1_q;
        u_i[2] <= plus2_i;
        u_q[2] <= plus2_q;
        u_i[3] <= minus2_i;
        u_q[3] <= minus2_q;
        u_i[4] <= minus1_i;
        u_q[4] <= minus1_q;
      end
      default: begin
        u_i[1] <= g_i[1];
        u_q[1] <= g_q[1];
        u_i[2] <= g_i[2];
        u_q[2] <= g_q[2];
        u_i[3] <= g_i[3];
        u_q[3] <= g_q[3];
        u_i[4] <= g_i[3];
        u_q[4] <= g_q[3];
      end
    endcase
  end

  // TWIDDLE PRODUCTS
  // Slots 0 and 5 have the twiddle 2^16 exactly, so their products are shifts. The twiddles
  // arrive one cycle ahead and are registered here, which keeps the wires from the
  // sequencer out of the multiplier paths. The register is kept in every lane, because
  // synthesis would merge the 13 equal copies into one that drives all 26 multipliers.
  (* keep *) reg [NT*2*TW-1:0] tw_q;

  always @(posedge clk) begin
    tw_q <= tw;
  end

  reg signed [XW-1:0] x_ii[1:NT];
  reg signed [XW-1:0] x_qq[1:NT];
  reg signed [XW-1:0] x_iq[1:NT];
  reg signed [XW-1:0] x_qi[1:NT];
  reg signed [UW-1:0] zero_i;
  reg signed [UW-1:0] zero_q;
  reg signed [UW-1:0] twin_i;
  reg signed [UW-1:0] twin_q;

  always @(posedge clk) begin
    for (n = 1; n <= NT; n = n + 1) begin
      x_ii[n] <= u_i[n] * $signed(tw_q[(n-1)*2*TW+:TW]);
      x_qq[n] <= u_q[n] * $signed(tw_q[(n-1)*2*TW+TW+:TW]);
      x_iq[n] <= u_i[n] * $signed(tw_q[(n-1)*2*TW+TW+:TW]);
      x_qi[n] <= u_q[n] * $signed(tw_q[(n-1)*2*TW+:TW]);
    end
    zero_i <= u_i[0];
    zero_q <= u_q[0];
    twin_i <= u_i[5];
    twin_q <= u_q[5];
  end

  // SCALE, ROUND AND SATURATE
  function automatic [ZW-1:0] clip;
    input signed [XW:0] value;
    begin
      if (value > $signed({{(XW - ZW + 2) {1'b0}}, {(ZW - 1) {1'b1}}})) begin
        clip = {1'b0, {(ZW - 1) {1'b1}}};
      end else if (value < -$signed({{(XW - ZW + 1) {1'b0}}, 1'b1, {(ZW - 1) {1'b0}}})) begin
        clip = {1'b1, {(ZW - 1) {1'b0}}};
      end else begin
        clip = value[ZW-1:0];
      end
    end
  endfunction

  function automatic [ZW-1:0] scale;
    input signed [XW-1:0] x;
    input signed [XW-1:0] y;
    input sub;
    input [1:0] s;
    reg signed [XW:0] total;
    begin
      total = sub ? ({x[XW-1], x} - {y[XW-1], y}) : ({x[XW-1], x} + {y[XW-1], y});
      total = total + ({{XW{1'b0}}, 1'b1} <<< (5'd17 + {3'd0, s}));
      scale = clip(total >>> (5'd18 + {3'd0, s}));
    end
  endfunction

  function automatic [ZW-1:0] scale_one;
    input signed [UW-1:0] x;
    input [1:0] s;
    reg signed [XW:0] total;
    begin
      total = {{(XW - UW + 1) {x[UW-1]}}, x};
      total = total + ({{XW{1'b0}}, 1'b1} <<< (5'd1 + {3'd0, s}));
      scale_one = clip(total >>> (5'd2 + {3'd0, s}));
    end
  endfunction

  always @(posedge clk) begin
    wr_data[0] <= {scale_one(zero_q, shift_q), scale_one(zero_i, shift_q)};
    for (n = 1; n <= NT; n = n + 1) begin
      wr_data[n] <= {
        scale(x_iq[n], x_qi[n], 1'b0, shift_q), scale(x_ii[n], x_qq[n], 1'b1, shift_q)
      };
    end
    wr_data[5] <= {scale_one(twin_q, shift_q), scale_one(twin_i, shift_q)};
  end

endmodule
