module dmt_upd_router
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // exact-match sub-unit
    input  logic            [$clog2(EM_TABLES)-1:0]              emupd_router_table,
    input  logic            [         EM_BANKS-1:0]              emupd_router_req_valid,
    output logic            [         EM_BANKS-1:0]              router_emupd_req_ready,
    input  em_maint_req_t   [         EM_BANKS-1:0]              emupd_router_req,
    input  logic                                                 emupd_router_fill,
    input  logic                                                 emupd_router_free,
    output logic            [         EM_BANKS-1:0]              router_emupd_rsp_valid,
    output em_entry_t       [         EM_BANKS-1:0][EM_WAYS-1:0] router_emupd_rsp_entries,
    input  em_stash_write_t                                      emupd_router_stash_write,
    output em_entry_t       [         EM_STASH-1:0]              router_emupd_stash,
    output logic            [   EM_OCCUPANCY_W-1:0]              router_emupd_occupancy,

    // sweep and rollback writes, of which only RECORD_EXACT ones are taken here
    input  logic        bundle_upd_walk_valid,
    output logic        router_bundle_walk_ready,
    input  walk_write_t bundle_upd_walk_write,

    // exact-match engines
    output logic            [EM_TABLES-1:0][EM_BANKS-1:0]              upd_em_req_valid,
    input  logic            [EM_TABLES-1:0][EM_BANKS-1:0]              em_upd_req_ready,
    output em_maint_req_t   [EM_TABLES-1:0][EM_BANKS-1:0]              upd_em_req,
    input  logic            [EM_TABLES-1:0][EM_BANKS-1:0]              em_upd_rsp_valid,
    input  em_entry_t       [EM_TABLES-1:0][EM_BANKS-1:0][EM_WAYS-1:0] em_upd_rsp_entries,
    output em_stash_write_t [EM_TABLES-1:0]                            upd_em_stash_write,
    input  em_entry_t       [EM_TABLES-1:0][EM_STASH-1:0]              em_upd_stash,

    // table fill
    output logic [EM_TABLES-1:0][EM_OCCUPANCY_W-1:0] router_occupancy,
    output logic [EM_TABLES-1:0][$clog2(EM_STASH+1)-1:0] router_stash_used
);

  localparam int unsigned WAY_INDEX_W = $clog2(EM_WAYS);
  localparam int unsigned STASH_USED_W = $clog2(EM_STASH + 1);

  typedef logic [$clog2(EM_TABLES)-1:0] table_index_t;

  em_maint_req_t                                         walk_request;
  logic            [EM_TABLES-1:0][        EM_BANKS-1:0] emupd_select;
  logic            [EM_TABLES-1:0][        EM_BANKS-1:0] walk_select;
  logic            [EM_TABLES-1:0]                       emupd_stash_select;
  logic            [EM_TABLES-1:0]                       walk_stash_select;
  logic            [ EM_BANKS-1:0]                       emupd_writes;
  logic            [EM_TABLES-1:0]                       emupd_write_accept;
  logic            [EM_TABLES-1:0]                       walk_accept;
  logic            [EM_TABLES-1:0]                       walk_frees;
  logic            [EM_TABLES-1:0][  EM_OCCUPANCY_W-1:0] occupancy_q;
  logic            [EM_TABLES-1:0][    STASH_USED_W-1:0] stash_used_q;

  // request registers in front of the engines
  logic            [EM_TABLES-1:0][        EM_BANKS-1:0] next_valid;
  em_maint_req_t   [EM_TABLES-1:0][        EM_BANKS-1:0] next_request;
  logic            [EM_TABLES-1:0][        EM_BANKS-1:0] request_taken;
  logic            [EM_TABLES-1:0][        EM_BANKS-1:0] request_free;
  logic            [EM_TABLES-1:0][        EM_BANKS-1:0] request_load;
  logic            [EM_TABLES-1:0][        EM_BANKS-1:0] request_valid_q;
  em_maint_req_t   [EM_TABLES-1:0][        EM_BANKS-1:0] request_q;
  em_stash_write_t [EM_TABLES-1:0]                       next_stash_write;
  logic            [EM_TABLES-1:0]                       stash_write_q;
  logic            [EM_TABLES-1:0][EM_STASH_INDEX_W-1:0] stash_index_q;
  em_entry_t       [EM_TABLES-1:0]                       stash_entry_q;

  for (genvar b = 0; b < EM_BANKS; b++) begin : g_write
    assign emupd_writes[b] = emupd_router_req[b].write;
  end

  // walk write as a single-way bank write
  always_comb begin
    walk_request            = '0;
    walk_request.write      = 1'b1;
    walk_request.bucket     = bundle_upd_walk_write.bucket;
    walk_request.way_enable = EM_WAYS'(1) << bundle_upd_walk_write.slot[WAY_INDEX_W-1:0];
    walk_request.entry      = bundle_upd_walk_write.entry;
  end

  // Port selection; the sub-unit wins a bank or stash against a walk write,
  // which never happens because walks and table writes do not overlap. Every
  // request and stash write is registered here, so the engines see only flops
  // on their update ports. A bank register takes a new request once its last
  // one is taken.
  for (genvar t = 0; t < EM_TABLES; t++) begin : g_table
    logic table_is_emupd;
    logic table_is_walk;

    assign table_is_emupd = emupd_router_table == table_index_t'(t);
    assign table_is_walk = bundle_upd_walk_valid && bundle_upd_walk_write.kind == RECORD_EXACT &&
        bundle_upd_walk_write.em_table == table_index_t'(t);

    for (genvar b = 0; b < EM_BANKS; b++) begin : g_bank
      assign emupd_select[t][b] = table_is_emupd && emupd_router_req_valid[b];
      assign walk_select[t][b] = table_is_walk && !bundle_upd_walk_write.in_stash &&
          bundle_upd_walk_write.bank == 1'(b);
      assign next_valid[t][b] = emupd_select[t][b] || walk_select[t][b];
      assign next_request[t][b] = emupd_select[t][b] ? emupd_router_req[b] : walk_request;

      assign request_taken[t][b] = request_valid_q[t][b] && em_upd_req_ready[t][b];
      assign request_free[t][b] = !request_valid_q[t][b] || request_taken[t][b];
      assign request_load[t][b] = next_valid[t][b] && request_free[t][b];

      always_ff @(posedge clk) begin
        if (request_load[t][b]) begin
          request_q[t][b] <= next_request[t][b];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_valid_q[t] <= '0;
      end else begin
        request_valid_q[t] <= request_load[t] | (request_valid_q[t] & ~request_taken[t]);
      end
    end

    assign upd_em_req_valid[t] = request_valid_q[t];
    assign upd_em_req[t] = request_q[t];

    assign emupd_stash_select[t] = table_is_emupd && emupd_router_stash_write.write;
    assign walk_stash_select[t] = table_is_walk && bundle_upd_walk_write.in_stash;

    always_comb begin
      next_stash_write[t] = emupd_router_stash_write;
      if (!emupd_stash_select[t]) begin
        next_stash_write[t].write = walk_stash_select[t];
        next_stash_write[t].index = bundle_upd_walk_write.slot;
        next_stash_write[t].entry = bundle_upd_walk_write.entry;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stash_write_q[t] <= 1'b0;
      end else begin
        stash_write_q[t] <= next_stash_write[t].write;
      end
    end

    always_ff @(posedge clk) begin
      if (next_stash_write[t].write) begin
        stash_index_q[t] <= next_stash_write[t].index;
        stash_entry_q[t] <= next_stash_write[t].entry;
      end
    end

    assign upd_em_stash_write[t] = '{
            write: stash_write_q[t],
            index: stash_index_q[t],
            entry: stash_entry_q[t]
        };

    assign emupd_write_accept[t] = emupd_stash_select[t] ||
        |(emupd_select[t] & request_free[t] & emupd_writes);
    assign walk_accept[t] = walk_stash_select[t] ? !emupd_stash_select[t] :
        |(walk_select[t] & ~emupd_select[t] & request_free[t]);
    assign walk_frees[t] = walk_accept[t] && bundle_upd_walk_write.entry.flags == FLAGS_EMPTY;
  end

  assign router_bundle_walk_ready = |walk_accept;

  // sub-unit view of its table
  always_comb begin
    router_emupd_req_ready   = '0;
    router_emupd_rsp_valid   = '0;
    router_emupd_rsp_entries = '0;
    router_emupd_stash       = '0;
    router_emupd_occupancy   = '0;
    for (int t = 0; t < EM_TABLES; t++) begin
      if (emupd_router_table == table_index_t'(t)) begin
        router_emupd_req_ready   = request_free[t];
        router_emupd_rsp_valid   = em_upd_rsp_valid[t];
        router_emupd_rsp_entries = em_upd_rsp_entries[t];
        router_emupd_stash       = em_upd_stash[t];
        router_emupd_occupancy   = occupancy_q[t];
      end
    end
  end

  // occupancy: a slot that turns non-empty counts up, one that turns empty
  // counts down. A walk write with flags set replaces a pending entry in
  // place and leaves the count alone. The four possible next counts come
  // from the register alone, so that the request decode only selects among
  // them and no adder follows it.
  for (genvar t = 0; t < EM_TABLES; t++) begin : g_occupancy
    logic fill;
    logic free;
    logic [EM_OCCUPANCY_W-1:0] occupancy_up;
    logic [EM_OCCUPANCY_W-1:0] occupancy_down;
    logic [EM_OCCUPANCY_W-1:0] occupancy_down_two;
    logic [EM_OCCUPANCY_W-1:0] occupancy_next;
    logic [2:0] count_event;

    assign fill = emupd_write_accept[t] && emupd_router_fill;
    assign free = emupd_write_accept[t] && emupd_router_free;
    assign count_event = {fill, free, walk_frees[t]};

    assign occupancy_up = occupancy_q[t] + EM_OCCUPANCY_W'(1);
    assign occupancy_down = occupancy_q[t] - EM_OCCUPANCY_W'(1);
    assign occupancy_down_two = occupancy_q[t] - EM_OCCUPANCY_W'(2);

    always_comb begin
      case (count_event)
        3'b100: occupancy_next = occupancy_up;
        3'b010, 3'b001, 3'b111: occupancy_next = occupancy_down;
        3'b011: occupancy_next = occupancy_down_two;
        default: occupancy_next = occupancy_q[t];
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupancy_q[t] <= '0;
      end else if (emupd_write_accept[t] || walk_frees[t]) begin
        occupancy_q[t] <= occupancy_next;
      end
    end

    logic [STASH_USED_W-1:0] stash_used;

    always_comb begin
      stash_used = '0;
      for (int i = 0; i < EM_STASH; i++) begin
        stash_used = stash_used + STASH_USED_W'(em_upd_stash[t][i].flags != FLAGS_EMPTY);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stash_used_q[t] <= '0;
      end else begin
        stash_used_q[t] <= stash_used;
      end
    end
  end

  assign router_occupancy  = occupancy_q;
  assign router_stash_used = stash_used_q;

endmodule
