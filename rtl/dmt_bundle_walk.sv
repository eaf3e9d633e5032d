module dmt_bundle_walk
  import dmt_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // control
    input  logic                   ctrl_walk_start,
    input  logic                   ctrl_walk_rollback,
    input  logic [LOG_COUNT_W-1:0] ctrl_walk_count,
    output logic                   walk_ctrl_busy,
    output logic                   walk_ctrl_done,

    // log reads
    output logic                          walk_log_read,
    output logic        [LOG_INDEX_W-1:0] walk_log_index,
    input  log_record_t                   log_walk_record,
    input  logic                          log_walk_cancel,

    // writes to the update engine
    output logic        walk_upd_valid,
    input  logic        upd_walk_ready,
    input  logic        upd_walk_held,
    output walk_write_t walk_upd_write,
    output logic        walk_upd_rollback
);

  localparam int unsigned OUTSTANDING_W = $clog2(SKID_DEPTH + 1);


  logic                             busy_q;
  logic                             rollback_q;
  logic                             issue_q;
  logic         [  LOG_INDEX_W-1:0] index_q;
  logic         [  LOG_INDEX_W-1:0] last_index_q;
  logic                             issue;

  logic                             read_valid_q;
  logic                             record_valid_q;
  logic                             record_skip;
  logic                             push;
  logic                             drop;
  logic                             pop;
  walk_write_t                      record_write;

  logic         [OUTSTANDING_W-1:0] outstanding_q;
  logic         [OUTSTANDING_W-1:0] outstanding_kept;
  logic         [OUTSTANDING_W-1:0] outstanding_taken;
  logic         [OUTSTANDING_W-1:0] held_q;
  logic         [OUTSTANDING_W-1:0] held_kept;
  logic         [OUTSTANDING_W-1:0] held_taken;
  logic                             head_valid_q;
  logic                             held_any;
  logic         [   SKID_DEPTH-1:0] head_q;
  logic         [   SKID_DEPTH-1:0] second;
  logic         [   SKID_DEPTH-1:0] tail_q;
  walk_write_t  [   SKID_DEPTH-1:0] skid_write_q;
  walk_header_t                     record_header;
  walk_header_t                     second_header;
  walk_header_t                     header_kept;
  walk_header_t                     header_taken;
  walk_header_t                     head_header_q;
  em_entry_t                        head_entry;

  // The sweep makes an added entry active and a deleted one empty, the
  // rollback the opposite. An acl rule passes bit for bit because its fields
  // cover the flag and log index positions of an exact-match entry. A route
  // record tells its sub-unit by the active flag which block list to free.
  function automatic walk_write_t walk_write_of(log_record_t record, logic rollback);
    walk_write_t write;
    logic        active_outcome;
    active_outcome = record.is_delete == rollback;
    write.kind     = record.kind;
    write.em_table = record.em_table;
    write.in_stash = record.in_stash;
    write.bank     = record.bank;
    write.bucket   = record.bucket;
    write.slot     = record.slot;
    write.entry    = '0;
    case (record.kind)
      RECORD_EXACT: begin
        if (active_outcome) begin
          write.entry           = record.entry;
          write.entry.flags     = FLAGS_ACTIVE;
          write.entry.log_index = '0;
        end
      end
      RECORD_ACL: begin
        if (active_outcome) begin
          write.entry = record.entry;
        end
      end
      RECORD_ROUTE: begin
        write.entry       = record.entry;
        write.entry.flags = rollback ? FLAGS_EMPTY : FLAGS_ACTIVE;
      end
      default: begin
        write.entry = '0;
      end
    endcase
    return write;
  endfunction

  // walk control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (ctrl_walk_start) begin
      busy_q <= 1'b1;
    end else if (walk_ctrl_done) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_q   <= 1'b0;
      last_index_q <= '0;
    end else if (ctrl_walk_start) begin
      rollback_q   <= ctrl_walk_rollback;
      last_index_q <= LOG_INDEX_W'(ctrl_walk_count - 1'b1);
    end
  end

  // read issue, at most SKID_DEPTH records between the read and the port
  assign issue = issue_q && outstanding_q < OUTSTANDING_W'(SKID_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      index_q <= '0;
    end else if (ctrl_walk_start) begin
      issue_q <= ctrl_walk_count != '0;
      index_q <= '0;
    end else if (issue) begin
      issue_q <= index_q != last_index_q;
      index_q <= index_q + 1'b1;
    end
  end

  assign walk_log_read  = issue;
  assign walk_log_index = index_q;

  // read latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q   <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      read_valid_q   <= issue;
      record_valid_q <= read_valid_q;
    end
  end

  // cancelled records and records without a write take no slot
  assign record_skip       = log_walk_cancel || log_walk_record.kind == RECORD_NONE;
  assign record_write      = walk_write_of(log_walk_record, rollback_q);
  assign push              = record_valid_q && !record_skip;
  assign drop              = record_valid_q && record_skip;
  assign pop               = held_any && upd_walk_ready;

  // One-hot ring. A push writes the tail entry alone, since the outstanding
  // count keeps it free, and the ready of the update engine only chooses
  // between two next values of the narrow flops, never the wide entries.
  // head_valid_q drives only the port, which keeps the port valid off the
  // loaded held_any net.
  assign held_any          = held_q != '0;
  assign outstanding_kept  = outstanding_q + OUTSTANDING_W'(issue) - OUTSTANDING_W'(drop);
  assign outstanding_taken = outstanding_kept - OUTSTANDING_W'(held_any);
  assign held_kept         = held_q + OUTSTANDING_W'(push);
  assign held_taken        = held_kept - OUTSTANDING_W'(held_any);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      held_q        <= '0;
      head_valid_q  <= 1'b0;
    end else if (upd_walk_ready) begin
      outstanding_q <= outstanding_taken;
      held_q        <= held_taken;
      head_valid_q  <= held_taken != '0;
    end else begin
      outstanding_q <= outstanding_kept;
      held_q        <= held_kept;
      head_valid_q  <= held_kept != '0;
    end
  end

  assign second = {head_q[SKID_DEPTH-2:0], head_q[SKID_DEPTH-1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= SKID_DEPTH'(1);
    end else if (pop) begin
      head_q <= second;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= SKID_DEPTH'(1);
    end else if (push) begin
      tail_q <= {tail_q[SKID_DEPTH-2:0], tail_q[SKID_DEPTH-1]};
    end
  end

  for (genvar i = 0; i < SKID_DEPTH; i++) begin : g_skid
    always_ff @(posedge clk) begin
      if (push && tail_q[i]) begin
        skid_write_q[i] <= record_write;
      end
    end
  end

  // head header
  assign record_header = walk_header_of(record_write);

  always_comb begin
    second_header = '0;
    for (int i = 0; i < SKID_DEPTH; i++) begin
      if (second[i]) begin
        second_header = walk_header_of(skid_write_q[i]);
      end
    end
  end

  assign header_kept  = held_any ? head_header_q : record_header;
  assign header_taken = held_q > OUTSTANDING_W'(1) ? second_header : record_header;

  always_ff @(posedge clk) begin
    if (upd_walk_ready) begin
      head_header_q <= header_taken;
    end else begin
      head_header_q <= header_kept;
    end
  end

  // head entry
  always_comb begin
    head_entry = '0;
    for (int i = 0; i < SKID_DEPTH; i++) begin
      head_entry = head_entry | (skid_write_q[i].entry & {$bits(em_entry_t) {head_q[i]}});
    end
  end

  // port
  assign walk_upd_write = walk_write_from(head_header_q, head_entry);

  assign walk_upd_valid = head_valid_q;
  assign walk_upd_rollback = rollback_q;

  // The engine takes a write into its skid, so done also waits until the skid
  // has handed the last write to its unit.
  assign walk_ctrl_busy = busy_q;
  assign walk_ctrl_done = busy_q && !issue_q && !read_valid_q && !record_valid_q && held_q == '0 &&
      !upd_walk_held;

endmodule
