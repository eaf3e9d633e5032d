module dmt_lpm_cow
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned DATA_W = 87,
    parameter int unsigned ADDRESS_W = 14,
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // job, held by the update unit from start until done
    input  logic                          update_cow_start,
    input  lpm_cow_kind_e                 update_cow_kind,
    input  logic          [ADDRESS_W-1:0] update_cow_source,
    input  logic          [ADDRESS_W-1:0] update_cow_target,
    input  lpm_count_t                    update_cow_count,
    input  lpm_count_t                    update_cow_rank,
    input  logic          [   DATA_W-1:0] update_cow_data,
    output logic                          cow_update_done,
    output logic          [   DATA_W-1:0] cow_update_read_data,

    // maintenance port of one memory
    output logic                 cow_memory_req_valid,
    input  logic                 memory_cow_req_ready,
    output logic                 cow_memory_req_write,
    output logic [ADDRESS_W-1:0] cow_memory_req_address,
    output logic [   DATA_W-1:0] cow_memory_req_data,
    input  logic                 memory_cow_rsp_valid,
    input  logic [   DATA_W-1:0] memory_cow_rsp_data
);

  localparam int unsigned FLIGHT_W = $clog2(DEPTH + 1);
  localparam int unsigned SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef enum logic [2:0] {
    COW_IDLE,
    COW_READ_ISSUE,
    COW_READ_WAIT,
    COW_COPY,
    COW_DONE
  } state_e;

  state_e                     state_q;
  logic                       in_place;
  lpm_count_t                 new_count;
  lpm_count_t                 first_step;
  lpm_count_t                 step_count;
  logic                       descending;

  lpm_count_t                 issue_step_q;
  lpm_count_t                 issue_left_q;
  lpm_count_t                 write_step_q;
  lpm_count_t                 write_left_q;
  logic       [ FLIGHT_W-1:0] flight_q;

  logic       [   DATA_W-1:0] buffer_q          [DEPTH];
  logic       [   SLOT_W-1:0] head_q;
  logic       [   SLOT_W-1:0] tail_q;
  logic       [ FLIGHT_W-1:0] filled_q;

  logic                       issue_edit;
  logic                       write_edit;
  lpm_count_t                 issue_source;
  logic                       write_wanted;
  logic                       read_wanted;
  logic                       issue_skip;
  logic                       write_grant;
  logic                       read_grant;
  logic                       single_read;
  logic                       buffer_push;
  logic                       buffer_pop;

  logic                       request_valid_q;
  logic                       request_write_q;
  logic       [ADDRESS_W-1:0] request_address_q;
  logic       [   DATA_W-1:0] request_data_q;
  logic                       request_open;
  logic                       request_load;
  logic                       write_held;
  logic                       data_load;
  logic       [ADDRESS_W-1:0] request_address;

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic lpm_count_t step_after(lpm_count_t step, logic down);
    return down ? step - 1'b1 : step + 1'b1;
  endfunction

  // step range: a copy to a new block moves every entry, an edit in place
  // moves only the entries behind the edited one
  assign in_place = update_cow_source == update_cow_target;

  always_comb begin
    new_count = update_cow_count;
    if (update_cow_kind == COW_INSERT) begin
      new_count = update_cow_count + 1'b1;
    end else if (update_cow_kind == COW_REMOVE) begin
      new_count = update_cow_count - 1'b1;
    end
  end

  always_comb begin
    descending = update_cow_kind == COW_INSERT;
    first_step = descending ? new_count - 1'b1 : '0;
    step_count = new_count;
    if (in_place) begin
      case (update_cow_kind)
        COW_INSERT: step_count = new_count - update_cow_rank;
        COW_REMOVE: begin
          first_step = update_cow_rank;
          step_count = new_count - update_cow_rank;
        end
        default: begin
          first_step = update_cow_rank;
          step_count = 1;
        end
      endcase
    end
  end

  // each step either writes the new entry or copies one old entry
  assign issue_edit = update_cow_kind != COW_REMOVE && issue_step_q == update_cow_rank;
  assign write_edit = update_cow_kind != COW_REMOVE && write_step_q == update_cow_rank;

  always_comb begin
    issue_source = issue_step_q;
    if (issue_step_q >= update_cow_rank) begin
      if (update_cow_kind == COW_INSERT) begin
        issue_source = issue_step_q - 1'b1;
      end else if (update_cow_kind == COW_REMOVE) begin
        issue_source = issue_step_q + 1'b1;
      end
    end
  end

  // port: the write of the oldest step first, then the next read
  assign write_wanted = state_q == COW_COPY && write_left_q != '0 && (write_edit || filled_q != '0);
  assign issue_skip = state_q == COW_COPY && issue_left_q != '0 && issue_edit;
  assign read_wanted = state_q == COW_COPY && issue_left_q != '0 && !issue_edit &&
      flight_q < FLIGHT_W'(DEPTH);
  assign single_read = state_q == COW_READ_ISSUE;

  // A step is granted when the request register takes it, which is before the
  // memory does. The count of reads in flight covers the held read as well.
  // A write never follows a held write in the next cycle, so the wide data
  // register loads on register state alone and the memory ready reaches only
  // the narrow fields.
  assign request_open = !request_valid_q || memory_cow_req_ready;
  assign write_held = request_valid_q && request_write_q;
  assign write_grant = write_wanted && !write_held && request_open;
  assign read_grant = !write_wanted && read_wanted && request_open;
  assign request_load = write_grant || read_grant || (single_read && request_open);

  always_comb begin
    if (write_wanted) begin
      request_address = update_cow_target + ADDRESS_W'(write_step_q);
    end else if (single_read) begin
      request_address = update_cow_source;
    end else begin
      request_address = update_cow_source + ADDRESS_W'(issue_source);
    end
  end

  // request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_open) begin
      request_valid_q <= request_load;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_write_q   <= write_wanted;
      request_address_q <= request_address;
    end
  end

  // the data of the next write, held from the cycle its write is taken
  assign data_load = !write_held;

  always_ff @(posedge clk) begin
    if (data_load) begin
      request_data_q <= write_edit ? update_cow_data : buffer_q[head_q];
    end
  end

  assign cow_memory_req_valid = request_valid_q;
  assign cow_memory_req_write = request_write_q;
  assign cow_memory_req_address = request_address_q;
  assign cow_memory_req_data = request_data_q;

  // job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COW_IDLE;
    end else begin
      case (state_q)
        COW_IDLE: begin
          if (update_cow_start) begin
            if (update_cow_kind == COW_READ) begin
              state_q <= COW_READ_ISSUE;
            end else begin
              state_q <= (step_count == '0) ? COW_DONE : COW_COPY;
            end
          end
        end
        COW_READ_ISSUE: begin
          if (request_open) begin
            state_q <= COW_READ_WAIT;
          end
        end
        COW_READ_WAIT: begin
          if (memory_cow_rsp_valid) begin
            state_q <= COW_DONE;
          end
        end
        // done once the memory has taken the last write
        COW_COPY: begin
          if (write_left_q == '0 && request_open) begin
            state_q <= COW_DONE;
          end
        end
        default: state_q <= COW_IDLE;
      endcase
    end
  end

  assign cow_update_done = state_q == COW_DONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_step_q <= '0;
      issue_left_q <= '0;
      write_step_q <= '0;
      write_left_q <= '0;
    end else if (state_q == COW_IDLE && update_cow_start) begin
      issue_step_q <= first_step;
      issue_left_q <= step_count;
      write_step_q <= first_step;
      write_left_q <= step_count;
    end else begin
      if (issue_skip || read_grant) begin
        issue_step_q <= step_after(issue_step_q, descending);
        issue_left_q <= issue_left_q - 1'b1;
      end
      if (write_grant) begin
        write_step_q <= step_after(write_step_q, descending);
        write_left_q <= write_left_q - 1'b1;
      end
    end
  end

  // reads in flight or buffered, not yet written
  assign buffer_push = memory_cow_rsp_valid;
  assign buffer_pop  = write_grant && !write_edit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (read_grant != buffer_pop) begin
      flight_q <= read_grant ? flight_q + 1'b1 : flight_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      filled_q <= '0;
    end else if (state_q == COW_IDLE && update_cow_start) begin
      head_q   <= '0;
      tail_q   <= '0;
      filled_q <= '0;
    end else begin
      if (buffer_push) begin
        tail_q <= next_slot(tail_q);
      end
      if (buffer_pop) begin
        head_q <= next_slot(head_q);
      end
      if (buffer_push != buffer_pop) begin
        filled_q <= buffer_push ? filled_q + 1'b1 : filled_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_push) begin
      buffer_q[tail_q] <= memory_cow_rsp_data;
    end
  end

  // a single read leaves its data at the head until the next job
  assign cow_update_read_data = buffer_q[head_q];

endmodule
