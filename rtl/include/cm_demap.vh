// Demapper constants: grid scaling, datapath widths and pipeline depths.
// Included inside module bodies after cm_defs.vh.

// GRID SCALING, K = round(sqrt(norm) 2^14)
localparam [17:0] CM_DM_K_NORM2 = 18'd23170;
localparam [17:0] CM_DM_K_NORM10 = 18'd51811;
localparam [17:0] CM_DM_K_NORM42 = 18'd106180;
localparam [17:0] CM_DM_K_NORM170 = 18'd213621;
localparam integer CM_DM_K_FRAC = 14;

// DATAPATH WIDTHS
localparam integer CM_DM_XR_W = 17;  // derotated component
localparam integer CM_DM_U_W = 20;  // grid coordinate, 2^-11 units
localparam integer CM_DM_LEVEL_W = 4;  // nearest level index n, level 2n + 1
localparam integer CM_DM_E_W = 14;  // clipped decision error
localparam integer CM_DM_DIST_W = 26;  // eI^2 + eQ^2 of one RE
localparam integer CM_DM_D_W = 26;  // max-log distance difference
localparam integer CM_DM_P_W = 43;  // D times multiplier, and its double
localparam integer CM_DM_E_CLIP = 4096;  // two grid units
localparam integer CM_DM_DE_SHIFT = 3;  // de-weighting adds to the shift
localparam integer CM_DM_SUM_W = 29;  // distance sum of 12 REs
localparam integer CM_DM_TSUM_W = 37;  // distance sum of a 3,276-RE chunk

// PIPELINE DEPTHS
localparam integer CM_DM_GRID_LAT = 7;
localparam integer CM_DM_LLR_LAT = 6;

// PER-LAYER GRID RECORD IN THE SYMBOL BUFFER {level_q, level_i, u_q, u_i}
localparam integer CM_DM_REC_W = 2 * CM_DM_U_W + 2 * CM_DM_LEVEL_W;
