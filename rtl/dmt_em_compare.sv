module dmt_em_compare
  import dmt_pkg::*;
#(
    parameter int unsigned KEY_W = 64
) (
    input logic [EM_WAYS-1:0]                        lookup_compare_key_equal_s3,
    input logic                                      lookup_compare_committed_s3,
    input logic [EM_WAYS-1:0][em_entry_w(KEY_W)-1:0] ram_compare_ways_s3,

    output logic    [EM_WAYS-1:0] compare_way_match_s3,
    output action_t               compare_bank_action_s3
);

  typedef struct packed {
    entry_flags_t           flags;
    logic [LOG_INDEX_W-1:0] log_index;
    action_t                action;
    logic [KEY_W-1:0]       key;
  } stored_entry_t;

  stored_entry_t [EM_WAYS-1:0] way_entry;
  logic          [EM_WAYS-1:0] way_first_s3;

  assign way_entry = ram_compare_ways_s3;

  // flag check of every way, beside the key compare of the cycle before
  for (genvar way = 0; way < EM_WAYS; way++) begin : g_way
    assign compare_way_match_s3[way] = lookup_compare_key_equal_s3[way] &&
        entry_visible(way_entry[way].flags, lookup_compare_committed_s3);
  end

  // lowest matching way
  always_comb begin
    logic match_below;
    match_below = 1'b0;
    for (int way = 0; way < EM_WAYS; way++) begin
      way_first_s3[way] = compare_way_match_s3[way] && !match_below;
      match_below = match_below || compare_way_match_s3[way];
    end
  end

  always_comb begin
    compare_bank_action_s3 = '0;
    for (int way = 0; way < EM_WAYS; way++) begin
      compare_bank_action_s3 =
          compare_bank_action_s3 | (way_entry[way].action & {ACTION_W{way_first_s3[way]}});
    end
  end

endmodule
