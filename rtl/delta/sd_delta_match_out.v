// Instruction queue of the match unit. Each action of the decision stage turns
// into one to three instructions here, with the lengths and offsets worked out
// from the registered positions, and the queue head drives the emit unit.
module sd_delta_match_out (
    input wire clk,
    input wire rst_n,

    // action from the decision stage
    input  wire        act_valid,
    input  wire [ 2:0] act_code,
    input  wire [16:0] act_first,
    input  wire [16:0] act_last,
    input  wire [15:0] act_diag,
    input  wire [ 3:0] act_count,
    input  wire [63:0] act_data,
    input  wire [ 7:0] act_byte,
    output wire        out_room,
    output wire        out_empty,

    // emit unit
    output wire        mt_ins_valid,
    input  wire        mt_ins_ready,
    output wire [ 1:0] mt_ins_kind,
    output wire [15:0] mt_ins_offset,
    output wire [16:0] mt_ins_length,
    output wire [63:0] mt_ins_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sd_delta_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = SD_DELTA_POS_W;
  localparam integer BPOS_W = SD_DELTA_BPOS_W;
  localparam integer BEAT_W = SD_DELTA_BEAT_W;
  localparam integer COUNT_W = SD_DELTA_COUNT_W;
  localparam integer KIND_W = SD_DELTA_INS_W;
  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer LEVEL_W = 4;

  // action codes, shared with sd_delta_match
  localparam [2:0] ACT_INSERT = 3'd1;
  localparam [2:0] ACT_LITERAL = 3'd2;
  localparam [2:0] ACT_LITERAL_END = 3'd3;
  localparam [2:0] ACT_END = 3'd4;
  localparam [2:0] ACT_COPY = 3'd5;
  localparam [2:0] ACT_COPY_RESUME = 3'd6;

  localparam integer ROOM = DEPTH - 3;
  localparam [LEVEL_W-1:0] LEVEL_ROOM = ROOM[LEVEL_W-1:0];
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] PTR_TWO = 2;

  integer i;

  // registered action
  reg act_valid_q;
  reg [2:0] act_code_q;
  reg [POS_W-1:0] act_first_q;
  reg [POS_W-1:0] act_last_q;
  reg [BPOS_W-1:0] act_diag_q;
  reg [COUNT_W-1:0] act_count_q;
  reg [BEAT_W-1:0] act_data_q;
  reg [7:0] act_byte_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q <= 1'b0;
      act_code_q  <= ACT_END;
    end else begin
      act_valid_q <= act_valid;
      act_code_q  <= act_code;
    end
  end

  always @(posedge clk) begin
    if (act_valid) begin
      act_first_q <= act_first;
      act_last_q  <= act_last;
      act_diag_q  <= act_diag;
      act_count_q <= act_count;
      act_data_q  <= act_data;
      act_byte_q  <= act_byte;
    end
  end

  // instructions of the action
  wire [POS_W-1:0] span = act_last_q - act_first_q;
  wire [BPOS_W-1:0] copy_offset = act_first_q[BPOS_W-1:0] + act_diag_q;
  wire [POS_W-1:0] count_length = {{(POS_W - COUNT_W) {1'b0}}, act_count_q};

  reg [1:0] push_n;
  reg [KIND_W-1:0] push_kind[0:2];
  reg [BPOS_W-1:0] push_offset[0:2];
  reg [POS_W-1:0] push_length[0:2];
  reg [BEAT_W-1:0] push_data[0:2];

  always @* begin
    push_n = 2'd0;
    for (i = 0; i < 3; i = i + 1) begin
      push_kind[i]   = SD_DELTA_INS_END;
      push_offset[i] = {BPOS_W{1'b0}};
      push_length[i] = {POS_W{1'b0}};
      push_data[i]   = {BEAT_W{1'b0}};
    end
    if (act_valid_q) begin
      case (act_code_q)
        ACT_INSERT: begin
          push_n = 2'd1;
          push_kind[0] = SD_DELTA_INS_INSERT;
          push_length[0] = span;
        end
        ACT_LITERAL, ACT_LITERAL_END: begin
          push_n = act_code_q == ACT_LITERAL_END ? 2'd2 : 2'd1;
          push_kind[0] = SD_DELTA_INS_LITERAL;
          push_length[0] = count_length;
          push_data[0] = act_data_q;
        end
        ACT_END: begin
          push_n = 2'd1;
        end
        ACT_COPY, ACT_COPY_RESUME: begin
          push_n = act_code_q == ACT_COPY_RESUME ? 2'd3 : 2'd1;
          push_kind[0] = SD_DELTA_INS_COPY;
          push_offset[0] = copy_offset;
          push_length[0] = span;
          push_kind[1] = SD_DELTA_INS_INSERT;
          push_length[1] = POS_ONE;
          push_kind[2] = SD_DELTA_INS_LITERAL;
          push_length[2] = POS_ONE;
          push_data[2] = {{(BEAT_W - 8) {1'b0}}, act_byte_q};
        end
        default: ;
      endcase
    end
  end

  // queue, up to three writes and one read per cycle
  reg [KIND_W-1:0] fifo_kind_q[0:DEPTH-1];
  reg [BPOS_W-1:0] fifo_offset_q[0:DEPTH-1];
  reg [POS_W-1:0] fifo_length_q[0:DEPTH-1];
  reg [BEAT_W-1:0] fifo_data_q[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_q;
  reg [PTR_W-1:0] fifo_rd_q;
  reg [LEVEL_W-1:0] fifo_level_q;

  wire pop = mt_ins_valid && mt_ins_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q <= {PTR_W{1'b0}};
      fifo_rd_q <= {PTR_W{1'b0}};
      fifo_level_q <= {LEVEL_W{1'b0}};
    end else begin
      fifo_wr_q <= fifo_wr_q + {1'b0, push_n};
      if (pop) begin
        fifo_rd_q <= fifo_rd_q + PTR_ONE;
      end
      fifo_level_q <= fifo_level_q + {2'b00, push_n} - {{(LEVEL_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (push_n != 2'd0 && fifo_wr_q == i[PTR_W-1:0]) begin
        fifo_kind_q[i]   <= push_kind[0];
        fifo_offset_q[i] <= push_offset[0];
        fifo_length_q[i] <= push_length[0];
        fifo_data_q[i]   <= push_data[0];
      end
      if (push_n > 2'd1 && fifo_wr_q + PTR_ONE == i[PTR_W-1:0]) begin
        fifo_kind_q[i]   <= push_kind[1];
        fifo_offset_q[i] <= push_offset[1];
        fifo_length_q[i] <= push_length[1];
        fifo_data_q[i]   <= push_data[1];
      end
      if (push_n > 2'd2 && fifo_wr_q + PTR_TWO == i[PTR_W-1:0]) begin
        fifo_kind_q[i]   <= push_kind[2];
        fifo_offset_q[i] <= push_offset[2];
        fifo_length_q[i] <= push_length[2];
        fifo_data_q[i]   <= push_data[2];
      end
    end
  end

  // The decision stage acts only with room for a whole action behind the one
  // being written.
  assign out_room = fifo_level_q + {2'b00, push_n} <= LEVEL_ROOM;
  assign out_empty = fifo_level_q == {LEVEL_W{1'b0}} && !act_valid_q;

  assign mt_ins_valid = fifo_level_q != {LEVEL_W{1'b0}};
  assign mt_ins_kind = fifo_kind_q[fifo_rd_q];
  assign mt_ins_offset = fifo_offset_q[fifo_rd_q];
  assign mt_ins_length = fifo_length_q[fifo_rd_q];
  assign mt_ins_data = fifo_data_q[fifo_rd_q];

endmodule
