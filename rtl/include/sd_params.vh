// Block-wide sizes and widths

// streams and beats
localparam integer SD_NUM_STREAMS = 16;
localparam integer SD_STREAM_W = 4;
localparam integer SD_BEAT_BYTES = 8;
localparam integer SD_BEAT_W = 64;
localparam integer SD_KEEP_W = 8;
localparam integer SD_NBYTES_W = 4;
localparam integer SD_OFFSET_W = 48;
localparam integer SD_INST_W = 5;

// chunk sizes
localparam integer SD_LEN_W = 17;
localparam integer SD_SIZE_FLOOR = 2048;
localparam integer SD_SIZE_CEIL = 65536;
localparam integer SD_HASH_W = 64;

// ingress queue and history
localparam integer SD_QUEUE_DEPTH = 8;
localparam integer SD_QUEUE_PTR_W = 3;
localparam integer SD_QUEUE_AW = 7;
localparam integer SD_HIST_BEATS = 8;
localparam integer SD_HIST_AW = 7;

// boundary loop
localparam integer SD_LOOP_STAGES = 8;
localparam integer SD_GEAR_ENTRIES = 256;
localparam integer SD_GEAR_AW = 8;

// staging rings
localparam integer SD_RING_WORDS = 256;
localparam integer SD_RING_AW = 8;
localparam integer SD_RING_WORD_W = 128;
localparam integer SD_RING_BYTES = 4096;
localparam integer SD_RING_PTR_W = 13;

// hash slots and chunk tags
localparam integer SD_NUM_ENGINES = 8;
localparam integer SD_ENGINE_W = 3;
localparam integer SD_NUM_SLOTS = 16;
localparam integer SD_SLOT_W = 4;
localparam integer SD_NUM_TAGS = 64;
localparam integer SD_TAG_W = 6;
localparam integer SD_BLOCK_W = 512;
localparam integer SD_DIGEST_W = 256;
localparam integer SD_LOCATOR_W = 64;

// index memory port
localparam integer SD_AXI_ADDR_W = 48;
localparam integer SD_AXI_DATA_W = 128;
localparam integer SD_AXI_STRB_W = 16;
localparam integer SD_AXI_ID_W = 4;
localparam integer SD_PROBE_ENTRIES = 24;
localparam integer SD_PROBE_W = 5;
localparam integer SD_READ_IDS = 16;
localparam integer SD_WB_ENTRIES = 16;
localparam integer SD_FREE_DEPTH = 32;
localparam integer SD_FREE_LEVEL_W = 6;
localparam integer SD_CHAIN_LIMIT_W = 8;
localparam integer SD_BUCKET_BITS_W = 6;
localparam integer SD_BUCKET_BITS_MAX = 32;

// chunk end reasons
localparam [1:0] SD_REASON_NONE = 2'd0;
localparam [1:0] SD_REASON_MATCH = 2'd1;
localparam [1:0] SD_REASON_MAX = 2'd2;
localparam [1:0] SD_REASON_END = 2'd3;

// index results
localparam [2:0] SD_RESULT_NEW = 3'd0;
localparam [2:0] SD_RESULT_DUPLICATE = 3'd1;
localparam [2:0] SD_RESULT_READ_ERROR = 3'd2;
localparam [2:0] SD_RESULT_WRITE_ERROR = 3'd3;
localparam [2:0] SD_RESULT_CHAIN_ERROR = 3'd4;

// record kinds
localparam [1:0] SD_KIND_CHUNK = 2'd0;
localparam [1:0] SD_KIND_END = 2'd1;
localparam [1:0] SD_KIND_ABORT = 2'd2;
