// Constants of the conditioning unit.

// NUMERICS
localparam integer CM_COND_DEXP_MIN = -4;  // column exponent floor, keeps the loading at most 256
localparam integer CM_COND_SEXP_HEAD = 16;  // block exponent above the largest live antenna shift
localparam integer CM_COND_V_SHIFT = 8;  // energy values in Q.8
localparam integer CM_COND_Q_FRAC = 15;  // H~ mantissas in Q1.15
localparam integer CM_COND_W2_W = 79;  // entry energy, Q.16
localparam integer CM_COND_PARTS = 3;  // parts of a split energy sum
localparam integer CM_COND_FL_MAN_W = 30;  // mantissa of a norm or residual power
localparam integer CM_COND_FL_EXP_W = 6;  // and its exponent, above the mantissa
localparam integer CM_COND_NQ_W = CM_COND_FL_MAN_W + CM_COND_FL_EXP_W;  // rounded column norm, UQ.8
localparam integer CM_COND_PRES_W = CM_COND_FL_MAN_W + CM_COND_FL_EXP_W;  // residual power, UQ.8
localparam integer CM_COND_FL_VAL_W = 78;  // value of either, below 2^78
localparam integer CM_COND_C_W = 7;  // whitening shift c, signed

// PIPELINE
localparam integer CM_COND_SLOTS = 3;  // raw estimate records in flight
localparam integer CM_COND_RSQ_LANES = 4;  // noise codes per cycle
localparam integer CM_COND_PFIFO_DEPTH = 4;  // PRB parameter sets between the two paths
localparam integer CM_COND_HSETS = 8;  // H~ buffer entries

// SLOT RECORD
localparam integer CM_COND_SM_HDR = 0;  // PRB header, with the erase cause folded in
localparam integer CM_COND_SM_HC = 256;  // health OR clip mask, 64 bits
localparam integer CM_COND_SM_CLIP = 320;  // clip mask, 64 bits
localparam integer CM_COND_SM_ERASE = 384;
localparam integer CM_COND_SM_UPD = 385;  // update index
localparam integer CM_COND_SM_UIDX = 386;  // index among the used updates
localparam integer CM_COND_SM_LAST = 387;  // last used update of the PRB
localparam integer CM_COND_SM_NONE = 388;  // PRB without a used update, no set
localparam integer CM_COND_SM_W = 389;

// PRB PARAMETER SET, ESTIMATE PATH TO SAMPLE PATH
// Needs the including module's LAYERS and ANTENNAS parameters.
localparam integer CM_COND_PE_HDR = 0;
localparam integer CM_COND_PE_ERASE = CM_HDR_W;
localparam integer CM_COND_PE_R0 = CM_COND_PE_ERASE + 1;  // whitening factors, 16 bits each
localparam integer CM_COND_PE_R1 = CM_COND_PE_R0 + ANTENNAS * 16;
localparam integer CM_COND_PE_C0 = CM_COND_PE_R1 + ANTENNAS * 16;  // whitening shifts
localparam integer CM_COND_PE_C1 = CM_COND_PE_C0 + ANTENNAS * CM_COND_C_W;
localparam integer CM_COND_PE_L0 = CM_COND_PE_C1 + ANTENNAS * CM_COND_C_W;  // live masks
localparam integer CM_COND_PE_L1 = CM_COND_PE_L0 + ANTENNAS;
localparam integer CM_COND_PE_N0 = CM_COND_PE_L1 + ANTENNAS;  // rounded column norms
localparam integer CM_COND_PE_N1 = CM_COND_PE_N0 + LAYERS * CM_COND_NQ_W;
localparam integer CM_COND_PE_W = CM_COND_PE_N1 + LAYERS * CM_COND_NQ_W;

// PRB REPORT ENTRY
localparam integer CM_COND_RP_CLIP = CM_HDR_W;
localparam integer CM_COND_RP_DEAD = CM_HDR_W + 64;
localparam integer CM_COND_RP_NFLOOR = CM_HDR_W + 128;
localparam integer CM_COND_RP_W = CM_HDR_W + 192;
