// MCS entry and code check for the header of an input stream.
module btn_mcs_lookup
  import btn_pkg::*;
#(
    parameter int STREAM = 0
) (
    // HEADER
    input logic [TUSER_IN_W-1:0] i_tuser,
    input logic                  i_accept, // first beat of a frame taken

    // ACTIVE MAP AND CODE SETTINGS
    input mcs_map_t                                 i_map,
    input code_cfg_t [NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,

    // RESULT
    output mcs_entry_t              o_entry,
    output logic       [ROWS_W-1:0] o_rows,
    output logic                    o_ok,
    output logic                    o_start,
    output logic                    o_hdr_err
);

  logic stream_match;
  logic code_valid;

  assign o_entry = i_map[i_tuser[ENTRY_W-1:0]];
  assign code_valid = i_code_cfg[o_entry.bank][o_entry.code].valid;
  assign o_rows = i_code_cfg[o_entry.bank][o_entry.code].rows;
  assign stream_match = (i_tuser[ENTRY_W] == 1'(STREAM));
  assign o_ok = stream_match && o_entry.valid && code_valid;

  assign o_start = i_accept && o_ok;
  assign o_hdr_err = i_accept && !o_ok;

endmodule
