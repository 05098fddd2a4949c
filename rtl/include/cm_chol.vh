// Constants of cm_chol, included after the LAYERS parameter.

// SIZES
localparam integer CH_ENTRIES = 4;  // matrices held for issue and reruns
localparam integer CH_ENT_W = 2;
localparam integer CH_IDX_W = (LAYERS > 1) ? $clog2(LAYERS) : 1;
localparam integer CH_ELEMS = LAYERS * (LAYERS + 1) / 2;
localparam integer CH_PAIRS = (CH_ELEMS + 1) / 2;
localparam integer CH_PAIR_CNT_W = $clog2(CH_PAIRS + 1);

// PAIR BUS: two lower-triangle elements per cycle in column-major order
localparam integer CH_P_VALID = 0;
localparam integer CH_P_GEN = 1;
localparam integer CH_P_ENT_LO = 2;
localparam integer CH_P_FIRST = 4;
localparam integer CH_P_LAST = 5;
localparam integer CH_P_EV0 = 6;  // element valid, slot 0 and slot 1
localparam integer CH_P_EV1 = 7;
localparam integer CH_P_WIDE = 8;  // the set has virtual columns
localparam integer CH_P_I0_LO = 9;  // row and column of each slot
localparam integer CH_P_J0_LO = CH_P_I0_LO + CH_IDX_W;
localparam integer CH_P_I1_LO = CH_P_J0_LO + CH_IDX_W;
localparam integer CH_P_J1_LO = CH_P_I1_LO + CH_IDX_W;
localparam integer CH_P_DATA_LO = CH_P_J1_LO + CH_IDX_W;  // slot 0 {Q, I}, then slot 1
localparam integer CH_P_W = CH_P_DATA_LO + 128;

// ARITHMETIC
localparam integer CH_PIVOT_MIN = 4;  // clamp of the pivot, 2^-20 in F22

// First position of column k in the column-major lower triangle of an n x n matrix
function automatic integer ch_col_start;
  input integer n;
  input integer k;
  begin
    ch_col_start = k * n - (k * (k - 1)) / 2;
  end
endfunction
