// Chunk image former: gathers one allocation's LLRs of a staged PRB-symbol in codeword order.
module cm_wr_pack #(
    parameter integer LAYERS = 16,
    parameter integer BEAT   = 64
) (
    input  wire [12*LAYERS*64-1:0] stg,
    input  wire [            15:0] layers,
    input  wire [             3:0] qm,
    input  wire [             5:0] rec_bytes,
    input  wire [$clog2(BEAT)-1:0] offset,
    output wire [(384+BEAT)*8-1:0] image
);

  localparam integer ITEM_W = LAYERS * 64;
  localparam integer NQ = 5;
  localparam integer NR = 11;
  localparam integer IMG_W = (384 + BEAT) * 8;

  function integer qm_value;
    input integer k;
    begin
      case (k)
        0: qm_value = 1;
        1: qm_value = 2;
        2: qm_value = 4;
        3: qm_value = 6;
        default: qm_value = 8;
      endcase
    end
  endfunction

  function integer rec_value;
    input integer k;
    begin
      case (k)
        0: rec_value = 1;
        1: rec_value = 2;
        2: rec_value = 3;
        3: rec_value = 4;
        4: rec_value = 6;
        5: rec_value = 8;
        6: rec_value = 12;
        7: rec_value = 16;
        8: rec_value = 18;
        9: rec_value = 24;
        default: rec_value = 32;
      endcase
    end
  endfunction

  wire [NQ-1:0] qm_hit;
  wire [NR-1:0] rec_hit;
  wire [12*4*64-1:0] sel;
  wire [12*32*8-1:0] rec;
  wire [384*8-1:0] flat;

  genvar gk, gs, gi, gr, gc;
  generate
    for (gk = 0; gk < NQ; gk = gk + 1) begin : g_qhit
      localparam integer QI = qm_value(gk);
      localparam [3:0] QV = QI[3:0];
      assign qm_hit[gk] = (qm == QV);
    end
    for (gk = 0; gk < NR; gk = gk + 1) begin : g_rhit
      localparam integer RI = rec_value(gk);
      localparam [5:0] RV = RI[5:0];
      assign rec_hit[gk] = (rec_bytes == RV);
    end

    // LAYER SELECTION PER SUBCARRIER AND LIST POSITION
    for (gs = 0; gs < 12; gs = gs + 1) begin : g_sc
      for (gi = 0; gi < 4; gi = gi + 1) begin : g_slot
        reg [63:0] pick;
        integer k;
        always @* begin
          pick = 64'd0;
          for (k = 0; k < LAYERS; k = k + 1) begin
            if (layers[gi*4+:4] == k[3:0]) begin
              pick = stg[gs*ITEM_W+k*64+:64];
            end
          end
        end
        assign sel[(gs*4+gi)*64+:64] = pick;
      end

      // RE RECORD: LIST POSITION, THEN BIT
      for (gr = 0; gr < 32; gr = gr + 1) begin : g_rec
        wire [NQ*8-1:0] cand;
        for (gk = 0; gk < NQ; gk = gk + 1) begin : g_q
          localparam integer QV = qm_value(gk);
          localparam integer SLOT = gr / QV;
          localparam integer BIT = gr % QV;
          if (SLOT < 4) begin : g_in
            assign cand[gk*8+:8] = sel[(gs*4+SLOT)*64+BIT*8+:8];
          end else begin : g_out
            assign cand[gk*8+:8] = 8'h00;
          end
        end
        reg [7:0] byte_value;
        integer q;
        always @* begin
          byte_value = 8'h00;
          for (q = 0; q < NQ; q = q + 1) begin
            byte_value = byte_value | (cand[q*8+:8] & {8{qm_hit[q]}});
          end
        end
        assign rec[(gs*32+gr)*8+:8] = byte_value;
      end
    end

    // CHUNK BYTES: SUBCARRIER, THEN RE RECORD
    for (gc = 0; gc < 384; gc = gc + 1) begin : g_byte
      wire [NR*8-1:0] cand;
      for (gk = 0; gk < NR; gk = gk + 1) begin : g_r
        localparam integer RV = rec_value(gk);
        localparam integer SC = gc / RV;
        localparam integer POS = gc % RV;
        if (SC < 12) begin : g_in
          assign cand[gk*8+:8] = rec[(SC*32+POS)*8+:8];
        end else begin : g_out
          assign cand[gk*8+:8] = 8'h00;
        end
      end
      reg [7:0] byte_value;
      integer r;
      always @* begin
        byte_value = 8'h00;
        for (r = 0; r < NR; r = r + 1) begin
          byte_value = byte_value | (cand[r*8+:8] & {8{rec_hit[r]}});
        end
      end
      assign flat[gc*8+:8] = byte_value;
    end
  endgenerate

  // ALIGNMENT TO THE FIRST BEAT
  wire [IMG_W-1:0] wide = {{(BEAT * 8) {1'b0}}, flat};
  assign image = wide << {offset, 3'b000};

endmodule
