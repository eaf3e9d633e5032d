module dmt_em_match
  import dmt_pkg::*;
#(
    parameter int unsigned KEY_W = 64
) (
    input  entry_flags_t             entry_flags,
    input  logic         [KEY_W-1:0] entry_key,
    input  logic         [KEY_W-1:0] lookup_key,
    input  logic                     lookup_committed,
    output logic                     entry_match
);

  assign entry_match = entry_visible(entry_flags, lookup_committed) && (entry_key == lookup_key);

endmodule
