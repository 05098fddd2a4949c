module cm_formal_stage (
    clk,
    rst_n,
    ctl_clear,
    dm_llr_valid,
    dm_llr_kind,
    dm_llr_hdr,
    dm_llr_sym,
    dm_llr_flags,
    rd_release
);

  localparam integer LAYERS = 4;

  `include "cm_defs.vh"
  `include "cm_wr.vh"

  localparam integer JOB_W = 58 + 16 * LAYERS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire dm_llr_valid;
  input wire [1:0] dm_llr_kind;
  input wire [255:0] dm_llr_hdr;
  input wire [3:0] dm_llr_sym;
  input wire [7:0] dm_llr_flags;
  input wire rd_release;

  // UNIT UNDER PROOF
  // The LLR data and the counts do not reach the job order, so they are tied off.
  reg rd_buf_q;  // the reader's buffer, which it flips on each release
  wire dm_llr_ready;
  wire rd_full;
  wire [JOB_W-1:0] rd_job;

  cm_wr_stage #(
      .LAYERS(LAYERS)
  ) u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl_clear   (ctl_clear),
      .dm_llr_valid(dm_llr_valid),
      .dm_llr_ready(dm_llr_ready),
      .dm_llr_kind (dm_llr_kind),
      .dm_llr_hdr  (dm_llr_hdr),
      .dm_llr_sym  (dm_llr_sym),
      .dm_llr_data ({(LAYERS * 64) {1'b0}}),
      .dm_llr_sat  ({(LAYERS * 8) {1'b0}}),
      .dm_llr_zero ({(LAYERS * 8) {1'b0}}),
      .dm_llr_flags(dm_llr_flags),
      .rd_buf      (rd_buf_q),
      .rd_release  (rd_release),
      .rd_full     (rd_full),
      .rd_data     (),
      .rd_job      (rd_job)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // First cycle after reset, in which the stage is not yet ready
  reg started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  // READER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_buf_q <= 1'b0;
    else if (ctl_clear) rd_buf_q <= 1'b0;
    else if (rd_release) rd_buf_q <= !rd_buf_q;
  end

  // REFERENCE QUEUE
  // Jobs are numbered as they are staged and as they are released. The reference keeps
  // the two newest staged jobs, each in the slot of its number's low bit.
  wire staged = dm_llr_valid && dm_llr_ready && dm_llr_kind == CM_KIND_EXP;
  reg [2:0] staged_q;
  reg [2:0] released_q;
  reg [JOB_W-1:0] ref_q[0:1];
  wire [2:0] held = staged_q - released_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q   <= 3'd0;
      released_q <= 3'd0;
    end else if (ctl_clear) begin
      staged_q   <= 3'd0;
      released_q <= 3'd0;
    end else begin
      if (staged) staged_q <= staged_q + 3'd1;
      if (rd_release) released_q <= released_q + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (staged) ref_q[staged_q[0]] <= u_stage.job_next;
  end

  // PRB and bank of the last head taken
  wire head = dm_llr_valid && dm_llr_ready && dm_llr_kind == CM_KIND_HEAD;
  reg [8:0] head_prb_q;
  reg head_bank_q;
  reg headed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) headed_q <= 1'b0;
    else if (ctl_clear) headed_q <= 1'b0;
    else if (head) headed_q <= 1'b1;
  end

  always @(posedge clk) begin
    if (head) begin
      head_prb_q  <= dm_llr_hdr[CM_HDR_PRB_LO+:9];
      head_bank_q <= dm_llr_hdr[CM_HDR_BANK];
    end
  end

  // ENVIRONMENT
  // The reader releases only a full buffer.
  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
    if (rd_release) assume (rd_full);
  end

  // HELPER INVARIANTS
  always @(*) begin
    if (rst_n && !init_q && !ctl_clear) begin
      assert (held <= 3'd2);
      assert (u_stage.wr_buf_q == staged_q[0] && rd_buf_q == released_q[0]);
      assert (u_stage.full_q[released_q[0]] == (held != 3'd0));
      assert (u_stage.full_q[!released_q[0]] == (held == 3'd2));
      if (held != 3'd0) assert (u_stage.job_q[released_q[0]] == ref_q[released_q[0]]);
      if (held == 3'd2) assert (u_stage.job_q[!released_q[0]] == ref_q[!released_q[0]]);
      if (headed_q) assert (u_stage.hdr_prb_q == head_prb_q && u_stage.hdr_bank_q == head_bank_q);
    end
  end

  // PROPERTIES
  // The reader sees a job exactly while one is staged and not released, and it sees the
  // oldest such job, so each staged job is presented once and in staging order. A job
  // is staged only into a free buffer, with the PRB and bank of the last head and the
  // symbol of its side item. The ready flop is high exactly while the stage runs and the
  // buffer to be written is free.
  always @(*) begin
    if (rst_n && !init_q && !ctl_clear) begin
      assert (dm_llr_ready == (started_q && held != 3'd2));
      assert (rd_full == (held != 3'd0));
      if (rd_full) assert (rd_job == ref_q[released_q[0]]);
      if (staged) begin
        assert (held != 3'd2);
        if (headed_q) assert (u_stage.job_next[WR_JOB_PRB_LO+:9] == head_prb_q);
        if (headed_q) assert (u_stage.job_next[WR_JOB_BANK] == head_bank_q);
        assert (u_stage.job_next[WR_JOB_SYM_LO+:4] == dm_llr_sym);
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && !init_q) cover (rd_release && held == 3'd2 && staged_q == 3'd5);
  end
`endif

endmodule
