/* verilator lint_off SYNCASYNCNET */
module cm_gram_sva #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64,
    parameter integer INFO_W   = 135
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        ctl_clear,
    input wire                        sol_adv,
    input wire                        cond_hset_valid,
    input wire                        cond_hset_ready,
    input wire [          INFO_W-1:0] cond_hset_info,
    input wire                        gram_hrd_en,
    input wire [                 2:0] gram_hrd_set,
    input wire [$clog2(ANTENNAS)-1:0] gram_hrd_ant,
    input wire                        gram_a_valid,
    input wire                        gram_a_ready,
    input wire [                 1:0] gram_a_kind,
    input wire [          INFO_W-1:0] gram_a_info,
    input wire [        LAYERS*8-1:0] gram_a_dexp,
    input wire [       LAYERS*32-1:0] gram_a_load,
    input wire [       LAYERS*64-1:0] gram_a_data
);

  localparam integer NL = LAYERS;
  localparam integer LAST_ROW_I = ANTENNAS - 1;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer ERASE_BIT = 3 + 27;  // tag erase bit inside the set record
  localparam [7:0] LAST_ITEM = LAYERS[7:0];
  localparam [ANT_W:0] LAST_ROW = LAST_ROW_I[ANT_W:0];
  localparam [1:0] KIND_HEAD = 2'd0;
  localparam [1:0] KIND_DATA = 2'd2;

  wire a_take = gram_a_valid && gram_a_ready && sol_adv;
  wire set_take = cond_hset_valid && cond_hset_ready;

  // CHECKER-SIDE STATE
  // Items seen of the current output set, rows read of the current set, and the records of
  // sets taken but not yet out, in order.
  reg [7:0] item_q;
  reg [ANT_W:0] row_q;
  reg [2:0] row_set_q;
  reg reading_q;
  reg [INFO_W-1:0] taken_q[0:3];
  reg [2:0] taken_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q        <= 8'd0;
      row_q         <= {(ANT_W + 1) {1'b0}};
      reading_q     <= 1'b0;
      taken_count_q <= 3'd0;
    end else if (ctl_clear) begin
      item_q        <= 8'd0;
      row_q         <= {(ANT_W + 1) {1'b0}};
      reading_q     <= 1'b0;
      taken_count_q <= 3'd0;
    end else begin
      if (a_take) begin
        item_q <= (item_q == LAST_ITEM) ? 8'd0 : item_q + 8'd1;
      end
      if (gram_hrd_en) begin
        reading_q <= (row_q != LAST_ROW);
        row_q     <= (row_q == LAST_ROW) ? {(ANT_W + 1) {1'b0}} : row_q + 1'b1;
        row_set_q <= gram_hrd_set;
      end
      case ({
        set_take, a_take && (item_q == LAST_ITEM)
      })
        2'b10: begin
          taken_q[taken_count_q[1:0]] <= cond_hset_info;
          taken_count_q <= taken_count_q + 3'd1;
        end
        2'b01: begin
          taken_q[0] <= taken_q[1];
          taken_q[1] <= taken_q[2];
          taken_q[2] <= taken_q[3];
          taken_count_q <= taken_count_q - 3'd1;
        end
        2'b11: begin
          taken_q[0] <= taken_q[1];
          taken_q[1] <= taken_q[2];
          taken_q[2] <= taken_q[3];
          taken_q[taken_count_q[1:0]-2'd1] <= cond_hset_info;
        end
        default: begin
        end
      endcase
    end
  end

  // A clear ends every transfer in flight, so properties that span it are dropped.
  reg clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= ctl_clear;
    end
  end

  // HANDSHAKES
  a_hset_ready_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !sol_adv |-> !cond_hset_ready);
  // A two-state random start can hold the synchronized reset asserted from time zero.
  // Its registers then see no reset edge and clear only at the first clock edge, so the
  // reset checks start at the second edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) after_first_edge <= 1'b1;

  // Before the first edge in reset the registers are still unknown, so only a definite
  // one counts.
  a_hset_ready_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |->
      (cond_hset_ready !== 1'b1) && (gram_a_valid !== 1'b1));
  a_a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      (gram_a_valid && !(gram_a_ready && sol_adv)) |=>
      (gram_a_valid && $stable(
      gram_a_kind
  ) && $stable(
      gram_a_info
  ) && $stable(
      gram_a_data
  ) && $stable(
      gram_a_dexp
  ) && $stable(
      gram_a_load
  )));

  // FREEZE
  a_freeze_reads :
  assert property (@(posedge clk) disable iff (!rst_n) !sol_adv |-> !gram_hrd_en);
  a_freeze_outputs :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      !sol_adv |=> ($stable(
      gram_a_valid
  ) && $stable(
      gram_a_kind
  ) && $stable(
      gram_a_data
  ) && $stable(
      gram_a_info
  )));
  a_freeze_outputs_f :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q) ($past(
      !sol_adv
  ) && $past(
      rst_n
  ) && !$past(
      ctl_clear
  )) ? (gram_a_valid == $past(
      gram_a_valid
  )) : 1'b1);

  // ITEM COUNTS
  a_kind_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_a_valid |-> (gram_a_kind == ((item_q == 8'd0) ? KIND_HEAD : KIND_DATA)));
  a_kind_order_f :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gram_a_valid || (gram_a_kind == ((item_q == 8'd0) ? KIND_HEAD : KIND_DATA)));
  a_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gram_a_valid && (item_q != 8'd0)) |->
      ((gram_a_data >> (64 * item_q)) == {(NL * 64) {1'b0}}));

  // ROW READS
  // Rows of one set are read in order 0 to NA - 1 and a set is read whole before the next.
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_hrd_en |-> (gram_hrd_ant == row_q[ANT_W-1:0]));
  a_rows_same_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gram_hrd_en && reading_q) |-> (gram_hrd_set == row_set_q));

  // SET ORDER
  a_set_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || clear_q)
      (gram_a_valid && (item_q == 8'd0)) |-> (taken_count_q != 3'd0) &&
      (gram_a_info == taken_q[0]));
  a_erased_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gram_a_valid && gram_a_info[ERASE_BIT] && (item_q != 8'd0)) |->
      (gram_a_data == ({{(NL * 64 - 32) {1'b0}}, 32'h0040_0000} << (64 * (item_q - 1)))));
  c_freeze_with_output :
  cover property (@(posedge clk) disable iff (!rst_n) gram_a_valid && !sol_adv);

endmodule

bind cm_gram cm_gram_sva #(
    .LAYERS  (LAYERS),
    .ANTENNAS(ANTENNAS),
    .INFO_W  (CM_INFO_IRC_W)
) u_cm_gram_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_clear      (ctl_clear),
    .sol_adv        (sol_adv),
    .cond_hset_valid(cond_hset_valid),
    .cond_hset_ready(cond_hset_ready),
    .cond_hset_info (cond_hset_info),
    .gram_hrd_en    (gram_hrd_en),
    .gram_hrd_set   (gram_hrd_set),
    .gram_hrd_ant   (gram_hrd_ant),
    .gram_a_valid   (gram_a_valid),
    .gram_a_ready   (gram_a_ready),
    .gram_a_kind    (gram_a_kind),
    .gram_a_info    (gram_a_info),
    .gram_a_dexp    (gram_a_dexp),
    .gram_a_load    (gram_a_load),
    .gram_a_data    (gram_a_data)
);
