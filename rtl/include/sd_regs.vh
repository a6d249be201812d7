// Register offsets and fields

localparam integer SD_APB_ADDR_W = 12;

localparam [11:0] SD_REG_ID = 12'h000;
localparam [11:0] SD_REG_CTRL = 12'h004;
localparam [11:0] SD_REG_STATUS = 12'h008;
localparam [11:0] SD_REG_DROP = 12'h00C;
localparam [11:0] SD_REG_ABORT = 12'h010;
localparam [11:0] SD_REG_RELEASE = 12'h014;
localparam [11:0] SD_REG_IRQ_STATUS = 12'h018;
localparam [11:0] SD_REG_IRQ_ENABLE = 12'h01C;
localparam [11:0] SD_REG_MIN_SIZE = 12'h020;
localparam [11:0] SD_REG_AVG_SIZE = 12'h024;
localparam [11:0] SD_REG_MAX_SIZE = 12'h028;
localparam [11:0] SD_REG_MASK_STRICT_LO = 12'h030;
localparam [11:0] SD_REG_MASK_STRICT_HI = 12'h034;
localparam [11:0] SD_REG_MASK_LOOSE_LO = 12'h038;
localparam [11:0] SD_REG_MASK_LOOSE_HI = 12'h03C;
localparam [11:0] SD_REG_INDEX_BASE_LO = 12'h040;
localparam [11:0] SD_REG_INDEX_BASE_HI = 12'h044;
localparam [11:0] SD_REG_BUCKETS = 12'h048;
localparam [11:0] SD_REG_CHAIN_LIMIT = 12'h04C;
localparam [11:0] SD_REG_LOCATOR_NEXT_LO = 12'h050;
localparam [11:0] SD_REG_LOCATOR_NEXT_HI = 12'h054;
localparam [11:0] SD_REG_FREE_PUSH_LO = 12'h058;
localparam [11:0] SD_REG_FREE_PUSH_HI = 12'h05C;
localparam [11:0] SD_REG_FREE_LEVEL = 12'h060;
localparam [11:0] SD_REG_ABORT_FULL = 12'h064;
localparam [11:0] SD_REG_GEAR_INDEX = 12'h070;
localparam [11:0] SD_REG_GEAR_DATA_LO = 12'h074;
localparam [11:0] SD_REG_GEAR_DATA_HI = 12'h078;

// 64-bit counters, low word at the offset, high word at offset + 4
localparam [11:0] SD_REG_CNT_BASE = 12'h100;
localparam integer SD_NUM_COUNTERS = 12;
localparam integer SD_CNT_BYTES_IN = 0;
localparam integer SD_CNT_CHUNKS = 1;
localparam integer SD_CNT_NEW = 2;
localparam integer SD_CNT_DUPLICATE = 3;
localparam integer SD_CNT_MERGED = 4;
localparam integer SD_CNT_PROBES = 5;
localparam integer SD_CNT_BUCKET_READS = 6;
localparam integer SD_CNT_CHAIN_READS = 7;
localparam integer SD_CNT_SPILLS = 8;
localparam integer SD_CNT_INDEX_ERRORS = 9;
localparam integer SD_CNT_ABORTS = 10;
localparam integer SD_CNT_FREE_EMPTY = 11;

// fields
localparam [31:0] SD_ID_VALUE = 32'h5344_1000;
localparam integer SD_ID_BUILD_GEAR = 0;
localparam integer SD_CTRL_ENABLE = 0;
localparam integer SD_STATUS_IDLE = 0;
localparam integer SD_STATUS_ENABLED = 1;
localparam integer SD_STATUS_OPEN_LSB = 16;
localparam integer SD_IRQ_INDEX_ERROR = 0;
localparam integer SD_IRQ_CHAIN_ERROR = 1;
localparam integer SD_IRQ_FREE_EMPTY = 2;
localparam integer SD_NUM_IRQ = 3;

// reset values
localparam [16:0] SD_MIN_SIZE_RESET = 17'd2048;
localparam [16:0] SD_AVG_SIZE_RESET = 17'd8192;
localparam [16:0] SD_MAX_SIZE_RESET = 17'd65536;
localparam [63:0] SD_MASK_STRICT_RESET = 64'h7FFF_0000_0000_0000;
localparam [63:0] SD_MASK_LOOSE_RESET = 64'h7FF0_0000_0000_0000;
localparam [5:0] SD_BUCKETS_RESET = 6'd10;
localparam [7:0] SD_CHAIN_LIMIT_RESET = 8'd8;

// ABORT records outstanding per stream, ABORT_FULL set at this count
localparam integer SD_ABORT_DEPTH = 4;
