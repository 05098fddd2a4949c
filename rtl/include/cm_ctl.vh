// Constants of the control unit: bank states, completion bookkeeping and validation tables.

// BANK STATES
localparam [2:0] CM_BANK_FREE = 3'd0;
localparam [2:0] CM_BANK_FILL = 3'd1;  // descriptor read and validation
localparam [2:0] CM_BANK_READY = 3'd2;  // validated, waits for the scheduler
localparam [2:0] CM_BANK_LIVE = 3'd3;  // slot started, PRBs being issued
localparam [2:0] CM_BANK_DRAIN = 3'd4;  // every PRB issued, waits for wr_done
localparam [2:0] CM_BANK_ABORT = 3'd5;  // ctl_abort raised, waits for release

// SLOT BOOKKEEPING
localparam integer CM_CTL_ENTRIES = 4;  // slots between descriptor read and CQ entry
localparam integer CM_CTL_ENTRY_W = 2;

// COMPLETION FLAGS
localparam integer CM_CF_ABORTED = 0;
localparam integer CM_CF_ERASED = 1;
localparam integer CM_CF_WRERR = 2;
localparam integer CM_CF_DROPPED = 3;
localparam integer CM_CF_ZFILL = 4;
localparam integer CM_CF_MALFORMED = 5;
localparam integer CM_CF_FALLBACK = 6;  // a PRB of the slot fell back to plain MMSE

// VALIDATION LIMITS
localparam integer CM_CTL_TP_STORE_PRBS = 273;  // 3,276 subcarriers of the deprecoding store
localparam integer CM_CTL_HEALTH_BYTES = 8;
localparam integer CM_CTL_IRC_WORD = 14;  // K_max in [3:0], gamma in [31:16]

// Bit n is set when n is a product of powers of 2, 3 and 5, for n below 512.
localparam [511:0] CM_CTL_TP_SIZES =
    512'h10004100000004000100000021000100800100000000110000100100004001040900020100010100100005004100812100101104030901104521114b15977e;
