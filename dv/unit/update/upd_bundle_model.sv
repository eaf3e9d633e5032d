// behavioural bundle controller for the update engine testbench
module upd_bundle_model
  import dmt_pkg::*;
#(
    parameter int unsigned DRAIN = 100
) (
    input logic clk,
    input logic rst_n,

    input  logic                              upd_bundle_req_valid,
    output logic                              bundle_upd_req_ready,
    input  bundle_request_e                   upd_bundle_req,
    output logic                              bundle_upd_req_done,
    output bundle_state_e                     bundle_upd_state,
    output logic                              bundle_upd_committed,
    output generation_t                       bundle_upd_generation,
    output logic            [LOG_COUNT_W-1:0] bundle_upd_log_count,
    input  logic                              upd_bundle_log_append,
    input  log_record_t                       upd_bundle_log_record,
    input  logic                              upd_bundle_cancel,
    input  logic            [LOG_INDEX_W-1:0] upd_bundle_cancel_index,
    input  logic                              upd_bundle_policy_write,
    input  table_id_t                         upd_bundle_policy_table,
    input  miss_policy_t                      upd_bundle_policy,
    output logic                              bundle_upd_walk_valid,
    input  logic                              upd_bundle_walk_ready,
    input  logic                              upd_bundle_walk_held,
    output walk_write_t                       bundle_upd_walk_write,
    output logic                              bundle_flag_parity,
    output logic                              bundle_lpm_flip,
    output logic                              bundle_lpm_discard,

    // statistics for the testbench
    output int unsigned walk_writes,
    output int unsigned acl_walk_writes,
    output int unsigned route_walk_writes,
    output int unsigned policy_writes
);

  log_record_t log_q[LOG_DEPTH];
  bit cancel_q[LOG_DEPTH];
  int unsigned count_q;
  generation_t owner_q;
  bit walk_busy;
  bit walk_rollback;
  bit close_pending;

  assign bundle_upd_log_count = LOG_COUNT_W'(count_q);
  assign bundle_flag_parity   = owner_q[0];

  // log writes
  always @(posedge clk) begin
    if (rst_n) begin
      if (upd_bundle_log_append) begin
        if (bundle_upd_state != BUNDLE_OPEN || count_q >= LOG_DEPTH) begin
          $error("bundle model: append in state %s with %0d records", bundle_upd_state.name(),
                 count_q);
        end else begin
          log_q[count_q] = upd_bundle_log_record;
          cancel_q[count_q] = 1'b0;
          count_q++;
        end
      end
      if (upd_bundle_cancel) begin
        if (bundle_upd_state != BUNDLE_OPEN || upd_bundle_cancel_index >= count_q) begin
          $error("bundle model: cancel of record %0d with %0d records", upd_bundle_cancel_index,
                 count_q);
        end else if (!(log_q[upd_bundle_cancel_index].kind inside {RECORD_EXACT, RECORD_ACL}) ||
                     log_q[upd_bundle_cancel_index].is_delete) begin
          $error("bundle model: cancel of record %0d that is no exact-match or acl add",
                 upd_bundle_cancel_index);
        end else begin
          cancel_q[upd_bundle_cancel_index] = 1'b1;
        end
      end
      if (upd_bundle_policy_write) begin
        policy_writes++;
        if (bundle_upd_state != BUNDLE_OPEN || upd_bundle_policy_table >= TABLE_COUNT) begin
          $error("bundle model: policy write in state %s", bundle_upd_state.name());
        end
      end
    end
  end

  // walk over the log, one record per accepted write; an exact-match entry is
  // written active or empty, an acl rule is passed bit for bit or as zero, and
  // a route record keeps its block list with the active flag set in a sweep
  task automatic run_walk(bit rollback);
    em_entry_t   entry;
    walk_write_t walk;
    for (int unsigned i = 0; i < count_q; i++) begin
      if (log_q[i].kind inside {RECORD_EXACT, RECORD_ACL, RECORD_ROUTE} && !cancel_q[i]) begin
        entry = log_q[i].entry;
        if (log_q[i].kind == RECORD_ROUTE) begin
          entry.flags = rollback ? FLAGS_EMPTY : FLAGS_ACTIVE;
        end else if (log_q[i].is_delete != rollback) begin
          entry = '0;
        end else if (log_q[i].kind == RECORD_EXACT) begin
          entry.flags = FLAGS_ACTIVE;
        end
        repeat ($urandom_range(1, 0)) @(posedge clk);
        walk.kind = log_q[i].kind;
        walk.em_table = log_q[i].em_table;
        walk.in_stash = log_q[i].in_stash;
        walk.bank = log_q[i].bank;
        walk.bucket = log_q[i].bucket;
        walk.slot = log_q[i].slot;
        walk.entry = entry;
        bundle_upd_walk_write <= walk;
        bundle_upd_walk_valid <= 1'b1;
        @(posedge clk);
        while (!upd_bundle_walk_ready) @(posedge clk);
        walk_writes++;
        if (walk.kind == RECORD_ACL) acl_walk_writes++;
        if (walk.kind == RECORD_ROUTE) route_walk_writes++;
        bundle_upd_walk_valid <= 1'b0;
      end
    end
    // the walk ends once the engine's skid has handed on its last write
    do @(posedge clk); while (upd_bundle_walk_held);
  endtask

  // the roots drop their pending pointers once the rollback has ended, before
  // the flag owner moves
  task automatic pulse_discard();
    bundle_lpm_discard <= 1'b1;
    @(posedge clk);
    bundle_lpm_discard <= 1'b0;
  endtask

  task automatic pulse_done();
    bundle_upd_req_done <= 1'b1;
    @(posedge clk);
    bundle_upd_req_done <= 1'b0;
  endtask

  initial begin
    bundle_upd_req_ready  = 1'b0;
    bundle_upd_req_done   = 1'b0;
    bundle_upd_state      = BUNDLE_IDLE;
    bundle_upd_committed  = 1'b0;
    bundle_upd_generation = '0;
    bundle_upd_walk_valid = 1'b0;
    bundle_upd_walk_write = '0;
    bundle_lpm_flip       = 1'b0;
    bundle_lpm_discard    = 1'b0;
    owner_q               = '0;
    count_q               = 0;
    walk_writes           = 0;
    acl_walk_writes       = 0;
    route_walk_writes     = 0;
    policy_writes         = 0;
    wait (rst_n);
    forever begin
      bundle_request_e request;
      @(posedge clk);
      bundle_upd_req_ready <= 1'b0;
      if (!upd_bundle_req_valid) continue;
      repeat ($urandom_range(2, 0)) @(posedge clk);
      bundle_upd_req_ready <= 1'b1;
      @(posedge clk);
      bundle_upd_req_ready <= 1'b0;
      request = upd_bundle_req;
      unique case (request)
        BUNDLE_REQ_OPEN: begin
          bundle_upd_state <= BUNDLE_OPEN;
          owner_q          <= bundle_upd_generation + 1'b1;
          count_q = 0;
          pulse_done();
        end
        BUNDLE_REQ_FAIL: begin
          bundle_upd_state <= BUNDLE_FAILED;
          pulse_done();
          fork
            begin
              walk_busy = 1'b1;
              run_walk(1'b1);
              pulse_discard();
              walk_busy = 1'b0;
            end
          join_none
        end
        BUNDLE_REQ_ABORT: begin
          if (bundle_upd_state == BUNDLE_OPEN) begin
            bundle_upd_state <= BUNDLE_ROLLBACK;
            run_walk(1'b1);
            pulse_discard();
          end else begin
            wait (!walk_busy);
          end
          @(posedge clk);
          bundle_upd_state <= BUNDLE_IDLE;
          owner_q          <= bundle_upd_generation;
          count_q = 0;
          pulse_done();
        end
        BUNDLE_REQ_CLOSE: begin
          if (bundle_upd_state == BUNDLE_FAILED) begin
            wait (!walk_busy);
            @(posedge clk);
            bundle_upd_state     <= BUNDLE_IDLE;
            bundle_upd_committed <= 1'b0;
            owner_q              <= bundle_upd_generation;
            count_q = 0;
            pulse_done();
          end else begin
            // commit point three cycles after acceptance
            repeat (2) @(posedge clk);
            bundle_upd_generation <= owner_q;
            bundle_upd_committed  <= 1'b1;
            bundle_upd_state      <= BUNDLE_DRAIN;
            @(posedge clk);
            bundle_upd_req_done <= 1'b1;
            @(posedge clk);
            bundle_upd_req_done <= 1'b0;
            fork
              begin
                repeat (DRAIN) @(posedge clk);
                bundle_upd_state <= BUNDLE_SWEEP;
                run_walk(1'b0);
                @(posedge clk);
                count_q = 0;
                bundle_upd_state <= BUNDLE_IDLE;
                bundle_lpm_flip  <= 1'b1;
                @(posedge clk);
                bundle_lpm_flip <= 1'b0;
              end
            join_none
          end
        end
        default: $error("bundle model: request %0d", request);
      endcase
    end
  end

endmodule
