// Tag pool ownership, followed for one tag chosen by the solver
module sd_fv_tag_pool (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] take,
    input wire       put0_valid,
    input wire [5:0] put0_tag,
    input wire       put1_valid,
    input wire [5:0] put1_tag
);

  localparam integer NUM_TAGS = 64;

  // An uninitialized register that keeps its value is a free constant.
  reg [5:0] watch;
  always @(posedge clk) watch <= watch;

  wire [5:0] head0;
  wire [5:0] head1;
  wire [6:0] count;

  sd_tag_pool u_pool (
      .clk                (clk),
      .rst_n              (rst_n),
      .dsp_pool_take      (take),
      .dsp_pool_put0_valid(put0_valid),
      .dsp_pool_put0_tag  (put0_tag),
      .dsp_pool_put1_valid(put1_valid),
      .dsp_pool_put1_tag  (put1_tag),
      .dsp_pool_head0     (head0),
      .dsp_pool_head1     (head1),
      .dsp_pool_count     (count)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @* begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end
  wire live = started_q && rst_n;

  // the watched tag is held by the user
  wire take0 = take != 2'd0;
  wire take1 = take == 2'd2;
  wire taken = (take0 && head0 == watch) || (take1 && head1 == watch);
  wire returned = (put0_valid && put0_tag == watch) || (put1_valid && put1_tag == watch);
  reg held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (taken) begin
      held_q <= 1'b1;
    end else if (returned) begin
      held_q <= 1'b0;
    end
  end

  // User rules. Take only what the pool has, return the watched tag only while
  // holding it, never one tag on both ports, and never more tags than are out.
  wire [6:0] put_count = {6'd0, put0_valid} + {6'd0, put1_valid};
  always @* begin
    if (live) begin
      assume (take != 2'd3);
      assume ({5'd0, take} <= count);
      assume (count + put_count <= NUM_TAGS[6:0]);
      if (returned) assume (held_q);
      assume (!(put0_valid && put1_valid && put0_tag == put1_tag));
    end
  end

  // Induction strengthening. The watched tag sits in the free region exactly
  // when it is not held, and at most once.
  wire [5:0] rd_ptr = u_pool.rd_ptr_q;
  wire [5:0] wr_ptr = u_pool.wr_ptr_q;
  reg [NUM_TAGS-1:0] found;
  always @* begin : b_found
    integer i;
    for (i = 0; i < NUM_TAGS; i = i + 1) begin
      found[i] = {1'b0, i[5:0] - rd_ptr} < count && u_pool.entry_q[i] == watch;
    end
  end

  wire [NUM_TAGS-1:0] found_twice = found & (found - {{(NUM_TAGS - 1) {1'b0}}, 1'b1});

  always @* begin
    if (live) begin
      assert (!(taken && held_q));
      assert (!(take1 && head0 == watch && head1 == watch));
      assert (count <= NUM_TAGS[6:0]);
      assert (wr_ptr == rd_ptr + count[5:0]);
      assert (found_twice == {NUM_TAGS{1'b0}});
      assert ((|found) == !held_q);
    end
  end

endmodule
