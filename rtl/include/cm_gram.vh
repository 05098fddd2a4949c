// Constants of the Gram array.

localparam integer CM_GRAM_ACC_W = 40;  // exact sum plus the loaded start value
localparam integer CM_GRAM_SHIFT = 8;  // 2^-30 product units to 2^-22 A units
localparam integer CM_GRAM_DEXP_MIN = -4;  // loading at most 256
localparam integer CM_GRAM_DEXP_MAX = 7;  // regularization floor, loading at least 2^-14
localparam integer CM_GRAM_ONE_EXP = 22;  // 1.0 in A units is 2^22
localparam integer CM_GRAM_DEPTH = 4;  // cycles from a row read to its accumulation
