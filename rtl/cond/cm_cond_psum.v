// Registered adder trees, one for each part of a set of unsigned terms.
module cm_cond_psum #(
    parameter integer COUNT = 16,
    parameter integer IN_W  = 79,
    parameter integer PARTS = 3
) (
    clk,
    adv,
    in_terms,
    out_sums
);

  localparam integer PART_W = (IN_W + PARTS - 1) / PARTS;
  localparam integer PAD_W = PARTS * PART_W;
  localparam integer SUM_W = PART_W + $clog2(COUNT);

  input wire clk;
  input wire adv;
  input wire [COUNT*IN_W-1:0] in_terms;
  output wire [PARTS*SUM_W-1:0] out_sums;  // part p weighs 2^(p PART_W), $clog2(COUNT) cycles later

  genvar p;
  genvar n;

  // TERMS, ZERO EXTENDED TO WHOLE PARTS
  wire [COUNT*PAD_W-1:0] padded;

  generate
    for (n = 0; n < COUNT; n = n + 1) begin : g_term
      assign padded[n*PAD_W+:IN_W] = in_terms[n*IN_W+:IN_W];
      if (PAD_W > IN_W) begin : g_pad
        assign padded[n*PAD_W+IN_W+:PAD_W-IN_W] = {(PAD_W - IN_W) {1'b0}};
      end
    end
  endgenerate

  // PART SUMS
  // Each part has its own tree because synthesis builds short adds as ripple chains with
  // room in the cycle, while adds of 40 bits or more fill the cycle and can miss it.
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      wire [COUNT*PART_W-1:0] terms;

      for (n = 0; n < COUNT; n = n + 1) begin : g_gather
        assign terms[n*PART_W+:PART_W] = padded[n*PAD_W+p*PART_W+:PART_W];
      end

      cm_cond_sum #(
          .COUNT(COUNT),
          .IN_W (PART_W),
          .OUT_W(SUM_W)
      ) u_sum (
          .clk     (clk),
          .adv     (adv),
          .in_terms(terms),
          .out_sum (out_sums[p*SUM_W+:SUM_W])
      );
    end
  endgenerate

endmodule
