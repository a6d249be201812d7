// Counter LO-then-HI read in the register file, for one counter chosen by the solver
module sd_fv_regs_snapshot (
    input wire        clk,
    input wire        rst_n,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot,

    input wire [63:0] idx_locator_next,
    input wire        idx_free_full,
    input wire [ 5:0] idx_free_level,
    input wire        blk_idle,
    input wire [15:0] ing_open,
    input wire [15:0] ing_drop,
    input wire [ 3:0] ing_cnt_bytes,
    input wire        rec_evt_chunk,
    input wire        rec_evt_new,
    input wire        rec_evt_duplicate,
    input wire        rec_evt_error,
    input wire        rec_evt_abort,
    input wire        idx_evt_probe,
    input wire        idx_evt_merged,
    input wire        idx_evt_read,
    input wire        idx_evt_chain_read,
    input wire        idx_evt_spill,
    input wire        idx_evt_free_empty,
    input wire        idx_evt_index_error,
    input wire        idx_evt_chain_error
);

`include "sd_regs.vh"

  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;
  wire        reg_enable;
  wire [16:0] reg_min_size;
  wire [16:0] reg_avg_size;
  wire [16:0] reg_max_size;
  wire [63:0] reg_mask_strict;
  wire [63:0] reg_mask_loose;
  wire        reg_gear_we;
  wire [ 7:0] reg_gear_addr;
  wire [63:0] reg_gear_wdata;
  wire [47:0] reg_index_base;
  wire [ 5:0] reg_bucket_bits;
  wire [ 7:0] reg_chain_limit;
  wire        reg_locator_we;
  wire [63:0] reg_locator_wdata;
  wire        reg_free_push;
  wire [47:0] reg_free_addr;
  wire        reg_abort_valid;
  wire [15:0] reg_abort_mask;
  wire        reg_release_valid;
  wire [15:0] reg_release_mask;

  sd_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .reg_enable         (reg_enable),
      .reg_min_size       (reg_min_size),
      .reg_avg_size       (reg_avg_size),
      .reg_max_size       (reg_max_size),
      .reg_mask_strict    (reg_mask_strict),
      .reg_mask_loose     (reg_mask_loose),
      .reg_gear_we        (reg_gear_we),
      .reg_gear_addr      (reg_gear_addr),
      .reg_gear_wdata     (reg_gear_wdata),
      .reg_index_base     (reg_index_base),
      .reg_bucket_bits    (reg_bucket_bits),
      .reg_chain_limit    (reg_chain_limit),
      .reg_locator_we     (reg_locator_we),
      .reg_locator_wdata  (reg_locator_wdata),
      .reg_free_push      (reg_free_push),
      .reg_free_addr      (reg_free_addr),
      .reg_abort_valid    (reg_abort_valid),
      .reg_abort_mask     (reg_abort_mask),
      .reg_release_valid  (reg_release_valid),
      .reg_release_mask   (reg_release_mask),
      .idx_locator_next   (idx_locator_next),
      .idx_free_full      (idx_free_full),
      .idx_free_level     (idx_free_level),
      .blk_idle           (blk_idle),
      .ing_open           (ing_open),
      .ing_drop           (ing_drop),
      .ing_cnt_bytes      (ing_cnt_bytes),
      .rec_evt_chunk      (rec_evt_chunk),
      .rec_evt_new        (rec_evt_new),
      .rec_evt_duplicate  (rec_evt_duplicate),
      .rec_evt_error      (rec_evt_error),
      .rec_evt_abort      (rec_evt_abort),
      .idx_evt_probe      (idx_evt_probe),
      .idx_evt_merged     (idx_evt_merged),
      .idx_evt_read       (idx_evt_read),
      .idx_evt_chain_read (idx_evt_chain_read),
      .idx_evt_spill      (idx_evt_spill),
      .idx_evt_free_empty (idx_evt_free_empty),
      .idx_evt_index_error(idx_evt_index_error),
      .idx_evt_chain_error(idx_evt_chain_error)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @* begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end
  wire live = started_q && rst_n;

  // An uninitialized register that keeps its value is a free constant.
  reg [3:0] watch;
  always @(posedge clk) watch <= watch;

  // APB4 master rules: a setup phase is followed by its access phase with the
  // same transfer, which holds until pready
  reg         setup_q;
  reg         waiting_q;
  reg  [11:0] addr_q;
  reg         write_q;
  reg  [31:0] wdata_q;
  reg  [ 3:0] strb_q;

  wire        setup = psel && !penable;
  wire        access = psel && penable;
  wire        done = access && pready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q   <= 1'b0;
      waiting_q <= 1'b0;
      addr_q    <= 12'd0;
      write_q   <= 1'b0;
      wdata_q   <= 32'd0;
      strb_q    <= 4'd0;
    end else begin
      setup_q   <= setup;
      waiting_q <= access && !pready;
      addr_q    <= paddr;
      write_q   <= pwrite;
      wdata_q   <= pwdata;
      strb_q    <= pstrb;
    end
  end

  always @* begin
    if (live) begin
      assume (watch < SD_NUM_COUNTERS[3:0]);
      if (penable) assume (psel);
      if (setup_q || waiting_q) begin
        assume (access);
        assume (paddr == addr_q && pwrite == write_q && pwdata == wdata_q && pstrb == strb_q);
      end else begin
        assume (!penable);
      end
    end
  end

  // events of the watched counter
  reg [3:0] increment;
  always @* begin
    case (watch)
      SD_CNT_BYTES_IN[3:0]: increment = ing_cnt_bytes;
      SD_CNT_CHUNKS[3:0]: increment = {3'd0, rec_evt_chunk};
      SD_CNT_NEW[3:0]: increment = {3'd0, rec_evt_new};
      SD_CNT_DUPLICATE[3:0]: increment = {3'd0, rec_evt_duplicate};
      SD_CNT_MERGED[3:0]: increment = {3'd0, idx_evt_merged};
      SD_CNT_PROBES[3:0]: increment = {3'd0, idx_evt_probe};
      SD_CNT_BUCKET_READS[3:0]: increment = {3'd0, idx_evt_read};
      SD_CNT_CHAIN_READS[3:0]: increment = {3'd0, idx_evt_chain_read};
      SD_CNT_SPILLS[3:0]: increment = {3'd0, idx_evt_spill};
      SD_CNT_INDEX_ERRORS[3:0]: increment = {3'd0, rec_evt_error};
      SD_CNT_ABORTS[3:0]: increment = {3'd0, rec_evt_abort};
      default: increment = {3'd0, idx_evt_free_empty};
    endcase
  end

  reg [63:0] count_ref_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_ref_q <= 64'd0;
    else count_ref_q <= count_ref_q + {60'd0, increment};
  end

  // The counter outputs are cut in the proof script, and the watched counter
  // is held to the reference, as the regs_counter proof shows for the counter
  // alone. That holds here only if the counter sees the event port of this
  // cycle and the block reset, so both are asserted.
  reg [63:0] counter_value[0:SD_NUM_COUNTERS-1];
  reg [ 3:0] counter_inc[0:SD_NUM_COUNTERS-1];
  reg [SD_NUM_COUNTERS-1:0] counter_reset_n;

  always @* begin
    counter_value[0] = {
      u_regs.g_counter[0].u_counter.cnt_high, u_regs.g_counter[0].u_counter.cnt_low
    };
    counter_inc[0] = u_regs.g_counter[0].u_counter.cnt_inc;
    counter_reset_n[0] = u_regs.g_counter[0].u_counter.rst_n;
  end

  genvar n;
  generate
    for (n = 1; n < SD_NUM_COUNTERS; n = n + 1) begin : g_event
      always @* begin
        counter_value[n] = {
          u_regs.g_counter[n].u_counter.cnt_high, u_regs.g_counter[n].u_counter.cnt_low
        };
        counter_inc[n] = {3'd0, u_regs.g_counter[n].u_counter.cnt_inc};
        counter_reset_n[n] = u_regs.g_counter[n].u_counter.rst_n;
      end
    end
  endgenerate

  always @* begin
    if (live) begin
      assume (counter_value[watch] == count_ref_q);
      assert (counter_inc[watch] == increment);
      assert (counter_reset_n[watch] == rst_n);
    end
  end

  // counter reads
  wire [11:0] watch_low = SD_REG_CNT_BASE + {5'd0, watch, 3'd0};
  wire in_counters = paddr >= SD_REG_CNT_BASE
                     && paddr < SD_REG_CNT_BASE + 12'd8 * SD_NUM_COUNTERS[11:0];
  wire read_done = done && !pwrite;
  wire low_read = read_done && in_counters && paddr[2:0] == 3'd0;
  wire high_read = read_done && in_counters && paddr[2:0] == 3'd4;
  wire watch_read = low_read && paddr == watch_low;

  // The holding register is known while the last LO read was of the watched
  // counter, and after reset, when it is 0.
  reg [31:0] held_q;
  reg        held_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 32'd0;
      held_known_q <= 1'b1;
    end else if (watch_read) begin
      held_q       <= count_ref_q[63:32];
      held_known_q <= 1'b1;
    end else if (low_read) begin
      held_known_q <= 1'b0;
    end
  end

  always @* begin
    if (live) begin
      if (watch_read) assert (prdata == count_ref_q[31:0] && !pslverr);
      if (high_read && held_known_q) assert (prdata == held_q && !pslverr);
    end
  end

endmodule
