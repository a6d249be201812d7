// Boundary loop
//
// A beat runs through eight stages, one byte per stage, and every byte gets its
// cut test and chunk count on the way. We step each byte's hash one stage ahead
// of its test, so the 64-bit Gear add and the masked zero test never share a
// cycle. Stage 0 therefore steps bytes 0 and 1 and tests nothing, and stage 1
// tests both. A stream's next beat can enter stage 0 while its previous beat
// sits in lp_out, and stage 0 then takes hash, count and offset from lp_out.

// Both builds keep the same ports, and each leaves some inputs unread. The
// Rabin build has no table and a 63-bit state, and the Gear build needs no
// outgoing bytes.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module sd_loop (
    input wire clk,
    input wire rst_n,

    // lookahead for the Gear table reads
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        iss_la_valid,
    input wire [63:0] iss_la_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // beat at stage 0
    input wire        iss_valid,
    input wire [ 3:0] iss_stream,
    input wire [63:0] iss_data,
    input wire [ 3:0] iss_nbytes,
    input wire        iss_final,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] iss_hash,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [16:0] iss_count,
    input wire [47:0] iss_offset,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] iss_outgoing,
    /* verilator lint_on UNUSEDSIGNAL */

    // configuration
    input wire [16:0] reg_min_size,
    input wire [16:0] reg_avg_size,
    input wire [16:0] reg_max_size,
    input wire [63:0] reg_mask_strict,
    input wire [63:0] reg_mask_loose,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        reg_gear_we,
    input wire [ 7:0] reg_gear_addr,
    input wire [63:0] reg_gear_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        reg_abort_valid,
    input wire [15:0] reg_abort_mask,

    // beat leaving stage 7
    output wire        lp_out_valid,
    output wire [ 3:0] lp_out_stream,
    output wire [63:0] lp_out_data,
    output wire [ 3:0] lp_out_nbytes,
    output wire        lp_out_final,
    output wire [47:0] lp_out_base,
    output wire [63:0] lp_out_hash,
    output wire [16:0] lp_out_count,
    output wire [47:0] lp_out_offset,
    output wire        lp_out_open,
    output wire [ 2:0] lp_out_open_pos,
    output wire        lp_out_cut,
    output wire [ 2:0] lp_out_cut_pos,
    output wire [ 1:0] lp_out_cut_reason,
    output wire [16:0] lp_out_cut_len,
    output wire        lp_out_end,
    output wire [16:0] lp_out_end_len,

    output wire        lp_idle,
    output wire [15:0] lp_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STAGES = SD_LOOP_STAGES;
  localparam integer LAST = STAGES - 1;
  localparam integer STREAMS = SD_NUM_STREAMS;
  localparam integer STREAM_W = SD_STREAM_W;
  localparam integer DATA_W = SD_BEAT_W;
  localparam integer NBYTES_W = SD_NBYTES_W;
  localparam integer HASH_W = SD_HASH_W;
  localparam integer LEN_W = SD_LEN_W;
  localparam integer OFFSET_W = SD_OFFSET_W;
  localparam integer POS_W = 3;
  localparam integer REASON_W = 2;
  localparam [LEN_W-1:0] ONE = 1;
  localparam [LEN_W-1:0] TWO = 2;

  // size limits one and two bytes ahead
  reg [LEN_W-1:0] limit1_min_q;
  reg [LEN_W-1:0] limit1_avg_q;
  reg [LEN_W-1:0] limit1_max_q;
  reg [LEN_W-1:0] limit2_min_q;
  reg [LEN_W-1:0] limit2_avg_q;
  reg [LEN_W-1:0] limit2_max_q;

  // The sizes only change while the block is disabled and idle, so we take
  // the subtracts out of the stages and register them here.
  always @(posedge clk) begin
    limit1_min_q <= reg_min_size - ONE;
    limit1_avg_q <= reg_avg_size - ONE;
    limit1_max_q <= reg_max_size - ONE;
    limit2_min_q <= reg_min_size - TWO;
    limit2_avg_q <= reg_avg_size - TWO;
    limit2_max_q <= reg_max_size - TWO;
  end

  wire [        STREAMS-1:0] abort_hit = reg_abort_mask & {STREAMS{reg_abort_valid}};

  // stage registers, index k is the register after stage k
  wire [         STAGES-1:0] stage_valid_q;
  wire [STAGES*STREAM_W-1:0] stage_stream_q;
  wire [  STAGES*DATA_W-1:0] stage_data_q;
  wire [STAGES*NBYTES_W-1:0] stage_nbytes_q;
  wire [         STAGES-1:0] stage_final_q;
  wire [STAGES*OFFSET_W-1:0] stage_base_q;
  wire [  STAGES*HASH_W-1:0] stage_hash_q;
  wire [   STAGES*LEN_W-1:0] stage_count_q;

  // state of the next byte to test, not kept after stage 7
  wire [           LAST-1:0] stage_empty_q;
  wire [           LAST-1:0] stage_at_max_q;
  wire [           LAST-1:0] stage_at_min_q;
  wire [           LAST-1:0] stage_at_avg_q;

  // beat fields from stage 1 on, index k-1 for stage k
  wire [           LAST-1:0] stage_open_q;
  wire [     LAST*POS_W-1:0] stage_open_pos_q;
  wire [           LAST-1:0] stage_cut_q;
  wire [     LAST*POS_W-1:0] stage_cut_pos_q;
  wire [  LAST*REASON_W-1:0] stage_cut_reason_q;
  wire [     LAST*LEN_W-1:0] stage_cut_len_q;

  // end of the beat, from stage 7
  wire [          LEN_W-1:0] last_count;
  wire                       last_empty;
  reg                        out_end_q;
  reg  [          LEN_W-1:0] out_end_len_q;
  reg  [       OFFSET_W-1:0] out_offset_q;

