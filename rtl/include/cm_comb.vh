// Combiner constants: datapath widths derived in the combiner numerics.
// Included inside module bodies after cm_defs.vh.

localparam integer CM_CB_TERM_W = 32;  // one complex product component
localparam integer CM_CB_SQ_W = 32;  // sI^2 + sQ^2 of one antenna
localparam integer CM_CB_GAIN_W = 17;  // unbias mantissa, signed container
localparam integer CM_CB_ONE_UNB = 32768;  // unbias mantissa of one, with CM_CB_ONE_UEXP
localparam integer CM_CB_ONE_UEXP = 0;
localparam integer CM_CB_EXP_BIAS = 19;  // e = wexp + sexp + uexp - 19
localparam integer CM_CB_RSH_W = 7;  // right shift of P 2^17, 0 to 72
localparam integer CM_CB_RSH_MAX = 72;
localparam integer CM_CB_Q_W = 18;  // doubled output before rounding
localparam integer CM_CB_RHS_W = 52;  // 12 epow burst_thresh
localparam integer CM_CB_TQ_W = 42;  // power threshold in sample units, saturated
localparam integer CM_CB_POW_SHIFT = 20;  // k = 2 sexp + 20 - ee
