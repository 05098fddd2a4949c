// Shared constants of the detector: slot geometry, PRB header, stream kinds and codes.
// Included inside module bodies, so every name here is a localparam.

// SLOT GEOMETRY
localparam integer CM_SYMBOLS = 14;  // OFDM symbols per slot
localparam integer CM_SUBCARRIERS = 12;  // subcarriers per PRB
localparam integer CM_BEATS_PER_RE = 4;
localparam integer CM_BEATS_PER_PRB_SYMBOL = 48;
localparam integer CM_MAX_DATA_SYMBOLS = 13;
localparam integer CM_MAX_UPDATES = 2;
localparam integer CM_MAX_ALLOC_LAYERS = 4;
localparam integer CM_ADDR_W = 40;  // byte address on every manager
localparam integer CM_RID_W = 5;  // 32 outstanding bursts per read manager
localparam integer CM_WID_W = 4;
localparam integer CM_SEQ_W = 16;  // W set sequence numbers, compared modulo 2^16

// FIELD WIDTHS SIZED FOR THE PRODUCTION MAXIMUM
localparam integer CM_PRB_W = 9;
localparam integer CM_SYM_W = 4;
localparam integer CM_LAYER_IDX_W = 4;
localparam integer CM_ALLOC_IDX_W = 5;
localparam integer CM_MAX_LAYERS = 16;
localparam integer CM_MAX_ALLOCS = 24;
localparam integer CM_MOD_W = 3;

// PRB HEADER
// One header leads every PRB on every framed stream. Fields are fixed width so the
// header has one layout in every configuration; unused high bits are zero.
localparam integer CM_HDR_W = 256;
localparam integer CM_HDR_BANK = 0;
localparam integer CM_HDR_FIRST = 1;  // first PRB of its slot
localparam integer CM_HDR_LAST = 2;  // last PRB the scheduler issues for its slot
localparam integer CM_HDR_ERASE = 3;  // PRB erased, any cause
localparam integer CM_HDR_ABORT = 4;  // cause: deadline abort
localparam integer CM_HDR_RDERR = 5;  // cause: read error or read timeout
localparam integer CM_HDR_UPD_LO = 6;  // used-update mask, 2 bits
localparam integer CM_HDR_PRB_LO = 8;  // PRB index, 9 bits
localparam integer CM_HDR_SYM_LO = 17;  // union data-symbol bitmap, 14 bits
localparam integer CM_HDR_LMASK_LO = 32;  // active-layer mask, 16 bits
localparam integer CM_HDR_AMAP_LO = 48;  // active-allocation bitmap, 24 bits
localparam integer CM_HDR_WSEQ_LO = 72;  // sequence number of the PRB's first W set
localparam integer CM_HDR_SLOT_LO = 88;  // slot number modulo 256, for tags
localparam integer CM_HDR_SLOT_W = 8;
localparam integer CM_HDR_KP_LO = 96;  // interference columns K_p, 4 bits, 0 with MMSE-IRC off
localparam integer CM_HDR_FALLBACK = 100;  // residual read failed, the PRB runs plain MMSE
localparam integer CM_HDR_OWNER_LO = 128;  // allocation index owning layer k, 5 bits a layer

// MMSE-IRC
localparam integer CM_KP_W = 4;
localparam integer CM_KP_MAX = 12;  // interference columns on one PRB
localparam integer CM_RES_BEATS = 49;  // residual record: exponent beat, then 12 REs of 4 beats
localparam integer CM_RES_RE_BEATS = 48;
localparam integer CM_GM_W = 16;  // virtual-column scale mantissa, [2^15, 2^16)
localparam integer CM_GEXP_W = 6;  // its signed exponent, -23 to -15
localparam integer CM_PRES_W = 32;  // residual power per live antenna, UQ16.16
localparam integer CM_VDROP_W = 4;  // dropped virtual columns of one W set

// STREAM ITEM KINDS
localparam [1:0] CM_KIND_HEAD = 2'd0;
localparam [1:0] CM_KIND_EXP = 2'd1;  // exponent beat or per-symbol side item
localparam [1:0] CM_KIND_DATA = 2'd2;
localparam [1:0] CM_KIND_MARK = 2'd3;  // reserved

