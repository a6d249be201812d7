// Reference model imports

import "DPI-C" function void sd_model_reset(input int gear_build);
import "DPI-C" function void sd_model_config(input int min_size, input int avg_size,
                                             input int max_size,
                                             input longint unsigned mask_strict,
                                             input longint unsigned mask_loose);
import "DPI-C" function void sd_model_gear_write(input int index, input longint unsigned value);

// chunker
import "DPI-C" function void sd_model_push(input int stream, input longint unsigned data,
                                           input int nbytes);
import "DPI-C" function void sd_model_last(input int stream);
import "DPI-C" function void sd_model_abort(input int stream, input int count);
import "DPI-C" function int sd_model_pending(input int stream);
import "DPI-C" function int sd_model_pop(input int stream, output int kind,
                                         output longint unsigned offset, output int length,
                                         output int reason, output longint unsigned d0,
                                         output longint unsigned d1, output longint unsigned d2,
                                         output longint unsigned d3, output int count);
import "DPI-C" function longint unsigned sd_model_state(input int stream);
import "DPI-C" function longint unsigned sd_model_position(input int stream);
import "DPI-C" function int sd_model_chunk_length(input int stream);

// ABORT records outstanding
import "DPI-C" function int sd_model_abort_write(input int mask, input longint cycle);
import "DPI-C" function int sd_model_abort_sent(input int stream, input longint cycle);
import "DPI-C" function int sd_model_abort_full(input longint cycle);
import "DPI-C" function int sd_model_abort_outstanding(input int stream, input longint cycle);
import "DPI-C" function void sd_model_abort_clear();

// direct window hashes
import "DPI-C" function longint unsigned sd_model_rabin_window(
    input longint unsigned w0, input longint unsigned w1, input longint unsigned w2,
    input longint unsigned w3, input longint unsigned w4, input longint unsigned w5,
    input longint unsigned w6, input longint unsigned w7);
import "DPI-C" function longint unsigned sd_model_gear_window(
    input longint unsigned w0, input longint unsigned w1, input longint unsigned w2,
    input longint unsigned w3, input longint unsigned w4, input longint unsigned w5,
    input longint unsigned w6, input longint unsigned w7);
import "DPI-C" function longint unsigned sd_model_direct(input int stream);

// SHA-256
import "DPI-C" function void sd_model_sha256_begin();
import "DPI-C" function void sd_model_sha256_update(input longint unsigned data, input int nbytes);
import "DPI-C" function void sd_model_sha256_final(output longint unsigned d0,
                                                   output longint unsigned d1,
                                                   output longint unsigned d2,
                                                   output longint unsigned d3);

// index over the model memory
import "DPI-C" function void sd_model_index_config(input longint unsigned base,
                                                   input int bucket_bits, input int chain_limit,
                                                   input longint unsigned locator_next);
import "DPI-C" function int sd_model_free_push(input longint unsigned addr);
import "DPI-C" function int sd_model_free_level();
import "DPI-C" function longint unsigned sd_model_locator_next();
import "DPI-C" function int sd_model_index_probe(input longint unsigned d0,
                                                 input longint unsigned d1,
                                                 input longint unsigned d2,
                                                 input longint unsigned d3,
                                                 output longint unsigned locator);
import "DPI-C" function longint unsigned sd_model_mem_read64(input longint unsigned addr);
import "DPI-C" function void sd_model_mem_write64(input longint unsigned addr,
                                                  input longint unsigned data);
import "DPI-C" function void sd_model_audit_allow(input longint unsigned addr);

// counters
import "DPI-C" function longint unsigned sd_model_count(input int which);

// Audit of the testbench index image. Define SD_MODEL_TB_MEM before the
// include in the scope that defines tb_mem_read64, and call the audit from
// that scope, because the export is found through the caller's DPI scope.
`ifdef SD_MODEL_TB_MEM
export "DPI-C" function tb_mem_read64;
import "DPI-C" context function int sd_model_index_audit(output longint unsigned entries);
import "DPI-C" context function int sd_model_index_find(input longint unsigned d0,
                                                        input longint unsigned d1,
                                                        input longint unsigned d2,
                                                        input longint unsigned d3,
                                                        output longint unsigned locator);
`endif
