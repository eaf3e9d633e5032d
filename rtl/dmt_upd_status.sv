module dmt_upd_status
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    localparam int unsigned ACL_TABLES = 2,
    localparam int unsigned ACL_OCCUPANCY_W = 16,
    localparam int unsigned STASH_USED_W = EM_STASH_INDEX_W + 1,
    localparam int unsigned SKID_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // memories cleared
    input  logic [ EM_TABLES-1:0] em_init_done,
    input  logic [ACL_TABLES-1:0] acl_init_done,
    input  logic                  lpm_init_done,
    output logic                  upd_csr_init_done,

    // walk writes by record kind
    input  logic        bundle_upd_walk_valid,
    input  walk_write_t bundle_upd_walk_write,
    output logic        upd_bundle_walk_ready,
    output logic        upd_bundle_walk_held,
    output logic        bundle_router_walk_valid,
    output logic        bundle_aclupd_walk_valid,
    output logic        bundle_lpmupd_walk_valid,
    output walk_write_t bundle_units_walk_write,
    input  logic        router_bundle_walk_ready,
    input  logic        aclupd_bundle_walk_ready,
    input  logic        lpmupd_walk_ready,

    // fill by table id
    input logic [EM_TABLES-1:0][EM_OCCUPANCY_W-1:0] router_occupancy,
    input logic [EM_TABLES-1:0][STASH_USED_W-1:0] router_stash_used,
    input logic [ACL_TABLES-1:0][ACL_OCCUPANCY_W-1:0] aclupd_occupancy,
    input entry_flags_t [ACL_TABLES-1:0][ACL_STASH-1:0] acl_upd_stash_flags,
    input logic [LPM_ROUTE_COUNT_W-1:0] lpmupd_route_count,
    output logic [TABLE_COUNT-1:0][EM_OCCUPANCY_W-1:0] upd_csr_occupancy,
    output logic [TABLE_COUNT-1:0][STASH_USED_W-1:0] upd_csr_stash_used
);

  // table id of each acl table, in the order of the acl sub-unit's ports
  function automatic int unsigned acl_table_id(int unsigned index);
    int unsigned count;
    int unsigned id;
    count = 0;
    id = 0;
    for (int unsigned t = 0; t < TABLE_COUNT; t++) begin
      if (TABLE_KIND[t] == KIND_ACL) begin
        if (count == index) begin
          id = t;
        end
        count++;
      end
    end
    return id;
  endfunction


  logic                                               init_done_q;

  logic                                               skid_push;
  logic                                               skid_pop;
  logic         [            1:0]                     skid_count_q;
  logic         [            1:0]                     skid_count_kept;
  logic         [            1:0]                     skid_count_taken;
  logic                                               skid_ready_q;
  logic                                               skid_held_q;
  logic                                               skid_exact_valid_q;
  logic                                               skid_acl_valid_q;
  logic                                               skid_route_valid_q;
  logic                                               skid_head_q;
  logic                                               skid_tail_q;
  walk_write_t  [ SKID_DEPTH-1:0]                     skid_write_q;
  walk_header_t                                       input_header;
  walk_header_t                                       second_header;
  walk_header_t                                       header_kept;
  walk_header_t                                       header_taken;
  walk_header_t                                       head_header_q;
  em_entry_t                                          second_entry;
  em_entry_t                                          entry_kept;
  em_entry_t                                          entry_taken;
  em_entry_t                                          head_entry_q;

  logic         [ ACL_TABLES-1:0][  STASH_USED_W-1:0] acl_stash_used_q;
  logic         [TABLE_COUNT-1:0][EM_OCCUPANCY_W-1:0] table_occupancy;
  logic         [TABLE_COUNT-1:0][  STASH_USED_W-1:0] table_stash_used;

  // memories cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= (&em_init_done) && (&acl_init_done) && lpm_init_done;
    end
  end

  assign upd_csr_init_done = init_done_q;

  // walk skid, the ACL and route readies count only for a write of their kind
  assign skid_push = bundle_upd_walk_valid && skid_ready_q;
  assign skid_pop  = router_bundle_walk_ready || (skid_acl_valid_q && aclupd_bundle_walk_ready) ||
      (skid_route_valid_q && lpmupd_walk_ready);

  // The unit readies only choose between two next values of the count, the
  // valids, the head header and the head entry. Each unit gets a valid flop of
  // its own kind, and the held flop goes to the bundle walk. The head entry
  // has a register of its own, because the entry read through the head
  // pointer reached the space counts of the route unit too late.
  assign skid_count_kept = skid_count_q + 2'(skid_push);
  assign skid_count_taken = skid_count_kept - 2'd1;

  assign input_header = walk_header_of(bundle_upd_walk_write);
  assign second_header = walk_header_of(skid_write_q[!skid_head_q]);
  assign header_kept = skid_count_q != '0 ? head_header_q : input_header;
  assign header_taken = skid_count_q == 2'd2 ? second_header : input_header;

  assign second_entry = skid_write_q[!skid_head_q].entry;
  assign entry_kept = skid_count_q != '0 ? head_entry_q : bundle_upd_walk_write.entry;
  assign entry_taken = skid_count_q == 2'd2 ? second_entry : bundle_upd_walk_write.entry;

  // head entry, data only
  always_ff @(posedge clk) begin
    if (skid_pop) begin
      head_entry_q <= entry_taken;
    end else begin
      head_entry_q <= entry_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q       <= '0;
      skid_ready_q       <= 1'b1;
      skid_held_q        <= 1'b0;
      skid_exact_valid_q <= 1'b0;
      skid_acl_valid_q   <= 1'b0;
      skid_route_valid_q <= 1'b0;
      head_header_q      <= '0;
    end else if (skid_pop) begin
      skid_count_q       <= skid_count_taken;
      skid_ready_q       <= 1'b1;
      skid_held_q        <= skid_count_taken != '0;
      skid_exact_valid_q <= skid_count_taken != '0 && header_taken.kind == RECORD_EXACT;
      skid_acl_valid_q   <= skid_count_taken != '0 && header_taken.kind == RECORD_ACL;
      skid_route_valid_q <= skid_count_taken != '0 && header_taken.kind == RECORD_ROUTE;
      head_header_q      <= header_taken;
    end else begin
      skid_count_q       <= skid_count_kept;
      skid_ready_q       <= skid_count_kept != 2'(SKID_DEPTH);
      skid_held_q        <= skid_count_kept != '0;
      skid_exact_valid_q <= skid_count_kept != '0 && header_kept.kind == RECORD_EXACT;
      skid_acl_valid_q   <= skid_count_kept != '0 && header_kept.kind == RECORD_ACL;
      skid_route_valid_q <= skid_count_kept != '0 && header_kept.kind == RECORD_ROUTE;
      head_header_q      <= header_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_head_q <= 1'b0;
    end else if (skid_pop) begin
      skid_head_q <= !skid_head_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_tail_q <= 1'b0;
    end else if (skid_push) begin
      skid_tail_q <= !skid_tail_q;
    end
  end

  for (genvar i = 0; i < SKID_DEPTH; i++) begin : g_skid
    always_ff @(posedge clk) begin
      if (skid_push && skid_tail_q == 1'(i)) begin
        skid_write_q[i] <= bundle_upd_walk_write;
      end
    end
  end

  // unit port
  assign bundle_units_walk_write = walk_write_from(head_header_q, head_entry_q);

  assign upd_bundle_walk_ready    = skid_ready_q;
  assign upd_bundle_walk_held     = skid_held_q;
  assign bundle_router_walk_valid = skid_exact_valid_q;
  assign bundle_aclupd_walk_valid = skid_acl_valid_q;
  assign bundle_lpmupd_walk_valid = skid_route_valid_q;

  // acl stash fill, counted from the flags like the exact-match stash
  for (genvar a = 0; a < ACL_TABLES; a++) begin : g_acl_stash_used
    logic [STASH_USED_W-1:0] stash_used;

    always_comb begin
      stash_used = '0;
      for (int i = 0; i < ACL_STASH; i++) begin
        stash_used = stash_used + STASH_USED_W'(acl_upd_stash_flags[a][i] != FLAGS_EMPTY);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acl_stash_used_q[a] <= '0;
      end else begin
        acl_stash_used_q[a] <= stash_used;
      end
    end
  end

  // fill by table id, routes for the route table
  always_comb begin
    table_occupancy  = '0;
    table_stash_used = '0;
    for (int unsigned e = 0; e < EM_TABLES; e++) begin
      table_occupancy[EM_TABLE_ID[e]]  = router_occupancy[e];
      table_stash_used[EM_TABLE_ID[e]] = router_stash_used[e];
    end
    for (int unsigned a = 0; a < ACL_TABLES; a++) begin
      table_occupancy[acl_table_id(a)]  = aclupd_occupancy[a];
      table_stash_used[acl_table_id(a)] = acl_stash_used_q[a];
    end
    for (int unsigned t = 0; t < TABLE_COUNT; t++) begin
      if (TABLE_KIND[t] == KIND_LPM) begin
        table_occupancy[t] = lpmupd_route_count;
      end
    end
  end

  assign upd_csr_occupancy  = table_occupancy;
  assign upd_csr_stash_used = table_stash_used;

endmodule
