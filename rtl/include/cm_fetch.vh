// Constants of the read managers, trackers and rings of cm_fetch.
// Included inside module bodies, so every name here is a localparam.

// PRB CONTEXTS
localparam integer CM_FET_CTX = 8;  // PRBs between command and the last stream item
localparam integer CM_FET_CTX_W = 3;

// TRACKERS
localparam integer CM_FET_IDS = 32;  // bursts outstanding per manager, one tracker entry each
localparam integer CM_FET_ID_W = 5;
localparam integer CM_FET_OUT_W = 6;  // outstanding count, 0 to 32
localparam integer CM_FET_STAMP_W = 17;  // issue time; one bit above the timeout register
localparam integer CM_FET_MAX_BEATS = 256;
localparam integer CM_FET_PAGE_BYTES = 4096;

// TRACKER ENTRY KINDS
localparam [1:0] CM_FET_K_EXP = 2'd0;  // exponent beat, sample ring
localparam [1:0] CM_FET_K_SMP = 2'd1;  // sample beats, sample ring, clip counted
localparam [1:0] CM_FET_K_EST = 2'd2;  // estimate record, estimate ring
localparam [1:0] CM_FET_K_DRD = 2'd3;  // descriptor or mask read, straight to cm_ctl
localparam [1:0] CM_FET_K_RES = 2'd0;  // residual record, estimate ring (manager C has no exponents)

// RINGS
localparam integer CM_FET_SRING_DEPTH = 1280;  // per sample manager
localparam integer CM_FET_ERING_DEPTH = 512;
localparam integer CM_FET_RING_W = 11;  // ring index, wide enough for either ring
localparam integer CM_FET_JOB_BEATS = 49;  // exponent beat and 48 sample beats of a PRB-symbol

// CLIP COUNTS
// At most 13 symbols x 12 subcarriers x 2 mantissas = 312 per antenna and PRB.
localparam integer CM_FET_CLIP_W = 9;
localparam [15:0] CM_FET_CLIP_HI = 16'h7FFF;
localparam [15:0] CM_FET_CLIP_LO = 16'h8000;

// OUTPUT STREAMS
localparam integer CM_FET_OUT_DEPTH = 4;
localparam integer CM_FET_CLIP_WAIT = 3;  // cycles from the last beat to a final clip count
