// Two-entry skid buffer that registers both valid and ready.
module cm_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg             out_valid_q;
  reg [WIDTH-1:0] out_data_q;
  reg             skid_valid_q;
  reg [WIDTH-1:0] skid_data_q;

  assign in_ready  = !skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (clear) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_ready) begin
        out_valid_q  <= skid_valid_q || in_valid;
        skid_valid_q <= 1'b0;
      end else if (in_valid && !skid_valid_q) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // DATA
  always @(posedge clk) begin
    if (!out_valid_q || out_ready) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (in_valid && in_ready && out_valid_q && !out_ready) begin
      skid_data_q <= in_data;
    end
  end

endmodule
