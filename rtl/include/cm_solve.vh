// Constants of cm_solve, included after the LAYERS and ANTENNAS parameters.

// SIZES
localparam integer SV_SLOTS = 4;  // factors held from reception to commit
localparam integer SV_SLOT_W = 2;
localparam integer SV_PTR_W = SV_SLOT_W + 1;  // slot pointers with a wrap bit
localparam integer SV_IDX_W = (LAYERS > 1) ? $clog2(LAYERS) : 1;
localparam integer SV_COL_W = 8;  // column number inside a set
localparam integer SV_STAGE_DEPTH = 6;  // registers of one substitution stage
localparam integer SV_SCALAR_DEPTH = 30;  // registers of the per-layer scalar pipeline

// SLOT RECORD FIELDS, PER LAYER
localparam integer SV_SHIFT_W = 4;  // unit column shift c_j
localparam integer SV_KAPPA_W = 27;  // kap_j, F16
localparam integer SV_LAMBDA_W = 32;  // lam_j and omg_j, F16
localparam integer SV_MOD_W = 3;  // modulation code
localparam integer SV_L_W = 64;  // complex entry of L and of the column vectors
localparam integer SV_RINV_W = 32;  // 1/l_kk
localparam integer SV_ROW_SHIFT_W = 6;  // signed W row shift

// COLUMN TAG
localparam integer SV_T_VALID = 0;
localparam integer SV_T_LAST = 1;  // last column of the set
localparam integer SV_T_ERASE = 2;  // erased set, a single column without values
localparam integer SV_T_UNIT = 3;  // unit column
localparam integer SV_T_SLOT_LO = 4;
localparam integer SV_T_COL_LO = SV_T_SLOT_LO + SV_SLOT_W;  // unit layer or antenna
localparam integer SV_T_W = SV_T_COL_LO + SV_COL_W;

// COLUMN ORDER
// The idle gap lets the per-layer scalars finish before the last W column of a small set.
localparam integer SV_GAP_MIN = 4;
localparam integer SV_GAP_NEED = SV_SCALAR_DEPTH + LAYERS + 4 - ANTENNAS;
localparam integer SV_GAP = (SV_GAP_NEED > SV_GAP_MIN) ? SV_GAP_NEED : SV_GAP_MIN;

// FRACTION BITS
localparam integer SV_UNIT_FRAC = 20;  // forward vector, F20
localparam integer SV_H_SHIFT = 5;  // Q1.15 to F20
