// Register offsets of the AXI4-Lite port, in bytes.

localparam [11:0] CM_REG_ID = 12'h000;
localparam [11:0] CM_REG_PARAM0 = 12'h004;
localparam [11:0] CM_REG_PARAM1 = 12'h008;
localparam [11:0] CM_REG_CTRL = 12'h010;
localparam [11:0] CM_REG_STATUS = 12'h014;
localparam [11:0] CM_REG_IRQ_STATUS = 12'h018;
localparam [11:0] CM_REG_IRQ_ENABLE = 12'h01C;
localparam [11:0] CM_REG_RING_BASE_LO = 12'h020;
localparam [11:0] CM_REG_RING_BASE_HI = 12'h024;
localparam [11:0] CM_REG_RING_SIZE = 12'h028;
localparam [11:0] CM_REG_RING_HEAD = 12'h02C;
localparam [11:0] CM_REG_RING_TAIL = 12'h030;
localparam [11:0] CM_REG_CQ_BASE_LO = 12'h040;
localparam [11:0] CM_REG_CQ_BASE_HI = 12'h044;
localparam [11:0] CM_REG_CQ_SIZE = 12'h048;
localparam [11:0] CM_REG_CQ_HEAD = 12'h04C;
localparam [11:0] CM_REG_CQ_TAIL = 12'h050;
localparam [11:0] CM_REG_CLIP_THRESH = 12'h060;
localparam [11:0] CM_REG_DEAD_THRESH = 12'h064;
localparam [11:0] CM_REG_BURST_THRESH = 12'h068;
localparam [11:0] CM_REG_NOISE_FLOOR = 12'h06C;
localparam [11:0] CM_REG_RD_TIMEOUT = 12'h070;
localparam [11:0] CM_REG_EVM_THRESH = 12'h074;
localparam [11:0] CM_REG_CYCLE_LO = 12'h078;
localparam [11:0] CM_REG_CYCLE_HI = 12'h07C;
localparam [11:0] CM_REG_SLOTS_DONE = 12'h080;
localparam [11:0] CM_REG_SLOTS_ABORTED = 12'h084;
localparam [11:0] CM_REG_LAST_DURATION = 12'h088;

localparam [31:0] CM_ID_VALUE = 32'h434D_0100;
