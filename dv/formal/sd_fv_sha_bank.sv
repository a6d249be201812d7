// Digest hand-over in the SHA-256 bank, the engines cut to their proven offer rules
module sd_fv_sha_bank (
    input wire clk,
    input wire rst_n,
    input wire idx_dig_ready
);

  localparam integer ENGINES = 8;
  localparam integer SLOTS = 16;

  wire [ 15:0] sha_buf_empty;
  wire [ 15:0] sha_blk_start;
  wire [ 15:0] sha_slot_done;
  wire         sha_dig_valid;
  wire [  5:0] sha_dig_tag;
  wire [255:0] sha_dig_data;
  wire         sha_idle;

  // The engines' digest offers are cut points in the proof script, so the
  // block inputs do not matter.
  sd_sha_bank u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .dsp_blk_valid(1'b0),
      .dsp_blk_slot (4'd0),
      .dsp_blk_data (512'd0),
      .dsp_blk_first(1'b0),
      .dsp_blk_last (1'b0),
      .dsp_blk_tag  (6'd0),
      .sha_buf_empty(sha_buf_empty),
      .sha_blk_start(sha_blk_start),
      .sha_slot_done(sha_slot_done),
      .dsp_slot_kill(16'd0),
      .sha_dig_valid(sha_dig_valid),
      .sha_dig_tag  (sha_dig_tag),
      .sha_dig_data (sha_dig_data),
      .idx_dig_ready(idx_dig_ready),
      .sha_idle     (sha_idle)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @* begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end
  wire live = started_q && rst_n;

  wire [ENGINES-1:0] offer_valid = u_bank.sha_engine_dig_valid;
  wire [ENGINES-1:0] offer_slot = u_bank.sha_engine_dig_slot;
  wire [ENGINES-1:0] take = u_bank.sha_engine_dig_take;
  wire [SLOTS-1:0] slot_release = u_bank.sha_release;
  wire handshake = sha_dig_valid && idx_dig_ready;

  reg [5:0] offer_tag[0:ENGINES-1];
  always @* begin : b_tags
    integer e;
    for (e = 0; e < ENGINES; e = e + 1) offer_tag[e] = u_bank.sha_engine_dig_tag[e];
  end

  // slots whose digest the bank holds or has handed on
  reg [SLOTS-1:0] sent_q;
  reg [SLOTS-1:0] pending_q;
  reg [5:0] sent_tag_q[0:SLOTS-1];
  reg [SLOTS-1:0] done_expected_q;
  reg [3:0] passed_over_q[0:ENGINES-1];

  always @(posedge clk or negedge rst_n) begin : b_shadow
    integer e;
    integer s;
    if (!rst_n) begin
      sent_q <= {SLOTS{1'b0}};
      pending_q <= {SLOTS{1'b0}};
      done_expected_q <= {SLOTS{1'b0}};
      for (e = 0; e < ENGINES; e = e + 1) passed_over_q[e] <= 4'd0;
    end else begin
      done_expected_q <= handshake ? pending_q : {SLOTS{1'b0}};
      for (e = 0; e < ENGINES; e = e + 1) begin
        if (!offer_valid[e] || take[e]) passed_over_q[e] <= 4'd0;
        else if (take != {ENGINES{1'b0}}) passed_over_q[e] <= passed_over_q[e] + 4'd1;
      end
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (slot_release[s]) sent_q[s] <= 1'b0;
        if (handshake) pending_q[s] <= 1'b0;
      end
      for (e = 0; e < ENGINES; e = e + 1) begin
        if (take[e]) begin
          sent_q[{e[2:0], offer_slot[e]}] <= 1'b1;
          pending_q[{e[2:0], offer_slot[e]}] <= 1'b1;
          sent_tag_q[{e[2:0], offer_slot[e]}] <= offer_tag[e];
        end
      end
    end
  end

  // Engine rule, proven on sd_sha_engine. A slot whose digest was taken is not
  // offered again until the bank releases it.
  always @* begin : b_engines
    integer e;
    if (live) begin
      for (e = 0; e < ENGINES; e = e + 1) begin
        if (offer_valid[e]) assume (!sent_q[{e[2:0], offer_slot[e]}]);
      end
    end
  end

  // the digest at the output belongs to the one slot taken and not yet handed on
  wire [SLOTS-1:0] pending_twice = pending_q & (pending_q - 1'b1);
  reg [5:0] pending_tag;
  always @* begin : b_pending_tag
    integer s;
    pending_tag = 6'd0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (pending_q[s]) pending_tag = pending_tag | sent_tag_q[s];
    end
  end

  always @* begin : b_check
    integer e;
    if (live) begin
      assert (pending_twice == {SLOTS{1'b0}});
      assert ((pending_q != {SLOTS{1'b0}}) == sha_dig_valid);
      if (sha_dig_valid) assert (sha_dig_tag == pending_tag);
      assert ((slot_release & ~(sent_q & pending_q)) == {SLOTS{1'b0}});
      assert (sha_slot_done == done_expected_q);
      for (e = 0; e < ENGINES; e = e + 1) assert (passed_over_q[e] < 4'd8);
    end
  end

endmodule
