module cm_miter_hbuf (
    clk,
    rst_n,
    clear,
    alloc,
    alloc_idx,
    alloc_erased,
    free,
    free_idx,
    wr_en,
    wr_set,
    wr_layer,
    wr_qtr,
    wr_data,
    rd1_en,
    rd1_set,
    rd1_ant,
    rd2_en,
    rd2_set,
    rd2_ant
);

  localparam integer LAYERS = 4;
  localparam integer ANTENNAS = 8;
  localparam integer ANT_W = $clog2(ANTENNAS);

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire alloc;
  input wire [2:0] alloc_idx;
  input wire alloc_erased;
  input wire free;
  input wire [2:0] free_idx;
  input wire wr_en;
  input wire [2:0] wr_set;
  input wire [$clog2(LAYERS)-1:0] wr_layer;
  input wire [1:0] wr_qtr;
  input wire [8*ANTENNAS-1:0] wr_data;
  input wire rd1_en;
  input wire [2:0] rd1_set;
  input wire [ANT_W-1:0] rd1_ant;
  input wire rd2_en;
  input wire [2:0] rd2_set;
  input wire [ANT_W-1:0] rd2_ant;

  // BOTH COPIES
  wire [7:0] gold_busy;
  wire [7:0] gate_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LAYERS*32-1:0] gold_rd1;
  wire [LAYERS*32-1:0] gate_rd1;
  wire [LAYERS*32-1:0] gold_rd2;
  wire [LAYERS*32-1:0] gate_rd2;
  /* verilator lint_on UNUSEDSIGNAL */

  cm_cond_hbuf #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .alloc       (alloc),
      .alloc_idx   (alloc_idx),
      .alloc_erased(alloc_erased),
      .free        (free),
      .free_idx    (free_idx),
      .busy        (gold_busy),
      .wr_en       (wr_en),
      .wr_set      (wr_set),
      .wr_layer    (wr_layer),
      .wr_qtr      (wr_qtr),
      .wr_data     (wr_data),
      .rd1_en      (rd1_en),
      .rd1_set     (rd1_set),
      .rd1_ant     (rd1_ant),
      .rd1_data    (gold_rd1),
      .rd2_en      (rd2_en),
      .rd2_set     (rd2_set),
      .rd2_ant     (rd2_ant),
      .rd2_data    (gold_rd2)
  );

  cm_cond_hbuf_mutant #(
      .LAYERS  (LAYERS),
      .ANTENNAS(ANTENNAS)
  ) u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .alloc       (alloc),
      .alloc_idx   (alloc_idx),
      .alloc_erased(alloc_erased),
      .free        (free),
      .free_idx    (free_idx),
      .busy        (gate_busy),
      .wr_en       (wr_en),
      .wr_set      (wr_set),
      .wr_layer    (wr_layer),
      .wr_qtr      (wr_qtr),
      .wr_data     (wr_data),
      .rd1_en      (rd1_en),
      .rd1_set     (rd1_set),
      .rd1_ant     (rd1_ant),
      .rd1_data    (gate_rd1),
      .rd2_en      (rd2_en),
      .rd2_set     (rd2_set),
      .rd2_ant     (rd2_ant),
      .rd2_data    (gate_rd2)
  );

  // RESET IN THE FIRST CYCLE
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // READ SINCE CLEAR
  // A port's data is sampled by its reader only after a read that followed the last reset
  // or clear.
  reg read1_q;
  reg read2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read1_q <= 1'b0;
      read2_q <= 1'b0;
    end else if (clear) begin
      read1_q <= 1'b0;
      read2_q <= 1'b0;
    end else begin
      read1_q <= read1_q || rd1_en;
      read2_q <= read2_q || rd2_en;
    end
  end

  // EQUAL OUTPUTS
  // Read data is the zero flag applied to the bank word at the registered lane. Words and
  // lanes come from the same logic and inputs in both copies, so the flags are compared
  // and the banks stay out of the proof.
  always @(*) begin
    if (!init_q) begin
      assert (gold_busy == gate_busy);
      if (read1_q) assert (u_gold.zero1_q == u_gate.zero1_q);
      if (read2_q) assert (u_gold.zero2_q == u_gate.zero2_q);
    end
  end

endmodule
