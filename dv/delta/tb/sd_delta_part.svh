// One input part and its beats

typedef struct packed {
  bit [63:0] data;
  bit [7:0]  keep;
  bit        user;
  bit [7:0]  id;
  bit        last;
} sd_delta_beat_t;

class sd_delta_part;
  bit             is_base;
  bit      [ 7:0] tag;
  byte unsigned   bytes[];
  sd_delta_keep_e keep_mode;
  sd_delta_seg_e  seg_mode;
  sd_delta_beat_t beats[$];

  // Later beats of a part carry random TUSER and TID, which the block ignores.
  static bit      garble_later = 1;

  function new(bit is_base, bit [7:0] tag, byte unsigned bytes[]);
    this.is_base = is_base;
    this.tag = tag;
    this.bytes = bytes;
  endfunction

  function string describe();
    return $sformatf("%s part tag %0d, %0d bytes in %0d beats (%s, %s)", is_base ? "base" : "target",
                     tag, bytes.size(), beats.size(), keep_mode.name(), seg_mode.name());
  endfunction

  function automatic bit [7:0] scatter(int count);
    bit [7:0] keep = 0;
    int placed = 0;
    if (count >= 8) return 8'hFF;
    while (placed < count) begin
      int lane = $urandom % 8;
      if (!keep[lane]) begin
        keep[lane] = 1'b1;
        placed++;
      end
    end
    return keep;
  endfunction

  function automatic bit [7:0] low_lanes(int count);
    return count >= 8 ? 8'hFF : 8'((1 << count) - 1);
  endfunction

  function void add_beat(bit [7:0] keep, ref int pos);
    sd_delta_beat_t beat;
    bit first = beats.size() == 0;
    beat.data = {$urandom, $urandom};
    beat.keep = keep;
    for (int lane = 0; lane < 8; lane++)
      if (keep[lane]) begin
        beat.data[8*lane+:8] = bytes[pos];
        pos++;
      end
    beat.user = first || !garble_later ? is_base : 1'($urandom);
    beat.id = first || !garble_later ? tag : 8'($urandom);
    beat.last = 1'b0;
    beats.push_back(beat);
  endfunction

  // Beats from a keep mode, which picks the lanes of each beat, and a
  // segmentation, which places beat boundaries and empty beats.
  function void build(sd_delta_keep_e keep_mode, sd_delta_seg_e seg_mode, bit [7:0] keeps[$] = {});
    int pos = 0;
    int n = bytes.size();
    bit shifted, empty_first, empty_last, split;
    this.keep_mode = keep_mode;
    this.seg_mode = seg_mode;
    beats.delete();

    if (keep_mode == KEEP_GIVEN) begin
      foreach (keeps[i]) begin
        if (pos + $countones(keeps[i]) > n)
          fail($sformatf("given TKEEP list asks for more than the %0d bytes of the part", n));
        add_beat(keeps[i], pos);
      end
      if (pos != n) fail($sformatf("given TKEEP list covers %0d of %0d bytes", pos, n));
      if (beats.size() == 0) fail("given TKEEP list is empty");
      beats[$].last = 1'b1;
      return;
    end

    shifted = seg_mode == SEG_SHIFTED;
    empty_first = seg_mode == SEG_EMPTY_FIRST;
    empty_last = seg_mode == SEG_EMPTY_LAST;
    split = seg_mode == SEG_SPLIT;
    if (seg_mode == SEG_MIXED) begin
      shifted = chance(50);
      empty_first = chance(30);
      empty_last = chance(40);
      split = chance(40);
    end

    if (empty_first) repeat ($urandom_range(3, 1)) add_beat(8'h00, pos);
    while (pos < n) begin
      int left = n - pos;
      int count;
      bit [7:0] keep;
      case (keep_mode)
        KEEP_SPARSE: count = $urandom_range(7, 1);
        KEEP_RANDOM: count = chance(15) ? 8 : $urandom_range(8, 0);
        default:     count = 8;
      endcase
      if (split) count = $urandom_range(keep_mode == KEEP_SPARSE ? 7 : 8, 1);
      if (shifted && pos == 0) count = $urandom_range(7, 1);
      if (count > left) count = left;
      if (keep_mode == KEEP_ZERO_BEATS && chance(25)) add_beat(8'h00, pos);
      keep = keep_mode == KEEP_DENSE || keep_mode == KEEP_ZERO_BEATS ? low_lanes(count) : scatter(count);
      add_beat(keep, pos);
    end
    if (empty_last || n == 0) begin
      if (empty_last) repeat ($urandom_range(2, 0)) add_beat(8'h00, pos);
      add_beat(8'h00, pos);
    end
    beats[$].last = 1'b1;
  endfunction
endclass