`ifdef SD_BUILD_GEAR
  localparam integer WORD_W = SD_HASH_W;

  // Gear table copies
  //
  // Byte k is added in stage max(k-1, 0), so its table read leaves two
  // stages before that and the word waits one cycle in gear_word_q.
  reg                      la_valid_q;
  reg  [              7:0] la_byte2_q;

  // table words, byte k's word in bits 64k+63:64k
  wire [STAGES*WORD_W-1:0] gear_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_valid_q <= 1'b0;
    end else begin
      la_valid_q <= iss_la_valid;
    end
  end

  always @(posedge clk) begin
    la_byte2_q <= iss_la_data[23:16];
  end

  wire [  STAGES-1:0] lookup_en;
  wire [STAGES*8-1:0] lookup_addr;

  assign lookup_en[0] = iss_la_valid;
  assign lookup_addr[7:0] = iss_la_data[7:0];
  assign lookup_en[1] = iss_la_valid;
  assign lookup_addr[15:8] = iss_la_data[15:8];
  assign lookup_en[2] = la_valid_q;
  assign lookup_addr[23:16] = la_byte2_q;
  assign lookup_en[3] = iss_valid;
  assign lookup_addr[31:24] = iss_data[31:24];

  genvar table_index;
  generate
    for (table_index = 0; table_index < STAGES; table_index = table_index + 1) begin : g_table
      wire [WORD_W-1:0] table_word;

      if (table_index >= 4) begin : g_from_stage
        assign lookup_en[table_index] = stage_valid_q[table_index-4];
        assign lookup_addr[table_index*8+:8] =
            stage_data_q[(table_index-4)*DATA_W+table_index*8+:8];
      end

      // Table writes only come while the block is disabled and idle, so they
      // never meet a lookup.
      sd_ram_1p #(
          .WIDTH (WORD_W),
          .DEPTH (SD_GEAR_ENTRIES),
          .ADDR_W(SD_GEAR_AW)
      ) u_table (
          .clk      (clk),
          .ram_en   (lookup_en[table_index] | reg_gear_we),
          .ram_we   (reg_gear_we),
          .ram_addr (reg_gear_we ? reg_gear_addr : lookup_addr[table_index*8+:8]),
          .ram_wdata(reg_gear_wdata),
          .ram_rdata(table_word)
      );

      reg [WORD_W-1:0] word_q;

      always @(posedge clk) begin
        word_q <= table_word;
      end

      assign gear_word_q[table_index*WORD_W+:WORD_W] = word_q;
    end
  endgenerate
`endif

  // Stage 0
  //
  // The stream's previous beat may be in lp_out in this cycle, in which case
  // its state is newer than the iss_* copy.
  //
  // Bytes past nbytes still step the hash here and in the later stages. Only
  // a final beat is short, and it leaves a zero state behind, so the result
  // never reaches a cut test or the context.
  wire lp_out_hit = stage_valid_q[LAST] & (stage_stream_q[LAST*STREAM_W+:STREAM_W] == iss_stream);

  wire [LEN_W-1:0] entry_count = lp_out_hit ? lp_out_count : iss_count;
  wire [OFFSET_W-1:0] entry_base = lp_out_hit ? lp_out_offset : iss_offset;
  wire [HASH_W-1:0] entry_hash0;
  wire [HASH_W-1:0] entry_hash1;

