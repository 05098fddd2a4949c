// Descriptor and mask reads on manager C, returned in order.
module cm_fetch_drd #(
    parameter integer ANTENNAS = 64,
    parameter integer ADDR_W   = 40
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // REQUESTS
    input  wire              ctl_drd_valid,
    output wire              ctl_drd_ready,
    input  wire [ADDR_W-1:0] ctl_drd_addr,
    input  wire [      10:0] ctl_drd_bytes,

    // BURSTS
    output wire              req_valid,
    input  wire              req_ready,
    output wire [ADDR_W-1:0] req_addr,
    output wire [       7:0] req_len,
    output wire              req_final,

    // LANDED BEATS AND TIMEOUTS OF DESCRIPTOR BURSTS
    input wire                  beat_valid,
    input wire                  beat_last,
    input wire                  beat_final,
    input wire                  beat_err,
    input wire [8*ANTENNAS-1:0] beat_data,
    input wire                  tmo_valid,

    // RETURN
    output wire                  fet_drd_valid,
    output wire [8*ANTENNAS-1:0] fet_drd_data,
    output wire                  fet_drd_last,
    output wire                  fet_drd_err
);

  localparam integer DW = 8 * ANTENNAS;
  localparam integer BEAT_SHIFT = $clog2(ANTENNAS);
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CALC = 3'd1;
  localparam [2:0] ST_ISSUE = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_FILL = 3'd4;

  reg [       2:0] state_q;
  reg [ADDR_W-1:0] addr_q;
  reg [       8:0] left_q;  // beats of the request not yet issued
  reg [       8:0] burst_q;
  reg [       8:0] pend_q;  // beats of the current burst not yet returned
  reg              final_q;
  reg              err_q;

  // No request is taken in the cycle that reset ends.
  reg              run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // BEAT RANGE OF THE REQUEST
  wire [10:0] bytes_eff = (ctl_drd_bytes == 11'd0) ? 11'd1 : ctl_drd_bytes;
  wire [ADDR_W-1:0] end_addr = ctl_drd_addr + {{(ADDR_W - 11) {1'b0}}, bytes_eff} - 1'b1;
  wire [ADDR_W-1:0] first_beat = ctl_drd_addr >> BEAT_SHIFT;
  wire [8:0] span = end_addr[BEAT_SHIFT+:9] - ctl_drd_addr[BEAT_SHIFT+:9] + 1'b1;
  wire unused_end = ^end_addr;

  // NEXT ADDRESS
  // A burst never crosses a page, so only the page offset is added. The page number
  // plus one is formed in the length cycle, ahead of a burst that ends on the boundary.
  reg [ADDR_W-13:0] page_next_q;
  wire [12:0] page_sum = {1'b0, addr_q[11:0]} + ({4'd0, burst_q} << BEAT_SHIFT);
  wire [ADDR_W-1:0] addr_after = {page_sum[12] ? page_next_q : addr_q[ADDR_W-1:12], page_sum[11:0]};

  // BURST LENGTH
  wire [12:0] page_bytes = 13'd4096 - {1'b0, addr_q[11:0]};
  wire [12:0] page_beats = page_bytes >> BEAT_SHIFT;
  wire [8:0] cap_beats = (page_beats > 13'd256) ? 9'd256 : page_beats[8:0];
  wire [8:0] burst_beats = (left_q < cap_beats) ? left_q : cap_beats;

  wire take = run_q && (state_q == ST_IDLE) && ctl_drd_valid;
  wire req_fire = (state_q == ST_ISSUE) && req_ready;
  wire fill_beat = (state_q == ST_FILL);
  wire [8:0] pend_after = pend_q - {8'd0, beat_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      addr_q <= {ADDR_W{1'b0}};
      left_q <= 9'd0;
      burst_q <= 9'd0;
      page_next_q <= {(ADDR_W - 12) {1'b0}};
      pend_q <= 9'd0;
      final_q <= 1'b0;
      err_q <= 1'b0;
    end else if (clear) begin
      state_q <= ST_IDLE;
      err_q   <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (take) begin
            state_q <= ST_CALC;
            addr_q  <= first_beat << BEAT_SHIFT;
            left_q  <= span;
            err_q   <= 1'b0;
          end
        end
        ST_CALC: begin
          state_q     <= ST_ISSUE;
          burst_q     <= burst_beats;
          page_next_q <= addr_q[ADDR_W-1:12] + 1'b1;
        end
        ST_ISSUE: begin
          if (req_fire) begin
            state_q <= ST_WAIT;
            addr_q  <= addr_after;
            left_q  <= left_q - burst_q;
            pend_q  <= burst_q;
            final_q <= (left_q == burst_q);
          end
        end
        ST_WAIT: begin
          if (beat_valid && beat_err) begin
            err_q <= 1'b1;
          end
          if (tmo_valid) begin
            // The hung burst's remaining beats are sent as zeros, its late data is
            // dropped by the tracker.
            err_q   <= 1'b1;
            pend_q  <= pend_after;
            state_q <= (pend_after == 9'd0) ? (final_q ? ST_IDLE : ST_CALC) : ST_FILL;
          end else if (beat_valid) begin
            pend_q <= pend_after;
            if (beat_last) begin
              state_q <= final_q ? ST_IDLE : ST_CALC;
            end
          end
        end
        ST_FILL: begin
          pend_q <= pend_q - 1'b1;
          if (pend_q == 9'd1) begin
            state_q <= final_q ? ST_IDLE : ST_CALC;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign ctl_drd_ready = run_q && (state_q == ST_IDLE);
  assign req_valid = (state_q == ST_ISSUE);
  assign req_addr = addr_q;
  assign req_len = burst_q[7:0] - 8'd1;
  assign req_final = (left_q == burst_q);

  // RETURN STAGE
  wire out_beat = (state_q == ST_WAIT) && beat_valid;
  wire out_last = fill_beat ? (final_q && (pend_q == 9'd1)) : (beat_last && beat_final);
  reg out_valid_q;
  reg out_last_q;
  reg out_err_q;
  reg [DW-1:0] out_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_err_q   <= 1'b0;
    end else if (clear) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_err_q   <= 1'b0;
    end else begin
      out_valid_q <= out_beat || fill_beat;
      out_last_q  <= (out_beat || fill_beat) && out_last;
      out_err_q   <= (out_beat || fill_beat) && out_last && (err_q || fill_beat || beat_err);
    end
  end

  always @(posedge clk) begin
    out_data_q <= fill_beat ? {DW{1'b0}} : beat_data;
  end

  assign fet_drd_valid = out_valid_q;
  assign fet_drd_data  = out_data_q;
  assign fet_drd_last  = out_last_q;
  assign fet_drd_err   = out_err_q;

endmodule
