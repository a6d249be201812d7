// Index bucket layout, little-endian in memory

localparam integer SD_BKT_DIGEST_BYTES = 32;
localparam integer SD_BKT_LOCATOR_OFFSET = 96;
localparam integer SD_BKT_CONTROL_OFFSET = 120;

// control word
localparam integer SD_BKT_COUNT_LSB = 0;
localparam integer SD_BKT_COUNT_W = 2;
localparam integer SD_BKT_NEXT_LSB = 7;
localparam integer SD_BKT_NEXT_MSB = 47;

// AXI bursts
localparam [7:0] SD_BKT_BURST_LEN = 8'd7;
localparam [2:0] SD_BKT_BURST_SIZE = 3'd4;
localparam [1:0] SD_AXI_BURST_INCR = 2'b01;
localparam [1:0] SD_AXI_RESP_OKAY = 2'b00;
