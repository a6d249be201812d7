// AXI4-Stream slave that packs each stream into full 8-byte beats and queues
// them per stream. An accepted beat waits in a two-entry buffer, has its kept
// bytes compacted on the way into the merge stage, and is merged there with the
// stream's residue of 0 to 7 bytes. Every full or final beat is written to the
// stream's 8-entry queue, and the issue scheduler reads the queues back.
module sd_ingress (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] s_axis_tdata,
    input  wire [ 7:0] s_axis_tkeep,
    input  wire [ 3:0] s_axis_tid,
    input  wire        s_axis_tlast,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire        reg_enable,
    input  wire        reg_abort_valid,
    input  wire [15:0] reg_abort_mask,
    input  wire        reg_release_valid,
    input  wire [15:0] reg_release_mask,
    input  wire        lp_out_valid,
    input  wire [ 3:0] lp_out_stream,
    input  wire        lp_out_final,
    input  wire        iss_rsv_valid,
    input  wire [ 3:0] iss_rsv_stream,
    output wire [15:0] ing_queue_ready,
    output reg  [15:0] ing_head_final,
    output reg  [63:0] ing_head_nbytes,
    output wire [63:0] ing_queue_rdata,
    output wire        ing_idle,
    output wire [15:0] ing_open,
    output wire [15:0] ing_drop,
    output reg  [79:0] ing_inst_pending,
    output reg  [ 3:0] ing_cnt_bytes
);

  `include "sd_params.vh"

  localparam integer BYTE_W = 8;
  localparam integer RESIDUE_BYTES = SD_BEAT_BYTES - 1;
  localparam integer RESIDUE_W = RESIDUE_BYTES * BYTE_W;
  localparam integer RESIDUE_LEN_W = 3;
  localparam integer MERGED_W = SD_BEAT_W + RESIDUE_W;
  localparam integer OCC_W = SD_QUEUE_PTR_W + 1;
  localparam integer QUEUE_ENTRIES = SD_NUM_STREAMS * SD_QUEUE_DEPTH;
  localparam [OCC_W-1:0] OCC_FULL = SD_QUEUE_DEPTH[OCC_W-1:0];
  localparam [SD_INST_W-1:0] INST_ONE = {{(SD_INST_W - 1) {1'b0}}, 1'b1};
  localparam [SD_NUM_STREAMS-1:0] STREAM_ONE = {{(SD_NUM_STREAMS - 1) {1'b0}}, 1'b1};
  localparam [SD_NUM_STREAMS-1:0] STREAM_NONE = {SD_NUM_STREAMS{1'b0}};

  // abort and release decode
  wire [SD_NUM_STREAMS-1:0] abort_hit = reg_abort_valid ? reg_abort_mask : {SD_NUM_STREAMS{1'b0}};
  wire [SD_NUM_STREAMS-1:0] release_hit = reg_release_valid ? reg_release_mask : {SD_NUM_STREAMS{1'b0}};

  // per-stream state
  reg [SD_NUM_STREAMS-1:0] drop_q;
  reg [SD_NUM_STREAMS-1:0] in_instance_q;
  reg [SD_INST_W-1:0] pending_q[0:SD_NUM_STREAMS-1];
  reg [RESIDUE_W-1:0] residue_data_q[0:SD_NUM_STREAMS-1];
  reg [RESIDUE_LEN_W-1:0] residue_len_q[0:SD_NUM_STREAMS-1];
  reg [OCC_W-1:0] occupancy_q[0:SD_NUM_STREAMS-1];
  reg [SD_QUEUE_PTR_W-1:0] write_ptr_q[0:SD_NUM_STREAMS-1];
  reg [SD_QUEUE_PTR_W-1:0] read_ptr_q[0:SD_NUM_STREAMS-1];
  reg [QUEUE_ENTRIES-1:0] entry_final_q;
  reg [SD_NBYTES_W-1:0] entry_nbytes_q[0:QUEUE_ENTRIES-1];

  // input buffer, entry 0 is the head
  reg [1:0] buf_valid_q;
  reg [1:0] buf_live_q;
  reg [1:0] buf_last_q;
  reg [SD_BEAT_W-1:0] buf_data_q[0:1];
  reg [SD_KEEP_W-1:0] buf_keep_q[0:1];
  reg [SD_STREAM_W-1:0] buf_tid_q[0:1];
  reg tready_q;

  // merge stage
  reg mrg_valid_q;
  reg mrg_live_q;
  reg mrg_last_q;
  reg [SD_STREAM_W-1:0] mrg_tid_q;
  reg [SD_NBYTES_W-1:0] mrg_total_q;
  reg [RESIDUE_LEN_W-1:0] mrg_residue_len_q;
  reg [RESIDUE_W-1:0] mrg_residue_q;
  reg [SD_BEAT_W-1:0] mrg_data_q;

  // queue write stage
  reg wr_valid_q;
  reg [SD_QUEUE_AW-1:0] wr_addr_q;
  reg [SD_BEAT_W-1:0] wr_data_q;

  // port acceptance
  wire accept = s_axis_tvalid && s_axis_tready;
  wire discard = (drop_q[s_axis_tid] && !release_hit[s_axis_tid]) || abort_hit[s_axis_tid];
  wire take = accept && !discard;

  // one-hot stream decodes
  wire [SD_NUM_STREAMS-1:0] take_hit = take ? STREAM_ONE << s_axis_tid : STREAM_NONE;
  wire [SD_NUM_STREAMS-1:0] done_hit = lp_out_valid && lp_out_final ? STREAM_ONE << lp_out_stream : STREAM_NONE;
  wire [SD_NUM_STREAMS-1:0] merge_hit = STREAM_ONE << mrg_tid_q;
  wire [SD_NUM_STREAMS-1:0] pop_hit = iss_rsv_valid ? STREAM_ONE << iss_rsv_stream : STREAM_NONE;

  assign s_axis_tready = tready_q && reg_enable;

  reg [SD_NBYTES_W-1:0] keep_count;
  always @* begin : b_keep_count
    integer i;
    keep_count = {SD_NBYTES_W{1'b0}};
    for (i = 0; i < SD_KEEP_W; i = i + 1) begin
      keep_count = keep_count + {{(SD_NBYTES_W - 1) {1'b0}}, s_axis_tkeep[i]};
    end
  end

  // instance and drop tracking
  always @(posedge clk or negedge rst_n) begin : b_instances
    integer s;
    if (!rst_n) begin
      drop_q <= {SD_NUM_STREAMS{1'b0}};
      in_instance_q <= {SD_NUM_STREAMS{1'b0}};
      ing_cnt_bytes <= {SD_NBYTES_W{1'b0}};
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        pending_q[s] <= {SD_INST_W{1'b0}};
      end
    end else begin
      ing_cnt_bytes <= take ? keep_count : {SD_NBYTES_W{1'b0}};
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        if (abort_hit[s]) begin
          drop_q[s] <= 1'b1;
          in_instance_q[s] <= 1'b0;
          pending_q[s] <= {SD_INST_W{1'b0}};
        end else begin
          if (release_hit[s]) begin
            drop_q[s] <= 1'b0;
          end
          if (take_hit[s]) begin
            in_instance_q[s] <= !s_axis_tlast;
          end
          if (take_hit[s] && !in_instance_q[s] && !done_hit[s]) begin
            pending_q[s] <= pending_q[s] + INST_ONE;
          end else if (done_hit[s] && !(take_hit[s] && !in_instance_q[s])) begin
            pending_q[s] <= pending_q[s] - INST_ONE;
          end
        end
      end
    end
  end

  // input buffer
  reg mrg_take;
  wire buf_pop = buf_valid_q[0] && (!buf_live_q[0] || mrg_take);
  wire buf_shift = buf_pop && buf_valid_q[1];
  wire buf_fill0 = take && (!buf_valid_q[0] || (buf_pop && !buf_valid_q[1]));
  wire buf_fill1 = take && !buf_fill0;
  wire [1:0] buf_valid_next = {
    buf_fill1 || (buf_valid_q[1] && !buf_pop),
    buf_fill0 || buf_shift || (buf_valid_q[0] && !buf_pop)
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_q <= 2'b00;
      buf_live_q <= 2'b00;
      tready_q <= 1'b0;
    end else begin
      buf_valid_q <= buf_valid_next;
      tready_q <= !buf_valid_next[1];
      if (buf_fill0) begin
        buf_live_q[0] <= 1'b1;
      end else if (buf_shift) begin
        buf_live_q[0] <= buf_live_q[1] && !abort_hit[buf_tid_q[1]];
      end else begin
        buf_live_q[0] <= buf_live_q[0] && !abort_hit[buf_tid_q[0]];
      end
      if (buf_fill1) begin
        buf_live_q[1] <= 1'b1;
      end else begin
        buf_live_q[1] <= buf_live_q[1] && !abort_hit[buf_tid_q[1]];
      end
    end
  end

  always @(posedge clk) begin
    if (buf_fill0) begin
      buf_data_q[0] <= s_axis_tdata;
      buf_keep_q[0] <= s_axis_tkeep;
      buf_tid_q[0]  <= s_axis_tid;
      buf_last_q[0] <= s_axis_tlast;
    end else if (buf_shift) begin
      buf_data_q[0] <= buf_data_q[1];
      buf_keep_q[0] <= buf_keep_q[1];
      buf_tid_q[0]  <= buf_tid_q[1];
      buf_last_q[0] <= buf_last_q[1];
    end
    if (buf_fill1) begin
      buf_data_q[1] <= s_axis_tdata;
      buf_keep_q[1] <= s_axis_tkeep;
      buf_tid_q[1]  <= s_axis_tid;
      buf_last_q[1] <= s_axis_tlast;
    end
  end

  // keep compaction of the head beat
  reg [  SD_BEAT_W-1:0] compact_data;
  reg [SD_NBYTES_W-1:0] compact_count;
  always @* begin : b_compact
    integer i;
    integer j;
    reg [SD_NBYTES_W-1:0] rank[0:SD_BEAT_BYTES-1];
    compact_count = {SD_NBYTES_W{1'b0}};
    for (i = 0; i < SD_BEAT_BYTES; i = i + 1) begin
      rank[i] = compact_count;
      compact_count = compact_count + {{(SD_NBYTES_W - 1) {1'b0}}, buf_keep_q[0][i]};
    end
    compact_data = {SD_BEAT_W{1'b0}};
    for (j = 0; j < SD_BEAT_BYTES; j = j + 1) begin
      for (i = j; i < SD_BEAT_BYTES; i = i + 1) begin
        if (buf_keep_q[0][i] && rank[i] == j[SD_NBYTES_W-1:0]) begin
          compact_data[BYTE_W*j+:BYTE_W] = compact_data[BYTE_W*j+:BYTE_W] | buf_data_q[0][BYTE_W*i+:BYTE_W];
        end
      end
    end
  end

  // Residue merge. The merge stage carries its stream's residue and the byte
  // total in its own registers, loaded with the beat, so the 16-way residue
  // lookup stays out of the merge. A head beat that follows a beat of the same
  // stream takes the residue the merge is producing.
  wire mrg_full = mrg_total_q[SD_NBYTES_W-1];
  wire mrg_split = mrg_last_q && mrg_full && (mrg_total_q[RESIDUE_LEN_W-1:0] != {RESIDUE_LEN_W{1'b0}});
  wire mrg_need_push = mrg_last_q || mrg_full;
  wire mrg_stall = mrg_need_push && occupancy_q[mrg_tid_q] == OCC_FULL;
  wire mrg_advance = mrg_valid_q && mrg_live_q && !mrg_stall;
  wire push = mrg_advance && mrg_need_push;
  wire push_final = mrg_last_q && !mrg_split;
  wire [SD_NBYTES_W-1:0] push_nbytes = mrg_full ? SD_BEAT_BYTES[SD_NBYTES_W-1:0] : mrg_total_q;
  wire [SD_QUEUE_AW-1:0] push_addr = {mrg_tid_q, write_ptr_q[mrg_tid_q]};

  reg [MERGED_W-1:0] merged;
  always @* begin : b_merge
    integer j;
    merged = {{RESIDUE_W{1'b0}}, mrg_data_q} << {mrg_residue_len_q, 3'b000};
    for (j = 0; j < RESIDUE_BYTES; j = j + 1) begin
      if (j[RESIDUE_LEN_W-1:0] < mrg_residue_len_q) begin
        merged[BYTE_W*j+:BYTE_W] = mrg_residue_q[BYTE_W*j+:BYTE_W];
      end
    end
  end

  wire [RESIDUE_W-1:0] residue_data_next = mrg_full ? merged[MERGED_W-1:SD_BEAT_W] : merged[RESIDUE_W-1:0];
  wire [RESIDUE_LEN_W-1:0] residue_len_next = push_final ? {RESIDUE_LEN_W{1'b0}} : mrg_total_q[RESIDUE_LEN_W-1:0];

  wire head_follows = mrg_valid_q && mrg_live_q && buf_tid_q[0] == mrg_tid_q;
  wire [RESIDUE_LEN_W-1:0] head_residue_len = head_follows ? residue_len_next : residue_len_q[buf_tid_q[0]];
  wire [RESIDUE_W-1:0] head_residue = head_follows ? residue_data_next : residue_data_q[buf_tid_q[0]];

  always @* begin
    mrg_take = !mrg_valid_q || !mrg_live_q || (!mrg_stall && !mrg_split);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_valid_q <= 1'b0;
      mrg_live_q <= 1'b0;
      mrg_last_q <= 1'b0;
      mrg_tid_q <= {SD_STREAM_W{1'b0}};
      mrg_total_q <= {SD_NBYTES_W{1'b0}};
      mrg_residue_len_q <= {RESIDUE_LEN_W{1'b0}};
    end else if (mrg_take) begin
      mrg_valid_q <= buf_valid_q[0] && buf_live_q[0];
      mrg_live_q <= !abort_hit[buf_tid_q[0]];
      mrg_last_q <= buf_last_q[0];
      mrg_tid_q <= buf_tid_q[0];
      mrg_total_q <= {1'b0, head_residue_len} + compact_count;
      mrg_residue_len_q <= head_residue_len;
    end else begin
      // a split TLAST beat stays one more cycle to write its final beat
      mrg_live_q <= mrg_live_q && !abort_hit[mrg_tid_q];
      if (mrg_advance) begin
        mrg_total_q <= {1'b0, mrg_total_q[RESIDUE_LEN_W-1:0]};
        mrg_residue_len_q <= mrg_total_q[RESIDUE_LEN_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (mrg_take) begin
      mrg_data_q <= compact_data;
      mrg_residue_q <= head_residue;
    end else if (mrg_advance) begin
      mrg_data_q <= {SD_BEAT_W{1'b0}};
      mrg_residue_q <= residue_data_next;
    end
  end

  // queue write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= push;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      wr_addr_q <= push_addr;
      wr_data_q <= merged[SD_BEAT_W-1:0];
    end
  end

  // residue and queue pointers
  always @(posedge clk or negedge rst_n) begin : b_pointers
    integer s;
    if (!rst_n) begin
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        residue_len_q[s] <= {RESIDUE_LEN_W{1'b0}};
        occupancy_q[s] <= {OCC_W{1'b0}};
        write_ptr_q[s] <= {SD_QUEUE_PTR_W{1'b0}};
        read_ptr_q[s] <= {SD_QUEUE_PTR_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
        if (abort_hit[s]) begin
          residue_len_q[s] <= {RESIDUE_LEN_W{1'b0}};
          occupancy_q[s] <= {OCC_W{1'b0}};
          write_ptr_q[s] <= {SD_QUEUE_PTR_W{1'b0}};
          read_ptr_q[s] <= {SD_QUEUE_PTR_W{1'b0}};
        end else begin
          if (mrg_advance && merge_hit[s]) begin
            residue_len_q[s] <= residue_len_next;
          end
          if (push && merge_hit[s]) begin
            write_ptr_q[s] <= write_ptr_q[s] + 1'b1;
          end
          if (pop_hit[s]) begin
            read_ptr_q[s] <= read_ptr_q[s] + 1'b1;
          end
          if (push && merge_hit[s] && !pop_hit[s]) begin
            occupancy_q[s] <= occupancy_q[s] + 1'b1;
          end else if (pop_hit[s] && !(push && merge_hit[s])) begin
            occupancy_q[s] <= occupancy_q[s] - 1'b1;
          end
        end
      end
    end
  end

  // Residue bytes above the length are never read, so the data needs no reset.
  always @(posedge clk) begin
    if (mrg_advance) begin
      residue_data_q[mrg_tid_q] <= residue_data_next;
    end
  end

  // Side flags are written with the push, one cycle ahead of the RAM, so the
  // scheduler sees them as soon as the occupancy counts the entry.
  always @(posedge clk) begin
    if (push) begin
      entry_final_q[push_addr]  <= push_final;
      entry_nbytes_q[push_addr] <= push_nbytes;
    end
  end

  sd_ram_1r1w #(
      .WIDTH (SD_BEAT_W),
      .DEPTH (QUEUE_ENTRIES),
      .ADDR_W(SD_QUEUE_AW)
  ) u_queue (
      .clk      (clk),
      .ram_ren  (iss_rsv_valid),
      .ram_raddr({iss_rsv_stream, read_ptr_q[iss_rsv_stream]}),
      .ram_rdata(ing_queue_rdata),
      .ram_wen  (wr_valid_q),
      .ram_waddr(wr_addr_q),
      .ram_wdata(wr_data_q)
  );

  // status and head view
  reg [SD_NUM_STREAMS-1:0] queue_ready;
  reg [SD_NUM_STREAMS-1:0] residue_busy;
  reg [SD_NUM_STREAMS-1:0] instance_open;
  always @* begin : b_status
    integer s;
    for (s = 0; s < SD_NUM_STREAMS; s = s + 1) begin
      queue_ready[s] = occupancy_q[s] != {OCC_W{1'b0}};
      residue_busy[s] = residue_len_q[s] != {RESIDUE_LEN_W{1'b0}};
      instance_open[s] = pending_q[s] != {SD_INST_W{1'b0}};
      ing_head_final[s] = entry_final_q[{s[SD_STREAM_W-1:0], read_ptr_q[s]}];
      ing_head_nbytes[SD_NBYTES_W*s+:SD_NBYTES_W] = entry_nbytes_q[{
        s[SD_STREAM_W-1:0], read_ptr_q[s]
      }];
      ing_inst_pending[SD_INST_W*s+:SD_INST_W] = pending_q[s];
    end
  end

  assign ing_queue_ready = queue_ready;
  assign ing_drop = drop_q;
  assign ing_open = instance_open;
  assign ing_idle = !(|buf_valid_q) && !mrg_valid_q && !wr_valid_q && !(|instance_open) &&
      !(|queue_ready) && !(|residue_busy);

endmodule
