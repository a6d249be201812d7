// Free bucket list, a FIFO of 32 bucket addresses with the head held in flops
module sd_index_free (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        free_push,
    input  wire [40:0] free_push_bucket,
    input  wire        free_pop,
    output wire        free_head_valid,
    output wire [40:0] free_head_bucket,
    output wire        free_empty,
    output wire        free_full,
    output wire [ 5:0] free_level
);

  `include "sd_params.vh"

  localparam integer BUCKET_W = SD_AXI_ADDR_W - 7;
  localparam integer PTR_W = 5;
  localparam [SD_FREE_LEVEL_W-1:0] DEPTH = SD_FREE_DEPTH[SD_FREE_LEVEL_W-1:0];
  localparam [SD_FREE_LEVEL_W-1:0] ONE = {{(SD_FREE_LEVEL_W - 1) {1'b0}}, 1'b1};

  reg  [          PTR_W-1:0] write_ptr_q;
  reg  [          PTR_W-1:0] read_ptr_q;
  reg  [SD_FREE_LEVEL_W-1:0] stored_q;
  reg  [SD_FREE_LEVEL_W-1:0] level_q;
  reg                        fetch_q;
  reg                        head_valid_q;
  reg  [       BUCKET_W-1:0] head_q;
  wire [       BUCKET_W-1:0] ram_rdata;

  wire                       push_ok;
  wire                       pop_ok;
  wire                       fetch;

  assign push_ok = free_push && level_q != DEPTH;
  assign pop_ok  = free_pop && head_valid_q;

  // The RAM read takes a cycle, so only one fetch is in flight and it is
  // started only when the head will be empty by the time the data arrives.
  assign fetch   = stored_q != 0 && !fetch_q && (!head_valid_q || pop_ok);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= {PTR_W{1'b0}};
      read_ptr_q   <= {PTR_W{1'b0}};
      stored_q     <= {SD_FREE_LEVEL_W{1'b0}};
      level_q      <= {SD_FREE_LEVEL_W{1'b0}};
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_ok) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (fetch) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + (push_ok ? ONE : 0) - (fetch ? ONE : 0);
      level_q  <= level_q + (push_ok ? ONE : 0) - (pop_ok ? ONE : 0);
      fetch_q  <= fetch;

      if (fetch_q) begin
        head_valid_q <= 1'b1;
      end else if (pop_ok) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fetch_q) begin
      head_q <= ram_rdata;
    end
  end

  sd_ram_1r1w #(
      .WIDTH (BUCKET_W),
      .DEPTH (SD_FREE_DEPTH),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk      (clk),
      .ram_ren  (fetch),
      .ram_raddr(read_ptr_q),
      .ram_rdata(ram_rdata),
      .ram_wen  (push_ok),
      .ram_waddr(write_ptr_q),
      .ram_wdata(free_push_bucket)
  );

  assign free_head_valid  = head_valid_q;
  assign free_head_bucket = head_q;
  assign free_empty       = level_q == 0;
  assign free_full        = level_q == DEPTH;
  assign free_level       = level_q;

endmodule
