// Record beat layout on the record stream

localparam integer SD_RECORD_BEATS = 8;

// beat 0, header
localparam integer SD_REC_KIND_LSB = 0;
localparam integer SD_REC_REASON_LSB = 2;
localparam integer SD_REC_RESULT_LSB = 4;
localparam integer SD_REC_STREAM_LSB = 8;
localparam integer SD_REC_COUNT_LSB = 16;
localparam integer SD_REC_COUNT_W = 8;
localparam integer SD_REC_LENGTH_LSB = 32;

// beat 1 offset, beat 2 locator, beats 3 to 6 digest, beat 7 zero
localparam integer SD_REC_BEAT_HEADER = 0;
localparam integer SD_REC_BEAT_OFFSET = 1;
localparam integer SD_REC_BEAT_LOCATOR = 2;
localparam integer SD_REC_BEAT_DIGEST = 3;
localparam integer SD_REC_BEAT_SPARE = 7;
