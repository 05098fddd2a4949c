module cm_tpd_sva (
    input wire clk,
    input wire rst_n,
    input wire ctl_clear,

    input wire         comb_t_valid,
    input wire         comb_t_ready,
    input wire         tpd_x_valid,
    input wire         tpd_x_ready,
    input wire [  1:0] tpd_x_kind,
    input wire [ 63:0] tpd_x_chk,
    input wire [255:0] tpd_x_data,
    input wire [  1:0] tpd_bank_busy,

    input wire        in_req,
    input wire        in_ack,
    input wire [ 2:0] in_bank,
    input wire [ 8:0] in_row,
    input wire [ 3:0] in_lane,
    input wire [ 7:0] wr_en,
    input wire [ 7:0] rd_en,
    input wire [ 7:0] issue_banks,
    input wire [ 2:0] legs,
    input wire        re_valid,
    input wire        re_ready,
    input wire [11:0] re_addr,
    input wire [ 3:0] re_lane,
    input wire        issue,
    input wire        store_fenced,
    input wire        out_push,
    input wire        out_push_ready,
    input wire        issue_valid,
    input wire        readout_valid,
    input wire        done_valid,
    input wire        item_accept,
    input wire [ 7:0] items_left
);

  localparam [1:0] HEAD = 2'd0;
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
  out_stable :
  assert property (tpd_x_valid && !tpd_x_ready |=> tpd_x_valid && $stable(
      tpd_x_kind
  ) && $stable(
      tpd_x_chk
  ) && $stable(
      tpd_x_data
  ));
  re_held :
  assert property (re_valid && !re_ready |=> re_valid && $stable(re_addr) && $stable(re_lane));
  write_request_held :
  assert property (in_req && !in_ack |=> in_req && $stable(in_bank) && $stable(in_row) && $stable(in_lane));

  // NOTHING TAKEN IN RESET OR IN THE CLEAR CYCLE
  // A two-state random start can hold the synchronized reset asserted from time zero.
  // Its registers then see no reset edge and clear only at the first clock edge, so the
  // reset checks start at the second edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) after_first_edge <= 1'b1;

  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      after_first_edge && (!rst_n || ctl_clear) |-> !comb_t_ready);
  valid_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) after_first_edge && !rst_n && $past(!rst_n)
      |-> !tpd_x_valid);

  // STORE PORTS AND OUTPUT QUEUE
  one_writer_per_bank :
  assert property (in_ack |-> !wr_en[in_bank]);
  ack_only_on_request :
  assert property (in_ack |-> in_req);
  ack_when_bank_free :
  assert property (in_req && !wr_en[in_bank] |-> in_ack);
  transform_or_readout :
  assert property (!(issue_valid && readout_valid));

  // Every leg of a butterfly reads and, eight cycles later, writes a bank of its own.
  // Store writes taken before an allocation was picked land before its first read.
  no_issue_behind_fence :
  assert property (issue |-> !store_fenced);

  legs_in_own_banks :
  assert property (issue_valid |-> $countones(issue_banks) == legs);
  writes_in_own_banks :
  assert property (|wr_en |-> $countones(wr_en) == legs);
  queue_never_full :
  assert property (out_push |-> out_push_ready);

  // CHUNK FRAMING
  // A head announces ceil(12 N / 8) data items, and no head comes before they have passed.
  reg [9:0] items_left_q;
  wire out_fire = tpd_x_valid && tpd_x_ready;
  wire [8:0] head_prbs = tpd_x_chk[54:46];
  wire [12:0] head_res = {head_prbs, 3'b000} + {1'b0, head_prbs, 2'b00};
  wire [9:0] head_items = head_res[12:3] + {9'd0, |head_res[2:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_left_q <= 10'd0;
    end else if (ctl_clear) begin
      items_left_q <= 10'd0;
    end else if (out_fire) begin
      items_left_q <= (tpd_x_kind == HEAD) ? head_items : items_left_q - 10'd1;
    end
  end

  head_after_chunk :
  assert property (out_fire && tpd_x_kind == HEAD |-> items_left_q == 10'd0 && head_prbs != 9'd0);
  data_inside_chunk :
  assert property (out_fire && tpd_x_kind != HEAD |-> tpd_x_kind == DATA && items_left_q != 10'd0);

  // BANK OWNERSHIP
  busy_while_sending :
  assert property (tpd_x_valid |-> tpd_bank_busy[tpd_x_chk[0]]);
  busy_while_done :
  assert property (done_valid |-> |tpd_bank_busy);

  // Every item after a head is one of the PRB's announced items.
  item_announced :
  assert property (item_accept |-> items_left != 8'd0);

  // COVER
  stall_cover :
  cover property (in_req && !in_ack);
  backpressure_cover :
  cover property (tpd_x_valid && !tpd_x_ready);
  read_cover :
  cover property (|rd_en && readout_valid);
  shared_write_cover :
  cover property (in_ack && |wr_en);
  input_cover :
  cover property (comb_t_valid && comb_t_ready);

endmodule

bind cm_tpd cm_tpd_sva u_cm_tpd_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_clear     (ctl_clear),
    .comb_t_valid  (comb_t_valid),
    .comb_t_ready  (comb_t_ready),
    .tpd_x_valid   (tpd_x_valid),
    .tpd_x_ready   (tpd_x_ready),
    .tpd_x_kind    (tpd_x_kind),
    .tpd_x_chk     (tpd_x_chk),
    .tpd_x_data    (tpd_x_data),
    .tpd_bank_busy (tpd_bank_busy),
    .in_req        (in_req),
    .in_ack        (u_addr.in_ack),
    .in_bank       (in_bank),
    .in_row        (in_row),
    .in_lane       (u_addr.in_lane),
    .wr_en         (wr_en),
    .rd_en         (rd_en),
    .issue_banks   (u_seq.iss_en),
    .legs          (u_seq.u_pass.u_legs.legs),
    .re_valid      (re_valid),
    .re_ready      (re_ready),
    .re_addr       (re_addr),
    .re_lane       (re_lane),
    .issue         (u_seq.issue),
    .store_fenced  (store_fenced),
    .out_push      (u_out.push),
    .out_push_ready(u_out.fifo_in_ready),
    .issue_valid   (u_seq.iss_valid),
    .readout_valid (u_seq.ro_valid),
    .done_valid    (done_valid),
    .item_accept   (u_in.accept && !u_in.is_head),
    .items_left    (u_in.left_q)
);
