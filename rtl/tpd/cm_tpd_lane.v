// One radix lane of the deprecoder: a symbol memory and its butterfly pipeline.
module cm_tpd_lane (
    clk,
    radix,
    shift,
    rd_en,
    rd_all,
    rd_bank,
    rd_row,
    rd_quad,
    col_en,
    col_leg,
    fire,
    out_load,
    tw_i,
    tw_q,
    wr_en,
    wr_bank,
    wr_row,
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
  localparam integer TW = CM_TPD_TW_W;
  localparam integer PW = 27;  // butterfly sums
  localparam integer MW = PW + 18;  // constant products
  localparam integer XW = UW + TW;  // twiddle products

  input wire clk;
  input wire [1:0] radix;
  input wire [1:0] shift;
  input wire rd_en;
  input wire rd_all;
  input wire [1:0] rd_bank;
  input wire [RW-1:0] rd_row;
  output wire [4*2*ZW-1:0] rd_quad;
  input wire col_en;
  input wire [2:0] col_leg;
  input wire fire;
  input wire out_load;
  input wire [TW-1:0] tw_i;
  input wire [TW-1:0] tw_q;
  input wire wr_en;
  input wire [1:0] wr_bank;
  input wire [RW-1:0] wr_row;
  input wire in_we;
  input wire [1:0] in_bank;
  input wire [RW-1:0] in_row;
  input wire [2*ZW-1:0] in_data;

  // SYMBOL MEMORY
  reg [2*ZW-1:0] wr_data;

  // Four banks, one per quarter of every allocation, so the readout takes four samples a cycle.
  wire [1:0] ram_wbank = wr_en ? wr_bank : in_bank;
  wire [RW-1:0] ram_waddr = wr_en ? wr_row : in_row;
  wire [2*ZW-1:0] ram_wdata = wr_en ? wr_data : in_data;
  reg [1:0] rd_bank_q;

  genvar b;
  generate
    for (b = 0; b < CM_TPD_BANKS; b = b + 1) begin : g_bank
      cm_ram_2p #(
          .WIDTH (2 * ZW),
          .DEPTH (CM_TPD_ROWS),
          .ADDR_W(RW)
      ) u_store (
          .clk  (clk),
          .we   ((wr_en || in_we) && (ram_wbank == b)),
          .waddr(ram_waddr),
          .wdata(ram_wdata),
          .re   (rd_all || (rd_en && (rd_bank == b))),
          .raddr(rd_row),
          .rdata(rd_quad[b*2*ZW+:2*ZW])
      );
    end
  endgenerate

  always @(posedge clk) begin
    rd_bank_q <= rd_bank;
  end

  wire [2*ZW-1:0] rd_data = rd_quad[rd_bank_q*2*ZW+:2*ZW];

  // COLLECTOR
  reg [2*ZW-1:0] col_q[0:4];

  always @(posedge clk) begin
    if (col_en) begin
      col_q[col_leg] <= rd_data;
    end
  end

  // STAGE A: BUTTERFLY INPUTS
  reg signed [ZW-1:0] a_i[0:4];
  reg signed [ZW-1:0] a_q[0:4];
  integer m;

  always @(posedge clk) begin
    if (fire) begin
      for (m = 0; m < 5; m = m + 1) begin
        a_i[m] <= col_q[m][ZW-1:0];
        a_q[m] <= col_q[m][2*ZW-1:ZW];
      end
    end
  end

  // STAGE B: FIRST SUMS
  reg signed [PW-1:0] p_i[0:4];
  reg signed [PW-1:0] p_q[0:4];

  function automatic signed [PW-1:0] ext;
    input signed [ZW-1:0] value;
    begin
      ext = {{(PW - ZW) {value[ZW-1]}}, value};
    end
  endfunction

  function automatic [5*PW-1:0] first_sums;
    input [1:0] r;
    input signed [ZW-1:0] x0;
    input signed [ZW-1:0] x1;
    input signed [ZW-1:0] x2;
    input signed [ZW-1:0] x3;
    input signed [ZW-1:0] x4;
    reg signed [PW-1:0] y0;
    reg signed [PW-1:0] y1;
    reg signed [PW-1:0] y2;
    reg signed [PW-1:0] y3;
    reg signed [PW-1:0] y4;
    begin
      y0 = ext(x0);
      y1 = {PW{1'b0}};
      y2 = {PW{1'b0}};
      y3 = {PW{1'b0}};
      y4 = {PW{1'b0}};
      case (r)
        CM_TPD_R2: begin
          y0 = ext(x0) + ext(x1);
          y1 = ext(x0) - ext(x1);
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
        end
        default: begin
          y1 = ext(x1) + ext(x4);
          y2 = ext(x2) + ext(x3);
          y3 = ext(x1) - ext(x4);
          y4 = ext(x2) - ext(x3);
        end
      endcase
      first_sums = {y4, y3, y2, y1, y0};
    end
  endfunction

  wire [5*PW-1:0] sums_i = first_sums(radix, a_i[0], a_i[1], a_i[2], a_i[3], a_i[4]);
  wire [5*PW-1:0] sums_q = first_sums(radix, a_q[0], a_q[1], a_q[2], a_q[3], a_q[4]);

  always @(posedge clk) begin
    for (m = 0; m < 5; m = m + 1) begin
      p_i[m] <= sums_i[m*PW+:PW];
      p_q[m] <= sums_q[m*PW+:PW];
    end
  end

  // STAGE C: CONSTANT PRODUCTS AND EXACT OUTPUTS
  // Products k = 0 .. 7 are Kc1 S1, Kc2 S2, Kc2 S1, Kc1 S2, Ks1 D1, Ks2 D2, Ks2 D1, Ks1 D2;
  // radix 3 uses only k = 4, as K3 D.
  reg signed [MW-1:0] c_i[0:7];
  reg signed [MW-1:0] c_q[0:7];
  reg signed [UW-1:0] h_i[0:3];
  reg signed [UW-1:0] h_q[0:3];

  wire r5 = (radix == CM_TPD_R5);
  wire r3 = (radix == CM_TPD_R3);
  wire r4 = (radix == CM_TPD_R4);
  wire r2 = (radix == CM_TPD_R2);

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
    c_i[6] <= r5 ? cmul(CM_TPD_KS2, p_i[3]) : {MW{1'b0}};
    c_q[6] <= r5 ? cmul(CM_TPD_KS2, p_q[3]) : {MW{1'b0}};
    c_i[7] <= r5 ? cmul(CM_TPD_KS1, p_i[4]) : {MW{1'b0}};
    c_q[7] <= r5 ? cmul(CM_TPD_KS1, p_q[4]) : {MW{1'b0}};

    // h0 is u0 on every radix, h1 is u1 (radix 2, 4), T (radix 3) or 4 a0 (radix 5)
    if (r2) begin
      h_i[0] <= wide(p_i[0]) <<< 2;
      h_q[0] <= wide(p_q[0]) <<< 2;
      h_i[1] <= wide(p_i[1]) <<< 2;
      h_q[1] <= wide(p_q[1]) <<< 2;
    end else if (r4) begin
      h_i[0] <= (wide(p_i[0]) + wide(p_i[2])) <<< 2;
      h_q[0] <= (wide(p_q[0]) + wide(p_q[2])) <<< 2;
      h_i[1] <= (wide(p_i[1]) - wide(p_q[3])) <<< 2;
      h_q[1] <= (wide(p_q[1]) + wide(p_i[3])) <<< 2;
    end else if (r3) begin
      h_i[0] <= (wide(p_i[0]) + wide(p_i[1])) <<< 2;
      h_q[0] <= (wide(p_q[0]) + wide(p_q[1])) <<< 2;
      h_i[1] <= (wide(p_i[0]) <<< 2) - (wide(p_i[1]) <<< 1);
      h_q[1] <= (wide(p_q[0]) <<< 2) - (wide(p_q[1]) <<< 1);
    end else begin
      h_i[0] <= (wide(p_i[0]) + wide(p_i[1]) + wide(p_i[2])) <<< 2;
      h_q[0] <= (wide(p_q[0]) + wide(p_q[1]) + wide(p_q[2])) <<< 2;
      h_i[1] <= wide(p_i[0]) <<< 2;
      h_q[1] <= wide(p_q[0]) <<< 2;
    end
    h_i[2] <= (wide(p_i[0]) - wide(p_i[2])) <<< 2;
    h_q[2] <= (wide(p_q[0]) - wide(p_q[2])) <<< 2;
    h_i[3] <= (wide(p_i[1]) + wide(p_q[3])) <<< 2;
    h_q[3] <= (wide(p_q[1]) - wide(p_i[3])) <<< 2;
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
  reg signed [UW-1:0] u_i[0:4];
  reg signed [UW-1:0] u_q[0:4];

  wire signed [UW-1:0] plus1_i = g_i[1] + d_i[0] - d_q[2];
  wire signed [UW-1:0] plus1_q = g_q[1] + d_q[0] + d_i[2];
  wire signed [UW-1:0] minus1_i = g_i[1] + d_i[0] + d_q[2];
  wire signed [UW-1:0] minus1_q = g_q[1] + d_q[0] - d_i[2];
  wire signed [UW-1:0] plus2_i = g_i[1] + d_i[1] - d_q[3];
  wire signed [UW-1:0] plus2_q = g_q[1] + d_q[1] + d_i[3];
  wire signed [UW-1:0] minus2_i = g_i[1] + d_i[1] + d_q[3];
  wire signed [UW-1:0] minus2_q = g_q[1] + d_q[1] - d_i[3];

  always @(posedge clk) begin
    u_i[0] <= g_i[0];
    u_q[0] <= g_q[0];
    u_i[4] <= minus1_i;
    u_q[4] <= minus1_q;
    case (radix)
      CM_TPD_R3: begin
        u_i[1] <= plus1_i;
        u_q[1] <= plus1_q;
        u_i[2] <= minus1_i;
        u_q[2] <= minus1_q;
        u_i[3] <= minus1_i;
        u_q[3] <= minus1_q;
      end
      CM_TPD_R5: begin
        u_i[1] <= plus1_i;
        u_q[1] <= plus1_q;
        u_i[2] <= plus2_i;
        u_q[2] <= plus2_q;
        u_i[3] <= minus2_i;
        u_q[3] <= minus2_q;
      end
      default: begin
        u_i[1] <= g_i[1];
        u_q[1] <= g_q[1];
        u_i[2] <= g_i[2];
        u_q[2] <= g_q[2];
        u_i[3] <= g_i[3];
        u_q[3] <= g_q[3];
      end
    endcase
  end

  // OUTPUT SHIFT REGISTER
  reg signed [UW-1:0] o_i[0:4];
  reg signed [UW-1:0] o_q[0:4];

  always @(posedge clk) begin
    for (n = 0; n < 5; n = n + 1) begin
      if (out_load) begin
        o_i[n] <= u_i[n];
        o_q[n] <= u_q[n];
      end else if (n < 4) begin
        o_i[n] <= o_i[n+1];
        o_q[n] <= o_q[n+1];
      end
    end
  end

  // TWIDDLE PRODUCTS
  reg signed [XW-1:0] x_ii;
  reg signed [XW-1:0] x_qq;
  reg signed [XW-1:0] x_iq;
  reg signed [XW-1:0] x_qi;

  always @(posedge clk) begin
    x_ii <= o_i[0] * $signed(tw_i);
    x_qq <= o_q[0] * $signed(tw_q);
    x_iq <= o_i[0] * $signed(tw_q);
    x_qi <= o_q[0] * $signed(tw_i);
  end

  // SCALE, ROUND AND SATURATE
  function automatic [ZW-1:0] scale;
    input signed [XW-1:0] x;
    input signed [XW-1:0] y;
    input sub;
    input [1:0] s;
    reg signed [XW:0] total;
    reg signed [XW:0] shifted;
    begin
      total   = sub ? ({x[XW-1], x} - {y[XW-1], y}) : ({x[XW-1], x} + {y[XW-1], y});
      total   = total + ({{XW{1'b0}}, 1'b1} <<< (5'd17 + {3'd0, s}));
      shifted = total >>> (5'd18 + {3'd0, s});
      if (shifted > $signed({{(XW - ZW + 2) {1'b0}}, {(ZW - 1) {1'b1}}})) begin
        scale = {1'b0, {(ZW - 1) {1'b1}}};
      end else if (shifted < -$signed({{(XW - ZW + 1) {1'b0}}, 1'b1, {(ZW - 1) {1'b0}}})) begin
        scale = {1'b1, {(ZW - 1) {1'b0}}};
      end else begin
        scale = shifted[ZW-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    wr_data <= {scale(x_iq, x_qi, 1'b0, shift), scale(x_ii, x_qq, 1'b1, shift)};
  end

endmodule
