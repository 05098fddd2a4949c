module cm_demap_sva #(
    parameter integer OUT_W = 64
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,

    input wire             comb_x_valid,
    input wire             comb_x_ready,
    input wire [      1:0] comb_x_kind,
    input wire             dm_llr_valid,
    input wire             dm_llr_ready,
    input wire [      1:0] dm_llr_kind,
    input wire [OUT_W-1:0] skid_item,

    input wire       job_push,
    input wire       job_room_ok,
    input wire       head_pop,
    input wire       head_valid,
    input wire [1:0] half_busy_q,
    input wire       grid_data,
    input wire       grid_half,
    input wire       buf_re,
    input wire [4:0] buf_raddr
);

  localparam [1:0] HEAD = 2'd0;
  localparam [1:0] SIDE = 2'd1;
  localparam [1:0] DATA = 2'd2;

  // Counters jump at a clear, so checks that look back skip the two cycles after it.
  reg [1:0] cleared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 2'b11;
    end else begin
      cleared_q <= {cleared_q[0], ctl_clear};
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || cleared_q != 2'b00);

  // HANDSHAKES
  llr_stable :
  assert property (dm_llr_valid && !dm_llr_ready |=> dm_llr_valid && $stable(skid_item));

  // NOTHING TAKEN IN RESET OR IN THE CLEAR CYCLE
  // A two-state random start can hold the synchronized reset asserted from time zero.
  // Its registers then see no reset edge and clear only at the first clock edge, so the
  // reset checks start at the second edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) after_first_edge <= 1'b1;

  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      after_first_edge && ((!rst_n && $past(!rst_n)) || ctl_clear) |-> !comb_x_ready);
  valid_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) after_first_edge && !rst_n && $past(!rst_n)
      |-> !dm_llr_valid);

  // QUEUES AND BUFFER HALVES
  job_never_full :
  assert property (job_push |-> job_room_ok);
  head_available :
  assert property (head_pop |-> head_valid);
  write_to_busy_half :
  assert property (grid_data |-> half_busy_q[grid_half]);
  read_from_busy_half :
  assert property (buf_re |-> half_busy_q[buf_raddr[4]]);
  job_never_full_f :
  assert property (@(posedge clk) !rst_n || ctl_clear || !job_push || job_room_ok);

  // COUNTS
  reg [4:0] in_data_q;
  reg [4:0] out_data_q;

  wire in_fire = comb_x_valid && comb_x_ready;
  wire out_fire = dm_llr_valid && dm_llr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_data_q  <= 5'd0;
      out_data_q <= 5'd0;
    end else if (ctl_clear) begin
      in_data_q  <= 5'd0;
      out_data_q <= 5'd0;
    end else begin
      if (in_fire && comb_x_kind == DATA) begin
        in_data_q <= in_data_q + 5'd1;
      end else if (in_fire && comb_x_kind == SIDE) begin
        in_data_q <= 5'd0;
      end
      if (out_fire && dm_llr_kind == DATA) begin
        out_data_q <= out_data_q + 5'd1;
      end else if (out_fire && dm_llr_kind == SIDE) begin
        out_data_q <= 5'd0;
      end
    end
  end

  in_side_after_12 :
  assert property (in_fire && comb_x_kind == SIDE |-> in_data_q == 5'd12);
  out_side_after_12 :
  assert property (out_fire && dm_llr_kind == SIDE |-> out_data_q == 5'd12);
  out_data_at_most_12 :
  assert property (out_fire && dm_llr_kind == DATA |-> out_data_q < 5'd12);
  out_head_between_symbols :
  assert property (out_fire && dm_llr_kind == HEAD |-> out_data_q == 5'd0);

endmodule

// Chunk demapper: handshakes and exactly one side item after each chunk's data items.
module cm_demap_tp_sva #(
    parameter integer OUT_W = 64
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,

    input wire             tpd_x_valid,
    input wire             tpd_x_ready,
    input wire [      1:0] tpd_x_kind,
    input wire [     63:0] tpd_x_chk,
    input wire             dt_llr_valid,
    input wire             dt_llr_ready,
    input wire [      1:0] dt_llr_kind,
    input wire [     63:0] dt_llr_chk,
    input wire [OUT_W-1:0] skid_item
);

  localparam [1:0] HEAD = 2'd0;
  localparam [1:0] SIDE = 2'd1;
  localparam [1:0] DATA = 2'd2;

  // Counters jump at a clear, so checks that look back skip the two cycles after it.
  reg [1:0] cleared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 2'b11;
    end else begin
      cleared_q <= {cleared_q[0], ctl_clear};
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctl_clear || cleared_q != 2'b00);

  llr_stable :
  assert property (dt_llr_valid && !dt_llr_ready |=> dt_llr_valid && $stable(skid_item));
  // A two-state random start can hold the synchronized reset asserted from time zero.
  // Its registers then see no reset edge and clear only at the first clock edge, so the
  // reset checks start at the second edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) after_first_edge <= 1'b1;

  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      after_first_edge && ((!rst_n && $past(!rst_n)) || ctl_clear) |-> !tpd_x_ready);

  reg [12:0] expect_q;
  reg [12:0] seen_q;
  reg open_q;

  wire out_fire = dt_llr_valid && dt_llr_ready;
  wire [8:0] prbs = dt_llr_chk[54:46];
  wire [12:0] items = ({prbs, 3'b000} + {1'b0, prbs, 2'b00} + 13'd7) >> 3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= 13'd0;
      seen_q   <= 13'd0;
      open_q   <= 1'b0;
    end else if (ctl_clear) begin
      expect_q <= 13'd0;
      seen_q   <= 13'd0;
      open_q   <= 1'b0;
    end else if (out_fire) begin
      if (dt_llr_kind == HEAD) begin
        expect_q <= items;
        seen_q   <= 13'd0;
        open_q   <= 1'b1;
      end else if (dt_llr_kind == DATA) begin
        seen_q <= seen_q + 13'd1;
      end else if (dt_llr_kind == SIDE) begin
        open_q <= 1'b0;
      end
    end
  end

  side_closes_chunk :
  assert property (out_fire && dt_llr_kind == SIDE |-> open_q && seen_q == expect_q);
  data_inside_chunk :
  assert property (out_fire && dt_llr_kind == DATA |-> open_q && seen_q < expect_q);
  head_after_side :
  assert property (out_fire && dt_llr_kind == HEAD |-> !open_q);

endmodule

bind cm_demap cm_demap_sva #(
    .OUT_W(OUT_W)
) u_cm_demap_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_clear   (ctl_clear),
    .comb_x_valid(comb_x_valid),
    .comb_x_ready(comb_x_ready),
    .comb_x_kind (comb_x_kind),
    .dm_llr_valid(dm_llr_valid),
    .dm_llr_ready(dm_llr_ready),
    .dm_llr_kind (dm_llr_kind),
    .skid_item   (skid_item),
    .job_push    (job_push),
    .job_room_ok (job_room_ok),
    .head_pop    (head_pop),
    .head_valid  (head_valid),
    .half_busy_q (half_busy_q),
    .grid_data   (grid_data),
    .grid_half   (grid_half),
    .buf_re      (buf_re),
    .buf_raddr   (buf_raddr)
);

bind cm_demap_tp cm_demap_tp_sva #(
    .OUT_W(OUT_W)
) u_cm_demap_tp_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_clear   (ctl_clear),
    .tpd_x_valid (tpd_x_valid),
    .tpd_x_ready (tpd_x_ready),
    .tpd_x_kind  (tpd_x_kind),
    .tpd_x_chk   (tpd_x_chk),
    .dt_llr_valid(dt_llr_valid),
    .dt_llr_ready(dt_llr_ready),
    .dt_llr_kind (dt_llr_kind),
    .dt_llr_chk  (dt_llr_chk),
    .skid_item   (skid_item)
);