// MODULATION CODES
localparam [2:0] CM_MOD_PI2BPSK = 3'd0;
localparam [2:0] CM_MOD_QPSK = 3'd1;
localparam [2:0] CM_MOD_QAM16 = 3'd2;
localparam [2:0] CM_MOD_QAM64 = 3'd3;
localparam [2:0] CM_MOD_QAM256 = 3'd4;

// AXI RESPONSES
localparam [1:0] CM_RESP_OKAY = 2'b00;
localparam [1:0] CM_RESP_EXOKAY = 2'b01;
localparam [1:0] CM_RESP_SLVERR = 2'b10;
localparam [1:0] CM_RESP_DECERR = 2'b11;

// NUMERIC FORMATS AT UNIT BOUNDARIES
localparam integer CM_SMP_W = 16;  // sample and H mantissa per component
localparam integer CM_SEXP_W = 8;  // signed block exponent of whitened samples
localparam integer CM_DEXP_W = 8;  // signed column exponent of H~ and row exponent of W
localparam integer CM_W_W = 16;  // W mantissa per component, Q1.15
localparam integer CM_A_W = 32;  // Gram and Cholesky entries per component
localparam integer CM_X_W = 16;  // equalized symbols per component, Q4.11
localparam integer CM_X_FRAC = 11;
localparam integer CM_MU_W = 16;  // gain, UQ0.16
localparam integer CM_SINR_W = 32;  // linear SINR, UQ20.12
localparam integer CM_SINR_FRAC = 12;
localparam integer CM_VAR_W = 24;  // error variance v = mu^2 / SINR, UQ0.24
localparam integer CM_UNB_W = 16;  // unbias mantissa, value unb 2^(uexp - 15)
localparam integer CM_UEXP_W = 6;  // unbias exponent, unsigned left shift
localparam integer CM_LLRM_W = 16;  // LLR multiplier
localparam integer CM_LLRS_W = 5;  // LLR right shift
localparam integer CM_LLR_W = 8;
localparam integer CM_POW_MAN_W = 32;  // expected power mantissa, UQ.8 noise units
localparam integer CM_POW_EXP_W = 6;  // its power-of-two exponent, above the mantissa
localparam integer CM_POW_W = CM_POW_MAN_W + CM_POW_EXP_W;

// PER-LAYER SCALARS OF A W SET, PACKED LSB FIRST
localparam integer CM_SC_WEXP = 0;
localparam integer CM_SC_MU = CM_SC_WEXP + CM_DEXP_W;
localparam integer CM_SC_VAR = CM_SC_MU + CM_MU_W;
localparam integer CM_SC_SINR = CM_SC_VAR + CM_VAR_W;
localparam integer CM_SC_UNB = CM_SC_SINR + CM_SINR_W;
localparam integer CM_SC_UEXP = CM_SC_UNB + CM_UNB_W;
localparam integer CM_SC_LLRM = CM_SC_UEXP + CM_UEXP_W;
localparam integer CM_SC_LLRS = CM_SC_LLRM + CM_LLRM_W;
localparam integer CM_SC_DROP = CM_SC_LLRS + CM_LLRS_W;
localparam integer CM_SC_W = CM_SC_DROP + 1;

// W SET TAG
localparam integer CM_TAG_SEQ_LO = 0;  // 16-bit sequence number
localparam integer CM_TAG_PRB_LO = 16;  // 9-bit PRB
localparam integer CM_TAG_UPD = 25;  // update index
localparam integer CM_TAG_BANK = 26;
localparam integer CM_TAG_ERASE = 27;
localparam integer CM_TAG_SLOT_LO = 28;  // slot number modulo 256
localparam integer CM_TAG_W = 36;

// DESCRIPTOR LAYOUT, BYTE OFFSETS
localparam integer CM_DESC_BYTES = 1024;  // ring entry stride
localparam integer CM_DESC_HDR_BYTES = 64;
localparam integer CM_ALLOC_REC_BYTES = 32;
localparam integer CM_DESC_READ_BYTES = CM_DESC_HDR_BYTES + CM_MAX_ALLOCS * CM_ALLOC_REC_BYTES;

// REPORT AND COMPLETION ENTRY
localparam integer CM_REPORT_BYTES = 128;
localparam integer CM_CQE_BYTES = 32;

