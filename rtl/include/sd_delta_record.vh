// Delta engine result record, status bits and beat numbers

localparam integer SD_DELTA_STATUS_W = 16;
localparam integer SD_DELTA_ST_HAS_BASE = 0;
localparam integer SD_DELTA_ST_NO_ANCHOR = 1;
localparam integer SD_DELTA_ST_BASE_REPLACED = 2;
localparam integer SD_DELTA_ST_OVER_LIMIT = 3;
localparam integer SD_DELTA_ST_BASE_TOO_LONG = 4;
localparam integer SD_DELTA_ST_TARGET_TOO_LONG = 5;

// beat 0: status in 15:0, delta length in 63:32
// beat 1: base length in 31:0, target length in 63:32
// beat 2: COPY count in 31:0, INSERT count in 63:32
// beat 3: copied bytes in 31:0, inserted bytes in 63:32
// beat 4: target anchors in 31:0
// beats 5 to 7: super-features 0 to 2
localparam integer SD_DELTA_REC_STATUS = 0;
localparam integer SD_DELTA_REC_LENGTHS = 1;
localparam integer SD_DELTA_REC_COUNTS = 2;
localparam integer SD_DELTA_REC_BYTES = 3;
localparam integer SD_DELTA_REC_ANCHORS = 4;
localparam integer SD_DELTA_REC_SF0 = 5;
localparam integer SD_DELTA_REC_SF1 = 6;
localparam integer SD_DELTA_REC_SF2 = 7;
