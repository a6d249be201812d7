// Delta engine sizes, widths and unit interface encodings

// beats and parts
localparam integer SD_DELTA_BEAT_BYTES = 8;
localparam integer SD_DELTA_BEAT_W = 64;
localparam integer SD_DELTA_KEEP_W = 8;
localparam integer SD_DELTA_COUNT_W = 4;
localparam integer SD_DELTA_TAG_W = 8;
localparam integer SD_DELTA_PART_MAX = 65536;
localparam integer SD_DELTA_POS_W = 17;
localparam integer SD_DELTA_BPOS_W = 16;
localparam integer SD_DELTA_LEN32_W = 32;

// anchors and sketch
localparam integer SD_DELTA_HASH_W = 32;
localparam integer SD_DELTA_WINDOW = 16;
localparam integer SD_DELTA_WINDOW_W = 128;
localparam integer SD_DELTA_ANCHOR_GAP = 8;
localparam integer SD_DELTA_MASK_W = 8;
localparam integer SD_DELTA_SF_W = 64;
localparam integer SD_DELTA_SKETCHES = 3;

// anchor table, index h[19:8], check h[27:20]
localparam integer SD_DELTA_TABLE_ENTRIES = 4096;
localparam integer SD_DELTA_TABLE_AW = 12;
localparam integer SD_DELTA_TABLE_BANKS = 16;
localparam integer SD_DELTA_TABLE_BANK_W = 4;
localparam integer SD_DELTA_TABLE_WORDS = 256;
localparam integer SD_DELTA_TABLE_WORD_AW = 8;
localparam integer SD_DELTA_INDEX_LSB = 8;
localparam integer SD_DELTA_CHECK_LSB = 20;
localparam integer SD_DELTA_CHECK_W = 8;
localparam integer SD_DELTA_EPOCH_W = 8;
localparam integer SD_DELTA_CAND_DEPTH = 8;

// store
localparam integer SD_DELTA_BASE_BYTES = 65536;
localparam integer SD_DELTA_TWIN_BYTES = 8192;
localparam integer SD_DELTA_TWIN_AW = 13;
localparam integer SD_DELTA_STORE_RD_LAT = 3;

// match and delta format
localparam integer SD_DELTA_MIN_MATCH = 16;
localparam integer SD_DELTA_INSERT_MAX = 4096;
localparam integer SD_DELTA_FLUSH_REACH = 4111;
localparam integer SD_DELTA_INSERT_HDR = 2;
localparam integer SD_DELTA_COPY_HDR = 5;
localparam integer SD_DELTA_LIMIT_W = 17;
localparam integer SD_DELTA_COUNT32_W = 32;

// instruction kinds from the match unit to the emit unit
localparam integer SD_DELTA_INS_W = 2;
localparam [1:0] SD_DELTA_INS_COPY = 2'd0;
localparam [1:0] SD_DELTA_INS_INSERT = 2'd1;
localparam [1:0] SD_DELTA_INS_LITERAL = 2'd2;
localparam [1:0] SD_DELTA_INS_END = 2'd3;

// delta opcodes, bits 7:6 of an instruction's first byte
localparam [1:0] SD_DELTA_OP_INSERT = 2'b00;
localparam [1:0] SD_DELTA_OP_COPY = 2'b01;

// result records
localparam integer SD_DELTA_RECORD_BEATS = 8;
localparam integer SD_DELTA_CREDITS = 4;
localparam integer SD_DELTA_CREDIT_W = 3;
