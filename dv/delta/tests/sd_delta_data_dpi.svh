// Model functions on fixed byte arrays, for the data tests (sd_delta_data_dpi.c)
import "DPI-C" function int sd_dt_anchors(input byte unsigned part[], input int len, input int anchor_mask,
                                          output int pos[], output int hash[]);
import "DPI-C" function int sd_dt_instructions(input byte unsigned base[], input int base_len,
                                               input byte unsigned target[], input int target_len,
                                               input int anchor_mask, output int kind[],
                                               output int offset[], output int length[]);
