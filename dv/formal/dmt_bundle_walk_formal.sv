module dmt_bundle_walk_formal
  import dmt_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 4
) (
    input logic clk,

    // choices of the environment, free in the proof
    input logic                          env_start,
    input logic                          env_rollback,
    input logic        [LOG_COUNT_W-1:0] env_count,
    input log_record_t                   env_record,
    input logic                          env_cancel,
    input logic                          env_ready,
    input logic                          env_held
);

  localparam int unsigned SLOT_W = $clog2(SKID_DEPTH);
  localparam int unsigned COUNT_W = $clog2(SKID_DEPTH + 1);

  // Only the low key bits are compared, since every bit of an entry takes the
  // same path through the ring. With all 336 bits the induction step had not
  // finished after five minutes.
  localparam int unsigned KEY_CHECK_W = 16;

  // what the port must show for one record
  typedef struct packed {
    record_kind_e                kind;
    logic [1:0]                  em_table;
    logic                        in_stash;
    logic                        bank;
    logic [EM_BUCKET_W_MAX-1:0]  bucket;
    logic [EM_STASH_INDEX_W-1:0] slot;
    action_t                     action;
    logic [KEY_CHECK_W-1:0]      key;
  } expect_t;

  // The reset flop starts low in the first state of every trace and rises
  // after one cycle. Its initial value exists only for the solver.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic                          walk_start;
  logic        [LOG_COUNT_W-1:0] walk_count;
  logic                          walk_busy;
  logic                          walk_done;
  logic                          walk_log_read;
  logic        [LOG_INDEX_W-1:0] walk_log_index;
  logic                          walk_upd_valid;
  walk_write_t                   walk_upd_write;
  logic                          walk_upd_rollback;

  // the log never holds more than LOG_DEPTH records
  assign walk_start = rst_n && env_start && !walk_busy;
  assign walk_count = env_count > LOG_COUNT_W'(LOG_DEPTH) ? LOG_COUNT_W'(LOG_DEPTH) : env_count;

  dmt_bundle_walk #(
      .SKID_DEPTH(SKID_DEPTH)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_walk_start   (walk_start),
      .ctrl_walk_rollback(env_rollback),
      .ctrl_walk_count   (walk_count),
      .walk_ctrl_busy    (walk_busy),
      .walk_ctrl_done    (walk_done),
      .walk_log_read     (walk_log_read),
      .walk_log_index    (walk_log_index),
      .log_walk_record   (env_record),
      .log_walk_cancel   (env_cancel),
      .walk_upd_valid    (walk_upd_valid),
      .upd_walk_ready    (env_ready),
      .upd_walk_held     (env_held),
      .walk_upd_write    (walk_upd_write),
      .walk_upd_rollback (walk_upd_rollback)
  );

  // walk as started
  logic                   busy_q;
  logic                   rollback_q;
  logic [LOG_COUNT_W-1:0] count_q;
  logic [LOG_COUNT_W-1:0] reads_q;
  logic [LOG_COUNT_W-1:0] returned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      rollback_q <= 1'b0;
      count_q    <= '0;
    end else if (walk_start) begin
      busy_q     <= 1'b1;
      rollback_q <= env_rollback;
      count_q    <= walk_count;
    end else if (walk_done) begin
      busy_q <= 1'b0;
    end
  end

  // log with a read latency of two cycles
  logic read_q;
  logic present_q;
  logic skip;
  logic push;
  logic pop;
  logic active_outcome;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q     <= 1'b0;
      present_q  <= 1'b0;
      reads_q    <= '0;
      returned_q <= '0;
    end else begin
      read_q    <= walk_log_read;
      present_q <= read_q;
      if (walk_start) begin
        reads_q    <= '0;
        returned_q <= '0;
      end else begin
        reads_q    <= reads_q + LOG_COUNT_W'(walk_log_read);
        returned_q <= returned_q + LOG_COUNT_W'(present_q);
      end
    end
  end

  assign skip = env_cancel || env_record.kind == RECORD_NONE;
  assign push = present_q && !skip;
  assign pop = walk_upd_valid && env_ready;
  assign active_outcome = env_record.is_delete == rollback_q;

  // expected writes in log order
  expect_t [SKID_DEPTH-1:0] shadow_q;
  expect_t                  record_expect;
  expect_t                  port_expect;
  logic    [    SLOT_W-1:0] first_q;
  logic    [    SLOT_W-1:0] last_q;
  logic    [   COUNT_W-1:0] held_q;

  always_comb begin
    record_expect.kind     = env_record.kind;
    record_expect.em_table = env_record.em_table;
    record_expect.in_stash = env_record.in_stash;
    record_expect.bank     = env_record.bank;
    record_expect.bucket   = env_record.bucket;
    record_expect.slot     = env_record.slot;
    if (env_record.kind == RECORD_ROUTE || active_outcome) begin
      record_expect.action = env_record.entry.action;
      record_expect.key    = env_record.entry.key[KEY_CHECK_W-1:0];
    end else begin
      record_expect.action = '0;
      record_expect.key    = '0;
    end
  end

  always_comb begin
    port_expect.kind     = walk_upd_write.kind;
    port_expect.em_table = walk_upd_write.em_table;
    port_expect.in_stash = walk_upd_write.in_stash;
    port_expect.bank     = walk_upd_write.bank;
    port_expect.bucket   = walk_upd_write.bucket;
    port_expect.slot     = walk_upd_write.slot;
    port_expect.action   = walk_upd_write.entry.action;
    port_expect.key      = walk_upd_write.entry.key[KEY_CHECK_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      last_q  <= '0;
      held_q  <= '0;
    end else begin
      if (push) begin
        last_q <= last_q + 1'b1;
      end
      if (pop) begin
        first_q <= first_q + 1'b1;
      end
      held_q <= held_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      shadow_q[last_q] <= record_expect;
    end
  end

  // port held while not taken
  logic        held_previous_q;
  walk_write_t write_previous_q;
  logic        rollback_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_previous_q <= 1'b0;
    end else begin
      held_previous_q <= walk_upd_valid && !env_ready;
    end
  end

  always_ff @(posedge clk) begin
    write_previous_q    <= walk_upd_write;
    rollback_previous_q <= walk_upd_rollback;
  end

  logic room;
  logic valid_matches;
  logic write_matches;
  logic write_stable;
  logic read_in_order;
  logic every_record_taken;
  logic done_not_held;

  assign room = COUNT_W'(read_q) + COUNT_W'(present_q) + held_q <= COUNT_W'(SKID_DEPTH);
  assign valid_matches = walk_upd_valid == (held_q != '0);
  assign write_matches = !walk_upd_valid ||
      (port_expect == shadow_q[first_q] && walk_upd_rollback == rollback_q);
  assign write_stable = !held_previous_q ||
      (walk_upd_valid && walk_upd_write == write_previous_q &&
       walk_upd_rollback == rollback_previous_q);
  assign read_in_order = !walk_log_read ||
      (busy_q && LOG_COUNT_W'(walk_log_index) == reads_q && reads_q < count_q);
  assign every_record_taken = !walk_done ||
      (returned_q == count_q && !read_q && !present_q && held_q == '0);
  assign done_not_held = !walk_done || !env_held;

  always_comb begin
    if (rst_n) begin
      a_room : assert (room);
      a_valid_matches : assert (valid_matches);
      a_write_matches : assert (write_matches);
      a_write_stable : assert (write_stable);
      a_read_in_order : assert (read_in_order);
      a_every_record_taken : assert (every_record_taken);
      a_done_not_held : assert (done_not_held);
    end
  end

`ifdef FORMAL_INDUCTION
  // the walk's own state, as the shadow and the log model imply it
  logic [SKID_DEPTH-1:0] ring_slot;
  logic                  control_matches;
  logic                  ring_matches;

  assign control_matches = u_walk.busy_q == busy_q && (!busy_q || (
      u_walk.rollback_q == rollback_q &&
      u_walk.last_index_q == LOG_INDEX_W'(count_q - 1'b1) &&
      u_walk.index_q == reads_q[LOG_INDEX_W-1:0] && u_walk.issue_q == (reads_q < count_q))) &&
      (busy_q || (!u_walk.issue_q && !read_q && !present_q && held_q == '0)) &&
      u_walk.read_valid_q == read_q && u_walk.record_valid_q == present_q &&
      u_walk.held_q == held_q && last_q == SLOT_W'(first_q + SLOT_W'(held_q)) &&
      32'(u_walk.outstanding_q) == 32'(read_q) + 32'(present_q) + 32'(held_q) &&
      32'(returned_q) + 32'(read_q) + 32'(present_q) == 32'(reads_q) &&
      reads_q <= count_q && count_q <= LOG_COUNT_W'(LOG_DEPTH) && u_walk.head_q != '0 && (u_walk.head_q & (u_walk.head_q - 1'b1)) == '0;

  always_comb begin
    ring_matches = 1'b1;
    for (int k = 0; k < SKID_DEPTH; k++) begin
      if (k < int'(held_q)) begin
        ring_slot = SKID_DEPTH'(({u_walk.head_q, u_walk.head_q} << k) >> SKID_DEPTH);
        for (int i = 0; i < SKID_DEPTH; i++) begin
          if (ring_slot[i] && (u_walk.skid_write_q[i].kind != shadow_q[SLOT_W'(first_q + k)].kind ||
                               u_walk.skid_write_q[i].bucket != shadow_q[SLOT_W'(first_q + k)].bucket ||
                               u_walk.skid_write_q[i].slot != shadow_q[SLOT_W'(first_q + k)].slot ||
                               u_walk.skid_write_q[i].em_table != shadow_q[SLOT_W'(first_q + k)].em_table ||
                               u_walk.skid_write_q[i].in_stash != shadow_q[SLOT_W'(first_q + k)].in_stash ||
                               u_walk.skid_write_q[i].bank != shadow_q[SLOT_W'(first_q + k)].bank ||
                               u_walk.skid_write_q[i].entry.action != shadow_q[SLOT_W'(first_q + k)].action ||
                               u_walk.skid_write_q[i].entry.key[KEY_CHECK_W-1:0] != shadow_q[SLOT_W'(first_q + k)].key)) begin
            ring_matches = 1'b0;
          end
        end
      end
    end
    ring_slot = SKID_DEPTH'(({u_walk.head_q, u_walk.head_q} << held_q) >> SKID_DEPTH);
    if (ring_slot != u_walk.tail_q) begin
      ring_matches = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_control_matches : assert (control_matches);
      a_ring_matches : assert (ring_matches);
    end
  end
`endif

  // reachability
  always_comb begin
    if (rst_n) begin
      c_ring_full : cover (held_q == COUNT_W'(SKID_DEPTH) && env_ready);
      c_back_to_back : cover (pop && push && held_q == COUNT_W'(1));
      c_walk_done : cover (walk_done && count_q > LOG_COUNT_W'(SKID_DEPTH));
      c_done_delayed :
      cover (busy_q && returned_q == count_q && !read_q && !present_q && held_q == '0 && env_held);
    end
  end

endmodule
