// Constants of the DFT-s-OFDM deprecoder.

// STORE
localparam integer CM_TPD_LANES = 13;  // one symbol memory and radix lane per data symbol
localparam integer CM_TPD_STORE_PRBS = 273;  // store capacity that validation admits
localparam integer CM_TPD_MAX_PRBS = 270;  // PRBs of the longest transform, 3,240 points
localparam integer CM_TPD_ADDR_W = 12;
localparam integer CM_TPD_BANKS = 8;  // one butterfly or one output item a cycle without conflict
localparam integer CM_TPD_BANK_W = 3;
localparam integer CM_TPD_ROW_W = 9;  // rows of a full-size bank, 410
localparam integer CM_TPD_U_IDX_W = 10;  // t / 4 of an RE, below 3 N
localparam integer CM_TPD_Z_W = 24;  // stored component, signed
localparam integer CM_TPD_U_W = 30;  // butterfly output with two guard bits
localparam integer CM_TPD_TW_W = 18;  // twiddle component, 2^16 is one
localparam integer CM_TPD_J_W = 4;
localparam integer CM_TPD_LEGS = 6;  // legs of a radix-5 butterfly or of a radix-3 pair
localparam integer CM_TPD_TWIDDLES = 4;  // outputs with a twiddle product
localparam integer CM_TPD_OUTS = 6;  // output slots: shift, four twiddled, second shift

// PLAN WORD FROM cm_tpd_plan_rom
localparam integer CM_TPD_PASSES = 7;
localparam integer CM_TPD_PASS_W = 55;
localparam integer CM_TPD_PS_RADIX = 0;  // 0, 1, 2, 3 for radix 2, 3, 4, 5
localparam integer CM_TPD_PS_LEN = 2;  // sub-transform length L
localparam integer CM_TPD_PS_SUB = 14;  // L / r
localparam integer CM_TPD_PS_SHIFT = 26;  // 2 bits
localparam integer CM_TPD_PS_D2 = 28;  // twiddle index steps, 10, 10 and 7 bits
localparam integer CM_TPD_PS_D3 = 38;
localparam integer CM_TPD_PS_D5 = 48;
localparam integer CM_TPD_PL_NPASS = CM_TPD_PASSES * CM_TPD_PASS_W;  // 3 bits
localparam integer CM_TPD_PL_C = CM_TPD_PL_NPASS + 3;  // carried exponent, 4 bits
localparam integer CM_TPD_PL_KN = CM_TPD_PL_C + 4;  // 16 bits
localparam integer CM_TPD_PL_RN = CM_TPD_PL_KN + 16;  // 25 bits
localparam integer CM_TPD_PL_M = CM_TPD_PL_RN + 25;  // 12 bits
localparam integer CM_TPD_PL_VALID = CM_TPD_PL_M + 12;
localparam integer CM_TPD_PLAN_W = CM_TPD_PL_VALID + 1;

// RADIX CODES
localparam [1:0] CM_TPD_R2 = 2'd0;
localparam [1:0] CM_TPD_R3 = 2'd1;
localparam [1:0] CM_TPD_R4 = 2'd2;
localparam [1:0] CM_TPD_R5 = 2'd3;

// BUTTERFLY CONSTANTS, round(c 2^16)
localparam signed [17:0] CM_TPD_K3 = 18'sd56756;
localparam signed [17:0] CM_TPD_KC1 = 18'sd20252;
localparam signed [17:0] CM_TPD_KC2 = -18'sd53020;
localparam signed [17:0] CM_TPD_KS1 = 18'sd62328;
localparam signed [17:0] CM_TPD_KS2 = 18'sd38521;

// ACCUMULATORS
localparam integer CM_TPD_SM_W = 25;  // sum of mu over the PRBs
localparam integer CM_TPD_SQ_W = 42;  // sum of v 2^16 + mu^2

// PIPELINE
// The writes of a butterfly follow its reads by CM_TPD_WR_LAT cycles.
localparam integer CM_TPD_WR_LAT = 8;

// DIVISION BY A RADIX, x r^-1 2^14 exact below 3,240
localparam [13:0] CM_TPD_INV2 = 14'd8192;
localparam [13:0] CM_TPD_INV3 = 14'd5462;
localparam [13:0] CM_TPD_INV4 = 14'd4096;
localparam [13:0] CM_TPD_INV5 = 14'd3277;
