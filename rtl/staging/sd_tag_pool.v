// Free chunk tags, up to two taken and two returned per cycle
module sd_tag_pool (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [1:0] dsp_pool_take,
    input  wire       dsp_pool_put0_valid,
    input  wire [5:0] dsp_pool_put0_tag,
    input  wire       dsp_pool_put1_valid,
    input  wire [5:0] dsp_pool_put1_tag,
    output wire [5:0] dsp_pool_head0,
    output wire [5:0] dsp_pool_head1,
    output reg  [6:0] dsp_pool_count
);

  // The shared include also holds constants of the other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = SD_TAG_W + 1;
  localparam [SD_TAG_W-1:0] TAG_ONE = {{(SD_TAG_W - 1) {1'b0}}, 1'b1};

  integer i;

  reg [SD_TAG_W-1:0] entry_q[0:SD_NUM_TAGS-1];
  reg [SD_TAG_W-1:0] rd_ptr_q;
  reg [SD_TAG_W-1:0] wr_ptr_q;

  wire [SD_TAG_W-1:0] wr_ptr_next = wr_ptr_q + TAG_ONE;
  wire [1:0] put_count = {1'b0, dsp_pool_put0_valid} + {1'b0, dsp_pool_put1_valid};

  assign dsp_pool_head0 = entry_q[rd_ptr_q];
  assign dsp_pool_head1 = entry_q[rd_ptr_q+TAG_ONE];

  // The list starts full, every tag once, so its entries carry a reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SD_NUM_TAGS; i = i + 1) begin
        entry_q[i] <= i[SD_TAG_W-1:0];
      end
      rd_ptr_q <= {SD_TAG_W{1'b0}};
      wr_ptr_q <= {SD_TAG_W{1'b0}};
      dsp_pool_count <= SD_NUM_TAGS[COUNT_W-1:0];
    end else begin
      if (dsp_pool_put0_valid) begin
        entry_q[wr_ptr_q] <= dsp_pool_put0_tag;
      end
      if (dsp_pool_put1_valid) begin
        entry_q[dsp_pool_put0_valid?wr_ptr_next : wr_ptr_q] <= dsp_pool_put1_tag;
      end
      wr_ptr_q <= wr_ptr_q + {{(SD_TAG_W - 2) {1'b0}}, put_count};
      rd_ptr_q <= rd_ptr_q + {{(SD_TAG_W - 2) {1'b0}}, dsp_pool_take};
      dsp_pool_count <= dsp_pool_count + {{(COUNT_W - 2) {1'b0}}, put_count} -
          {{(COUNT_W - 2) {1'b0}}, dsp_pool_take};
    end
  end

endmodule
