// Constants of the write unit: contexts, queue depths, burst caps and source codes.
// Included inside module bodies, so every name here is a localparam.

// SLOT CONTEXTS
// Two live banks plus one aborted slot that is still zero-filling.
localparam integer WR_CTX = 3;
localparam integer WR_CTX_W = 2;
localparam integer WR_CTX_ALL = 1 << WR_CTX_W;  // numbers a context index can take

// QUEUES AND BURST CAPS
localparam integer WR_OUTSTANDING = 32;  // bursts waiting for their B response
localparam integer WR_WFIFO_DEPTH = 6;  // write beats behind the arbiter, kept under 4,096 bits
localparam integer WR_TP_FIFO_DEPTH = 6;  // packed DFT-s-OFDM beats, kept under 4,096 bits
localparam integer WR_TP_MAX_BEATS = 4;
localparam integer WR_ZF_MAX_BEATS = 16;
localparam integer WR_RPT_MAX_BEATS = 256;
localparam integer WR_CQE_MAX_BEATS = 256;
localparam integer WR_CP_MAX_BEATS = 256;
localparam integer WR_IMG_SLOTS = 4;  // packed chunks waiting for the write port, a power of two
localparam integer WR_ZF_CREDIT = 3;  // other beats after which zero-fill goes first

// CHUNK GEOMETRY
localparam integer WR_CHUNK_MAX_BYTES = 384;  // 12 REs x 4 layers x 8 bits
localparam integer WR_REC_BYTES = 32;  // one RE of up to 4 layers x 8 bits
localparam integer WR_BYTES_W = 24;  // byte counts of one range

// WRITE SOURCES, ALSO THE ARBITER INPUT INDEX
localparam integer WR_SRC_CQE = 0;
localparam integer WR_SRC_RPT = 1;
localparam integer WR_SRC_CP = 2;
localparam integer WR_SRC_TP = 3;
localparam integer WR_SRC_ZF = 4;
localparam integer WR_SRCS = 5;

// BURST TAG {chunk end, source, context, allocation}
localparam integer WR_TAG_ALLOC_LO = 0;
localparam integer WR_TAG_CTX_LO = 5;
localparam integer WR_TAG_SRC_LO = 7;
localparam integer WR_TAG_END = 10;
localparam integer WR_TAG_W = 11;

// PER-ALLOCATION COUNTERS, IN FLOPS
// The forced-zero total of a report is the sum of the four layer counts.
localparam integer WR_ACC_PB_LO = 0;  // power bursts, 12 bits
localparam integer WR_ACC_DB_LO = 12;  // distance bursts, 12 bits
localparam integer WR_ACC_ER_LO = 24;  // erased PRBs, 9 bits
localparam integer WR_ACC_WE_LO = 33;  // write errors, 12 bits
localparam integer WR_ACC_SAT_LO = 45;  // 4 x 20 bits
localparam integer WR_ACC_LZ_LO = 125;  // 4 x 20 bits
localparam integer WR_ACC_W = 205;
localparam integer WR_CNT_W = 20;

// PER-ALLOCATION REPORT SUMS, IN THE SUMS RAM
// 546 sets of 32 bits fit 42 bits, since 2 x 273 < 2^10.
localparam integer WR_SUM_SINR_LO = 0;  // 4 x 42 bits
localparam integer WR_SUM_MU_LO = 168;  // 4 x 26 bits
localparam integer WR_SUM_NSET_LO = 272;  // W sets used, 10 bits
localparam integer WR_SUM_DROP_LO = 282;  // dropped layers, 4 bits
localparam integer WR_SUM_KPC_LO = 286;  // largest ~K_p, 4 bits, zero before the first set
localparam integer WR_SUM_FB_LO = 290;  // PRBs fallen back, 9 bits
localparam integer WR_SUM_VDROP_LO = 299;  // dropped virtual columns, 13 bits
localparam integer WR_SUM_CLIP_LO = 312;  // 64 bits
localparam integer WR_SUM_DEAD_LO = 376;  // 64 bits
localparam integer WR_SUM_NF_LO = 440;  // 64 bits
localparam integer WR_SUM_PA_LO = 504;  // residual power, 42 bits
localparam integer WR_SUM_PAN_LO = 546;  // sets in the residual power, 10 bits
localparam integer WR_SUM_W = 556;
localparam integer WR_SINR_SUM_W = 42;
localparam integer WR_MU_SUM_W = 26;
localparam integer WR_NSET_W = 10;
localparam integer WR_FB_W = 9;
localparam integer WR_VDROP_SUM_W = 13;  // 546 sets of up to 15 columns
localparam integer WR_PA_SUM_W = 42;

// LANDED MARKS OF THE REPORT SUMS, PER CONTEXT {ANTENNA, UPDATE 1, UPDATE 0}
// A mark is one more than the PRB of the last record of its kind written to the sums.
localparam integer WR_MARK_W = 9;
localparam integer WR_LAND_COND = 2;
localparam integer WR_LAND_W = 3 * WR_MARK_W;

// STAGED SYMBOL JOB, THEN LAYERS x 8 SATURATION AND LAYERS x 8 ZERO COUNTS
localparam integer WR_JOB_BANK = 0;
localparam integer WR_JOB_PRB_LO = 1;
localparam integer WR_JOB_AMAP_LO = 10;
localparam integer WR_JOB_ERASE = 34;
localparam integer WR_JOB_LASTPRB = 35;
localparam integer WR_JOB_LASTSYM = 36;
localparam integer WR_JOB_FIRST = 37;
localparam integer WR_JOB_SLOT_LO = 38;
localparam integer WR_JOB_SYM_LO = 46;
localparam integer WR_JOB_FLAGS_LO = 50;
localparam integer WR_JOB_SAT_LO = 58;
