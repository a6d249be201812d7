// 64-bit event counter against a plain 64-bit reference, at both increment widths
module sd_fv_regs_counter (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] bytes_inc,
    input wire       event_inc
);

  wire [31:0] bytes_low;
  wire [31:0] bytes_high;
  wire [31:0] event_low;
  wire [31:0] event_high;

  sd_regs_counter #(
      .INC_W(4)
  ) u_bytes (
      .clk     (clk),
      .rst_n   (rst_n),
      .cnt_inc (bytes_inc),
      .cnt_low (bytes_low),
      .cnt_high(bytes_high)
  );

  sd_regs_counter #(
      .INC_W(1)
  ) u_event (
      .clk     (clk),
      .rst_n   (rst_n),
      .cnt_inc (event_inc),
      .cnt_low (event_low),
      .cnt_high(event_high)
  );

  // Reset is asserted in the first cycle and is free afterwards, so the proof
  // also covers a reset in mid-count.
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @* begin
    if (!started_q) assume (!rst_n);
  end

  // reference counts
  reg [63:0] bytes_ref_q;
  reg [63:0] event_ref_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bytes_ref_q <= 64'd0;
      event_ref_q <= 64'd0;
    end else begin
      bytes_ref_q <= bytes_ref_q + {60'd0, bytes_inc};
      event_ref_q <= event_ref_q + {63'd0, event_inc};
    end
  end

  always @* begin
    if (started_q) begin
      assert ({bytes_high, bytes_low} == bytes_ref_q);
      assert ({event_high, event_low} == event_ref_q);
    end
  end

endmodule
