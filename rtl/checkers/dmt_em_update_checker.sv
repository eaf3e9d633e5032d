module dmt_em_update_checker
  import dmt_pkg::*;
#(
    localparam int unsigned PATH_COUNT_W = $clog2(EM_CUCKOO_PATH_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic    command_emupd_start,
    input logic    command_emupd_delete,
    input logic    emupd_command_done,
    input status_e emupd_command_status,
    input logic    stash_write,

    input logic operation_idle,
    input logic path_push,
    input logic path_full,
    input logic write_accept,
    input logic write_move_q,
    input logic move_head
);

  logic                    operation_start;
  logic                    delete_q;
  logic                    stashed_q;
  logic [PATH_COUNT_W-1:0] pushes_q;
  logic [PATH_COUNT_W-1:0] moves_q;
  logic                    move_write;
  logic                    insert_done;
  logic                    insert_placed;
  logic                    path_overflow;

  default clocking @(posedge clk);
  endclocking

  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  assign operation_start = operation_idle && command_emupd_start;

  // the head write places the new entry, every earlier write of the sequence moves one
  assign move_write = write_accept && write_move_q && !move_head;

  // walk steps and moves of the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delete_q  <= 1'b0;
      stashed_q <= 1'b0;
      pushes_q  <= '0;
      moves_q   <= '0;
    end else if (operation_start) begin
      delete_q  <= command_emupd_delete;
      stashed_q <= 1'b0;
      pushes_q  <= '0;
      moves_q   <= '0;
    end else begin
      if (stash_write) begin
        stashed_q <= 1'b1;
      end
      if (path_push && !path_full) begin
        pushes_q <= pushes_q + 1'b1;
      end
      if (move_write) begin
        moves_q <= moves_q + 1'b1;
      end
    end
  end

  assign insert_done = emupd_command_done && !delete_q;
  assign insert_placed = insert_done && emupd_command_status == STATUS_OK && !stashed_q;
  assign path_overflow = insert_done && pushes_q == PATH_COUNT_W'(EM_CUCKOO_PATH_MAX) &&
      moves_q == '0;

  a_moves_in_path :
  assert property (move_write |-> moves_q < pushes_q);

  // an insert that ends in a bucket moves every entry its walk took onto the path
  a_moves_complete :
  assert property (insert_placed |-> moves_q == pushes_q);

  a_stash_no_moves :
  assert property (insert_done && stashed_q |-> moves_q == '0);

  // an add past the longest path takes a stash slot, or fails with TABLE_FULL without one
  a_overflow_outcome :
  assert property (path_overflow |->
      (stashed_q && emupd_command_status == STATUS_OK) ||
      (!stashed_q && emupd_command_status == STATUS_TABLE_FULL));

  // the covergroup class that Verilator builds holds members it never reads
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cuckoo_path_cover @(posedge clk);
    moves_point: coverpoint moves_q iff (rst_n && insert_placed) {
      bins moves_0 = {0};
      bins moves_1 = {1};
      bins moves_2 = {2};
      bins moves_3 = {3};
      bins moves_4_7 = {[4 : 7]};
      bins moves_8_15 = {[8 : EM_CUCKOO_PATH_MAX - 1]};
      bins longest = {EM_CUCKOO_PATH_MAX};
    }
    overflow_point: coverpoint stashed_q iff (rst_n && path_overflow) {
      bins overflow_full = {0}; bins overflow_stash = {1};
    }
  endgroup

  /* verilator lint_on UNUSEDSIGNAL */

  cuckoo_path_cover path_cover = new();

endmodule

bind dmt_em_update dmt_em_update_checker u_dmt_em_update_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .command_emupd_start (command_emupd_start),
    .command_emupd_delete(command_emupd_delete),
    .emupd_command_done  (emupd_command_done),
    .emupd_command_status(emupd_command_status),
    .stash_write         (emupd_router_stash_write.write),
    .operation_idle      (operation_idle),
    .path_push           (path_push),
    .path_full           (path_full),
    .write_accept        (write_accept),
    .write_move_q        (write_move_q),
    .move_head           (move_head)
);
