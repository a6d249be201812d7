// Slot ownership in one SHA-256 engine, dispatch and bank output modelled
module sd_fv_sha_engine (
    input wire         clk,
    input wire         rst_n,
    input wire [  1:0] sha_buf_we,
    input wire [511:0] dsp_blk_data,
    input wire         dsp_blk_first,
    input wire         dsp_blk_last,
    input wire [  5:0] dsp_blk_tag,
    input wire [  1:0] dsp_slot_kill,
    input wire         sha_engine_dig_take,
    input wire [  1:0] sha_engine_dig_release
);

  localparam integer SLOTS = 2;

  wire [  1:0] sha_buf_empty;
  wire [  1:0] sha_blk_start;
  wire         sha_engine_dig_valid;
  wire         sha_engine_dig_slot;
  wire [  5:0] sha_engine_dig_tag;
  wire [255:0] sha_engine_dig_data;
  wire         sha_engine_idle;

  sd_sha_engine u_engine (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sha_buf_we            (sha_buf_we),
      .dsp_blk_data          (dsp_blk_data),
      .dsp_blk_first         (dsp_blk_first),
      .dsp_blk_last          (dsp_blk_last),
      .dsp_blk_tag           (dsp_blk_tag),
      .dsp_slot_kill         (dsp_slot_kill),
      .sha_buf_empty         (sha_buf_empty),
      .sha_blk_start         (sha_blk_start),
      .sha_engine_dig_valid  (sha_engine_dig_valid),
      .sha_engine_dig_slot   (sha_engine_dig_slot),
      .sha_engine_dig_tag    (sha_engine_dig_tag),
      .sha_engine_dig_data   (sha_engine_dig_data),
      .sha_engine_dig_take   (sha_engine_dig_take),
      .sha_engine_dig_release(sha_engine_dig_release),
      .sha_engine_idle       (sha_engine_idle)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;
  reg running_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
    running_q <= started_q;
  end
  always @* begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end
  wire live = started_q && rst_n;

  // dispatch view of each slot
  reg [SLOTS-1:0] owned_q;
  reg [SLOTS-1:0] closed_q;
  reg [5:0] tag_q[0:SLOTS-1];

  // engine view: block buffered, last block buffered, last block started,
  // digest in the bank output
  reg [SLOTS-1:0] full_q;
  reg [SLOTS-1:0] full_last_q;
  reg [SLOTS-1:0] final_started_q;
  reg [SLOTS-1:0] sent_q;

  wire [SLOTS-1:0] write = sha_buf_we & ~dsp_slot_kill;
  wire [SLOTS-1:0] take = sha_engine_dig_take ? (2'b01 << sha_engine_dig_slot) : 2'b00;

  always @(posedge clk or negedge rst_n) begin : b_shadow
    integer s;
    if (!rst_n) begin
      owned_q <= {SLOTS{1'b0}};
      closed_q <= {SLOTS{1'b0}};
      full_q <= {SLOTS{1'b0}};
      full_last_q <= {SLOTS{1'b0}};
      final_started_q <= {SLOTS{1'b0}};
      sent_q <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) tag_q[s] <= 6'd0;
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (dsp_slot_kill[s] || sha_engine_dig_release[s]) begin
          owned_q[s] <= 1'b0;
          closed_q[s] <= 1'b0;
          full_q[s] <= 1'b0;
          final_started_q[s] <= 1'b0;
          sent_q[s] <= 1'b0;
        end else begin
          if (write[s]) begin
            full_q[s] <= 1'b1;
            full_last_q[s] <= dsp_blk_last;
            if (dsp_blk_first) begin
              owned_q[s] <= 1'b1;
              tag_q[s] <= dsp_blk_tag;
            end
            if (dsp_blk_last) closed_q[s] <= 1'b1;
          end else if (sha_blk_start[s]) begin
            full_q[s] <= 1'b0;
          end
          if (sha_blk_start[s] && full_last_q[s]) final_started_q[s] <= 1'b1;
          if (take[s]) sent_q[s] <= 1'b1;
        end
      end
    end
  end

  // Dispatch and bank rules. One block is written per cycle, only into an
  // empty buffer. Unless the slot is killed in that cycle, a first block goes
  // into a free slot and a later one into the slot of its open chunk. A kill
  // never hits a slot whose last block was written. The bank takes an offered
  // digest and releases only a slot whose digest it holds.
  always @* begin : b_environment
    integer s;
    if (live) begin
      assume (sha_buf_we != 2'b11);
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (sha_buf_we[s]) assume (sha_buf_empty[s]);
        if (write[s]) begin
          if (dsp_blk_first) assume (!owned_q[s]);
          else assume (owned_q[s] && !closed_q[s] && tag_q[s] == dsp_blk_tag);
        end
        if (dsp_slot_kill[s]) assume (!closed_q[s]);
        if (sha_engine_dig_release[s]) assume (sent_q[s]);
      end
      if (sha_engine_dig_take) assume (sha_engine_dig_valid);
    end
  end

  // properties
  wire offered = sha_engine_dig_slot;
  always @* begin
    if (live) begin
      // a block starts only from a full buffer, and the buffer flag follows it
      assert ((sha_blk_start & ~full_q) == {SLOTS{1'b0}});
      if (running_q) assert (sha_buf_empty == (~full_q | sha_blk_start));

      // a digest is offered once, by an open slot whose last block started,
      // with that chunk's tag
      if (sha_engine_dig_valid) begin
        assert (owned_q[offered] && final_started_q[offered] && !sent_q[offered]);
        assert (sha_engine_dig_tag == tag_q[offered]);
      end
    end
  end

endmodule