// COMPLETION STATUS
localparam [7:0] CM_ST_OK = 8'd0;
localparam [7:0] CM_ST_ABORTED = 8'd1;
localparam [7:0] CM_ST_DESC_ERR = 8'd2;
localparam [7:0] CM_ST_TOO_MANY = 8'd3;
localparam [7:0] CM_ST_BAD_HEADER = 8'd4;

// ALLOCATION REASON CODES
localparam [7:0] CM_RS_OK = 8'd0;
localparam [7:0] CM_RS_BAD_PRB = 8'd1;
localparam [7:0] CM_RS_BAD_LAYERS = 8'd2;
localparam [7:0] CM_RS_BAD_MOD = 8'd3;
localparam [7:0] CM_RS_BAD_BITMAP = 8'd4;
localparam [7:0] CM_RS_BAD_ADDR = 8'd5;
localparam [7:0] CM_RS_LAYER_CONFLICT = 8'd16;
localparam [7:0] CM_RS_LAYER_REPEAT = 8'd17;
localparam [7:0] CM_RS_BPSK_LAYERS = 8'd18;
localparam [7:0] CM_RS_TP_LAYERS = 8'd19;
localparam [7:0] CM_RS_TP_SIZE = 8'd20;
localparam [7:0] CM_RS_TP_CAPACITY = 8'd21;
localparam [7:0] CM_RS_SLOT_HEADER = 8'd22;
localparam [7:0] CM_RS_ABORTED = 8'd32;

// W PATH SET RECORD {owner, layer_mask, tag, idx}, LEAST SIGNIFICANT FIELD LAST
localparam integer CM_INFO_IDX_LO = 0;  // H~ buffer entry, 3 bits
localparam integer CM_INFO_TAG_LO = 3;  // W set tag, CM_TAG_W bits
localparam integer CM_INFO_LMASK_LO = CM_INFO_TAG_LO + CM_TAG_W;  // 16 bits
localparam integer CM_INFO_OWNER_LO = CM_INFO_LMASK_LO + 16;  // 16 x 5 bits
localparam integer CM_INFO_W = CM_INFO_OWNER_LO + 80;

// MMSE-IRC FIELDS ABOVE THE BASE SET RECORD
// A unit that carries CM_INFO_IRC_W bits keeps the base record in the low CM_INFO_W bits.
localparam integer CM_INFO_CMAP_LO = CM_INFO_W;  // layer at position k, 16 x 4 bits
localparam integer CM_INFO_KV_LO = CM_INFO_CMAP_LO + 64;  // virtual columns of the set, 4 bits
localparam integer CM_INFO_KP_LO = CM_INFO_KV_LO + 4;  // K_p of the PRB command, 4 bits
localparam integer CM_INFO_FB = CM_INFO_KP_LO + 4;  // the PRB fell back
localparam integer CM_INFO_IRC_W = CM_INFO_FB + 1;

// DFT-S-OFDM CHUNK HEAD
localparam integer CM_CHK_BANK = 0;
localparam integer CM_CHK_ALLOC_LO = 1;  // 5 bits
localparam integer CM_CHK_J_LO = 6;  // data-symbol count index, 4 bits
localparam integer CM_CHK_SYM_LO = 10;  // OFDM symbol, 4 bits
localparam integer CM_CHK_MOD_LO = 14;  // 3 bits
localparam integer CM_CHK_LLRM_LO = 17;  // 16 bits
localparam integer CM_CHK_LLRS_LO = 33;  // 5 bits
localparam integer CM_CHK_FLAGS_LO = 38;  // 8 bits: [0] burst, [1] erased, [2] aborted
localparam integer CM_CHK_NPRB_LO = 46;  // 9 bits
localparam integer CM_CHK_SLOT_LO = 55;  // 8 bits
localparam integer CM_CHK_W = 64;
localparam integer CM_TP_LANES = 8;  // REs per item after the IDFT

// SIDE-ITEM FLAGS OF THE EQUALIZED AND LLR STREAMS
localparam integer CM_FL_POWER_BURST = 0;
localparam integer CM_FL_ERASED = 1;
localparam integer CM_FL_DIST_BURST = 2;
localparam integer CM_FL_ABORTED = 3;
