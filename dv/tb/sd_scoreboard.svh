// Record checks against the reference model

class sd_index_entry;
  bit      [255:0] digest;
  longint unsigned locator;
  bit              has_locator;
  bit              preloaded;
  int              news;
  int              duplicates;
  int              read_errors;
  int              write_errors;
  int              chain_errors;
endclass

class sd_scoreboard;
  bit              exact_index;

  // expected records per stream, drained from the model as bytes go in
  sd_record        expected       [SD_NUM_STREAMS][$];
  sd_record        received       [SD_NUM_STREAMS][$];
  bit              keep_log;

  // instance and abort book-keeping
  bit              open           [SD_NUM_STREAMS];
  int              inst_since_abort[SD_NUM_STREAMS];
  int              abort_snapshot [SD_NUM_STREAMS][$];
  int              ends_since_abort[SD_NUM_STREAMS];
  int              last_kind      [SD_NUM_STREAMS];
  longint unsigned last_end       [SD_NUM_STREAMS];
  longint unsigned residue        [SD_NUM_STREAMS];

  // index book of the current index image
  sd_index_entry   book           [string];
  string           locator_owner  [longint unsigned];
  longint unsigned locator_base;
  int              locators_used;
  longint unsigned free_backlog   [$];

  // Inserts into different buckets may take their locators in another order
  // than records leave, so the model's locators are mapped onto the block's.
  longint unsigned model_locator_map[longint unsigned];
  bit              mapped_locators[longint unsigned];
  int              reordered_locators;

  // tallies, compared with the counters at the end
  longint          bytes_in;
  longint          chunk_records;
  longint          new_records;
  longint          duplicate_records;
  longint          error_records;
  longint          read_error_records;
  longint          write_error_records;
  longint          chain_error_records;
  longint          end_records;
  longint          abort_records;

  // what the run exercised
  int              cut_lane       [8];
  int              reason_count   [4];
  int              match_at_max;
  int              final_beat_length[9];
  int              two_write_last;
  int              nonzero_abort_offsets;
  int              multi_instance_aborts;

  function new();
    reset_streams();
    index_reset(0);
  endfunction

  // After a reset of the block every stream starts over.
  function void reset_streams();
    for (int s = 0; s < SD_NUM_STREAMS; s++) begin
      expected[s].delete();
      abort_snapshot[s].delete();
      open[s] = 0;
      inst_since_abort[s] = 0;
      ends_since_abort[s] = 0;
      last_kind[s] = SD_KIND_END;
      last_end[s] = 0;
      residue[s] = 0;
    end
    bytes_in = 0;
    chunk_records = 0;
    new_records = 0;
    duplicate_records = 0;
    error_records = 0;
    read_error_records = 0;
    write_error_records = 0;
    chain_error_records = 0;
    end_records = 0;
    abort_records = 0;
  endfunction

  // Home bucket address and a dump of the chain in both memory images, for
  // failure messages.
  longint unsigned index_base;
  int              bucket_bits;

  function longint unsigned home_bucket(bit [255:0] digest);
    bit [63:0] prefix;
    for (int i = 0; i < 8; i++) prefix[63-8*i-:8] = digest[8*i+:8];
    if (bucket_bits == 0) return index_base;
    return (index_base + (prefix >> (64 - bucket_bits)) * 128) & 48'hFFFF_FFFF_FFFF;
  endfunction

  function string chain_dump(bit [255:0] digest);
    string text = "";
    longint unsigned bucket = home_bucket(digest);
    for (int hop = 0; hop < 4 && bucket != 0; hop++) begin
      longint unsigned control = mem_view.read64(bucket + 120);
      text = {text, $sformatf("\n  bucket %012h control %016h (model %016h)", bucket, control,
                              sd_model_mem_read64(bucket + 120))};
      for (int e = 0; e < 3; e++)
        text = {text, $sformatf("\n    entry %0d digest %s locator %016h (model %s %016h)", e,
                                digest_text({192'h0, mem_view.read64(bucket + 32 * e)}),
                                mem_view.read64(bucket + 96 + 8 * e),
                                digest_text({192'h0, sd_model_mem_read64(bucket + 32 * e)}),
                                sd_model_mem_read64(bucket + 96 + 8 * e))};
      bucket = control & 64'h0000_FFFF_FFFF_FF80;
    end
    return text;
  endfunction

  function void index_reset(longint unsigned base);
    book.delete();
    locator_owner.delete();
    free_backlog.delete();
    model_locator_map.delete();
    mapped_locators.delete();
    reordered_locators = 0;
    locator_base = base;
    locators_used = 0;
  endfunction

  // Input side

  function void pull(int s);
    while (sd_model_pending(s) > 0) begin
      sd_record r = new();
      int kind, length, reason, count;
      longint unsigned offset, d0, d1, d2, d3;
      if (!sd_model_pop(s, kind, offset, length, reason, d0, d1, d2, d3, count))
        fail($sformatf("model pop failed on stream %0d", s));
      r.kind = kind;
      r.stream = s;
      r.offset = offset;
      r.length = longint'(length);
      r.reason = reason;
      r.count = count;
      r.digest = {d3, d2, d1, d0};
      expected[s].push_back(r);
    end
  endfunction

  // A beat taken by the block outside the drop state, kept bytes packed.
  function void accept(int s, longint unsigned data, int nbytes, bit last);
    if (!open[s]) begin
      open[s] = 1;
      inst_since_abort[s]++;
      residue[s] = 0;
    end
    if (last) begin
      int tail = int'(residue[s] % 8) + nbytes;
      if (tail > 8) two_write_last++;
      if (nbytes == 0 && residue[s] % 8 == 0) final_beat_length[0]++;
      else final_beat_length[(tail - 1) % 8 + 1]++;
    end
    residue[s] += nbytes;
    if (nbytes > 0) sd_model_push(s, data, nbytes);
    bytes_in += nbytes;
    if (last) begin
      sd_model_last(s);
      open[s] = 0;
    end
    pull(s);
  endfunction

  // ABORT write seen at the port. The model's own marker, or ours when it
  // has none, separates the squashed tail from what follows the release.
  function void abort(int s);
    sd_record marker;
    pull(s);
    sd_model_abort(s, inst_since_abort[s]);
    if (sd_model_pending(s) > 0) begin
      pull(s);
      if (expected[s][$].kind != SD_KIND_ABORT)
        fail($sformatf("model queued a non-ABORT record on abort of stream %0d", s));
    end else begin
      marker = new();
      marker.kind = SD_KIND_ABORT;
      marker.stream = s;
      expected[s].push_back(marker);
    end
    abort_snapshot[s].push_back(inst_since_abort[s]);
    inst_since_abort[s] = 0;
    open[s] = 0;
  endfunction

  // Output side

  function void check(sd_record r);
    int s = r.stream;
    sd_record e;
    string where;
    where = $sformatf("stream %0d: got %s", s, r.describe());
    if (keep_log) received[s].push_back(r);

    if (r.kind == SD_KIND_ABORT) begin
      int expected_count;
      longint unsigned expected_offset;
      if (abort_snapshot[s].size() == 0) fail({"ABORT record without an abort, ", where});
      expected_count = abort_snapshot[s].pop_front() - ends_since_abort[s];
      expected_offset = (last_kind[s] == SD_KIND_CHUNK) ? last_end[s] : 0;
      if (r.count != expected_count)
        fail($sformatf("%s, expected count %0d", where, expected_count));
      if (r.offset != expected_offset)
        fail($sformatf("%s, expected offset %0d", where, expected_offset));
      if (r.offset != 0) nonzero_abort_offsets++;
      if (r.count > 1) multi_instance_aborts++;
      while (expected[s].size() > 0 && expected[s][0].kind != SD_KIND_ABORT) void'(expected[s].pop_front());
      if (expected[s].size() == 0) fail({"no abort marker in the expected records, ", where});
      void'(expected[s].pop_front());
      ends_since_abort[s] = 0;
      abort_records++;
      last_kind[s] = SD_KIND_ABORT;
      last_end[s] = 0;
      return;
    end

    if (expected[s].size() == 0) fail({"record the model does not have, ", where});
    e = expected[s].pop_front();
    if (e.kind == SD_KIND_ABORT)
      fail({"record from the squashed tail of an aborted instance, ", where});
    if (r.kind != e.kind || r.offset != e.offset || r.length != e.length ||
        (r.kind == SD_KIND_CHUNK && (r.reason != e.reason || r.digest != e.digest)))
      fail($sformatf("%s, expected %s", where, e.describe()));

    if (r.kind == SD_KIND_END) begin
      end_records++;
      ends_since_abort[s]++;
      last_kind[s] = SD_KIND_END;
      last_end[s] = 0;
      return;
    end

    chunk_records++;
    last_kind[s] = SD_KIND_CHUNK;
    last_end[s] = r.offset + r.length;
    reason_count[r.reason]++;
    if (r.reason != SD_REASON_END) cut_lane[(r.offset + r.length - 1) % 8]++;
    check_index(r, where);
  endfunction

  // Index results

  function void top_up_model_free();
    while (free_backlog.size() > 0 && sd_model_free_level() < SD_FREE_DEPTH)
      if (!sd_model_free_push(free_backlog.pop_front())) fail("model refused a free bucket");
  endfunction

  function void check_index(sd_record r, string where);
    string key = hex256(r.digest);
    sd_index_entry entry;

    case (r.result)
      SD_RESULT_NEW:         new_records++;
      SD_RESULT_DUPLICATE:   duplicate_records++;
      SD_RESULT_READ_ERROR:  read_error_records++;
      SD_RESULT_WRITE_ERROR: write_error_records++;
      default:               chain_error_records++;
    endcase
    if (r.result >= SD_RESULT_READ_ERROR) error_records++;

    if (exact_index) begin
      longint unsigned model_locator;
      int model_result;
      top_up_model_free();
      model_result = sd_model_index_probe(r.digest[63:0], r.digest[127:64], r.digest[191:128],
                                          r.digest[255:192], model_locator);
      if (model_result == 5) fail({"model index stalled on an empty free list, ", where});
      if (model_result != r.result)
        fail($sformatf("%s, model result %0d, home bucket after the model's probe:%s", where,
                       model_result, chain_dump(r.digest)));
      if (r.result <= SD_RESULT_DUPLICATE || r.result == SD_RESULT_WRITE_ERROR) begin
        if (r.result != SD_RESULT_DUPLICATE && !model_locator_map.exists(model_locator) &&
            !mapped_locators.exists(r.locator)) begin
          model_locator_map[model_locator] = r.locator;
          mapped_locators[r.locator] = 1;
          if (model_locator != r.locator) reordered_locators++;
        end
        if (!model_locator_map.exists(model_locator) || model_locator_map[model_locator] != r.locator)
          fail($sformatf("%s, locator %016h, model locator %016h (block's locator for it %016h)",
                         where, r.locator, model_locator,
                         model_locator_map.exists(model_locator) ? model_locator_map[model_locator] : 0));
      end
    end

    if (!book.exists(key)) begin
      entry = new();
      entry.digest = r.digest;
      book[key] = entry;
    end
    entry = book[key];

    case (r.result)
      SD_RESULT_NEW, SD_RESULT_WRITE_ERROR: begin
        if (r.result == SD_RESULT_NEW) entry.news++;
        else entry.write_errors++;
        // waiters merged on a failed insert repeat its WRITE_ERROR and locator
        if (locator_owner.exists(r.locator) &&
            (locator_owner[r.locator] != key || r.result == SD_RESULT_NEW))
          fail($sformatf("%s, locator %016h was already assigned to digest %s", where, r.locator,
                         digest_text(book[locator_owner[r.locator]].digest)));
        if (r.locator - locator_base >= 64'h1_0000_0000)
          fail($sformatf("%s, locator %016h is not from LOCATOR_NEXT (base %016h)",
                         where, r.locator, locator_base));
        if (!locator_owner.exists(r.locator)) locators_used++;
        locator_owner[r.locator] = key;
        if (entry.has_locator && entry.locator != r.locator && entry.write_errors == 0)
          fail($sformatf("%s, locator %016h differs from %016h reported before",
                         where, r.locator, entry.locator));
        if (r.result == SD_RESULT_NEW && entry.news > 1)
          fail({"digest reported NEW a second time, ", where});
        if (r.result == SD_RESULT_NEW && entry.preloaded)
          fail({"preloaded digest reported NEW, ", where});
        entry.locator = r.locator;
        entry.has_locator = 1;
      end
      SD_RESULT_DUPLICATE: begin
        entry.duplicates++;
        if (entry.has_locator && entry.locator != r.locator && entry.write_errors == 0)
          fail($sformatf("%s, locator %016h differs from %016h reported before",
                         where, r.locator, entry.locator));
        if (!entry.has_locator) begin
          entry.locator = r.locator;
          entry.has_locator = 1;
        end
      end
      SD_RESULT_READ_ERROR:  entry.read_errors++;
      SD_RESULT_WRITE_ERROR: ;
      default:               entry.chain_errors++;
    endcase
  endfunction

  function void preload(bit [255:0] digest, longint unsigned locator);
    sd_index_entry entry = new();
    entry.digest = digest;
    entry.locator = locator;
    entry.has_locator = 1;
    entry.preloaded = 1;
    book[hex256(digest)] = entry;
  endfunction

  // End of test: every digest that went through the index cleanly must have
  // been NEW exactly once, and the NEW locators must be the first
  // locators_used values of LOCATOR_NEXT.
  function void index_final_checks();
    longint unsigned highest = 0;
    foreach (book[key]) begin
      sd_index_entry entry = book[key];
      bit clean = entry.read_errors == 0 && entry.write_errors == 0 && entry.chain_errors == 0;
      if (clean && entry.news + entry.duplicates > 0 && entry.news != (entry.preloaded ? 0 : 1))
        fail($sformatf("digest %s reported NEW %0d times and DUPLICATE %0d times",
                       digest_text(entry.digest), entry.news, entry.duplicates));
    end
    foreach (locator_owner[locator])
      if (locator - locator_base > highest) highest = locator - locator_base;
    if (locators_used > 0 && highest != longint'(locators_used - 1))
      fail($sformatf("%0d locators assigned but the highest is base + %0d", locators_used, highest));
  endfunction

  function bit drained();
    for (int s = 0; s < SD_NUM_STREAMS; s++)
      if (expected[s].size() > 0 || abort_snapshot[s].size() > 0) return 0;
    return 1;
  endfunction

  function string pending_summary();
    string text = "";
    for (int s = 0; s < SD_NUM_STREAMS; s++)
      if (expected[s].size() > 0 || abort_snapshot[s].size() > 0)
        text = {text, $sformatf(" stream %0d waits for %0d records (next %s, aborts %0d)", s,
                                expected[s].size(),
                                expected[s].size() > 0 ? expected[s][0].describe() : "none",
                                abort_snapshot[s].size())};
    return text;
  endfunction
endclass
