// Assertions for sd_regs, bound to every instance
module sd_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,

    input logic        reg_enable,
    input logic [16:0] reg_min_size,
    input logic [16:0] reg_avg_size,
    input logic [16:0] reg_max_size,
    input logic [63:0] reg_mask_strict,
    input logic [63:0] reg_mask_loose,
    input logic        reg_gear_we,
    input logic [47:0] reg_index_base,
    input logic [ 5:0] reg_bucket_bits,
    input logic [ 7:0] reg_chain_limit,
    input logic        reg_locator_we,
    input logic        reg_free_push,
    input logic [47:0] reg_free_addr,
    input logic        reg_abort_valid,
    input logic [15:0] reg_abort_mask,
    input logic        reg_release_valid,
    input logic [15:0] reg_release_mask,

    input logic [2:0] irq_status,
    input logic [2:0] irq_enable,

    input logic        abort_write,
    input logic [31:0] pwdata,
    input logic [15:0] abort_full,
    input logic [ 2:0] abort_pending[16],
    input logic        rec_evt_abort,
    input logic [ 3:0] rec_evt_abort_stream
);

  localparam int ABORT_DEPTH = 4;

  // An asynchronous reset that is low from time zero has no edge in
  // simulation, so the flops only take their reset value at the first clock.
  bit powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  wire [271:0] config_bus = {
    reg_min_size,
    reg_avg_size,
    reg_max_size,
    reg_mask_strict,
    reg_mask_loose,
    reg_index_base,
    reg_bucket_bits,
    reg_chain_limit
  };

  // APB4 slave
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && powered_q |-> !pready && !irq);
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && psel && penable |-> pready);
  a_err_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);
  a_err_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr && !pwrite |-> prdata == 32'd0);
  a_idle_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable) |-> prdata == 32'd0);

  // pulses last one cycle, because an APB write takes two
  a_gear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_gear_we |=> !reg_gear_we);
  a_locator_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_locator_we |=> !reg_locator_we);
  a_free_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_free_push |=> !reg_free_push);
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_abort_valid |=> !reg_abort_valid);
  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_release_valid |=> !reg_release_valid);
  a_abort_mask :
  assert property (@(posedge clk) disable iff (!rst_n) reg_abort_valid |-> reg_abort_mask != 16'd0);
  a_release_mask :
  assert property (@(posedge clk) disable iff (!rst_n) reg_release_valid |-> reg_release_mask != 16'd0);

  // An ABORT write that selects a full stream is refused whole, and a stream
  // never has more than four ABORT records outstanding.
  a_abort_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_write && (pwdata[15:0] & abort_full) != 16'd0 |-> pslverr ##1 !reg_abort_valid);
  a_abort_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_abort_valid |-> ($past(abort_full) & reg_abort_mask) == 16'd0);
  a_abort_record_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_evt_abort |-> abort_pending[rec_evt_abort_stream] != 3'd0);
  generate
    for (genvar s = 0; s < 16; s++) begin : g_abort
      a_abort_bound :
      assert property (@(posedge clk) disable iff (!rst_n) abort_pending[s] <= 3'(ABORT_DEPTH));
      a_abort_full :
      assert property (@(posedge clk) disable iff (!rst_n)
          abort_full[s] == (abort_pending[s] == 3'(ABORT_DEPTH)));
    end
  endgenerate

  // configuration holds while enabled
  a_config_stable :
  assert property (@(posedge clk) disable iff (!rst_n) reg_enable |=> $stable(
      config_bus
  ) && !reg_gear_we && !reg_locator_we);

  // configuration stays legal
  a_sizes_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_min_size >= 17'd2048 && reg_avg_size >= 17'd2048 && reg_max_size >= 17'd2048
      && reg_min_size <= 17'd65536 && reg_avg_size <= 17'd65536 && reg_max_size <= 17'd65536);
  a_sizes_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_enable |-> reg_min_size <= reg_avg_size && reg_avg_size <= reg_max_size);
  a_index_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_index_base[6:0] == 7'd0 && reg_bucket_bits <= 6'd32 && reg_chain_limit != 8'd0);
  a_free_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) reg_free_push |-> reg_free_addr[6:0] == 7'd0);

  // interrupt follows the enabled status bits one cycle later
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  )));

`ifndef SD_BUILD_GEAR
  a_no_gear :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_gear_we);
`endif

endmodule

bind sd_regs sd_regs_checker u_sd_regs_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .reg_enable       (reg_enable),
    .reg_min_size     (reg_min_size),
    .reg_avg_size     (reg_avg_size),
    .reg_max_size     (reg_max_size),
    .reg_mask_strict  (reg_mask_strict),
    .reg_mask_loose   (reg_mask_loose),
    .reg_gear_we      (reg_gear_we),
    .reg_index_base   (reg_index_base),
    .reg_bucket_bits  (reg_bucket_bits),
    .reg_chain_limit  (reg_chain_limit),
    .reg_locator_we   (reg_locator_we),
    .reg_free_push    (reg_free_push),
    .reg_free_addr    (reg_free_addr),
    .reg_abort_valid  (reg_abort_valid),
    .reg_abort_mask   (reg_abort_mask),
    .reg_release_valid(reg_release_valid),
    .reg_release_mask (reg_release_mask),
    .irq_status       (irq_status_q),
    .irq_enable       (irq_enable_q),
    .abort_write      (access && write_q && sel_q == SEL_ABORT),
    .pwdata           (pwdata),
    .abort_full       (abort_full),
    .abort_pending    (abort_pending_q),
    .rec_evt_abort    (rec_evt_abort),
    .rec_evt_abort_stream(rec_evt_abort_stream)
);
