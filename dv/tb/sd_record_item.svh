// One record, from the block or from the model

class sd_record;
  int              kind;
  int              reason;
  int              result;
  int              stream;
  int              count;
  longint unsigned length;
  longint unsigned offset;
  longint unsigned locator;
  bit      [255:0] digest;

  function string describe();
    string kind_name;
    case (kind)
      SD_KIND_CHUNK: kind_name = "CHUNK";
      SD_KIND_END:   kind_name = "END";
      SD_KIND_ABORT: kind_name = "ABORT";
      default:       kind_name = $sformatf("kind%0d", kind);
    endcase
    return $sformatf("%s stream %0d offset %0d length %0d reason %0d result %0d count %0d digest %s",
                     kind_name, stream, offset, length, reason, result, count,
                     digest_text(digest, 32));
  endfunction

  // Decode the eight beats and check the bits that must be zero.
  function string unpack(bit [63:0] beats[8]);
    bit [63:0] header = beats[SD_REC_BEAT_HEADER];
    kind = int'(header[SD_REC_KIND_LSB+:2]);
    reason = int'(header[SD_REC_REASON_LSB+:2]);
    result = int'(header[SD_REC_RESULT_LSB+:3]);
    stream = int'(header[SD_REC_STREAM_LSB+:SD_STREAM_W]);
    count = int'(header[SD_REC_COUNT_LSB+:SD_REC_COUNT_W]);
    length = longint'(header[SD_REC_LENGTH_LSB+:32]);
    offset = longint'(beats[SD_REC_BEAT_OFFSET][SD_OFFSET_W-1:0]);
    locator = beats[SD_REC_BEAT_LOCATOR];
    for (int i = 0; i < 4; i++) digest[64*i+:64] = beats[SD_REC_BEAT_DIGEST+i];

    if (header[7] || header[15:12] || header[31:24])
      return $sformatf("reserved header bits set (%016h)", header);
    if (beats[SD_REC_BEAT_OFFSET][63:SD_OFFSET_W] != 0)
      return $sformatf("offset beat upper bits set (%016h)", beats[SD_REC_BEAT_OFFSET]);
    if (beats[SD_REC_BEAT_SPARE] != 0)
      return $sformatf("beat 7 not zero (%016h)", beats[SD_REC_BEAT_SPARE]);
    if (kind > SD_KIND_ABORT) return $sformatf("kind %0d", kind);
    if (kind != SD_KIND_CHUNK) begin
      if (reason != 0 || result != 0 || length != 0 || locator != 0 || digest != 0)
        return "marker with a nonzero reason, result, length, locator or digest";
    end else begin
      if (reason == SD_REASON_NONE) return "chunk with reason 0";
      if (result > SD_RESULT_CHAIN_ERROR) return $sformatf("result code %0d", result);
      if ((result == SD_RESULT_READ_ERROR || result == SD_RESULT_CHAIN_ERROR) && locator != 0)
        return "error result with a nonzero locator";
    end
    if (kind != SD_KIND_ABORT && count != 0) return "count set outside an ABORT record";
    return "";
  endfunction
endclass