`ifdef SD_BUILD_GEAR
  wire [HASH_W-1:0] entry_hash = lp_out_hit ? lp_out_hash : iss_hash;

  sd_gear_step #(
      .BYTES(1)
  ) u_entry_step1 (
      .step_hash_in (entry_hash),
      .step_words   (gear_word_q[WORD_W-1:0]),
      .step_hash_out(entry_hash0)
  );

  // Byte 1 is added from the same entry state, as 4H + 2G0 + G1, so stage 0
  // holds one carry chain and not two in series.
  sd_gear_step #(
      .BYTES(2)
  ) u_entry_step2 (
      .step_hash_in (entry_hash),
      .step_words   (gear_word_q[2*WORD_W-1:0]),
      .step_hash_out(entry_hash1)
  );
`else
  wire [HASH_W-2:0] entry_hash = lp_out_hit ? lp_out_hash[HASH_W-2:0] : iss_hash[HASH_W-2:0];
  wire [HASH_W-2:0] rabin_step1;
  wire [HASH_W-2:0] rabin_step2;

  sd_rabin_step #(
      .BYTES(1)
  ) u_entry_step1 (
      .step_hash_in  (entry_hash),
      .step_bytes_in (iss_data[7:0]),
      .step_bytes_out(iss_outgoing[7:0]),
      .step_hash_out (rabin_step1)
  );

  sd_rabin_step #(
      .BYTES(2)
  ) u_entry_step2 (
      .step_hash_in  (entry_hash),
      .step_bytes_in (iss_data[15:0]),
      .step_bytes_out(iss_outgoing[15:0]),
      .step_hash_out (rabin_step2)
  );

  assign entry_hash0 = {1'b0, rabin_step1};
  assign entry_hash1 = {1'b0, rabin_step2};
`endif

  reg                head_valid_q;
  reg                head_final_q;
  reg [STREAM_W-1:0] head_stream_q;
  reg [  DATA_W-1:0] head_data_q;
  reg [NBYTES_W-1:0] head_nbytes_q;
  reg [OFFSET_W-1:0] head_base_q;
  reg [  HASH_W-1:0] head_hash0_q;
  reg [  HASH_W-1:0] head_hash1_q;
  reg [   LEN_W-1:0] head_count_q;
  reg                head_empty_q;
  reg                head_at_max_q;
  reg                head_at_min_q;
  reg                head_at_avg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_final_q <= 1'b0;
    end else begin
      head_valid_q <= iss_valid & ~abort_hit[iss_stream];
      head_final_q <= iss_final;
    end
  end

  always @(posedge clk) begin
    head_stream_q <= iss_stream;
    head_data_q   <= iss_data;
    head_nbytes_q <= iss_nbytes;
    head_base_q   <= entry_base;
    head_hash0_q  <= entry_hash0;
    head_hash1_q  <= entry_hash1;
    head_count_q  <= entry_count;
    head_empty_q  <= entry_count == {LEN_W{1'b0}};
    head_at_max_q <= entry_count == limit1_max_q;
    head_at_min_q <= entry_count >= limit1_min_q;
    head_at_avg_q <= entry_count >= limit1_avg_q;
  end

  assign stage_valid_q[0] = head_valid_q;
  assign stage_final_q[0] = head_final_q;
  assign stage_stream_q[STREAM_W-1:0] = head_stream_q;
  assign stage_data_q[DATA_W-1:0] = head_data_q;
  assign stage_nbytes_q[NBYTES_W-1:0] = head_nbytes_q;
  assign stage_base_q[OFFSET_W-1:0] = head_base_q;
  assign stage_hash_q[HASH_W-1:0] = head_hash1_q;
  assign stage_count_q[LEN_W-1:0] = head_count_q;
  assign stage_empty_q[0] = head_empty_q;
  assign stage_at_max_q[0] = head_at_max_q;
  assign stage_at_min_q[0] = head_at_min_q;
  assign stage_at_avg_q[0] = head_at_avg_q;

`ifndef SD_BUILD_GEAR
  // Outgoing bytes. Every stage passes the whole word on and reads one byte
  // of it, so later stages leave low bytes unread and synthesis trims them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(LAST-1)*DATA_W-1:0] stage_outgoing_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [         DATA_W-1:0] head_outgoing_q;

  always @(posedge clk) begin
    head_outgoing_q <= iss_outgoing;
  end

  assign stage_outgoing_q[DATA_W-1:0] = head_outgoing_q;
`endif

  // Stages 1 to 7
  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_stage
      wire                prev_valid = stage_valid_q[stage-1];
      wire                prev_final = stage_final_q[stage-1];
      wire [STREAM_W-1:0] prev_stream = stage_stream_q[(stage-1)*STREAM_W+:STREAM_W];
      wire [  DATA_W-1:0] prev_data = stage_data_q[(stage-1)*DATA_W+:DATA_W];
      wire [NBYTES_W-1:0] prev_nbytes = stage_nbytes_q[(stage-1)*NBYTES_W+:NBYTES_W];
      wire [OFFSET_W-1:0] prev_base = stage_base_q[(stage-1)*OFFSET_W+:OFFSET_W];
      wire [  HASH_W-1:0] prev_hash = stage_hash_q[(stage-1)*HASH_W+:HASH_W];

      // state and beat fields before this stage's byte
      wire [   LEN_W-1:0] in_count;
      wire                in_empty;
      wire                in_at_max;
      wire                in_at_min;
      wire                in_at_avg;
      wire                in_open;
      wire [   POS_W-1:0] in_open_pos;
      wire                in_cut;
      wire [   POS_W-1:0] in_cut_pos;
      wire [REASON_W-1:0] in_cut_reason;
      wire [   LEN_W-1:0] in_cut_len;

      if (stage == 1) begin : g_byte0
        // Byte 0 was stepped in stage 0 and is tested here, ahead of byte 1.
        // A cut on byte 0 empties the chunk and clears the MAX and MIN flags
        // of byte 1.
        wire [LEN_W-1:0] before_count = stage_count_q[LEN_W-1:0];
        wire             byte0_empty;

        sd_loop_stage #(
            .BYTE(0)
        ) u_test0 (
            .stage_nbytes        (prev_nbytes),
            .stage_hash          (head_hash0_q),
            .stage_mask_strict   (reg_mask_strict),
            .stage_mask_loose    (reg_mask_loose),
            .stage_at_max        (stage_at_max_q[0]),
            .stage_at_min        (stage_at_min_q[0]),
            .stage_at_avg        (stage_at_avg_q[0]),
            .stage_count         (before_count),
            .stage_empty         (stage_empty_q[0]),
            .stage_open_in       (1'b0),
            .stage_open_pos_in   ({POS_W{1'b0}}),
            .stage_cut_in        (1'b0),
            .stage_cut_pos_in    ({POS_W{1'b0}}),
            .stage_cut_reason_in (SD_REASON_NONE),
            .stage_cut_len_in    ({LEN_W{1'b0}}),
            .stage_count_out     (in_count),
            .stage_empty_out     (byte0_empty),
            .stage_open_out      (in_open),
            .stage_open_pos_out  (in_open_pos),
            .stage_cut_out       (in_cut),
            .stage_cut_pos_out   (in_cut_pos),
            .stage_cut_reason_out(in_cut_reason),
            .stage_cut_len_out   (in_cut_len)
        );

        assign in_empty  = byte0_empty;
        assign in_at_max = ~byte0_empty & (before_count == limit2_max_q);
        assign in_at_min = ~byte0_empty & (before_count >= limit2_min_q);
        assign in_at_avg = before_count >= limit2_avg_q;
      end else begin : g_later
        assign in_count = stage_count_q[(stage-1)*LEN_W+:LEN_W];
        assign in_empty = stage_empty_q[stage-1];
        assign in_at_max = stage_at_max_q[stage-1];
        assign in_at_min = stage_at_min_q[stage-1];
        assign in_at_avg = stage_at_avg_q[stage-1];
        assign in_open = stage_open_q[stage-2];
        assign in_open_pos = stage_open_pos_q[(stage-2)*POS_W+:POS_W];
        assign in_cut = stage_cut_q[stage-2];
        assign in_cut_pos = stage_cut_pos_q[(stage-2)*POS_W+:POS_W];
        assign in_cut_reason = stage_cut_reason_q[(stage-2)*REASON_W+:REASON_W];
        assign in_cut_len = stage_cut_len_q[(stage-2)*LEN_W+:LEN_W];
      end

      // cut test of this stage's byte
      wire [   LEN_W-1:0] out_count;
      wire                out_empty;
      wire                out_open;
      wire [   POS_W-1:0] out_open_pos;
      wire                out_cut;
      wire [   POS_W-1:0] out_cut_pos;
      wire [REASON_W-1:0] out_cut_reason;
      wire [   LEN_W-1:0] out_cut_len;

      sd_loop_stage #(
          .BYTE(stage)
      ) u_test (
          .stage_nbytes        (prev_nbytes),
          .stage_hash          (prev_hash),
          .stage_mask_strict   (reg_mask_strict),
          .stage_mask_loose    (reg_mask_loose),
          .stage_at_max        (in_at_max),
          .stage_at_min        (in_at_min),
          .stage_at_avg        (in_at_avg),
          .stage_count         (in_count),
          .stage_empty         (in_empty),
          .stage_open_in       (in_open),
          .stage_open_pos_in   (in_open_pos),
          .stage_cut_in        (in_cut),
          .stage_cut_pos_in    (in_cut_pos),
          .stage_cut_reason_in (in_cut_reason),
          .stage_cut_len_in    (in_cut_len),
          .stage_count_out     (out_count),
          .stage_empty_out     (out_empty),
          .stage_open_out      (out_open),
          .stage_open_pos_out  (out_open_pos),
          .stage_cut_out       (out_cut),
          .stage_cut_pos_out   (out_cut_pos),
          .stage_cut_reason_out(out_cut_reason),
          .stage_cut_len_out   (out_cut_len)
      );

      // beat registers
      reg                valid_q;
      reg                final_q;
      reg                open_q;
      reg                cut_q;
      reg [STREAM_W-1:0] stream_q;
      reg [  DATA_W-1:0] data_q;
      reg [NBYTES_W-1:0] nbytes_q;
      reg [OFFSET_W-1:0] base_q;
      reg [   POS_W-1:0] open_pos_q;
      reg [   POS_W-1:0] cut_pos_q;
      reg [REASON_W-1:0] cut_reason_q;
      reg [   LEN_W-1:0] cut_len_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          final_q <= 1'b0;
          open_q  <= 1'b0;
          cut_q   <= 1'b0;
        end else begin
          valid_q <= prev_valid & ~abort_hit[prev_stream];
          final_q <= prev_final;
          open_q  <= out_open;
          cut_q   <= out_cut;
        end
      end

      always @(posedge clk) begin
        stream_q <= prev_stream;
        data_q <= prev_data;
        nbytes_q <= prev_nbytes;
        base_q <= prev_base;
        open_pos_q <= out_open_pos;
        cut_pos_q <= out_cut_pos;
        cut_reason_q <= out_cut_reason;
        cut_len_q <= out_cut_len;
      end

      assign stage_valid_q[stage] = valid_q;
      assign stage_final_q[stage] = final_q;
      assign stage_stream_q[stage*STREAM_W+:STREAM_W] = stream_q;
      assign stage_data_q[stage*DATA_W+:DATA_W] = data_q;
      assign stage_nbytes_q[stage*NBYTES_W+:NBYTES_W] = nbytes_q;
      assign stage_base_q[stage*OFFSET_W+:OFFSET_W] = base_q;
      assign stage_open_q[stage-1] = open_q;
      assign stage_open_pos_q[(stage-1)*POS_W+:POS_W] = open_pos_q;
      assign stage_cut_q[stage-1] = cut_q;
      assign stage_cut_pos_q[(stage-1)*POS_W+:POS_W] = cut_pos_q;
      assign stage_cut_reason_q[(stage-1)*REASON_W+:REASON_W] = cut_reason_q;
      assign stage_cut_len_q[(stage-1)*LEN_W+:LEN_W] = cut_len_q;

      if (stage < LAST) begin : g_ahead
        // Flags of the next byte, whose count is in_count + 2 unless this byte
        // cut. When this byte is past nbytes the next one is too. The AVG flag
        // only picks the mask once the MIN flag is set, so it needs no clear.
        reg at_max_q;
        reg at_min_q;
        reg at_avg_q;
        reg empty_q;
        reg [LEN_W-1:0] count_q;
        reg [HASH_W-1:0] hash_q;

        // hash of the next byte
        wire [HASH_W-1:0] stepped;

`ifdef SD_BUILD_GEAR
        sd_gear_step #(
            .BYTES(1)
        ) u_step (
            .step_hash_in (prev_hash),
            .step_words   (gear_word_q[(stage+1)*WORD_W+:WORD_W]),
            .step_hash_out(stepped)
        );
`else
        /* verilator lint_off UNUSEDSIGNAL */
        wire [DATA_W-1:0] prev_outgoing = stage_outgoing_q[(stage-1)*DATA_W+:DATA_W];
        /* verilator lint_on UNUSEDSIGNAL */
        wire [HASH_W-2:0] rabin_stepped;

        sd_rabin_step #(
            .BYTES(1)
        ) u_step (
            .step_hash_in  (prev_hash[HASH_W-2:0]),
            .step_bytes_in (prev_data[(stage+1)*8+:8]),
            .step_bytes_out(prev_outgoing[(stage+1)*8+:8]),
            .step_hash_out (rabin_stepped)
        );

        assign stepped = {1'b0, rabin_stepped};

        if (stage < LAST - 1) begin : g_outgoing
          reg [DATA_W-1:0] outgoing_q;

          always @(posedge clk) begin
            outgoing_q <= prev_outgoing;
          end

          assign stage_outgoing_q[stage*DATA_W+:DATA_W] = outgoing_q;
        end
`endif

        always @(posedge clk) begin
          at_max_q <= ~out_empty & (in_count == limit2_max_q);
          at_min_q <= ~out_empty & (in_count >= limit2_min_q);
          at_avg_q <= in_count >= limit2_avg_q;
          empty_q  <= out_empty;
          count_q  <= out_count;
          hash_q   <= stepped;
        end

        assign stage_at_max_q[stage] = at_max_q;
        assign stage_at_min_q[stage] = at_min_q;
        assign stage_at_avg_q[stage] = at_avg_q;
        assign stage_empty_q[stage] = empty_q;
        assign stage_count_q[stage*LEN_W+:LEN_W] = count_q;
        assign stage_hash_q[stage*HASH_W+:HASH_W] = hash_q;
      end else begin : g_last
        // A final beat leaves the context of a new instance behind it.
        reg [ LEN_W-1:0] count_q;
        reg [HASH_W-1:0] hash_q;

        always @(posedge clk) begin
          count_q <= prev_final ? {LEN_W{1'b0}} : out_count;
          hash_q  <= prev_final ? {HASH_W{1'b0}} : prev_hash;
        end

        assign stage_count_q[stage*LEN_W+:LEN_W] = count_q;
        assign stage_hash_q[stage*HASH_W+:HASH_W] = hash_q;
        assign last_count = out_count;
        assign last_empty = out_empty;
      end
    end
  endgenerate

  // end of the instance
  wire [OFFSET_W-1:0] last_base = stage_base_q[(LAST-1)*OFFSET_W+:OFFSET_W];
  wire [NBYTES_W-1:0] last_nbytes = stage_nbytes_q[(LAST-1)*NBYTES_W+:NBYTES_W];
  wire                last_final = stage_final_q[LAST-1];
  wire [OFFSET_W-1:0] last_offset = last_base + {{OFFSET_W - NBYTES_W{1'b0}}, last_nbytes};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_end_q <= 1'b0;
    end else begin
      out_end_q <= last_final & ~last_empty;
    end
  end

  always @(posedge clk) begin
    out_end_len_q <= last_count;
    out_offset_q  <= last_final ? {OFFSET_W{1'b0}} : last_offset;
  end

  // loop output
  assign lp_out_valid = stage_valid_q[LAST];
  assign lp_out_stream = stage_stream_q[LAST*STREAM_W+:STREAM_W];
  assign lp_out_data = stage_data_q[LAST*DATA_W+:DATA_W];
  assign lp_out_nbytes = stage_nbytes_q[LAST*NBYTES_W+:NBYTES_W];
  assign lp_out_final = stage_final_q[LAST];
  assign lp_out_base = stage_base_q[LAST*OFFSET_W+:OFFSET_W];
  assign lp_out_hash = stage_hash_q[LAST*HASH_W+:HASH_W];
  assign lp_out_count = stage_count_q[LAST*LEN_W+:LEN_W];
  assign lp_out_offset = out_offset_q;
  assign lp_out_open = stage_open_q[LAST-1];
  assign lp_out_open_pos = stage_open_pos_q[(LAST-1)*POS_W+:POS_W];
  assign lp_out_cut = stage_cut_q[LAST-1];
  assign lp_out_cut_pos = stage_cut_pos_q[(LAST-1)*POS_W+:POS_W];
  assign lp_out_cut_reason = stage_cut_reason_q[(LAST-1)*REASON_W+:REASON_W];
  assign lp_out_cut_len = stage_cut_len_q[(LAST-1)*LEN_W+:LEN_W];
  assign lp_out_end = out_end_q;
  assign lp_out_end_len = out_end_len_q;

  // occupancy
  reg     [STREAMS-1:0] busy;
  integer               busy_stage;

  always @* begin
    busy = {STREAMS{1'b0}};
    for (busy_stage = 0; busy_stage < STAGES; busy_stage = busy_stage + 1) begin
      if (stage_valid_q[busy_stage]) begin
        busy[stage_stream_q[busy_stage*STREAM_W+:STREAM_W]] = 1'b1;
      end
    end
  end

  assign lp_idle = ~|stage_valid_q;
  assign lp_busy = busy;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
