// CP-OFDM chunk images: four slots in flops, each with its burst planner, offered as one write source.
module cm_wr_img #(
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    ctl_clear,
    img_valid,
    img_full,
    img_addr,
    img_bytes,
    img_ctx,
    img_alloc,
    img_data,
    req_valid,
    req_addr,
    req_len,
    req_tag,
    grant,
    take,
    beat_data,
    beat_strb,
    busy
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tab.vh"
  `include "cm_wr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;

  // CHUNK IMAGE
  input wire img_valid;
  output wire img_full;
  input wire [39:0] img_addr;
  input wire [14:0] img_bytes;
  input wire [WR_CTX_W-1:0] img_ctx;
  input wire [4:0] img_alloc;
  input wire [(384+ANTENNAS)*8-1:0] img_data;

  // WRITE SOURCE
  output wire req_valid;
  output wire [39:0] req_addr;
  output wire [8:0] req_len;
  output wire [WR_TAG_W-1:0] req_tag;
  input wire grant;
  input wire take;
  output wire [8*ANTENNAS-1:0] beat_data;
  output wire [ANTENNAS-1:0] beat_strb;
  output wire busy;

  localparam integer BEAT = ANTENNAS;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer IMG_W = (384 + BEAT) * 8;
  localparam integer IMG_BEATS = (384 + BEAT + BEAT - 1) / BEAT;
  localparam integer IDX_W = $clog2(IMG_BEATS + 1);
  localparam integer NIMG = WR_IMG_SLOTS;
  localparam integer IMG_PTR_W = $clog2(NIMG);

  // IMAGE SLOTS
  reg [NIMG*IMG_W-1:0] img_q;  // chunk images in flops
  reg [      NIMG-1:0] img_full_q;
  reg [  WR_CTX_W-1:0] img_ctx_q                                  [0:NIMG-1];
  reg [           4:0] img_alloc_q                                [0:NIMG-1];
  reg [ IMG_PTR_W-1:0] img_wr_q;
  reg [ IMG_PTR_W-1:0] img_rd_q;  // slot whose beats are pushed
  reg [ IMG_PTR_W-1:0] img_gr_q;  // slot whose bursts are offered

  assign img_full = img_full_q[img_wr_q];
  wire                  img_load = img_valid && !img_full_q[img_wr_q];

  // one planner per image slot, so the next chunk is ready when a burst ends
  wire [      NIMG-1:0] pl_idle;
  wire [      NIMG-1:0] pl_req_valid;
  wire [   NIMG*40-1:0] pl_req_addr;
  wire [    NIMG*9-1:0] pl_req_len;
  wire [      NIMG-1:0] pl_req_last;
  wire [      NIMG-1:0] pl_beat_valid;
  wire [NIMG*IDX_W-1:0] pl_beat_idx;
  wire [ NIMG*BEAT-1:0] pl_beat_strb;
  wire [      NIMG-1:0] pl_beat_end;

  genvar gp;
  generate
    for (gp = 0; gp < NIMG; gp = gp + 1) begin : g_plan
      localparam [IMG_PTR_W-1:0] SLOT = gp;
      cm_wr_burst #(
          .BEAT   (BEAT),
          .MAXLEN (WR_CP_MAX_BEATS),
          .BYTES_W(15),
          .IDX_W  (IDX_W)
      ) u_burst (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (ctl_clear),
          .load      (img_load && (img_wr_q == SLOT)),
          .load_addr (img_addr),
          .load_bytes(img_bytes),
          .grant     (grant && (img_gr_q == SLOT)),
          .take      (take && (img_rd_q == SLOT)),
          .idle      (pl_idle[gp]),
          .req_valid (pl_req_valid[gp]),
          .req_addr  (pl_req_addr[gp*40+:40]),
          .req_len   (pl_req_len[gp*9+:9]),
          .req_last  (pl_req_last[gp]),
          .beat_valid(pl_beat_valid[gp]),
          .beat_idx  (pl_beat_idx[gp*IDX_W+:IDX_W]),
          .beat_strb (pl_beat_strb[gp*BEAT+:BEAT]),
          .beat_end  (pl_beat_end[gp])
      );
    end
  endgenerate

  wire [IMG_PTR_W-1:0] rd_sel = img_rd_q;
  wire img_done = take && pl_beat_end[rd_sel];
  wire [IMG_PTR_W-1:0] gr_sel = img_gr_q;
  wire img_granted = grant && pl_req_last[gr_sel];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      img_full_q <= {NIMG{1'b0}};
      img_wr_q   <= {IMG_PTR_W{1'b0}};
      img_rd_q   <= {IMG_PTR_W{1'b0}};
      img_gr_q   <= {IMG_PTR_W{1'b0}};
    end else if (ctl_clear) begin
      img_full_q <= {NIMG{1'b0}};
      img_wr_q   <= {IMG_PTR_W{1'b0}};
      img_rd_q   <= {IMG_PTR_W{1'b0}};
      img_gr_q   <= {IMG_PTR_W{1'b0}};
    end else begin
      if (img_load) begin
        img_full_q[img_wr_q] <= 1'b1;
        img_wr_q <= img_wr_q + 1'b1;
      end
      if (img_done) begin
        img_full_q[img_rd_q] <= 1'b0;
        img_rd_q <= img_rd_q + 1'b1;
      end
      if (img_granted) begin
        img_gr_q <= img_gr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (img_load) begin
      img_q[img_wr_q*IMG_W+:IMG_W] <= img_data;
      img_ctx_q[img_wr_q] <= img_ctx;
      img_alloc_q[img_wr_q] <= img_alloc;
    end
  end

  // SOURCE OUTPUTS
  wire [IDX_W-1:0] out_idx = pl_beat_idx[rd_sel*IDX_W+:IDX_W];
  wire [IMG_W-1:0] out_img = img_q[rd_sel*IMG_W+:IMG_W];
  wire [(1<<IDX_W)*DW-1:0] out_all = {{((1 << IDX_W) * DW - IMG_W) {1'b0}}, out_img};

  assign req_valid = img_full_q[gr_sel] && pl_req_valid[gr_sel];
  assign req_addr = pl_req_addr[gr_sel*40+:40];
  assign req_len = pl_req_len[gr_sel*9+:9];
  assign req_tag = {pl_req_last[gr_sel], WR_SRC_CP[2:0], img_ctx_q[gr_sel], img_alloc_q[gr_sel]};
  assign beat_data = out_all[out_idx*DW+:DW];
  assign beat_strb = pl_beat_strb[rd_sel*BEAT+:BEAT];
  assign busy = (img_full_q != {NIMG{1'b0}});

  wire unused = ^{pl_idle, pl_beat_valid};

endmodule
