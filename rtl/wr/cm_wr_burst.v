// Burst planner and beat sequencer for one contiguous byte range.
module cm_wr_burst #(
    parameter integer BEAT    = 64,
    parameter integer MAXLEN  = 256,
    parameter integer BYTES_W = 24,
    parameter integer IDX_W   = 16
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               load,
    input  wire [       39:0] load_addr,
    input  wire [BYTES_W-1:0] load_bytes,
    input  wire               grant,
    input  wire               take,
    output wire               idle,
    output wire               req_valid,
    output wire [       39:0] req_addr,
    output wire [        8:0] req_len,
    output wire               req_last,
    output wire               beat_valid,
    output wire [  IDX_W-1:0] beat_idx,
    output wire [   BEAT-1:0] beat_strb,
    output wire               beat_end
);

  localparam integer BEAT_W = $clog2(BEAT);
  localparam integer BEATS_W = BYTES_W + 1;
  localparam integer SPAN_W = BYTES_W + BEAT_W + 1;
  localparam integer CMP_W = (IDX_W > BEATS_W) ? IDX_W : BEATS_W;
  localparam [SPAN_W-1:0] ROUND_UP = BEAT[SPAN_W-1:0] - 1'b1;
  localparam integer LEN_W = (BEATS_W > 14) ? BEATS_W : 14;

  reg [39:0] addr_q;
  reg [BEATS_W-1:0] left_q;
  reg [BEATS_W-1:0] total_q;
  reg [8:0] push_q;
  reg [IDX_W-1:0] idx_q;
  reg [BEAT-1:0] first_strb_q;
  reg [BEAT-1:0] last_strb_q;

  // LOAD
  wire [BEAT_W-1:0] load_off = load_addr[BEAT_W-1:0];
  wire [ SPAN_W-1:0] load_span = {{(SPAN_W - BEAT_W) {1'b0}}, load_off}
      + {{(SPAN_W - BYTES_W) {1'b0}}, load_bytes} + ROUND_UP;
  wire [BEATS_W-1:0] load_beats = load_span[SPAN_W-1:BEAT_W];
  wire [BEAT_W-1:0] end_lane = load_span[BEAT_W-1:0];
  wire [BEAT-1:0] first_mask = {BEAT{1'b1}} << load_off;
  wire [BEAT-1:0] last_mask = {BEAT{1'b1}} >> (~end_lane);

  // BURST LENGTH
  // beats to the next 4 KB boundary, at most 4096 / BEAT
  wire [12-BEAT_W:0] page_beats = {1'b0, ~addr_q[11:BEAT_W]} + 1'b1;
  wire [LEN_W-1:0] left_ext = {{(LEN_W - BEATS_W) {1'b0}}, left_q};
  wire [LEN_W-1:0] page_ext = {{(LEN_W - 13 + BEAT_W) {1'b0}}, page_beats};
  wire [LEN_W-1:0] max_ext = MAXLEN[LEN_W-1:0];
  wire [LEN_W-1:0] len_a = (left_ext < page_ext) ? left_ext : page_ext;
  wire [LEN_W-1:0] len_b = (len_a < max_ext) ? len_a : max_ext;

  assign req_valid = (left_q != {BEATS_W{1'b0}});
  assign req_addr  = addr_q;
  assign req_len   = len_b[8:0];
  assign req_last  = (len_b == left_ext);

  // BEATS
  wire [CMP_W-1:0] idx_ext = {{(CMP_W - IDX_W) {1'b0}}, idx_q};
  wire [CMP_W-1:0] total_ext = {{(CMP_W - BEATS_W) {1'b0}}, total_q};
  wire end_now = (idx_ext + 1'b1 == total_ext);

  assign beat_valid = (push_q != 9'd0);
  assign beat_idx = idx_q;
  assign beat_end = end_now;
  assign beat_strb = ((idx_q == {IDX_W{1'b0}}) ? first_strb_q : {BEAT{1'b1}})
      & (end_now ? last_strb_q : {BEAT{1'b1}});
  assign idle = !req_valid && !beat_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q <= 40'd0;
      left_q <= {BEATS_W{1'b0}};
      total_q <= {BEATS_W{1'b0}};
      push_q <= 9'd0;
      idx_q <= {IDX_W{1'b0}};
      first_strb_q <= {BEAT{1'b0}};
      last_strb_q <= {BEAT{1'b0}};
    end else if (clear) begin
      addr_q <= 40'd0;
      left_q <= {BEATS_W{1'b0}};
      total_q <= {BEATS_W{1'b0}};
      push_q <= 9'd0;
      idx_q <= {IDX_W{1'b0}};
      first_strb_q <= {BEAT{1'b0}};
      last_strb_q <= {BEAT{1'b0}};
    end else begin
      if (load) begin
        addr_q <= {load_addr[39:BEAT_W], {BEAT_W{1'b0}}};
        left_q <= load_beats;
        total_q <= load_beats;
        idx_q <= {IDX_W{1'b0}};
        first_strb_q <= first_mask;
        last_strb_q <= last_mask;
      end else begin
        if (grant) begin
          addr_q <= addr_q + {{(31 - BEAT_W) {1'b0}}, len_b[8:0], {BEAT_W{1'b0}}};
          left_q <= left_q - len_b[BEATS_W-1:0];
        end
        if (take) begin
          idx_q <= idx_q + 1'b1;
        end
      end
      case ({
        grant, take
      })
        2'b10:   push_q <= len_b[8:0];
        2'b11:   push_q <= len_b[8:0];
        2'b01:   push_q <= push_q - 1'b1;
        default: push_q <= push_q;
      endcase
    end
  end

endmodule
