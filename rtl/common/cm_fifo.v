// Synchronous valid/ready FIFO in flops, with a registered output.
module cm_fifo #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer SPAN = 1 << PTR_W;

  // Word that the output reads for a pointer past the last word. Each pointer bit that,
  // with the bits above it, can only reach words past the end is ignored, so the read mux
  // needs no added logic.
  function integer fold_pointer(input integer pointer);
    integer bit_index;
    begin
      fold_pointer = pointer;
      for (bit_index = PTR_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (fold_pointer[bit_index] && ((fold_pointer >> bit_index) << bit_index) >= DEPTH) begin
          fold_pointer = fold_pointer - (1 << bit_index);
        end
      end
    end
  endfunction

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  wire [WIDTH-1:0] read_word[0:SPAN-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [COUNT_W-1:0] count_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready = (count_q != DEPTH[COUNT_W-1:0]);
  assign out_valid = (count_q != {COUNT_W{1'b0}});
  assign out_data = read_word[rd_ptr_q];
  assign count = count_q;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
    end else if (clear) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  // STORAGE
  genvar word;
  generate
    for (word = 0; word < SPAN; word = word + 1) begin : g_word
      localparam integer SOURCE = fold_pointer(word);
      assign read_word[word] = mem_q[SOURCE];
    end
  endgenerate

  always @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data;
    end
  end

endmodule
