// Layout of the allocation-table banks that cm_ctl exports to the units.
// Each bank is one flat vector: the slot record, CM_MAX_ALLOCS allocation records and the
// MMSE-IRC record.

// ALLOCATION RECORD
localparam integer CM_AR_ACTIVE = 0;  // admitted, processed PRB by PRB
localparam integer CM_AR_ZFILL = 1;  // well formed but zero-filled and flagged
localparam integer CM_AR_PRB0_LO = 2;  // first PRB, 9 bits
localparam integer CM_AR_NPRB_LO = 11;  // PRB count, 9 bits
localparam integer CM_AR_LAYERS_LO = 20;  // four 4-bit layer indices, list order
localparam integer CM_AR_NLAY_LO = 36;  // layer count, 3 bits
localparam integer CM_AR_MOD_LO = 39;  // modulation code, 3 bits
localparam integer CM_AR_TP = 42;  // transform precoding
localparam integer CM_AR_BITMAP_LO = 43;  // data-symbol bitmap, 14 bits
localparam integer CM_AR_NSYM_LO = 57;  // data symbols, 4 bits
localparam integer CM_AR_QM_LO = 61;  // bits per RE and layer, 4 bits
localparam integer CM_AR_CHUNK_LO = 65;  // chunk bytes: 12 nu Qm, or 12 N Qm with TP, 15 bits
localparam integer CM_AR_LLRBASE_LO = 80;  // 40 bits
localparam integer CM_AR_REPORT_LO = 120;  // 40 bits
localparam integer CM_AR_STOREOFF_LO = 160;  // TPD store offset in REs, 12 bits
localparam integer CM_AR_REASON_LO = 172;  // 8 bits
localparam integer CM_AR_COUNT_LO = 180;  // LLR count, 32 bits
localparam integer CM_AR_W = 212;

// SLOT RECORD
localparam integer CM_SR_VALID = 0;
localparam integer CM_SR_ID_LO = 1;  // software slot id, 16 bits
localparam integer CM_SR_NALLOC_LO = 17;  // allocation count, 5 bits
localparam integer CM_SR_NUPD_LO = 22;  // update count, 2 bits
localparam integer CM_SR_USYM0_LO = 24;  // update symbol 0, 4 bits
localparam integer CM_SR_USYM1_LO = 28;  // update symbol 1, 4 bits
localparam integer CM_SR_STATUS_LO = 32;  // completion status, 8 bits
localparam integer CM_SR_SLOTNUM_LO = 40;  // slot number modulo 256
localparam integer CM_SR_WSEQ_LO = 48;  // base W sequence number, 16 bits
localparam integer CM_SR_SMPBASE_LO = 64;  // 40 bits
localparam integer CM_SR_EXPBASE_LO = 104;  // 40 bits
localparam integer CM_SR_ESTBASE_LO = 144;  // 40 bits
localparam integer CM_SR_HEALTH_LO = 184;  // health mask, 64 bits, 1 = antenna faulty
localparam integer CM_SR_RING_IDX_LO = 248;  // descriptor ring index, 16 bits
localparam integer CM_SR_W = 264;

// MMSE-IRC RECORD, AFTER THE LAST ALLOCATION RECORD
// All fields are zero when gamma or K_max is zero.
localparam integer CM_IR_RESBASE_LO = 0;  // residual_base, 40 bits
localparam integer CM_IR_KMAX_LO = 40;  // K_max, 4 bits
localparam integer CM_IR_GM_LO = 44;  // sqrt(gamma/12) mantissa, 16 bits
localparam integer CM_IR_GEXP_LO = 60;  // its exponent, 6 bits signed
localparam integer CM_IR_W = 66;

localparam integer CM_IR_LO = CM_SR_W + CM_MAX_ALLOCS * CM_AR_W;  // offset inside a bank
localparam integer CM_BANK_W = CM_IR_LO + CM_IR_W;
