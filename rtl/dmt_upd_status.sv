module dmt_upd_status
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    localparam int unsigned ACL_TABLES = 2,
    localparam int unsigned ACL_OCCUPANCY_W = 16,
    localparam int unsigned STASH_USED_W = EM_STASH_INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,

    // memories cleared
    input  logic [ EM_TABLES-1:0] em_init_done,
    input  logic [ACL_TABLES-1:0] acl_init_done,
    input  logic                  lpm_init_done,
    output logic                  upd_csr_init_done,

    // walk writes by record kind
    input  logic         bundle_upd_walk_valid,
    input  record_kind_e bundle_upd_walk_kind,
    output logic         upd_bundle_walk_ready,
    output logic         bundle_aclupd_walk_valid,
    output logic         bundle_lpmupd_walk_valid,
    input  logic         router_bundle_walk_ready,
    input  logic         aclupd_bundle_walk_ready,
    input  logic         lpmupd_walk_ready,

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

  logic                                       init_done_q;
  logic                                       lpmupd_bundle_walk_ready;
  logic [ ACL_TABLES-1:0][  STASH_USED_W-1:0] acl_stash_used_q;
  logic [TABLE_COUNT-1:0][EM_OCCUPANCY_W-1:0] table_occupancy;
  logic [TABLE_COUNT-1:0][  STASH_USED_W-1:0] table_stash_used;

  // memories cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= (&em_init_done) && (&acl_init_done) && lpm_init_done;
    end
  end

  assign upd_csr_init_done = init_done_q;

  // acl and route records of the walk
  assign bundle_aclupd_walk_valid = bundle_upd_walk_valid && bundle_upd_walk_kind == RECORD_ACL;
  assign bundle_lpmupd_walk_valid = bundle_upd_walk_valid && bundle_upd_walk_kind == RECORD_ROUTE;

  // the route sub-unit is ready whenever it is idle, so its ready counts only
  // for a route record
  assign lpmupd_bundle_walk_ready = bundle_lpmupd_walk_valid && lpmupd_walk_ready;

  // every walk write goes to the sub-unit of its record kind
  assign upd_bundle_walk_ready = router_bundle_walk_ready || aclupd_bundle_walk_ready ||
      lpmupd_bundle_walk_ready;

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
