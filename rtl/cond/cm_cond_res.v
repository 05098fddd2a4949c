// Residual path: group sums in two copies, virtual columns and residual power.
module cm_cond_res #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    acc_start,
    acc_buf,
    acc_kv,
    acc_gm,
    acc_gexp,
    acc_factor,
    acc_shift,
    acc_exp,
    acc_live,
    acc_valid,
    acc_data,
    acc_done,
    acc_vexp_flat,
    acc_vlive,
    pow_valid,
    pow_pres,
    pow_pa,
    vc_buf,
    vc_gm,
    vc_gexp,
    vc_factor,
    vc_shift,
    vc_exp,
    vc_live,
    vc_valid,
    vc_group,
    vc_qtr,
    vc_dexp,
    vc_out_valid,
    vc_out_group,
    vc_out_qtr,
    vc_out_data
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NA = ANTENNAS;
  localparam integer Q = ANTENNAS / 4;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer C_W = CM_COND_C_W;
  localparam integer GROUPS = 12;
  localparam integer U_W = 20;
  localparam integer SUM_W = Q * 2 * U_W;
  localparam integer PART_W = (CM_COND_W2_W + CM_COND_PARTS - 1) / CM_COND_PARTS;
  localparam integer SP_W = PART_W + $clog2(12 * NA);  // part of the residual power
  localparam integer SRES_W = CM_COND_PARTS * SP_W;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // INTAKE, FIRST PASS
  input wire acc_start;
  input wire acc_buf;
  input wire [3:0] acc_kv;
  input wire [15:0] acc_gm;
  input wire [5:0] acc_gexp;
  input wire [NA*16-1:0] acc_factor;
  input wire [NA*C_W-1:0] acc_shift;
  input wire [NA*4-1:0] acc_exp;
  input wire [NA-1:0] acc_live;
  input wire acc_valid;
  input wire [DW-1:0] acc_data;
  output wire acc_done;
  output wire [GROUPS*8-1:0] acc_vexp_flat;
  output wire acc_vlive;
  output wire pow_valid;
  output wire [CM_COND_PRES_W-1:0] pow_pres;
  output wire [31:0] pow_pa;

  // VIRTUAL COLUMNS, SECOND PASS
  input wire vc_buf;
  input wire [15:0] vc_gm;
  input wire [5:0] vc_gexp;
  input wire [NA*16-1:0] vc_factor;
  input wire [NA*C_W-1:0] vc_shift;
  input wire [NA*4-1:0] vc_exp;
  input wire [NA-1:0] vc_live;
  input wire vc_valid;
  input wire [3:0] vc_group;
  input wire [1:0] vc_qtr;
  input wire [7:0] vc_dexp;
  output wire vc_out_valid;
  output wire [3:0] vc_out_group;
  output wire [1:0] vc_out_qtr;
  output wire [DW-1:0] vc_out_data;

  genvar g;

  // INTAKE
  wire acc_re;
  wire [5:0] acc_raddr;
  wire [SUM_W-1:0] acc_rdata;
  wire acc_we;
  wire [5:0] acc_waddr;
  wire [SUM_W-1:0] acc_wdata;
  wire [SRES_W-1:0] acc_sres;

  cm_cond_racc #(
      .ANTENNAS(ANTENNAS)
  ) u_racc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .start    (acc_start),
      .kv       (acc_kv),
      .gm       (acc_gm),
      .gexp     (acc_gexp),
      .factor   (acc_factor),
      .shift    (acc_shift),
      .res_exp  (acc_exp),
      .live     (acc_live),
      .in_valid (acc_valid),
      .in_data  (acc_data),
      .sum_re   (acc_re),
      .sum_raddr(acc_raddr),
      .sum_rdata(acc_rdata),
      .sum_we   (acc_we),
      .sum_waddr(acc_waddr),
      .sum_wdata(acc_wdata),
      .done     (acc_done),
      .sres     (acc_sres),
      .vexp_flat(acc_vexp_flat),
      .vlive    (acc_vlive)
  );

  cm_cond_rpow #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_rpow (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (acc_done),
      .in_read  (1'b1),
      .in_sres  (acc_sres),
      .in_live  (acc_live),
      .out_valid(pow_valid),
      .out_pres (pow_pres),
      .out_pa   (pow_pa)
  );

  // GROUP SUM STORE
  // The intake and the second pass must work on different copies, because each copy has
  // a single read port.
  wire vc_re;
  wire [5:0] vc_raddr;
  wire [SUM_W-1:0] vc_rdata;
  wire [SUM_W-1:0] copy_rdata[0:1];
  reg acc_buf_q;
  reg vc_buf_q;

  always @(posedge clk) begin
    acc_buf_q <= acc_buf;
    vc_buf_q  <= vc_buf;
  end

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_copy
      localparam [0:0] COPY = g;
      wire acc_read = acc_re && (acc_buf == COPY);
      wire vc_read = vc_re && (vc_buf == COPY);
      wire [5:0] copy_raddr = vc_read ? vc_raddr : acc_raddr;

      cm_ram_2p #(
          .WIDTH(SUM_W),
          .DEPTH(GROUPS * 4)
      ) u_sum (
          .clk  (clk),
          .we   (acc_we && (acc_buf == COPY)),
          .waddr(acc_waddr),
          .wdata(acc_wdata),
          .re   (acc_read || vc_read),
          .raddr(copy_raddr),
          .rdata(copy_rdata[g])
      );
    end
  endgenerate

  assign acc_rdata = copy_rdata[acc_buf_q];
  assign vc_rdata  = copy_rdata[vc_buf_q];

  // VIRTUAL COLUMNS
  cm_cond_vcol #(
      .ANTENNAS(ANTENNAS)
  ) u_vcol (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .gm       (vc_gm),
      .gexp     (vc_gexp),
      .factor   (vc_factor),
      .shift    (vc_shift),
      .res_exp  (vc_exp),
      .live     (vc_live),
      .in_valid (vc_valid),
      .in_group (vc_group),
      .in_qtr   (vc_qtr),
      .in_dexp  (vc_dexp),
      .sum_re   (vc_re),
      .sum_raddr(vc_raddr),
      .sum_rdata(vc_rdata),
      .out_valid(vc_out_valid),
      .out_group(vc_out_group),
      .out_qtr  (vc_out_qtr),
      .out_data (vc_out_data)
  );

endmodule
