// SHA-256 bank of eight engines with two slots each, slot s being slot s % 2 of
// engine s / 2. Dispatch writes 64-byte blocks into the slots' buffers and every
// slot starts its buffered block as soon as the previous one is done. Finished
// digests are taken round-robin over the engines into one output register, and
// a slot is free again once the index has accepted its digest.
module sd_sha_bank (
    clk,
    rst_n,
    dsp_blk_valid,
    dsp_blk_slot,
    dsp_blk_data,
    dsp_blk_first,
    dsp_blk_last,
    dsp_blk_tag,
    sha_buf_empty,
    sha_blk_start,
    sha_slot_done,
    dsp_slot_kill,
    sha_dig_valid,
    sha_dig_tag,
    sha_dig_data,
    idx_dig_ready,
    sha_idle
);
  `include "sd_params.vh"

  localparam integer ENGINE_SLOTS = SD_NUM_SLOTS / SD_NUM_ENGINES;

  input wire clk;
  input wire rst_n;

  input wire dsp_blk_valid;
  input wire [SD_SLOT_W-1:0] dsp_blk_slot;
  input wire [SD_BLOCK_W-1:0] dsp_blk_data;
  input wire dsp_blk_first;
  input wire dsp_blk_last;
  input wire [SD_TAG_W-1:0] dsp_blk_tag;
  output wire [SD_NUM_SLOTS-1:0] sha_buf_empty;
  output wire [SD_NUM_SLOTS-1:0] sha_blk_start;
  output wire [SD_NUM_SLOTS-1:0] sha_slot_done;
  input wire [SD_NUM_SLOTS-1:0] dsp_slot_kill;

  output wire sha_dig_valid;
  output wire [SD_TAG_W-1:0] sha_dig_tag;
  output wire [SD_DIGEST_W-1:0] sha_dig_data;
  input wire idx_dig_ready;

  output wire sha_idle;

  wire [SD_NUM_SLOTS-1:0] sha_buf_we;
  wire [SD_NUM_SLOTS-1:0] sha_release;
  wire [SD_NUM_ENGINES-1:0] sha_engine_dig_valid;
  wire [SD_NUM_ENGINES-1:0] sha_engine_dig_slot;
  wire [SD_TAG_W-1:0] sha_engine_dig_tag[0:SD_NUM_ENGINES-1];
  wire [SD_DIGEST_W-1:0] sha_engine_dig_data[0:SD_NUM_ENGINES-1];
  wire [SD_NUM_ENGINES-1:0] sha_engine_dig_take;
  wire [SD_NUM_ENGINES-1:0] sha_engine_idle;

  reg sha_out_valid_q;
  reg [SD_TAG_W-1:0] sha_out_tag_q;
  reg [SD_SLOT_W-1:0] sha_out_slot_q;
  reg [SD_DIGEST_W-1:0] sha_out_data_q;
  reg [SD_NUM_SLOTS-1:0] sha_slot_done_q;
  reg [SD_ENGINE_W-1:0] sha_rr_next_q;

  reg sha_pick_found;
  reg [SD_ENGINE_W-1:0] sha_pick_engine;
  reg [SD_ENGINE_W-1:0] sha_pick_candidate;
  integer offset;

  // block writes and kills by slot
  assign sha_buf_we = dsp_blk_valid ? ({{(SD_NUM_SLOTS - 1) {1'b0}}, 1'b1} << dsp_blk_slot) :
      {SD_NUM_SLOTS{1'b0}};

  genvar engine;
  generate
    for (engine = 0; engine < SD_NUM_ENGINES; engine = engine + 1) begin : g_engine
      sd_sha_engine u_engine (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .sha_buf_we            (sha_buf_we[engine*ENGINE_SLOTS+:ENGINE_SLOTS]),
          .dsp_blk_data          (dsp_blk_data),
          .dsp_blk_first         (dsp_blk_first),
          .dsp_blk_last          (dsp_blk_last),
          .dsp_blk_tag           (dsp_blk_tag),
          .dsp_slot_kill         (dsp_slot_kill[engine*ENGINE_SLOTS+:ENGINE_SLOTS]),
          .sha_buf_empty         (sha_buf_empty[engine*ENGINE_SLOTS+:ENGINE_SLOTS]),
          .sha_blk_start         (sha_blk_start[engine*ENGINE_SLOTS+:ENGINE_SLOTS]),
          .sha_engine_dig_valid  (sha_engine_dig_valid[engine]),
          .sha_engine_dig_slot   (sha_engine_dig_slot[engine]),
          .sha_engine_dig_tag    (sha_engine_dig_tag[engine]),
          .sha_engine_dig_data   (sha_engine_dig_data[engine]),
          .sha_engine_dig_take   (sha_engine_dig_take[engine]),
          .sha_engine_dig_release(sha_release[engine*ENGINE_SLOTS+:ENGINE_SLOTS]),
          .sha_engine_idle       (sha_engine_idle[engine])
      );
    end
  endgenerate

  // round-robin pick over engines with a digest
  always @(*) begin
    sha_pick_found = 1'b0;
    sha_pick_engine = sha_rr_next_q;
    sha_pick_candidate = sha_rr_next_q;
    for (offset = 0; offset < SD_NUM_ENGINES; offset = offset + 1) begin
      sha_pick_candidate = sha_rr_next_q + offset[SD_ENGINE_W-1:0];
      if (!sha_pick_found && sha_engine_dig_valid[sha_pick_candidate]) begin
        sha_pick_found  = 1'b1;
        sha_pick_engine = sha_pick_candidate;
      end
    end
  end

  wire sha_out_taken = sha_out_valid_q && idx_dig_ready;
  wire sha_out_load = sha_pick_found && (!sha_out_valid_q || idx_dig_ready);

  assign sha_engine_dig_take = sha_out_load ?
      ({{(SD_NUM_ENGINES - 1) {1'b0}}, 1'b1} << sha_pick_engine) : {SD_NUM_ENGINES{1'b0}};
  assign sha_release = sha_out_taken ? ({{(SD_NUM_SLOTS - 1) {1'b0}}, 1'b1} << sha_out_slot_q) :
      {SD_NUM_SLOTS{1'b0}};

  // digest output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sha_out_valid_q <= 1'b0;
      sha_out_tag_q   <= {SD_TAG_W{1'b0}};
      sha_out_slot_q  <= {SD_SLOT_W{1'b0}};
      sha_slot_done_q <= {SD_NUM_SLOTS{1'b0}};
      sha_rr_next_q   <= {SD_ENGINE_W{1'b0}};
    end else begin
      sha_slot_done_q <= sha_release;
      if (sha_out_load) begin
        sha_out_valid_q <= 1'b1;
        sha_out_tag_q   <= sha_engine_dig_tag[sha_pick_engine];
        sha_out_slot_q  <= {sha_pick_engine, sha_engine_dig_slot[sha_pick_engine]};
        sha_rr_next_q   <= sha_pick_engine + 1'b1;
      end else if (sha_out_taken) begin
        sha_out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sha_out_load) begin
      sha_out_data_q <= sha_engine_dig_data[sha_pick_engine];
    end
  end

  assign sha_slot_done = sha_slot_done_q;
  assign sha_dig_valid = sha_out_valid_q;
  assign sha_dig_tag = sha_out_tag_q;
  assign sha_dig_data = sha_out_data_q;
  assign sha_idle = &sha_engine_idle;

endmodule
