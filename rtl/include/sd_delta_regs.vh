// Delta engine register offsets and fields

localparam integer SD_DELTA_APB_ADDR_W = 12;

localparam [11:0] SD_DELTA_REG_ID = 12'h000;
localparam [11:0] SD_DELTA_REG_CTRL = 12'h004;
localparam [11:0] SD_DELTA_REG_STATUS = 12'h008;
localparam [11:0] SD_DELTA_REG_IRQ_STATUS = 12'h00C;
localparam [11:0] SD_DELTA_REG_IRQ_ENABLE = 12'h010;
localparam [11:0] SD_DELTA_REG_ANCHOR_MASK = 12'h020;
localparam [11:0] SD_DELTA_REG_DELTA_LIMIT = 12'h024;
localparam [11:0] SD_DELTA_REG_CNT_BASE = 12'h100;

// ID: 'SD', version 0.1, block code 0x10
localparam [31:0] SD_DELTA_ID_VALUE = 32'h5344_0110;

localparam integer SD_DELTA_CTRL_ENABLE = 0;
localparam integer SD_DELTA_STATUS_IDLE = 0;
localparam integer SD_DELTA_STATUS_CLEARING = 1;

localparam integer SD_DELTA_IRQ_W = 4;
localparam integer SD_DELTA_IRQ_RECORD = 0;
localparam integer SD_DELTA_IRQ_OVER_LIMIT = 1;
localparam integer SD_DELTA_IRQ_TOO_LONG = 2;
localparam integer SD_DELTA_IRQ_BASE_REPLACED = 3;

localparam [7:0] SD_DELTA_ANCHOR_MASK_RESET = 8'h0F;
localparam [16:0] SD_DELTA_LIMIT_RESET = 17'h1FFFF;

// counters, 64 bits at SD_DELTA_REG_CNT_BASE + 8n
localparam integer SD_DELTA_NUM_COUNTERS = 9;
localparam integer SD_DELTA_CNT_JOBS = 0;
localparam integer SD_DELTA_CNT_BASE_BYTES = 1;
localparam integer SD_DELTA_CNT_TARGET_BYTES = 2;
localparam integer SD_DELTA_CNT_DELTA_BYTES = 3;
localparam integer SD_DELTA_CNT_COPIES = 4;
localparam integer SD_DELTA_CNT_INSERTS = 5;
localparam integer SD_DELTA_CNT_COPY_BYTES = 6;
localparam integer SD_DELTA_CNT_OVER_LIMIT = 7;
localparam integer SD_DELTA_CNT_TOO_LONG = 8;
